// Report periods through a storm of re-locks

// Early strobes a fixed spacing apart for hundreds of frames and no signal on the beam. The
// erasure runs keep the period of frame 2 from its drain, so the period opened at frame 3 runs on
// through every frame of the storm.
class bmcd_test_relock_storm extends bmcd_test_report_base;
  static int SLOT_A = 9;
  static int SLOT_B = 41;
  static int TERMINAL_A = 1;
  static int TERMINAL_B = 2;
  static int DATA_ENTRIES = 90;
  int spacing;
  int relocks;

  function new(bmcd_env env, string name = "report_relock_storm", int default_spacing = 600);
    super.new(env, name);
    if (!$value$plusargs("spacing=%d", spacing)) spacing = default_spacing;
    if (!$value$plusargs("relocks=%d", relocks)) relocks = 270;
  endfunction

  // Synchronization bursts in slot A of time slot 0 and slot B of time slot 1, and short data
  // bursts in 90 of the other 126 entries
  function bmcd_plan_bank storm_plan();
    bmcd_plan_bank plan;
    int entries[$];
    int address;
    plan = new(2, 19);
    plan.entry[0][SLOT_A] = bmcd_entry::pack(BMCD_TYPE_SYNC, 0, BMCD_MOD_QPSK, 16, TERMINAL_A);
    plan.entry[1][SLOT_B] = bmcd_entry::pack(BMCD_TYPE_SYNC, 0, BMCD_MOD_QPSK, 16, TERMINAL_B);
    for (int e = 0; e < 2 * BMCD_SLOTS; e++)
    if (e != SLOT_A && e != BMCD_SLOTS + SLOT_B) entries.push_back(e);
    entries.shuffle();
    for (int k = 0; k < DATA_ENTRIES; k++) begin
      address = entries[k];
      plan.entry[address/BMCD_SLOTS][address%BMCD_SLOTS] =
          bmcd_entry::pack(BMCD_TYPE_DATA, 0, $urandom % 2, 4 + $urandom % 20, 0);
    end
    return plan;
  endfunction

  // Whether the model checker passes a plan after an empty one and after itself
  static function bit passes(bmcd_plan_bank plan);
    bmcd_plan_bank empty;
    bmcd_check_result first;
    bmcd_check_result again;
    empty = new(plan.n_ts, plan.l_ts);
    first = bmcd_plan_checker::check(plan, empty);
    again = bmcd_plan_checker::check(plan, plan);
    return first.passed() && !first.doubtful && again.passed() && !again.doubtful;
  endfunction

  // Lengthen the time slots to the smallest L_TS that the plan rules accept. Build S takes the
  // least L_TS of 19, while build A needs room for the preamble, unique word and gap.
  function void fit_time_slots(bmcd_plan_bank plan);
    while (!passes(plan) && plan.l_ts < 64) plan.l_ts++;
    if (!BUILD_A && plan.l_ts != 19) fail($sformatf("build S plan needs L_TS %0d", plan.l_ts));
    $display("INFO L_TS %0d, the smallest that the plan rules accept, %0d cycles a frame",
             plan.l_ts, plan.frame_cycles());
  endfunction

  // Wait for the last early strobe, with progress
  task ride_storm(int last);
    int shown;
    shown = env.schedule.current.number;
    while (env.schedule.current.number < last) begin
      @(posedge env.vif.clk);
      if (env.schedule.current.number >= shown + 50) begin
        shown = env.schedule.current.number;
        $display("INFO storm at %s, chain model run ends at edge %0d",
                 env.schedule.current.describe(), env.chain.run_end);
      end
    end
  endtask

  // Poll ERASING until the run has ended, and return the edge of the read that saw it low
  task await_run_end(output longint cleared);
    bit [31:0] status;
    do begin
      env.wait_edges(100);
      env.regs.plan_status(status);
    end while (status[PLAN_ERASING]);
    cleared = env.vif.cycle + 1;
  endtask

  // Synchronization bursts of a terminal planned in frames first to last, by whole frame number
  function int planned_between(int terminal, int first, int last);
    bmcd_frame frame;
    bit [31:0] word;
    int count;
    count = 0;
    foreach (env.schedule.frames[i]) begin
      frame = env.schedule.frames[i];
      if (frame.epoch != env.monitor_path.epoch || frame.number < first || frame.number > last)
        continue;
      for (int t = 0; t < frame.plan.n_ts; t++)
      for (int s = 0; s < BMCD_SLOTS; s++) begin
        word = frame.plan.entry[t][s];
        if (bmcd_entry::kind(word) == BMCD_TYPE_SYNC && bmcd_entry::terminal(word) == terminal)
          count++;
      end
    end
    return count;
  endfunction

  // Report of the period that ran on through the storm, saturated with misses
  function void expect_saturated(int terminal);
    bmcd_report record;
    int cause;
    record = report_of(3, terminal);
    if (record == null) begin
      fail($sformatf("no report of terminal %0d for the period of frame 3", terminal));
      return;
    end
    $display("INFO %s", record.show());
    cause = int'(record.beats[0][24:22]);
    if (record.count() != 0 || record.missed() != 255)
      fail($sformatf("%s, expected count 0 and 255 misses", record.show()));
    if (cause != BMCD_CAUSE_RELOCK && cause != BMCD_CAUSE_NO_SIGNAL)
      fail($sformatf("%s, the last miss must be a re-lock or no signal", record.show()));
  endfunction

  virtual task body();
    bmcd_plan_bank plan;
    bmcd_plan_bank empty;
    bmcd_frame frame_3;
    bmcd_rpt_period period;
    longint last_relock;
    longint cleared;
    bit passed;
    int value;
    int late;
    int bursts;
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
    env.beam.noise_rms = env.settings.noise_rms;
    if (env.report_period_frames != 1) $fatal(1, "%s: needs periods of one frame", name);

    // Noise alone on every slot
    foreach (env.settings.empty_slot[s]) env.settings.empty_slot[s] = 1;

    plan = storm_plan();
    fit_time_slots(plan);
    plan  = accepted(plan, "relock storm");
    empty = new(plan.n_ts, plan.l_ts);
    empty = env.generator.finish(empty, "empty");
    $display("INFO %s, %0d early strobes %0d cycles apart from frame 3 on", plan.describe(),
             relocks, spacing);

    // Strobe frames 4 onwards early, each one spacing after the frame before
    for (int f = 4; f < 4 + relocks; f++)
      env.strobe.set(f, STROBE_EARLY, int'(plan.frame_cycles()) - spacing);
    start_traffic(plan);
    while (env.schedule.current.number < 3) next_frame();
    frame_3 = frame_of(3);
    ride_storm(3 + relocks);
    last_relock = env.schedule.current.start;
    $display("INFO frame 3 from edge %0d, last re-lock at edge %0d", frame_3.start, last_relock);

    // Empty plan once the run has ended
    await_run_end(cleared);
    $display("MEASURE %s_run ERASING low by edge %0d, %0d cycles after the last re-lock", name,
             cleared, cleared - last_relock);
    $display("MEASURE %s_model_run last read answered at edge %0d, %0d erasures", name,
             env.chain.run_end, env.chain.run_erasures);
    write_shadow(empty);
    commit_plan(empty, passed);
    if (!passed) fail("empty plan rejected by the model");
    while (env.schedule.busy()) next_frame();

    // The drain of frame 2's period ends the run-on at the next frame start, and the period
    // of frame 3 drains one drain delay later
    while (env.vif.cycle + 1 < cleared + bmcd_rpt_model::DRAIN_READY + 1000) @(posedge env.vif.clk);
    repeat (2) next_frame();
    env.check_counters();
    env.finish(env.schedule.current.start, 1);

    // No beat late, in the model and in RPT_LATE
    late = env.report_scoreboard.model.late_cycles.size();
    env.regs.read_counter(REG_RPT_LATE, value);
    $display("MEASURE %s_late model %0d RPT_LATE %0d", name, late, value);
    if (late != 0) fail($sformatf("the report model finds %0d late beats", late));
    if (value != 0) fail($sformatf("RPT_LATE reads %0d", value));

    // One no-signal miss per terminal in the period of frame 2
    expect_report(2, TERMINAL_A, 0, 1, BMCD_CAUSE_NO_SIGNAL);
    expect_report(2, TERMINAL_B, 0, 1, BMCD_CAUSE_NO_SIGNAL);

    // More bursts than a report counts in the period that ran on
    period = period_of(3);
    if (period == null || period.drain_end < 0)
      fail("the report model drains no period of frame 3");
    else
      $display(
          "MEASURE %s_period frames %0d to %0d, closed at edge %0d, drained from edge %0d",
          name,
          period.first_number,
          period.first_number + period.frames_run - 1,
          period.close_edge,
          period.drain_start
      );
    bursts = planned_between(TERMINAL_A, 3, 3 + relocks);
    if (bursts <= 255)
      fail($sformatf("only %0d bursts of terminal %0d in the storm", bursts, TERMINAL_A));
    expect_saturated(TERMINAL_A);
    expect_saturated(TERMINAL_B);
    if (env.report_scoreboard.total_uncompared() != 0)
      fail($sformatf("%0d report records not compared", env.report_scoreboard.total_uncompared()));
  endtask
endclass

// The same storm with each erasure run over before the next re-lock
class bmcd_test_relock_storm_slow extends bmcd_test_relock_storm;
  function new(bmcd_env env);
    super.new(env, "report_relock_storm_slow", 900);
  endfunction
endclass
