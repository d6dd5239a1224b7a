// Soft buffer margin, overflow and frame-edge rate tests

// Every slot ends a 256-symbol 8PSK burst in the same block, with a decoder stall in every time slot
class bmcd_test_soft_margin extends bmcd_test;
  int frames;
  int stall;
  int phase;
  bit overflow_wanted;

  function new(bmcd_env env, string name = "soft_margin");
    super.new(env, name);
    if (!$value$plusargs("frames=%d", frames)) frames = 2;
    if (!$value$plusargs("stall=%d", stall)) stall = 0;
    if (!$value$plusargs("stall_phase=%d", phase)) phase = 2600;
    overflow_wanted = 0;
  endfunction

  // Full-length bursts back to back in both time slots of every slot
  function bmcd_plan_bank full_plan();
    bmcd_plan_bank plan;
    bmcd_check_result result;
    plan = new(2, 64);
    for (int t = 0; t < plan.n_ts; t++)
      for (int s = 0; s < BMCD_SLOTS; s++)
        plan.entry[t][s] = bmcd_entry::pack(BMCD_TYPE_DATA, BMCD_RATE_4096, BMCD_MOD_8PSK,
                                            BMCD_MAX_BURST, $urandom % 4096);
    result = bmcd_plan_checker::check(plan, env.schedule.active);
    if (!result.passed() || result.doubtful) $fatal(1, "%s: full plan rejected by the model", name);
    return env.generator.finish(plan, "full 8PSK");
  endfunction

  virtual task body();
    bmcd_plan_bank plan;
    longint period;
    longint from_edge;
    longint to_edge;
    longint horizon;
    int overflow;
    int dropped;
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
    env.beam.noise_rms = env.settings.noise_rms;
    plan = full_plan();
    $display("INFO %s", plan.describe());
    start_traffic(plan);

    // Stall once per time slot at a fixed phase from the time-slot start
    period = plan.l_ts * BMCD_UNIT_CYCLES;
    from_edge = traffic_start + period + phase;
    to_edge = traffic_start + frames * plan.frame_cycles();
    if (overflow_wanted)
      env.scoreboard.relax(from_edge, to_edge, 1 << BMCD_CAUSE_OVERFLOW, 0, 0, 0);
    if (stall > 0) begin
      env.wait_until(from_edge);
      env.decoder.configure(READY_STALL, 50, stall, int'(period) - stall);
      $display("INFO m_soft_tready low for %0d of every %0d cycles from edge %0d", stall, period,
               from_edge);
    end
    run_until(to_edge);
    env.decoder.configure(READY_ALWAYS);
    $display("MEASURE longest_tready_low %0d", env.decoder.longest_low);

    // A clean frame after the stalls
    next_frame();
    // Full-length bursts of the frame now running cannot close before the drain ends
    horizon = env.schedule.current.start - 1;
    env.check_counters();
    env.finish(horizon, 1);
    env.regs.read_counter(REG_SOFT_OVERFLOW, overflow);
    env.regs.read_counter(REG_SOFT_DROPPED, dropped);
    $display("MEASURE SOFT_OVERFLOW %0d SOFT_DROPPED %0d overflow_records %0d", overflow, dropped,
             env.scoreboard.erasures[BMCD_CAUSE_OVERFLOW]);
    if (overflow != env.scoreboard.erasures[BMCD_CAUSE_OVERFLOW])
      fail($sformatf("SOFT_OVERFLOW is %0d, %0d overflow records arrived", overflow,
                     env.scoreboard.erasures[BMCD_CAUSE_OVERFLOW]));
    if (dropped != 0) fail($sformatf("%0d records dropped", dropped));
    if (overflow_wanted && overflow == 0) fail("the stall gave no overflow erasure");
    if (!overflow_wanted && overflow != 0) fail($sformatf("%0d overflow erasures within the stall limit", overflow));
    if (env.scoreboard.compared == 0) fail("no record was compared with the model");
  endtask
endclass

// The same traffic with a stall beyond the limit, then recovery
class bmcd_test_soft_overflow extends bmcd_test_soft_margin;
  function new(bmcd_env env);
    super.new(env, "soft_overflow");
    if (!$value$plusargs("stall=%d", stall)) stall = 4000;
    overflow_wanted = 1;
  endfunction
endclass

// A slot that changes rate from the last time slot to time slot 0 of every frame, with its guard
class bmcd_test_rate_wrap extends bmcd_test;
  function new(bmcd_env env);
    super.new(env, "rate_wrap");
  endfunction

  virtual task body();
    bmcd_plan_bank plan;
    bmcd_check_result result;
    int changed;
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
    env.beam.noise_rms = env.settings.noise_rms;
    plan = env.generator.valid_plan(env.schedule.active, 2, 40, 100, 0, 0, 0);

    // Short bursts leave room for the guard in both directions
    changed = 0;
    for (int s = 0; s < BMCD_SLOTS; s += 5) begin
      plan.entry[0][s] = bmcd_entry::pack(BMCD_TYPE_DATA, BMCD_RATE_1024, $urandom % 2, 4,
                                          $urandom % 4096);
      plan.entry[1][s] = bmcd_entry::pack(BMCD_TYPE_DATA, BMCD_RATE_4096, $urandom % 2, 8,
                                          $urandom % 4096);
      changed++;
    end
    result = bmcd_plan_checker::check(plan, env.schedule.active);
    if (!result.passed() || result.doubtful) $fatal(1, "%s: wrap plan rejected by the model", name);
    $display("MEASURE rate_wrap_slots %0d", changed);
    start_traffic(plan);
    repeat (3) next_frame();
    env.check_counters();
    env.finish(env.schedule.current.start, 1);
    if (env.scoreboard.compared == 0) fail("no record was compared with the model");
  endtask
endclass
