// Report drain edges

// An empty period in bank 0, then a period in bank 1 that closes one cycle after it, so the
// drain of bank 1 waits for the empty drain and starts two cycles after it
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

  // Frame 1 beats that reach bmcd_rpt behind a beat of frame 2. That beat waits at the head of
  // the input queue for the empty drain of bank 0, and the drain of bank 1 starts before the
  // frame 1 beats behind it are taken, so they are late.
  function int stated_late();
    bmcd_mon_meas meas;
    longint first_frame_2;
    int late;
    first_frame_2 = -1;
    foreach (env.monitor_path.outcomes[i]) begin
      meas = env.monitor_path.outcomes[i].meas;
      if (env.monitor_path.outcomes[i].epoch != env.monitor_path.epoch || meas.frame != 2) continue;
      if (first_frame_2 < 0 || meas.beat_cycle < first_frame_2) first_frame_2 = meas.beat_cycle;
    end
    late = 0;
    foreach (env.monitor_path.outcomes[i]) begin
      meas = env.monitor_path.outcomes[i].meas;
      if (env.monitor_path.outcomes[i].epoch != env.monitor_path.epoch || meas.frame != 1) continue;
      $display("INFO frame 1 beat of slot %0d, cause %0d, on s_meas_* at edge %0d", meas.slot,
               meas.cause, meas.beat_cycle);
      if (first_frame_2 >= 0 && meas.beat_cycle > first_frame_2) late++;
    end
    $display("INFO first frame 2 beat on s_meas_* at edge %0d, %0d frame 1 beats behind it",
             first_frame_2, late);
    return late;
  endfunction

  // Drains and first report of the report model against the stated cycles
  function void check_model(int late, longint stated_start, longint stated_edge);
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

    // Count the late beats of frame 1 and those taken into bank 1
    model_late = 0;
    foreach (SLOTS[k]) model_late += model.late_of(model.periods[period], 1000 + k);
    if (model.periods[empty_period].order.size() != 0) fail("period of frame 0 is not empty");
    if (model_late != late || model.periods[period].order.size() != $size(SLOTS) - late)
      fail($sformatf(
           "model takes %0d frame 1 bursts into bank 1 and finds %0d late, stated %0d and %0d",
           model.periods[period].order.size(),
           model_late,
           $size(
               SLOTS
           ) - late,
           late
           ));

    // Check both drains and the first report
    model.drain_cycles(empty_period, empty_start, empty_finish);
    model.drain_cycles(period, start, finish);
    model_edge = model.first_report_edge(period);
    $display("INFO model drains: bank 0 %0d to %0d, bank 1 %0d to %0d, first report at edge %0d",
             empty_start, empty_finish, start, finish, model_edge);
    if (empty_start < 0 || empty_finish != empty_start + 1)
      fail("the empty drain does not end one cycle after its start");
    if (start != stated_start)
      fail($sformatf("model drain of bank 1 from %0d, stated %0d", start, stated_start));
    if (late == $size(SLOTS)) begin
      if (finish != start + 1 || model_edge != -1)
        fail($sformatf("empty bank 1 drains to %0d and reports at %0d", finish, model_edge));
    end else if (model_edge != stated_edge)
      fail($sformatf("model report at %0d, stated %0d", model_edge, stated_edge));
  endfunction

  // Reports of period 1 on the port, the first at the stated edge
  function void check_port(int late, longint stated_edge);
    bmcd_report record;
    longint seen_edge;
    int reports;
    seen_edge = -1;
    reports   = 0;
    foreach (env.report_scoreboard.received[key]) begin
      record = env.report_scoreboard.received[key];
      if (record.kind != 1 || record.epoch != env.monitor_path.epoch || record.frame != 1) continue;
      reports++;
      if (seen_edge < 0 || record.first_edge < seen_edge) seen_edge = record.first_edge;
    end
    $display("MEASURE %s_first_report_edge %0d stated %0d, %0d reports of period 1, %0d late",
             name, seen_edge, stated_edge, reports, late);
    if (reports != $size(SLOTS) - late)
      fail($sformatf("%0d reports of period 1, stated %0d", reports, $size(SLOTS) - late));
    else if (reports > 0 && seen_edge != stated_edge)
      fail($sformatf(
           "first report of period 1 at edge %0d, %0d cycles from the stated %0d",
           seen_edge,
           seen_edge - stated_edge,
           stated_edge
           ));
    if (env.report_scoreboard.total_uncompared() != 0)
      fail($sformatf("%0d report records not judged", env.report_scoreboard.total_uncompared()));
  endfunction

  // Bursts in time slot 1 are erased before any beat of frame 2 reaches the report unit, so none
  // is late. In time slot 0 the erasure misses of frame 2 can come first.
  virtual function void check_late(int late);
    if (late != 0) fail($sformatf("%0d frame 1 beats behind a frame 2 beat, stated 0", late));
  endfunction

  virtual task body();
    bmcd_plan_bank plan;
    bmcd_frame frame_1;
    bmcd_frame frame_2;
    longint frame_cycles;
    longint stated_start;
    longint stated_edge;
    int late;
    plan = drain_plan();
    frame_cycles = plan.frame_cycles();
    $display("INFO %s, bursts in time slot %0d, frame 2 strobed one cycle after frame 1",
             plan.describe(), time_slot);

    // Frame 0 has no burst, frame 1 lasts one cycle
    env.strobe.set(2, STROBE_EARLY, int'(frame_cycles - 1));
    start_traffic(plan);
    while (env.schedule.current.number < 2) @(posedge env.vif.clk);
    frame_1 = env.schedule.find(env.schedule.epoch, 1);
    frame_2 = env.schedule.find(env.schedule.epoch, 2);
    if (frame_1 == null || frame_2 == null || frame_2.start != frame_1.start + 1)
      $fatal(1, "%s: frame 2 did not start one cycle after frame 1", name);
    $display("INFO frame 1 at edge %0d, frame 2 at edge %0d", frame_1.start, frame_2.start);

    // Run past both drains and any further frames, then let the environment check every record
    env.wait_until(frame_1.start + more_frames * frame_cycles + bmcd_rpt_model::DRAIN_READY + 2000);
    env.finish(env.schedule.current.start, 1);

    // Frame starts pulse a cycle late, bank 0 is ready 8,193 cycles later and its empty drain
    // ends a cycle after it starts, so bank 1 starts two cycles after bank 0
    stated_start = frame_1.start + 1 + bmcd_rpt_model::DRAIN_READY + 2;
    stated_edge = stated_start + bmcd_rpt_model::REPORT_LATENCY;
    late = stated_late();
    check_late(late);
    check_model(late, stated_start, stated_edge);
    check_port(late, stated_edge);
  endtask
endclass

// The same drain edges with the bursts in time slot 0
class bmcd_test_drain_edge_ts0 extends bmcd_test_drain_edge;
  function new(bmcd_env env, string name = "drain_edge_ts0", int more_frames = 0);
    super.new(env, name, 0, more_frames);
  endfunction

  virtual function void check_late(int late);
    if (late == 0) fail("no frame 1 beat reaches the report unit behind a frame 2 beat");
  endfunction
endclass

// The time slot 0 case run for three more frames, so that the reports of frame 1's period are due
// long before the end and the checkers must account for its late beats
class bmcd_test_drain_edge_late extends bmcd_test_drain_edge_ts0;
  function new(bmcd_env env);
    super.new(env, "drain_edge_late", 3);
  endfunction
endclass
