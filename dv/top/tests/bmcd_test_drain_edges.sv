// Report drain edges

// An empty period in bank 0, then a period in bank 1 that closes one cycle after it, so the
// drain of bank 1 waits for the empty drain and starts two cycles after it
class bmcd_test_drain_edge extends bmcd_test_monitor_base;
  static int SLOTS[4] = '{3, 11, 35, 43};

  function new(bmcd_env env);
    super.new(env, "drain_edge");
  endfunction

  // Synchronization bursts in time slot 1 only. The cut frame's bursts are then erased before
  // any beat of the next frame can reach the report unit and wait for bank 0 ahead of them.
  function bmcd_plan_bank drain_plan();
    bmcd_plan_bank plan;
    bmcd_plan_bank empty;
    bmcd_check_result result;
    plan  = new(2, 40);
    empty = new(2, 40);
    foreach (SLOTS[k])
    plan.entry[1][SLOTS[k]] = bmcd_entry::pack(BMCD_TYPE_SYNC, 0, BMCD_MOD_QPSK, 128, 1000 + k);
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

  // Drains and first report of the report model against the stated cycles
  function void check_model(longint stated_start, longint stated_edge);
    bmcd_rpt_model model;
    longint empty_start;
    longint empty_finish;
    longint start;
    longint finish;
    longint model_edge;
    int empty_period;
    int period;
    model = env.report_scoreboard.model;
    empty_period = period_index(model, 0);
    period = period_index(model, 1);
    if (empty_period < 0 || period < 0) begin
      fail("the report model has no period for frame 0 or frame 1");
      return;
    end
    if (model.periods[empty_period].order.size() != 0) fail("period of frame 0 is not empty");
    if (model.periods[period].order.size() == 0) fail("period of frame 1 is empty");
    model.drain_cycles(empty_period, empty_start, empty_finish);
    model.drain_cycles(period, start, finish);
    model_edge = model.first_report_edge(period);
    $display("INFO model drains: bank 0 %0d to %0d, bank 1 %0d to %0d, first report at edge %0d",
             empty_start, empty_finish, start, finish, model_edge);
    if (empty_start < 0 || empty_finish != empty_start + 1)
      fail("the empty drain does not end one cycle after its start");
    if (start != stated_start || model_edge != stated_edge)
      fail($sformatf(
           "model drain of bank 1 from %0d, report at %0d, stated %0d and %0d",
           start,
           model_edge,
           stated_start,
           stated_edge
           ));
  endfunction

  virtual task body();
    bmcd_plan_bank plan;
    bmcd_frame frame_1;
    bmcd_frame frame_2;
    bmcd_report record;
    longint frame_cycles;
    longint stated_start;
    longint stated_edge;
    longint seen_edge;
    int reports;
    plan = drain_plan();
    frame_cycles = plan.frame_cycles();
    $display("INFO %s, frame 2 strobed one cycle after frame 1", plan.describe());

    // Frame 0 has no burst, frame 1 lasts one cycle
    env.strobe.set(2, STROBE_EARLY, int'(frame_cycles - 1));
    start_traffic(plan);
    while (env.schedule.current.number < 2) @(posedge env.vif.clk);
    frame_1 = env.schedule.find(env.schedule.epoch, 1);
    frame_2 = env.schedule.find(env.schedule.epoch, 2);
    if (frame_1 == null || frame_2 == null || frame_2.start != frame_1.start + 1)
      $fatal(1, "%s: frame 2 did not start one cycle after frame 1", name);
    $display("INFO frame 1 at edge %0d, frame 2 at edge %0d", frame_1.start, frame_2.start);

    // Run past both drains, then let the environment check every record
    env.wait_until(frame_1.start + bmcd_rpt_model::DRAIN_READY + 2000);
    env.finish(env.schedule.current.start, 1);

    // Frame starts pulse a cycle late, bank 0 is ready 8,193 cycles later and its empty drain
    // ends a cycle after it starts, so bank 1 starts two cycles after bank 0
    stated_start = frame_1.start + 1 + bmcd_rpt_model::DRAIN_READY + 2;
    stated_edge  = stated_start + bmcd_rpt_model::REPORT_LATENCY;
    check_model(stated_start, stated_edge);

    // First report beat of period 1 on the port
    seen_edge = -1;
    reports   = 0;
    foreach (env.report_scoreboard.received[key]) begin
      record = env.report_scoreboard.received[key];
      if (record.kind != 1 || record.epoch != env.monitor_path.epoch || record.frame != 1) continue;
      reports++;
      if (seen_edge < 0 || record.first_edge < seen_edge) seen_edge = record.first_edge;
    end
    $display("MEASURE drain_edge_first_report_edge %0d stated %0d, %0d reports of period 1",
             seen_edge, stated_edge, reports);
    if (reports == 0) fail("no report of period 1");
    else if (seen_edge != stated_edge)
      fail($sformatf(
           "first report of period 1 at edge %0d, %0d cycles from the stated %0d",
           seen_edge,
           seen_edge - stated_edge,
           stated_edge
           ));
  endtask
endclass
