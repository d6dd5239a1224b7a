// Report scoreboard

// Records that must have left by the end, counted back from it
localparam int REPORT_DRAIN_ALLOWANCE = 20000;
localparam int REPORT_ACQ_ALLOWANCE = 6000;
// The monitor description fixes a result beat 21 cycles after the last job of its context, but
// not how many register stages lie between a closing sample or a marker and the first job or
// the miss queue. The report model runs at the earliest reading and again this many cycles
// later, and judges a record only where both runs agree.
localparam int REPORT_BEAT_SPREAD = 2;

class bmcd_report_scoreboard;
  bmcd_schedule schedule;
  bmcd_monitor_path path;
  bmcd_report_port port;
  bmcd_report received[string];
  bmcd_report arrivals[$];
  // Report model at the earliest beat timing and at the latest
  bmcd_rpt_model models[2];
  int errors;
  int records;
  int compared;
  int drops_compared;
  int not_due;
  // Judged records whose beats left in the cycles of the earliest run, and of the latest
  int timing_early;
  int timing_late;
  // Reports judged as the set of their drain
  int grouped;
  int reports;
  int acquisitions;
  // Records not compared, by reason
  int uncompared[string];
  // Whether the test lets the report queue overflow
  bit drops_allowed;
  int dropped;
  int max_errors_shown;

  function new(bmcd_schedule schedule, bmcd_monitor_path path);
    this.schedule = schedule;
    this.path = path;
    errors = 0;
    records = 0;
    compared = 0;
    drops_compared = 0;
    not_due = 0;
    timing_early = 0;
    timing_late = 0;
    grouped = 0;
    reports = 0;
    acquisitions = 0;
    drops_allowed = 0;
    dropped = 0;
    port = null;
    models[0] = null;
    models[1] = null;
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

  // Both report models up to an edge, built from the outcomes at the first call
  function void run_models(longint upto);
    if (models[0] == null) begin
      path.time_outcomes();
      foreach (models[m]) begin
        models[m] = path.report_model(m, REPORT_BEAT_SPREAD);
        models[m].low_from = port.low_from;
        models[m].low_to = port.low_to;
      end
    end
    foreach (models[m]) begin
      models[m].low_from = port.low_from;
      models[m].low_to   = port.low_to;
      models[m].run(upto);
    end
  endfunction

  function int late_low(longint edge_index);
    int first;
    int second;
    first  = models[0].late_before(edge_index);
    second = models[1].late_before(edge_index);
    return (first < second) ? first : second;
  endfunction

  function int late_high(longint edge_index);
    int first;
    int second;
    first  = models[0].late_before(edge_index);
    second = models[1].late_before(edge_index);
    return (first > second) ? first : second;
  endfunction

  function int total_uncompared();
    int total;
    total = 0;
    foreach (uncompared[reason]) total += uncompared[reason];
    return total;
  endfunction

  function void skip(string reason);
    uncompared[reason] = uncompared.exists(reason) ? uncompared[reason] + 1 : 1;
  endfunction

  // Field for field, or only the totals where the two model runs differ
  function void compare(bmcd_report want, bmcd_report other, bmcd_report seen);
    if (want.beats[0] == other.beats[0] && want.beats[1] == other.beats[1]) begin
      if (seen.beats[0] != want.beats[0] || seen.beats[1] != want.beats[1])
        error($sformatf("%s, model gives %s", seen.show(), want.show()));
      return;
    end
    skip("fields open to a late beat");
    if (want.kind == 1 && seen.count() + seen.missed() != want.total)
      error($sformatf(
            "%s holds %0d beats, model gives %0d (%s)",
            seen.show(),
            seen.count() + seen.missed(),
            want.total,
            want.show()
            ));
  endfunction

  // What became of a model record by the end of the run
  static function string fate(bmcd_report record);
    if (record == null) return "not offered";
    if (record.cut) return "cut by reset";
    if (record.dropped) return "dropped";
    if (record.arrival >= 0) return "sent";
    return "queued";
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
    foreach (models[0].periods[p]) begin
      period = models[0].periods[p];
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

  // Output cycles of the records of one run that a drain sends, in order
  function void group_cycles(string keys[$], bmcd_report runs[string], output string cycles[$],
                             output int sent, output int dropped);
    cycles.delete();
    sent = 0;
    dropped = 0;
    foreach (keys[k]) begin
      if (!runs.exists(keys[k])) continue;
      if (runs[keys[k]].dropped) dropped++;
      if (fate(runs[keys[k]]) != "sent") continue;
      cycles.push_back($sformatf("%0d:%0d", runs[keys[k]].first_edge, runs[keys[k]].arrival));
      sent++;
    end
    cycles.sort();
  endfunction

  // A drain whose touched list holds a terminal first met by an erasure marker sends its reports
  // in cycles that do not depend on their order, so the cycles are compared as a set. The records
  // of the drain are judged when both runs give the same set and the same drops.
  function void judge_group(string keys[$], bmcd_report by_key[2][string]);
    string cycles[2][$];
    string seen_cycles[$];
    int sent[2];
    int dropped[2];
    foreach (cycles[m]) group_cycles(keys, by_key[m], cycles[m], sent[m], dropped[m]);
    if (cycles[0] != cycles[1] || dropped[0] != dropped[1] || sent[0] + dropped[0] != keys.size())
    begin
      foreach (keys[k]) skip("order of erasure misses open");
      return;
    end
    foreach (keys[k])
    if (received.exists(keys[k]))
      seen_cycles.push_back($sformatf(
                            "%0d:%0d", received[keys[k]].first_edge, received[keys[k]].arrival));
    seen_cycles.sort();
    if (seen_cycles != cycles[0])
      error($sformatf(
            "the %0d reports of a drain with open order left in other cycles than the model's (%0d sent, %0d dropped)",
            keys.size(),
            sent[0],
            dropped[0]
            ));
    compared += sent[0];
    drops_compared += dropped[0];
    grouped += keys.size();
  endfunction

  // Offer, drop and output cycles of every model record against the port. A record is judged
  // when both model runs give it the same fate, and then a record sent must have left in the
  // cycles that the runs give, and a record dropped or cut must not have left at all.
  function void final_check(longint end_edge, int dropped);
    bmcd_report by_key[2][string];
    string groups[string][$];
    bmcd_report want;
    bmcd_report other;
    bmcd_report seen;
    string keys[$];
    string state;
    longint first_low;
    longint first_high;
    longint last_low;
    longint last_high;
    int drops_low;
    int drops_high;
    this.dropped = dropped;

    run_models(end_edge);
    foreach (models[m])
    foreach (models[m].records[i]) begin
      if (!by_key[0].exists(
              models[m].records[i].key()
          ) && !by_key[1].exists(
              models[m].records[i].key()
          ))
        keys.push_back(models[m].records[i].key());
      by_key[m][models[m].records[i].key()] = models[m].records[i];
    end

    foreach (keys[k]) begin
      want  = by_key[0].exists(keys[k]) ? by_key[0][keys[k]] : null;
      other = by_key[1].exists(keys[k]) ? by_key[1][keys[k]] : null;
      seen  = received.exists(keys[k]) ? received[keys[k]] : null;
      if (want == null) want = other;
      if (other == null) other = want;
      if (want.kind == 1) reports++;
      else acquisitions++;

      // Reports of a drain whose order is open are judged together below
      if (want.group != "" || other.group != "") begin
        groups[(want.group!="")?want.group : other.group].push_back(keys[k]);
        if (seen != null) compare(want, other, seen);
        continue;
      end

      // Fates that differ between the runs leave the record unjudged
      state = fate(by_key[0].exists(keys[k]) ? by_key[0][keys[k]] : null);
      if (state != fate(by_key[1].exists(keys[k]) ? by_key[1][keys[k]] : null)) begin
        skip("fate open to the beat timing");
        if (seen != null) compare(want, other, seen);
        continue;
      end

      case (state)
        "sent": begin
          if (seen == null) begin
            error($sformatf(
                  "no record for model %s, which left at edge %0d", want.show(), want.arrival));
            continue;
          end
          compare(want, other, seen);
          first_low  = (want.first_edge < other.first_edge) ? want.first_edge : other.first_edge;
          first_high = (want.first_edge > other.first_edge) ? want.first_edge : other.first_edge;
          last_low   = (want.arrival < other.arrival) ? want.arrival : other.arrival;
          last_high  = (want.arrival > other.arrival) ? want.arrival : other.arrival;
          if (seen.first_edge < first_low || seen.first_edge > first_high ||
              seen.arrival < last_low || seen.arrival > last_high)
            error($sformatf(
                  "%s left at edges %0d and %0d, model gives %0d to %0d and %0d to %0d (offered at %0d)",
                  seen.show(),
                  seen.first_edge,
                  seen.arrival,
                  first_low,
                  first_high,
                  last_low,
                  last_high,
                  want.offer
                  ));
          if (seen.first_edge == want.first_edge && seen.arrival == want.arrival) timing_early++;
          if (seen.first_edge == other.first_edge && seen.arrival == other.arrival) timing_late++;
          compared++;
        end
        "dropped", "cut by reset": begin
          if (seen != null)
            error($sformatf("%s left, model gives it %s at edge %0d", seen.show(), state, want.offer
                  ));
          else if (state == "dropped") drops_compared++;
          else skip("cut by reset");
        end
        default: begin
          if (seen != null)
            error(
                $sformatf(
                "%s left, model still holds it at the end (offered at %0d)", seen.show(), want.offer
                ));
          not_due++;
        end
      endcase
    end

    foreach (groups[g]) judge_group(groups[g], by_key);

    // Records the model does not make
    foreach (received[k])
    if (!by_key[0].exists(k) && !by_key[1].exists(k))
      error($sformatf("record the model does not make: %s", received[k].show()));

    // Drops counted before the counter was read, which is shortly before the end
    drops_low  = models[0].dropped_before(end_edge);
    drops_high = models[1].dropped_before(end_edge);
    if (drops_low > drops_high) begin
      drops_low  = drops_high;
      drops_high = models[0].dropped_before(end_edge);
    end
    if (dropped < drops_low || dropped > drops_high)
      error($sformatf("RPT_DROPPED %0d, model drops %0d to %0d", dropped, drops_low, drops_high));
    if (!drops_allowed && dropped != 0) error($sformatf("%0d report records dropped", dropped));
    check_outcomes(end_edge, dropped);
    foreach (path.outcome_count[k])
    if (path.outcome_count[k] > 1)
      error($sformatf("model made %0d outcomes for burst %s", path.outcome_count[k], k));

    $display(
        "MEASURE report_records %0d timing %0d acquisition %0d compared %0d dropped %0d not_due %0d",
        records, reports, acquisitions, compared, drops_compared, not_due);
    $display("MEASURE report_timing_early %0d late %0d of %0d, %0d judged by drain", timing_early,
             timing_late, compared, grouped);
    $display("MEASURE report_queue_longest %0d and %0d, hold_cycles %0d and %0d, input_lost %0d",
             models[0].longest_queue, models[1].longest_queue, models[0].holds, models[1].holds,
             models[0].lost);
    if (uncompared.size() == 0) $display("MEASURE report_uncompared 0");
    foreach (uncompared[reason])
    $display("MEASURE report_uncompared %0d: %s", uncompared[reason], reason);
  endfunction
endclass
