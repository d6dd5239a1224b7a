// Report scoreboard

// Records that must have left by the end, counted back from it
localparam int REPORT_DRAIN_ALLOWANCE = 20000;
localparam int REPORT_ACQ_ALLOWANCE = 6000;

class bmcd_report_scoreboard;
  bmcd_schedule schedule;
  bmcd_monitor_path path;
  bmcd_report_port port;
  bmcd_report received[string];
  bmcd_report arrivals[$];
  bmcd_rpt_model model;
  int errors;
  int records;
  int compared;
  int drops_compared;
  int not_due;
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
    reports = 0;
    acquisitions = 0;
    drops_allowed = 0;
    dropped = 0;
    port = null;
    model = null;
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

  // Report model run up to an edge, built from the outcomes at the first call
  function void run_model(longint upto);
    if (model == null) model = path.report_model();
    model.low_from = port.low_from;
    model.low_to   = port.low_to;
    model.run(upto);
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

  // Every planned burst gives exactly one outcome at the report port. A synchronization beat
  // that the report model finds late is left out of its terminal's report, and a terminal whose
  // beats of a period are all late gets none.
  function void check_outcomes(longint end_edge, int dropped);
    bmcd_rpt_period period;
    bmcd_frame frame;
    bmcd_report record;
    string key;
    int planned;
    int unmet;
    int terminal;
    int late;
    int late_total;
    bit saturated;
    longint finish;
    unmet = 0;
    late_total = 0;
    foreach (model.periods[p]) begin
      period = model.periods[p];
      if (period.close_edge < 0 || model.drain_edge(period) > end_edge - REPORT_DRAIN_ALLOWANCE)
        continue;
      if (cut_by_reset(period.epoch, model.drain_edge(period) + REPORT_DRAIN_ALLOWANCE)) continue;
      for (int i = 0; i < 4096; i++) begin
        planned = planned_sync(period, i);
        if (planned == 0) continue;
        key  = $sformatf("report %0d:%0d/t%0d", period.epoch, period.first_frame, i);
        late = model.late_of(period, i);
        late_total += late;
        if (!received.exists(key)) begin
          if (late == planned) continue;
          unmet++;
          if (!drops_allowed)
            error($sformatf("no %s for %0d planned bursts, %0d late", key, planned, late));
          continue;
        end
        record = received[key];
        // Counts stop at 255, so a saturated report holds fewer bursts than were placed
        saturated = record.count() == 255 || record.missed() == 255;
        if (record.count() + record.missed() != planned - late &&
            !(saturated && record.count() + record.missed() < planned - late))
          error($sformatf(
                "%s holds %0d bursts, %0d planned and %0d late",
                record.show(),
                record.count() + record.missed(),
                planned,
                late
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
    $display("MEASURE report_outcomes_short %0d dropped %0d, late beats of checked periods %0d",
             unmet, dropped, late_total);
    if (drops_allowed && unmet > dropped)
      error($sformatf("%0d planned outcomes without a record, only %0d dropped", unmet, dropped));
  endfunction

  // Fate, fields and output cycles of every model record against the port. A record sent must
  // have left with the model's fields in the model's cycles, and a record dropped or cut must
  // not have left at all.
  function void final_check(longint end_edge, int dropped);
    bmcd_report by_key[string];
    bmcd_report want;
    bmcd_report seen;
    string state;
    this.dropped = dropped;

    run_model(end_edge);
    foreach (model.records[i]) by_key[model.records[i].key()] = model.records[i];

    foreach (model.records[i]) begin
      want = model.records[i];
      seen = received.exists(want.key()) ? received[want.key()] : null;
      if (want.kind == 1) reports++;
      else acquisitions++;
      state = fate(want);
      case (state)
        "sent": begin
          if (seen == null) begin
            error($sformatf(
                  "no record for model %s, which left at edge %0d", want.show(), want.arrival));
            continue;
          end
          if (seen.beats[0] != want.beats[0] || seen.beats[1] != want.beats[1])
            error($sformatf("%s, model gives %s", seen.show(), want.show()));
          else if (seen.first_edge != want.first_edge || seen.arrival != want.arrival)
            error($sformatf(
                  "%s left at edges %0d and %0d, model gives %0d and %0d (offered at %0d)",
                  seen.show(),
                  seen.first_edge,
                  seen.arrival,
                  want.first_edge,
                  want.arrival,
                  want.offer
                  ));
          else compared++;
        end
        "dropped", "cut by reset": begin
          if (seen != null)
            error($sformatf("%s left, model gives it %s at edge %0d", seen.show(), state, want.offer
                  ));
          else if (state == "dropped") drops_compared++;
          else skip("cut from the record queue by reset");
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

    // Records the model does not make
    foreach (received[k])
    if (!by_key.exists(k))
      error($sformatf("record the model does not make: %s", received[k].show()));

    // The environment scores RPT_DROPPED in the setup cycle of its read
    if (!drops_allowed && dropped != 0) error($sformatf("%0d report records dropped", dropped));
    check_outcomes(end_edge, dropped);
    foreach (path.outcome_count[k])
    if (path.outcome_count[k] > 1)
      error($sformatf("model made %0d outcomes for burst %s", path.outcome_count[k], k));

    if (path.late_inputs > 0)
      error($sformatf("%0d lane beats reached the monitor model after their cycle", path.late_inputs
            ));
    if (path.untimed_inputs > 0)
      error($sformatf("%0d lane beats had no leave cycle", path.untimed_inputs));

    $display(
        "MEASURE report_records %0d timing %0d acquisition %0d compared %0d dropped %0d not_due %0d",
        records, reports, acquisitions, compared, drops_compared, not_due);
    $display("MEASURE report_queue_longest %0d, hold_cycles %0d, input_lost %0d",
             model.longest_queue, model.holds, model.lost);
    if (uncompared.size() == 0) $display("MEASURE report_uncompared 0");
    foreach (uncompared[reason])
    $display("MEASURE report_uncompared %0d: %s", uncompared[reason], reason);
  endfunction
endclass
