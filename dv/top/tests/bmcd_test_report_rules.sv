// Report placement and drain tests

class bmcd_test_report_base extends bmcd_test_monitor_base;
  function new(bmcd_env env, string name);
    super.new(env, name);
  endfunction

  // Plan with the entries set so far, checked against an empty active plan
  function bmcd_plan_bank accepted(bmcd_plan_bank plan, string label);
    bmcd_plan_bank empty;
    bmcd_check_result result;
    empty  = new(plan.n_ts, plan.l_ts);
    result = bmcd_plan_checker::check(plan, empty);
    if (!result.passed() || result.doubtful) $fatal(1, "%s: plan rejected by the model", name);
    result = bmcd_plan_checker::check(plan, plan);
    if (!result.passed() || result.doubtful) $fatal(1, "%s: plan rejected after itself", name);
    return env.generator.finish(plan, label);
  endfunction

  function bmcd_frame frame_of(int number);
    return env.schedule.find(env.monitor_path.epoch, number);
  endfunction

  // Report model period of the current epoch that holds a frame, or null
  function bmcd_rpt_period period_of(int number);
    bmcd_rpt_model model;
    model = env.report_scoreboard.model;
    foreach (model.periods[i])
    if (model.periods[i].epoch == env.monitor_path.epoch &&
          number >= model.periods[i].first_number &&
          number < model.periods[i].first_number + model.periods[i].frames_run)
      return model.periods[i];
    return null;
  endfunction

  // Timing report of a terminal for the period that starts with a frame, or null
  function bmcd_report report_of(int first_frame, int terminal);
    string key;
    key = $sformatf("report %0d:%0d/t%0d", env.monitor_path.epoch, first_frame % 256, terminal);
    return env.report_scoreboard.received.exists(key) ? env.report_scoreboard.received[key] : null;
  endfunction

  // Check that no beat is late, in the model and in RPT_LATE, and that every synchronization
  // burst of the frames from first to last is counted once in the report of its period
  task check_every_burst(int first, int last);
    bmcd_rpt_period period;
    bmcd_rpt_period checked[$];
    bmcd_report record;
    int planned;
    int late;
    int value;
    int reports;
    int bursts;

    // Count late beats
    late = env.report_scoreboard.model.late_cycles.size();
    env.regs.read_counter(REG_RPT_LATE, value);
    $display("MEASURE %s_late model %0d RPT_LATE %0d", name, late, value);
    if (late != 0) fail($sformatf("the report model finds %0d late beats", late));
    if (value != 0) fail($sformatf("RPT_LATE reads %0d", value));

    // Find the periods of the frames
    for (int f = first; f <= last; f++) begin
      period = period_of(f);
      if (period == null || period.drain_end < 0) begin
        fail($sformatf("frame %0d lies in no drained period of the report model", f));
        continue;
      end
      if (checked.size() == 0 || checked[$] != period) checked.push_back(period);
    end

    // Compare each terminal's report with its planned bursts
    reports = 0;
    bursts  = 0;
    foreach (checked[p])
      for (int terminal = 0; terminal < 4096; terminal++) begin
        planned = env.report_scoreboard.planned_sync(checked[p], terminal);
        if (planned == 0) continue;
        record = report_of(checked[p].first_number, terminal);
        if (record == null) begin
          fail($sformatf(
               "no report of terminal %0d for the period of frame %0d, %0d planned",
               terminal,
               checked[p].first_number,
               planned
               ));
          continue;
        end
        reports++;
        bursts += record.count() + record.missed();
        if (record.count() + record.missed() != planned)
          fail($sformatf(
               "%s holds %0d bursts, %0d planned",
               record.show(),
               record.count() + record.missed(),
               planned
               ));
      end
    $display("MEASURE %s_reports %0d bursts %0d over %0d periods of frames %0d to %0d", name,
             reports, bursts, checked.size(), first, last);
    if (env.report_scoreboard.total_uncompared() != 0)
      fail($sformatf("%0d report records not compared", env.report_scoreboard.total_uncompared()));
  endtask

  // Check the bursts that one report holds
  function void expect_bursts(int first_frame, int terminal, int bursts);
    bmcd_report record;
    record = report_of(first_frame, terminal);
    if (record == null) begin
      fail($sformatf("no report of terminal %0d for the period of frame %0d", terminal, first_frame
           ));
      return;
    end
    $display("INFO %s", record.show());
    if (record.count() + record.missed() != bursts)
      fail($sformatf("%s, expected %0d bursts", record.show(), bursts));
  endfunction

  // Check one report's counts and cause
  function void expect_report(int first_frame, int terminal, int count, int missed, int cause);
    bmcd_report record;
    record = report_of(first_frame, terminal);
    if (record == null) begin
      fail($sformatf("no report of terminal %0d for the period of frame %0d", terminal, first_frame
           ));
      return;
    end
    $display("INFO %s", record.show());
    if (record.count() != count || record.missed() != missed ||
        int'(record.beats[0][24:22]) != cause)
      fail($sformatf(
           "%s, expected count %0d missed %0d cause %0d", record.show(), count, missed, cause));
  endfunction
endclass

// A synchronization entry of time slot 0 upset beyond correction, so that its plan-error misses
// reach the report unit before their own frames start
class bmcd_test_report_plan_error extends bmcd_test_report_base;
  static int TERMINAL = 3;
  static int SLOT = 24;
  int frames;

  function new(bmcd_env env);
    super.new(env, "report_plan_error");
    if (!$value$plusargs("frames=%d", frames)) frames = 7;
  endfunction

  // Slot 24 of time slot 0 measured, with data and other terminals around it
  function bmcd_plan_bank rules_plan();
    bmcd_plan_bank plan;
    int data_slots[6] = '{2, 17, 23, 25, 40, 61};
    plan = new(2, 38);
    plan.entry[0][SLOT] = bmcd_entry::pack(BMCD_TYPE_SYNC, 0, BMCD_MOD_QPSK, 64, TERMINAL);
    plan.entry[1][9] = bmcd_entry::pack(BMCD_TYPE_SYNC, 0, BMCD_MOD_QPSK, 64, TERMINAL + 1);
    plan.entry[1][44] = bmcd_entry::pack(BMCD_TYPE_SYNC, 1, BMCD_MOD_QPSK, 48, TERMINAL + 2);
    foreach (data_slots[k]) begin
      plan.entry[0][data_slots[k]] = bmcd_entry::pack(BMCD_TYPE_DATA, 0, BMCD_MOD_QPSK, 120, 0);
      plan.entry[1][data_slots[k]] = bmcd_entry::pack(BMCD_TYPE_DATA, 0, BMCD_MOD_8PSK, 90, 0);
    end
    return accepted(plan, "report plan error");
  endfunction

  virtual task body();
    bmcd_plan_bank plan;
    bmcd_frame frame_2;
    int period;
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
    env.beam.noise_rms = env.settings.noise_rms;
    period = env.report_period_frames;
    plan = rules_plan();
    $display("INFO %s, periods of %0d frames, %0d frames", plan.describe(), period, frames);
    start_traffic(plan);
    while (env.schedule.current.number < 2) next_frame();

    // Upset slot 24 of time slot 0 beyond correction, with its type field unchanged
    frame_2 = frame_of(2);
    env.plan_upset(0, SLOT, 32'h8, 7'h20, 0, frame_2.start + 2000);
    $display("INFO entry %0d upset at edge %0d", SLOT, frame_2.start + 2000);
    while (env.schedule.current.number < frames) next_frame();
    env.finish(env.schedule.current.start, 1);

    // Measured in frame 2 and missed with cause plan error from frame 3 on
    for (int first = 2; first + period <= frames; first += period)
      expect_report(first, TERMINAL, (first == 2) ? 1 : 0, (first == 2) ? period - 1 : period,
                    (first == 2 && period == 1) ? 0 : BMCD_CAUSE_PLAN_ERROR);
    check_every_burst(1, frames - period);
  endtask
endclass

// Two re-locks in long, busy frames. The first comes early in frame 1, so frame 2 joins the
// period of frame 1, and the second ends that period with an erasure run that outlasts the drain
// delay.
class bmcd_test_report_long_run extends bmcd_test_report_base;
  static int FIRST_TERMINAL = 100;
  int cut;
  int second_cut;

  function new(bmcd_env env);
    super.new(env, "report_long_run");
    if (!$value$plusargs("cut=%d", cut)) cut = 1000;
    if (!$value$plusargs("second_cut=%d", second_cut)) second_cut = 30000;
  endfunction

  // Four synchronization bursts in each of time slots 16 to 31 and data in about four entries
  // of five elsewhere. Build A keeps the frame length and shortens the data bursts, so that each
  // fits its preamble and the gap after it.
  function bmcd_plan_bank rules_plan();
    bmcd_plan_bank plan;
    int terminal;
    int length;
    plan = new(32, 19);
    length = BUILD_A ? 8 : 40;
    terminal = FIRST_TERMINAL;
    for (int t = 0; t < 32; t++)
    for (int s = 0; s < BMCD_SLOTS; s++) begin
      if (t >= 16 && s % 16 == t % 16) begin
        plan.entry[t][s] = bmcd_entry::pack(BMCD_TYPE_SYNC, 0, BMCD_MOD_QPSK, 20, terminal);
        terminal++;
      end else if ((t + s) % 5 != 0) begin
        plan.entry[t][s] = bmcd_entry::pack(BMCD_TYPE_DATA, 0, BMCD_MOD_QPSK, length, 0);
      end
    end
    return accepted(plan, "report long run");
  endfunction

  // Wait until the chain model has passed the end of the erasure run, which later issue points
  // can still extend
  task wait_run(longint from, output longint run_last);
    while (env.chain.now < from + 4000 || env.chain.run_end > env.chain.now - 100)
      @(posedge env.vif.clk);
    run_last = env.chain.run_end;
    $display(
        "MEASURE %s_run %0d erasures so far, last read answered at edge %0d, %0d cycles after the cut",
        name, env.chain.run_erasures, run_last, run_last - from);
  endtask

  virtual task body();
    bmcd_plan_bank plan;
    bmcd_frame frame_2;
    bmcd_frame frame_3;
    bmcd_rpt_period period;
    longint run_last;
    int planned;
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
    env.beam.noise_rms = env.settings.noise_rms;
    if (env.report_period_frames != 1) $fatal(1, "%s: needs periods of one frame", name);
    plan = rules_plan();
    planned = 0;
    for (int t = 0; t < plan.n_ts; t++)
      for (int s = 0; s < BMCD_SLOTS; s++)
        if (bmcd_entry::kind(plan.entry[t][s]) != BMCD_TYPE_EMPTY) planned++;
    $display("INFO %s, %0d planned entries, frames 2 and 3 strobed %0d and %0d cycles in",
             plan.describe(), planned, cut, second_cut);

    // Cut frame 1 before the issue point of its time slot 1, and frame 2 in its time slot 4
    env.strobe.set(2, STROBE_EARLY, int'(plan.frame_cycles()) - cut);
    env.strobe.set(3, STROBE_EARLY, int'(plan.frame_cycles()) - second_cut);
    start_traffic(plan);
    while (env.schedule.current.number < 2) @(posedge env.vif.clk);
    frame_2 = frame_of(2);
    $display("INFO frame 2 at edge %0d", frame_2.start);
    wait_run(frame_2.start, run_last);
    while (env.schedule.current.number < 3) @(posedge env.vif.clk);
    frame_3 = frame_of(3);
    $display("INFO frame 3 at edge %0d", frame_3.start);
    wait_run(frame_3.start, run_last);

    // Run past the drain that waits for the second run
    env.wait_until(run_last + bmcd_rpt_model::DRAIN_READY + 2000);
    env.finish(frame_3.start, 1);

    // Both frames in one period, drained after the second run
    period = period_of(1);
    if (period == null || period.frames_run != 2 || period.drain_start < 0)
      fail("the report model does not drain frames 1 and 2 as one period");
    else begin
      $display("INFO model drain of frames 1 and 2 from edge %0d, last run cycle %0d",
               period.drain_start, run_last);
      if (period.drain_start < run_last + bmcd_rpt_model::DRAIN_READY)
        fail("the model drain starts before the erasure run has been over for 8,192 cycles");
    end

    // Every synchronization burst of both frames missed with cause relock
    for (int k = 0; k < 64; k++) expect_report(1, FIRST_TERMINAL + k, 0, 2, BMCD_CAUSE_RELOCK);
    check_every_burst(1, 2);
  endtask
endclass

// A re-lock soon after a frame start, while the results of the frame before are still on their
// way to the report unit
class bmcd_test_report_relock_edge extends bmcd_test_report_base;
  static int SLOTS[3] = '{12, 33, 51};
  static int FIRST_TERMINAL = 200;
  int cut;
  int frames;

  function new(bmcd_env env);
    super.new(env, "report_relock_edge");
    if (!$value$plusargs("cut=%d", cut)) cut = 882;
    if (!$value$plusargs("frames=%d", frames)) frames = 7;
  endfunction

  // Three synchronization bursts that fill time slot 1
  function bmcd_plan_bank rules_plan();
    bmcd_plan_bank plan;
    plan = new(2, slot_units(38));
    foreach (SLOTS[k])
    plan.entry[1][SLOTS[k]] =
        bmcd_entry::pack(BMCD_TYPE_SYNC, 2, BMCD_MOD_QPSK, 38, FIRST_TERMINAL + k);
    return accepted(plan, "report relock edge");
  endfunction

  virtual task body();
    bmcd_plan_bank plan;
    bmcd_frame frame_3;
    bmcd_frame frame_4;
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
    env.beam.noise_rms = env.settings.noise_rms;
    if (env.report_period_frames != 1) $fatal(1, "%s: needs periods of one frame", name);
    plan = rules_plan();
    $display("INFO %s, frame 4 strobed %0d cycles into frame 3, %0d frames", plan.describe(), cut,
             frames);

    // Cut frame 3 early
    env.strobe.set(4, STROBE_EARLY, int'(plan.frame_cycles()) - cut);
    start_traffic(plan);
    while (env.schedule.current.number < frames) next_frame();
    frame_3 = frame_of(3);
    frame_4 = frame_of(4);
    $display("INFO frame 3 at edge %0d, frame 4 at edge %0d", frame_3.start, frame_4.start);
    if (frame_4.start != frame_3.start + cut) fail("frame 4 did not cut frame 3 as set");
    env.finish(env.schedule.current.start, 1);

    // Frame 2's outcomes in its own period
    foreach (SLOTS[k]) expect_bursts(2, FIRST_TERMINAL + k, 1);
    check_every_burst(1, frames - 1);
  endtask
endclass

// One time slot a frame, so that a plan-error miss of the next frame arrives early in the frame,
// ahead of the results of the frame before
class bmcd_test_report_wait_past_drain extends bmcd_test_report_base;
  static int TERMINAL = 3;
  static int SLOT = 24;
  static int SLOTS[2] = '{12, 51};
  static int FIRST_TERMINAL = 200;
  int frames;

  function new(bmcd_env env);
    super.new(env, "report_wait_past_drain");
    if (!$value$plusargs("frames=%d", frames)) frames = 7;
  endfunction

  // Slot 24 measured, and two bursts that end 8 symbols before the frame does
  function bmcd_plan_bank rules_plan();
    bmcd_plan_bank plan;
    plan = new(1, slot_units(38));
    plan.entry[0][SLOT] = bmcd_entry::pack(BMCD_TYPE_SYNC, 0, BMCD_MOD_QPSK, 64, TERMINAL);
    foreach (SLOTS[k])
    plan.entry[0][SLOTS[k]] =
        bmcd_entry::pack(BMCD_TYPE_SYNC, 2, BMCD_MOD_QPSK, 30, FIRST_TERMINAL + k);
    return accepted(plan, "report wait past drain");
  endfunction

  virtual task body();
    bmcd_plan_bank plan;
    bmcd_frame frame_2;
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
    env.beam.noise_rms = env.settings.noise_rms;
    if (env.report_period_frames != 1) $fatal(1, "%s: needs periods of one frame", name);
    plan = rules_plan();
    $display("INFO %s, %0d frames", plan.describe(), frames);
    start_traffic(plan);
    while (env.schedule.current.number < 2) next_frame();

    // Upset slot 24 beyond correction after frame 3's issue
    frame_2 = frame_of(2);
    env.plan_upset(0, SLOT, 32'h8, 7'h20, 0, frame_2.start + 2000);
    $display("INFO entry %0d upset at edge %0d", SLOT, frame_2.start + 2000);
    while (env.schedule.current.number < frames) next_frame();
    env.finish(env.schedule.current.start, 1);
    check_every_burst(1, frames - 1);
  endtask
endclass
