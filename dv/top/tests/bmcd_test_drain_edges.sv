// Report drain edges

// An empty period in bank 0, then a period in bank 1 whose next frame is strobed one cycle after
// it opens. The empty drain of bank 0 has not ended by then, so the period of bank 1 runs on into
// frame 2 and closes at the first frame_start after that drain.
class bmcd_test_drain_edge extends bmcd_test_monitor_base;
  static int SLOTS[4] = '{3, 11, 35, 43};
  int time_slot;
  int more_frames;

  function new(bmcd_env env, string name = "drain_edge", int time_slot = 1, int more_frames = 0);
    super.new(env, name);
    this.time_slot   = time_slot;
    this.more_frames = more_frames;
  endfunction

  // Synchronization bursts in one time slot
  function bmcd_plan_bank drain_plan();
    bmcd_plan_bank plan;
    bmcd_plan_bank empty;
    bmcd_check_result result;
    plan  = new(2, 40);
    empty = new(2, 40);
    foreach (SLOTS[k])
    plan.entry[time_slot][SLOTS[k]] =
        bmcd_entry::pack(BMCD_TYPE_SYNC, 0, BMCD_MOD_QPSK, 128, 1000 + k);
    result = bmcd_plan_checker::check(plan, empty);
    if (!result.passed() || result.doubtful) $fatal(1, "%s: plan rejected by the model", name);
    return env.generator.finish(plan, "drain edge");
  endfunction

  // Index of a period of the current epoch by its first frame, or -1
  function int period_index(bmcd_rpt_model model, int first_frame);
    foreach (model.periods[i])
    if (model.periods[i].epoch == env.monitor_path.epoch &&
          model.periods[i].first_frame == first_frame)
      return i;
    return -1;
  endfunction

  // Find the cycle from which a bank closed by a frame_start is ready. It needs 8,193 cycles
  // after the pulse and 8,192 cycles of plan_erasing low before it, so a run that overlaps
  // the window moves it to 8,193 cycles after the run's last cycle.
  function longint ready_cycle(longint close_edge);
    longint c;
    bit moved;
    c = close_edge + 8193;
    do begin
      moved = 0;
      foreach (env.monitor_path.run_first[i])
      if (env.monitor_path.run_first[i] <= c - 1 && env.monitor_path.run_last[i] >= c - 8192) begin
        c = env.monitor_path.run_last[i] + 8193;
        moved = 1;
      end
    end while (moved);
    return c;
  endfunction

  // Count the frame 1 beats that reach bmcd_rpt behind the first beat of frame 2
  function int behind_frame_2();
    bmcd_mon_meas meas;
    longint first_frame_2;
    int behind;
    first_frame_2 = -1;
    foreach (env.monitor_path.outcomes[i]) begin
      meas = env.monitor_path.outcomes[i].meas;
      if (env.monitor_path.outcomes[i].epoch != env.monitor_path.epoch || meas.frame != 2) continue;
      if (first_frame_2 < 0 || meas.beat_cycle < first_frame_2) first_frame_2 = meas.beat_cycle;
    end
    behind = 0;
    foreach (env.monitor_path.outcomes[i]) begin
      meas = env.monitor_path.outcomes[i].meas;
      if (env.monitor_path.outcomes[i].epoch != env.monitor_path.epoch || meas.frame != 1) continue;
      $display("INFO frame 1 beat of slot %0d, cause %0d, on s_meas_* at edge %0d", meas.slot,
               meas.cause, meas.beat_cycle);
      if (first_frame_2 >= 0 && meas.beat_cycle > first_frame_2) behind++;
    end
    $display("INFO first frame 2 beat on s_meas_* at edge %0d, %0d frame 1 beats behind it",
             first_frame_2, behind);
    return behind;
  endfunction

  // Bursts in time slot 1 are erased before any beat of frame 2 reaches the report unit. In time
  // slot 0 the erasure misses of frame 2 come first.
  virtual function void check_order(int behind);
    if (behind != 0) fail($sformatf("%0d frame 1 beats behind a frame 2 beat, stated 0", behind));
  endfunction

  // Beats of one terminal in frames 1 and 2, every planned burst giving exactly one
  function int stated_beats(int terminal);
    bmcd_mon_meas meas;
    int beats;
    beats = 0;
    foreach (env.monitor_path.outcomes[i]) begin
      meas = env.monitor_path.outcomes[i].meas;
      if (env.monitor_path.outcomes[i].epoch != env.monitor_path.epoch) continue;
      if (meas.kind == BMCD_TYPE_SYNC && meas.terminal == terminal &&
          (meas.frame == 1 || meas.frame == 2))
        beats++;
    end
    foreach (SLOTS[k])
    if (1000 + k == terminal)
      for (int frame = 1; frame <= 2; frame++)
      if (env.monitor_path.outcomes_of(env.monitor_path.epoch, frame, time_slot, SLOTS[k]) != 1)
        fail($sformatf(
             "burst of terminal %0d in frame %0d has %0d outcomes",
             terminal,
             frame,
             env.monitor_path.outcomes_of(
                 env.monitor_path.epoch, frame, time_slot, SLOTS[k]
             )
             ));
    if (beats != 2)
      fail($sformatf("terminal %0d has %0d beats in frames 1 and 2", terminal, beats));
    return beats;
  endfunction

  // Periods, drains and first report of the report model against the stated cycles
  function void check_model(longint stated_empty, longint stated_close, int stated_frames,
                            longint stated_start, longint stated_edge);
    bmcd_rpt_model model;
    longint empty_start;
    longint empty_finish;
    longint start;
    longint finish;
    longint model_edge;
    int model_late;
    int empty_period;
    int period;
    model = env.report_scoreboard.model;
    empty_period = period_index(model, 0);
    period = period_index(model, 1);
    if (empty_period < 0 || period < 0) begin
      fail("the report model has no period for frame 0 or frame 1");
      return;
    end

    // Check that frame 1's period runs on and takes every beat
    model_late = model.late_cycles.size();
    $display("INFO model period 1: bank %0d, closed at edge %0d after %0d frames, %0d terminals",
             model.periods[period].bank, model.periods[period].close_edge,
             model.periods[period].frames_run, model.periods[period].order.size());
    if (model.periods[empty_period].order.size() != 0) fail("period of frame 0 is not empty");
    if (model.periods[period].close_edge != stated_close ||
        model.periods[period].frames_run != stated_frames)
      fail($sformatf(
           "model closes period 1 at %0d after %0d frames, stated %0d after %0d",
           model.periods[period].close_edge,
           model.periods[period].frames_run,
           stated_close,
           stated_frames
           ));
    if (model_late != 0 || model.periods[period].order.size() != $size(SLOTS))
      fail($sformatf(
           "model takes %0d terminals into period 1 and finds %0d late beats, stated %0d and 0",
           model.periods[period].order.size(),
           model_late,
           $size(
               SLOTS
           )
           ));

    // Check both drains and the first report
    model.drain_cycles(empty_period, empty_start, empty_finish);
    model.drain_cycles(period, start, finish);
    model_edge = model.first_report_edge(period);
    $display("INFO model drains: bank 0 %0d to %0d, bank 1 %0d to %0d, first report at edge %0d",
             empty_start, empty_finish, start, finish, model_edge);
    if (empty_start != stated_empty || empty_finish != stated_empty + 1)
      fail($sformatf(
           "model drains bank 0 from %0d to %0d, stated %0d to %0d",
           empty_start,
           empty_finish,
           stated_empty,
           stated_empty + 1
           ));
    if (start != stated_start)
      fail($sformatf("model drain of bank 1 from %0d, stated %0d", start, stated_start));
    if (model_edge != stated_edge)
      fail($sformatf("model report at %0d, stated %0d", model_edge, stated_edge));
  endfunction

  // Reports of period 1 on the port, the first at the stated edge, and RPT_LATE
  task check_port(longint stated_edge);
    bmcd_report record;
    longint seen_edge;
    int reports;
    int beats;
    int late;
    seen_edge = -1;
    reports   = 0;
    foreach (env.report_scoreboard.received[key]) begin
      record = env.report_scoreboard.received[key];
      if (record.kind != 1 || record.epoch != env.monitor_path.epoch || record.frame != 1) continue;
      reports++;
      if (seen_edge < 0 || record.first_edge < seen_edge) seen_edge = record.first_edge;
      beats = stated_beats(record.terminal);
      if (record.count() + record.missed() != beats)
        fail($sformatf(
             "%s counts %0d beats, stated %0d",
             record.show(),
             record.count() + record.missed(),
             beats
             ));
    end
    env.regs.read_counter(REG_RPT_LATE, late);
    $display("MEASURE %s_first_report_edge %0d stated %0d, %0d reports of period 1, RPT_LATE %0d",
             name, seen_edge, stated_edge, reports, late);
    if (reports != $size(SLOTS))
      fail($sformatf("%0d reports of period 1, stated %0d", reports, $size(SLOTS)));
    else if (seen_edge != stated_edge)
      fail($sformatf(
           "first report of period 1 at edge %0d, %0d cycles from the stated %0d",
           seen_edge,
           seen_edge - stated_edge,
           stated_edge
           ));
    if (late != 0) fail($sformatf("RPT_LATE reads %0d, stated 0", late));
    if (env.report_scoreboard.total_uncompared() != 0)
      fail($sformatf("%0d report records not judged", env.report_scoreboard.total_uncompared()));
  endtask

  virtual task body();
    bmcd_plan_bank plan;
    bmcd_frame frame_1;
    bmcd_frame frame_2;
    bmcd_frame frame;
    longint frame_cycles;
    longint stated_empty;
    longint stated_close;
    longint stated_start;
    longint stated_edge;
    int stated_frames;
    plan = drain_plan();
    frame_cycles = plan.frame_cycles();
    $display("INFO %s, bursts in time slot %0d, frame 2 strobed one cycle after frame 1",
             plan.describe(), time_slot);

    // Start frame 2 one cycle after frame 1, with no burst in frame 0
    env.strobe.set(2, STROBE_EARLY, int'(frame_cycles - 1));
    start_traffic(plan);
    while (env.schedule.current.number < 2) @(posedge env.vif.clk);
    frame_1 = env.schedule.find(env.schedule.epoch, 1);
    frame_2 = env.schedule.find(env.schedule.epoch, 2);
    if (frame_1 == null || frame_2 == null || frame_2.start != frame_1.start + 1)
      $fatal(1, "%s: frame 2 did not start one cycle after frame 1", name);
    $display("INFO frame 1 at edge %0d, frame 2 at edge %0d", frame_1.start, frame_2.start);

    // Run past both drains and any further frames, then let the environment check every record
    env.wait_until(
        frame_2.start + (1 + more_frames) * frame_cycles + bmcd_rpt_model::DRAIN_READY + 2000);
    env.finish(env.schedule.current.start, 1);
    foreach (env.monitor_path.run_first[i])
      $display(
          "INFO erasure run from edge %0d to %0d",
          env.monitor_path.run_first[i],
          env.monitor_path.run_last[i]
      );

    // Drain bank 0 once ready, since no beat goes to it, and end the empty drain a cycle later
    stated_empty  = ready_cycle(frame_1.start + 1);

    // Close period 1 at the first frame_start after that end, each pulse a cycle after its frame
    stated_close  = -1;
    stated_frames = 1;
    for (int number = 2; stated_close < 0; number++) begin
      frame = env.schedule.find(env.schedule.epoch, number);
      if (frame == null) $fatal(1, "%s: no frame %0d to close period 1", name, number);
      if (frame.start + 1 > stated_empty + 1) stated_close = frame.start + 1;
      else stated_frames++;
    end
    if (stated_frames != 2) fail($sformatf("period 1 runs %0d frames, stated 2", stated_frames));

    // Drain bank 1 once ready, because its last beat was placed long before
    stated_start = ready_cycle(stated_close);
    stated_edge  = stated_start + bmcd_rpt_model::REPORT_LATENCY;
    $display("INFO stated: bank 0 drains at %0d, period 1 closes at %0d, bank 1 drains at %0d",
             stated_empty, stated_close, stated_start);
    check_order(behind_frame_2());
    check_model(stated_empty, stated_close, stated_frames, stated_start, stated_edge);
    check_port(stated_edge);
  endtask
endclass

// The same drain edges with the bursts in time slot 0
class bmcd_test_drain_edge_ts0 extends bmcd_test_drain_edge;
  function new(bmcd_env env, string name = "drain_edge_ts0", int more_frames = 0);
    super.new(env, name, 0, more_frames);
  endfunction

  virtual function void check_order(int behind);
    if (behind == 0) fail("no frame 1 beat reaches the report unit behind a frame 2 beat");
  endfunction
endclass

// The time slot 0 case run for three more frames, so that every report of frame 1's period has
// left well before the end and each beat of frames 1 and 2 must be counted in it exactly once
class bmcd_test_drain_edge_late extends bmcd_test_drain_edge_ts0;
  function new(bmcd_env env);
    super.new(env, "drain_edge_late", 3);
  endfunction
endclass
