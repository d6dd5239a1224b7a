// Report scoreboard

// Records that must have left by the end, counted back from it
localparam int REPORT_DRAIN_ALLOWANCE = 20000;
localparam int REPORT_ACQ_ALLOWANCE = 6000;
// Closer model times than this do not decide the order of two reports
localparam int REPORT_ORDER_SLACK = 3000;
// Records the report queue holds
localparam int REPORT_QUEUE = 16;
// Spread of an acquisition record's queue entry around the model time, and the drain's own
// pipeline on top of two cycles per terminal
localparam int REPORT_ACQ_SPREAD = 2000;
localparam int REPORT_DRAIN_LATENCY = 100;
// Cycles kept clear of a low run's ends when a record must have met it whole
localparam int REPORT_RUN_GUARD = 8;

class bmcd_report_scoreboard;
  bmcd_schedule schedule;
  bmcd_monitor_path path;
  bmcd_report_port port;
  bmcd_report received[string];
  bmcd_report arrivals[$];
  int errors;
  int records;
  int compared;
  int loose_compared;
  int missing;
  int optional_missing;
  int reports;
  int acquisitions;
  // Whether the test lets the report queue overflow
  bit drops_allowed;
  int dropped;
  // Drop rule checks made: dropped records, kept ones that met a full queue, order in a stall
  int drops_judged;
  int full_judged;
  int order_judged;
  int max_errors_shown;

  function new(bmcd_schedule schedule, bmcd_monitor_path path);
    this.schedule = schedule;
    this.path = path;
    errors = 0;
    records = 0;
    compared = 0;
    loose_compared = 0;
    missing = 0;
    optional_missing = 0;
    reports = 0;
    acquisitions = 0;
    drops_allowed = 0;
    dropped = 0;
    drops_judged = 0;
    full_judged = 0;
    order_judged = 0;
    port = null;
    if (!$value$plusargs("errors_shown=%d", max_errors_shown)) max_errors_shown = 40;
  endfunction

  function void error(string text);
    errors++;
    if (errors <= max_errors_shown) $display("ERROR: report scoreboard: %s", text);
  endfunction

  function void put_record(bmcd_report record);
    records++;
    if (received.exists(record.key())) begin
      error($sformatf("second record %s", record.show()));
      return;
    end
    received[record.key()] = record;
    arrivals.push_back(record);
  endfunction

  // Reset came before the record could leave
  function bit cut_by_reset(int epoch, longint finish);
    return path.epoch_end.exists(epoch) && path.epoch_end[epoch] <= finish;
  endfunction

  // Field for field, or only what a re-lock cannot change
  function void compare(bmcd_report want, bmcd_report seen);
    if (!want.loose) begin
      compared++;
      if (seen.beats[0] != want.beats[0] || seen.beats[1] != want.beats[1])
        error($sformatf("%s, model gives %s", seen.show(), want.show()));
      return;
    end
    loose_compared++;
    if (want.kind == 1 && seen.count() + seen.missed() != want.total)
      error($sformatf(
            "%s holds %0d beats, model gives %0d (%s)",
            seen.show(),
            seen.count() + seen.missed(),
            want.total,
            want.show()
            ));
    if (want.kind == 2 && seen.beats[0] != want.beats[0] &&
        seen.beats[0][24:22] != BMCD_CAUSE_RELOCK)
      error($sformatf("%s, model gives %s or a re-lock miss", seen.show(), want.show()));
  endfunction

  // Planned synchronization bursts of a terminal over the frames of a period
  function int planned_sync(bmcd_rpt_period period, int terminal);
    int count;
    count = 0;
    foreach (schedule.frames[i]) begin
      if (schedule.frames[i].epoch != period.epoch) continue;
      if (schedule.frames[i].number < period.first_number ||
          schedule.frames[i].number >= period.first_number + period.frames_run)
        continue;
      for (int t = 0; t < schedule.frames[i].plan.n_ts; t++)
      for (int s = 0; s < BMCD_SLOTS; s++)
      if (bmcd_entry::kind(
              schedule.frames[i].plan.entry[t][s]
          ) == BMCD_TYPE_SYNC && bmcd_entry::terminal(
              schedule.frames[i].plan.entry[t][s]
          ) == terminal)
        count++;
    end
    return count;
  endfunction

  // Every planned burst gives exactly one outcome at the report port
  function void check_outcomes(longint end_edge, int dropped);
    bmcd_rpt_period period;
    bmcd_frame frame;
    bmcd_report record;
    string key;
    int planned;
    int unmet;
    int terminal;
    longint finish;
    unmet = 0;
    foreach (path.reports.periods[p]) begin
      period = path.reports.periods[p];
      if (period.close_edge < 0 || period.drain_edge() > end_edge - REPORT_DRAIN_ALLOWANCE)
        continue;
      if (cut_by_reset(period.epoch, period.drain_edge() + REPORT_DRAIN_ALLOWANCE)) continue;
      for (int i = 0; i < 4096; i++) begin
        planned = planned_sync(period, i);
        if (planned == 0) continue;
        key = $sformatf("report %0d:%0d/t%0d", period.epoch, period.first_frame, i);
        if (!received.exists(key)) begin
          unmet++;
          if (!drops_allowed) error($sformatf("no %s for %0d planned bursts", key, planned));
          continue;
        end
        record = received[key];
        if (record.count() + record.missed() != planned)
          error($sformatf(
                "%s holds %0d bursts, %0d planned",
                record.show(),
                record.count() + record.missed(),
                planned
                ));
      end
    end

    // Acquisition bursts one by one
    foreach (schedule.frames[f]) begin
      frame = schedule.frames[f];
      for (int t = 0; t < frame.plan.n_ts; t++) begin
        finish = frame.slot_start(t) + longint'(frame.plan.l_ts) * BMCD_UNIT_CYCLES;
        if (finish > end_edge - REPORT_ACQ_ALLOWANCE - 10000) continue;
        if (frame.stop >= 0 && frame.stop <= frame.slot_start(
                t
            ) + 4000 && cut_by_reset(
                frame.epoch, frame.stop
            ))
          continue;
        if (cut_by_reset(frame.epoch, finish + 10000)) continue;
        for (int s = 0; s < BMCD_SLOTS; s++) begin
          if (bmcd_entry::kind(frame.plan.entry[t][s]) != BMCD_TYPE_ACQ) continue;
          key = $sformatf("acquisition %0d:%0d/%0d/%0d", frame.epoch, frame.tag_frame(), t, s);
          if (received.exists(key)) continue;
          unmet++;
          if (!drops_allowed) error($sformatf("no %s", key));
        end
      end
    end
    $display("MEASURE report_outcomes_short %0d dropped %0d", unmet, dropped);
    if (drops_allowed && unmet > dropped)
      error($sformatf("%0d planned outcomes without a record, only %0d dropped", unmet, dropped));
  endfunction

  // Reports of one period leave in the order of their terminals' first beats
  function void check_order();
    bmcd_report last[string];
    string period;
    foreach (arrivals[i]) begin
      if (arrivals[i].kind != 1 || arrivals[i].time_stamp < 0) continue;
      period = $sformatf("%0d:%0d", arrivals[i].epoch, arrivals[i].frame);
      if (last.exists(
              period
          ) && arrivals[i].time_stamp + REPORT_ORDER_SLACK < last[period].time_stamp)
        error(
            $sformatf(
            "%s left after %s, whose first beat came later", arrivals[i].show(), last[period].show()
            ));
      last[period] = arrivals[i];
    end
  endfunction

  // Cycles in which each model record can reach the report queue. A drain takes two cycles
  // per terminal and two more per acquisition record taken meanwhile, in first-beat order.
  function void offer_windows(ref bmcd_report expected[$]);
    bmcd_rpt_period period;
    bmcd_rpt_entry entry;
    bmcd_report want;
    longint stamp;
    longint drain;
    int before_low;
    int before_high;
    int taken;
    foreach (expected[i]) begin
      want = expected[i];
      if (want.kind == 2) begin
        want.offer_first = want.time_stamp - REPORT_ACQ_SPREAD;
        want.offer_last = want.time_stamp + REPORT_ACQ_SPREAD;
        continue;
      end
      foreach (path.reports.periods[p]) begin
        period = path.reports.periods[p];
        if (period.epoch != want.epoch || period.first_frame != want.frame ||
            period.close_edge < 0 || !period.entries.exists(want.terminal))
          continue;
        drain = period.drain_edge();
        stamp = period.entries[want.terminal].first_time;
        before_low = 0;
        before_high = 0;
        foreach (period.order[k]) begin
          entry = period.entries[period.order[k]];
          if (entry.terminal == want.terminal) continue;
          if (entry.first_time < stamp - REPORT_ORDER_SLACK) before_low++;
          if (entry.first_time < stamp + REPORT_ORDER_SLACK) before_high++;
        end
        taken = 0;
        foreach (path.reports.acquisitions[a])
          if (path.reports.acquisitions[a].epoch == period.epoch &&
              path.reports.acquisitions[a].time_stamp + REPORT_ACQ_SPREAD >= drain &&
              path.reports.acquisitions[a].time_stamp - REPORT_ACQ_SPREAD <=
                  drain + 2 * period.order.size() + REPORT_DRAIN_LATENCY)
            taken++;
        want.drain_edge = drain;
        want.offer_first = drain + 2 * before_low;
        want.offer_last = drain + 2 * (before_high + taken) + REPORT_DRAIN_LATENCY;
      end
    end
  endfunction

  // Whether a record surely reached the queue within one low run of m_report_tready, after
  // its drain started in that run, so that no wait for room can have moved it
  function int run_of(bmcd_report want);
    int run;
    if (want.offer_first < 0) return -1;
    run = port.low_run(want.offer_first - REPORT_RUN_GUARD, want.offer_last + REPORT_RUN_GUARD);
    if (run < 0) return -1;
    if (want.drain_edge >= 0 && want.drain_edge < port.low_from[run] + REPORT_RUN_GUARD) return -1;
    return run;
  endfunction

  // Drop rule of the report queue. A record is dropped only when it finds 16 records queued,
  // each kept until its tlast beat and still counted in that cycle, and a record that surely
  // finds them while m_report_tready stays low is dropped. In such a stall the records kept come
  // before those dropped.
  function void check_drops(bmcd_report expected[$], bit required[string]);
    bmcd_report kept[$];
    bmcd_report want;
    bmcd_report other;
    int queued;
    int run;
    if (port == null) return;
    foreach (expected[i])
      if (received.exists(expected[i].key())) begin
        received[expected[i].key()].offer_first = expected[i].offer_first;
        received[expected[i].key()].offer_last = expected[i].offer_last;
        kept.push_back(received[expected[i].key()]);
      end
    foreach (expected[i]) begin
      want = expected[i];
      if (want.offer_first < 0) continue;
      if (!received.exists(want.key())) begin
        if (!required.exists(want.key())) continue;

        // A dropped record met records that could still be queued
        drops_judged++;
        queued = 0;
        foreach (kept[k])
          if (kept[k].offer_first < want.offer_last && kept[k].arrival >= want.offer_first) queued++;
        if (queued < REPORT_QUEUE)
          error($sformatf("%s dropped, at most %0d records could be queued", want.show(), queued));
        continue;
      end

      // A kept record that surely met a full queue in a stall
      run = run_of(want);
      if (run < 0) continue;
      full_judged++;
      queued = 0;
      foreach (kept[k])
        if (kept[k] != received[want.key()] && kept[k].offer_last < want.offer_first &&
            kept[k].arrival >= want.offer_last)
          queued++;
      if (queued >= REPORT_QUEUE)
        error($sformatf("%s kept with %0d earlier records queued in a stall", want.show(), queued));

      // No record offered before it in the same stall was dropped
      foreach (expected[j]) begin
        other = expected[j];
        if (!received.exists(other.key()) && !required.exists(other.key())) continue;
        if (run_of(other) != run || other.offer_last >= want.offer_first) continue;
        order_judged++;
        if (!received.exists(other.key()))
          error($sformatf("%s kept in a stall after the earlier %s was dropped", want.show(),
                          other.show()));
      end
    end
    $display("MEASURE report_drop_rule dropped_judged %0d kept_in_stall %0d order_checks %0d",
             drops_judged, full_judged, order_judged);
  endfunction

  function void final_check(longint end_edge, int dropped);
    bmcd_report expected[$];
    bmcd_report want;
    bit known[string];
    bit required;
    bit due[string];
    this.dropped = dropped;

    // Model records, with those that must have left by now
    path.reports.drained(end_edge + REPORT_DRAIN_ALLOWANCE, expected);
    foreach (path.reports.acquisitions[i]) expected.push_back(path.reports.acquisitions[i]);
    offer_windows(expected);
    foreach (expected[i]) begin
      want = expected[i];
      known[want.key()] = 1;
      if (want.kind == 1) reports++;
      else acquisitions++;
      if (received.exists(want.key())) begin
        received[want.key()].time_stamp = want.time_stamp;
        compare(want, received[want.key()]);
        continue;
      end
      required = (want.kind == 2) ? want.time_stamp < end_edge - REPORT_ACQ_ALLOWANCE :
          report_due(want, end_edge);
      if (required && want.kind == 2 && cut_by_reset(want.epoch, want.time_stamp + 3000))
        required = 0;
      if (!required) begin
        optional_missing++;
        continue;
      end
      due[want.key()] = 1;
      missing++;
      if (!drops_allowed) error($sformatf("no record for model %s", want.show()));
    end

    // Records the model does not make
    foreach (received[k]) begin
      received[k].time_stamp = known.exists(k) ? received[k].time_stamp : -1;
      if (!known.exists(k))
        error($sformatf("record the model does not make: %s", received[k].show()));
    end
    check_order();
    check_drops(expected, due);
    check_outcomes(end_edge, dropped);
    if (!drops_allowed && dropped != 0) error($sformatf("%0d report records dropped", dropped));
    if (drops_allowed && missing != dropped)
      error($sformatf("%0d model records missing, %0d dropped", missing, dropped));
    foreach (path.outcome_count[k])
    if (path.outcome_count[k] > 1)
      error($sformatf("model made %0d outcomes for burst %s", path.outcome_count[k], k));
    $display(
        "MEASURE report_records %0d timing %0d acquisition %0d compared %0d loose %0d missing %0d not_due %0d",
        records, reports, acquisitions, compared, loose_compared, missing, optional_missing);
  endfunction

  // A timing report is due once its period has drained, unless a reset came first
  function bit report_due(bmcd_report want, longint end_edge);
    foreach (path.reports.periods[p])
    if (path.reports.periods[p].epoch == want.epoch &&
          path.reports.periods[p].first_frame == want.frame &&
          path.reports.periods[p].close_edge >= 0) begin
      if (path.reports.periods[p].drain_edge() > end_edge - REPORT_DRAIN_ALLOWANCE) return 0;
      if (cut_by_reset(want.epoch, path.reports.periods[p].drain_edge() + REPORT_DRAIN_ALLOWANCE))
        return 0;
      return 1;
    end
    return 0;
  endfunction
endclass
