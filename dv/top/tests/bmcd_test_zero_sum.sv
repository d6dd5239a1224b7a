// Zero window sums

// Every slot and time slot holds a 2- to 6-symbol burst at about 0 dB with a half window of 1, so
// the two M-th power vectors of a window at a burst edge often cancel exactly
class bmcd_test_zero_sum extends bmcd_test;
  int cycles;

  function new(bmcd_env env);
    super.new(env, "zero_sum");
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200000;
  endfunction

  virtual task body();
    bmcd_plan_bank plan;
    bmcd_check_result result;
    bit [31:0] e;
    longint horizon;
    if (BUILD_A) $fatal(1, "%s: the window sum belongs to the build S demodulator", name);
    if (env.chain.half_window != 1) $fatal(1, "%s: run it with +half_window=1", name);
    env.settings.noise_rms = 40.0;
    env.settings.esn0_db = 0.0;
    env.settings.psk8_extra_db = 0.0;
    env.beam.noise_rms = env.settings.noise_rms;

    // Shorten every burst of a full random plan
    plan = env.generator.data_plan(env.schedule.active, 8, 19, 100, 0, 0);
    for (int t = 0; t < plan.n_ts; t++)
      for (int s = 0; s < BMCD_SLOTS; s++) begin
        e = plan.entry[t][s];
        if (bmcd_entry::kind(e) == BMCD_TYPE_EMPTY) continue;
        plan.entry[t][s] = bmcd_entry::pack(BMCD_TYPE_DATA, bmcd_entry::rate(e),
                                            bmcd_entry::modulation(e), 2 + $urandom % 5,
                                            bmcd_entry::terminal(e));
      end
    result = bmcd_plan_checker::check(plan, env.schedule.active);
    if (!result.passed() || result.doubtful)
      $fatal(1, "%s: the short-burst plan fails its check", name);
    $display("INFO %s", plan.describe());

    // Run and compare every record with the model
    start_traffic(plan);
    run_until(traffic_start + cycles);
    horizon = traffic_start + cycles - plan.slot_ticks() * BMCD_TICK_CYCLES;
    env.check_counters();
    env.finish(horizon, 1);
    $display("MEASURE traffic_cycles %0d expected_bursts %0d", cycles,
             env.scoreboard.expected_count(horizon));
    if (env.scoreboard.compared == 0) fail("no record was compared with the model");
    report_ser(1.0, 1.5, 0);
  endtask
endclass
