// Loaded-beam tests

// Every slot and time slot busy with random rate, modulation and length
class bmcd_test_full_load extends bmcd_test;
  int cycles;
  int n_ts;
  int l_ts;
  bit full_length;
  int monitors;
  // Traffic at 20 dB, scored for symbol errors in build A
  bit clean;

  function new(bmcd_env env, string name = "full_load");
    super.new(env, name);
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200000;
    monitors = bmcd_monitor_plans::wanted();
    if (!$value$plusargs("n_ts=%d", n_ts)) n_ts = 8;
    if (!$value$plusargs("l_ts=%d", l_ts)) l_ts = slot_units(24);
    full_length = 0;
    clean = 1;
  endfunction

  virtual function void setup();
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
  endfunction

  virtual task body();
    bmcd_plan_bank plan;
    longint horizon;
    setup();
    env.beam.noise_rms = env.settings.noise_rms;
    plan = env.generator.valid_plan(env.schedule.active, n_ts, l_ts, 100, 0, 0, full_length);
    if (monitors > 0)
      $display("INFO %0d monitor bursts mixed in",
               bmcd_monitor_plans::mix(plan, env.schedule.active, monitors));
    $display("INFO %s", plan.describe());
    start_traffic(plan);
    run_until(traffic_start + cycles);
    horizon = traffic_start + cycles - plan.slot_ticks() * BMCD_TICK_CYCLES;
    check_front_end();
    env.check_counters();
    if (BUILD_A) check_no_erasures();
    if (BUILD_A && clean) env.scoreboard.burst_error_limit = CLEAN_BURST_ERRORS;
    env.finish(horizon, 1);
    $display("MEASURE traffic_cycles %0d expected_bursts %0d", cycles,
             env.scoreboard.expected_count(horizon));
    if (env.scoreboard.compared == 0) fail("no record was compared with the model");
    if (BUILD_A && clean) check_clean_errors();
    else report_ser(1.0, 1.5, 0);
  endtask
endclass

// Symbol error rate near 1e-2 against theory
class bmcd_test_ser extends bmcd_test_full_load;
  real esn0;

  function new(bmcd_env env);
    super.new(env, "ser");
    if (!$value$plusargs("esn0=%f", esn0)) esn0 = 7.3;
    full_length = 1;
    clean = 0;
  endfunction

  virtual function void setup();
    env.settings.noise_rms = 40.0;
    env.settings.esn0_db = esn0;
    // 8PSK runs this much higher so both modulations sit near 1e-2
    env.settings.psk8_extra_db = 5.3;
  endfunction

  virtual task body();
    super.body();
    report_ser(1.0, 1.5, 1);
  endtask
endclass

// Smallest time slot, full-length bursts back to back, each ending on its last symbol
class bmcd_test_min_slot extends bmcd_test_full_load;
  function new(bmcd_env env);
    super.new(env, "min_slot");
    l_ts = slot_units(19);
    n_ts = 4;
    full_length = 1;
  endfunction
endclass
