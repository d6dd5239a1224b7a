// Re-lock storm lag test

// Long frames full of synchronization bursts and early strobes a few hundred cycles apart, so
// that the erasure run falls more than 256 frames behind the frame in progress. Strobes then
// come on time until the run has caught up and every report is out. The beam carries no signal.
// The plan holds no data bursts, because a soft record carries an 8-bit frame number, so the
// records of frames 256 apart cannot be told apart at the port.
class bmcd_test_storm_lag extends bmcd_test_report_base;
  static int FIRST_TERMINAL = 100;
  static int PER_TIME_SLOT = 4;
  static int FIRST_CUT = 2;
  int spacing;
  int strobes;
  int sample_every;
  int planned_entries;
  int issued_before_cut;
  int least_lag;
  int max_lag;
  int passed_128;
  int passed_256;
  int lag_values[$];

  function new(bmcd_env env);
    super.new(env, "relock_storm_lag");
    if (!$value$plusargs("spacing=%d", spacing)) spacing = 600;
    if (!$value$plusargs("strobes=%d", strobes)) strobes = 360;
    if (!$value$plusargs("sample_every=%d", sample_every)) sample_every = 1000;
    if (!$value$plusargs("least_lag=%d", least_lag)) least_lag = 257;
    max_lag = 0;
    passed_128 = -1;
    passed_256 = -1;
  endfunction

  // Four synchronization bursts in every time slot, one terminal each
  function bmcd_plan_bank storm_plan();
    bmcd_plan_bank plan;
    int terminal;
    plan = new(32, slot_units(19));
    terminal = FIRST_TERMINAL;
    for (int t = 0; t < plan.n_ts; t++)
    for (int k = 0; k < PER_TIME_SLOT; k++) begin
      plan.entry[t][t%16+16*k] = bmcd_entry::pack(BMCD_TYPE_SYNC, 0, BMCD_MOD_QPSK, 20, terminal);
      terminal++;
    end
    return accepted(plan, "storm lag");
  endfunction

  // Frames the run lags behind the frame in progress, from the erasures that plan has issued. The
  // run erases the first cut frame from its first time slot not yet issued on, then every later
  // frame whole.
  task sample_lag();
    int erasures;
    int erased_frame;
    int lag;
    env.regs.read_counter(REG_CNT_RELOCK_ERASURES, erasures);
    erased_frame = FIRST_CUT + (erasures + issued_before_cut) / planned_entries;
    lag = env.schedule.current.number - erased_frame;
    lag_values.push_back(lag);
    if (lag > max_lag) max_lag = lag;
    if (lag > 128 && passed_128 < 0) passed_128 = env.schedule.current.number;
    if (lag > 256 && passed_256 < 0) passed_256 = env.schedule.current.number;
  endtask

  // A report holds the planned bursts, or stops one of its counts at 255
  function void check_report(bmcd_report record, int planned, string what);
    int held;
    held = record.count() + record.missed();
    if (record.count() == 255 || record.missed() == 255) begin
      if (held > planned) fail($sformatf("%s holds %0d bursts, %0d planned", what, held, planned));
    end else if (held != planned)
      fail($sformatf("%s holds %0d bursts, %0d planned", what, held, planned));
  endfunction

  // Every terminal of every drained period from the one of frame first on
  function void check_periods(int first, int last, output int reports, output int periods);
    bmcd_rpt_period period;
    bmcd_rpt_period previous;
    bmcd_report record;
    int planned;
    reports  = 0;
    periods  = 0;
    previous = null;
    for (int f = first; f <= last; f++) begin
      period = period_of(f);
      if (period == null || period.drain_end < 0) begin
        fail($sformatf("frame %0d lies in no drained period of the report model", f));
        continue;
      end
      if (period == previous) continue;
      previous = period;
      periods++;
      for (
          int terminal = FIRST_TERMINAL; terminal < FIRST_TERMINAL + planned_entries; terminal++
      ) begin
        planned = env.report_scoreboard.planned_sync(period, terminal);
        record  = report_of(period.first_number, terminal);
        if (record == null) begin
          fail($sformatf(
               "no report of terminal %0d for the period of frame %0d, %0d planned",
               terminal,
               period.first_number,
               planned
               ));
          continue;
        end
        reports++;
        check_report(record, planned, record.show());
      end
    end
  endfunction

  virtual task body();
    bmcd_plan_bank plan;
    bmcd_frame frame;
    bmcd_rpt_period storm_period;
    bit [31:0] status;
    longint run_seen;
    longint next_sample;
    int erasures;
    int late;
    int value;
    int reports;
    int periods;
    int last_checked;
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
    env.beam.noise_rms = env.settings.noise_rms;
    foreach (env.settings.empty_slot[s]) env.settings.empty_slot[s] = 1;
    if (env.report_period_frames != 1) $fatal(1, "%s: needs periods of one frame", name);
    plan = storm_plan();
    planned_entries = 0;
    for (int t = 0; t < plan.n_ts; t++)
      for (int s = 0; s < BMCD_SLOTS; s++)
        if (bmcd_entry::kind(plan.entry[t][s]) != BMCD_TYPE_EMPTY) planned_entries++;

    // Count the entries that the first cut frame issues before its cut, time slot 0 ahead of the
    // frame and each later time slot whose issue has ended by then
    issued_before_cut = PER_TIME_SLOT;
    for (int t = 1; t < plan.n_ts; t++)
      if (((t - 1) * plan.l_ts + ISSUE_OFFSET) * BMCD_UNIT_CYCLES + 2 * BMCD_SLOTS < spacing)
        issued_before_cut += PER_TIME_SLOT;
    $display(
        "INFO %s, %0d planned entries, run pace %0d cycles a frame, %0d strobes %0d cycles apart from frame %0d",
        plan.describe(), planned_entries, PLAN_TIME_SLOTS * BMCD_SLOTS + 7 * planned_entries,
        strobes, spacing, FIRST_CUT);

    // Early strobes from the first cut frame on
    for (int n = FIRST_CUT + 1; n <= FIRST_CUT + strobes; n++)
      env.strobe.set(n, STROBE_EARLY, int'(plan.frame_cycles()) - spacing);
    start_traffic(plan);
    while (env.schedule.current.number < FIRST_CUT) next_frame();
    $display("INFO storm from edge %0d", env.schedule.current.start);

    // Follow the lag through the storm
    while (env.schedule.current.number < FIRST_CUT + strobes) begin
      frame = env.schedule.current;
      if ((frame.number - FIRST_CUT) % 10 == 0) sample_lag();
      if ((frame.number - FIRST_CUT) % 50 == 0)
        $display(
            "INFO frame %0d at edge %0d, run %0d frames behind",
            frame.number,
            frame.start,
            lag_values[$]
        );
      while (env.schedule.current == frame) @(posedge env.vif.clk);
    end
    sample_lag();
    $display("INFO storm over at edge %0d, frame %0d, run %0d frames behind",
             env.schedule.current.start, env.schedule.current.number, lag_values[$]);

    // Follow the run until both plan and the model have ended it
    run_seen = -1;
    next_sample = env.vif.cycle + 1;
    while (run_seen < 0 || env.chain.run_end > env.chain.now - 100) begin
      env.wait_until(next_sample + sample_every);
      next_sample = env.vif.cycle + 1;
      if (run_seen >= 0) continue;
      env.regs.plan_status(status);
      if (!status[PLAN_ERASING]) begin
        run_seen = env.vif.cycle + 1;
        env.regs.read_counter(REG_CNT_RELOCK_ERASURES, erasures);
        $display("MEASURE %s_run ERASING clear by edge %0d, %0d erasures, run %0d frames behind",
                 name, run_seen, erasures, lag_values[$]);
        if (env.chain.run_end >= run_seen)
          fail($sformatf(
               "ERASING cleared by edge %0d, the run of the plan description goes on to edge %0d",
               run_seen,
               env.chain.run_end
               ));
        continue;
      end
      sample_lag();
      if (lag_values.size() % 50 == 0)
        $display(
            "INFO edge %0d, frame %0d, run %0d frames behind",
            env.vif.cycle + 1,
            env.schedule.current.number,
            lag_values[$]
        );
    end
    $display("MEASURE %s_lag most %0d frames, past 128 in frame %0d, past 256 in frame %0d", name,
             max_lag, passed_128, passed_256);
    if (max_lag < least_lag)
      fail($sformatf("the run lagged at most %0d frames, not %0d", max_lag, least_lag));

    // Let the period of the storm close and drain, then the next one
    next_frame();
    next_frame();
    next_frame();
    last_checked = env.schedule.current.number - 2;
    env.wait_until(env.vif.cycle + 1 + 2 * bmcd_rpt_model::DRAIN_READY);
    env.check_counters();
    env.finish(env.schedule.current.start, 1);

    // Every entry of the run erased once
    env.regs.read_counter(REG_CNT_RELOCK_ERASURES, erasures);
    $display("MEASURE %s_erasures CNT_RELOCK_ERASURES %0d model %0d", name, erasures,
             env.chain.run_erasures);
    if (erasures != env.chain.run_erasures)
      fail($sformatf(
           "%0d erasure descriptors, the model's run erased %0d", erasures, env.chain.run_erasures
           ));

    // Count late and lost beats
    if (env.report_scoreboard.model.lost_cycles.size() > 0)
      $display(
          "MEASURE %s_lost model %0d beats from edge %0d",
          name,
          env.report_scoreboard.model.lost_cycles.size(),
          env.report_scoreboard.model.lost_cycles[0]
      );
    late = env.report_scoreboard.model.late_cycles.size();
    env.regs.read_counter(REG_RPT_LATE, value);
    $display("MEASURE %s_late model %0d RPT_LATE %0d", name, late, value);
    if (late != 0) fail($sformatf("the report model finds %0d late beats", late));
    if (value != 0) fail($sformatf("RPT_LATE reads %0d", value));

    // The period before the storm holds one burst per terminal, the storm's period runs on
    // through every cut frame and the run
    for (int terminal = FIRST_TERMINAL; terminal < FIRST_TERMINAL + planned_entries; terminal++)
      expect_bursts(FIRST_CUT - 1, terminal, 1);
    storm_period = period_of(FIRST_CUT);
    if (storm_period == null) fail("no period of the report model holds the first cut frame");
    else begin
      $display("MEASURE %s_storm_period frames %0d to %0d, closed at edge %0d, drained %0d to %0d",
               name, storm_period.first_number,
               storm_period.first_number + storm_period.frames_run - 1, storm_period.close_edge,
               storm_period.drain_start, storm_period.drain_end);
      if (storm_period.first_number != FIRST_CUT ||
          storm_period.first_number + storm_period.frames_run <= FIRST_CUT + strobes)
        fail("the period of the first cut frame does not run on through the storm");
    end
    check_periods(FIRST_CUT - 1, last_checked, reports, periods);
    $display("MEASURE %s_reports %0d over %0d periods of frames %0d to %0d", name, reports,
             periods, FIRST_CUT - 1, last_checked);
    if (env.report_scoreboard.total_uncompared() != 0)
      fail($sformatf("%0d report records not compared", env.report_scoreboard.total_uncompared()));
  endtask
endclass
