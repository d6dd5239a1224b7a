// Soft buffer, frame-edge rate and replacement tests

// Every slot ends a 256-symbol 8PSK burst in the same block, with a decoder stall in every time slot
class bmcd_test_soft_margin extends bmcd_test;
  int frames;
  int stall;
  int release_cycles;
  int phase;
  bit overflow_wanted;

  function new(bmcd_env env, string name = "soft_margin");
    super.new(env, name);
    if (!$value$plusargs("frames=%d", frames)) frames = 2;
    if (!$value$plusargs("stall=%d", stall)) stall = 13000;
    if (!$value$plusargs("stall_phase=%d", phase)) phase = $urandom % (64 * BMCD_UNIT_CYCLES);
    release_cycles = 64 * BMCD_UNIT_CYCLES - stall;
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

    // Stall once per time slot at one phase from the time-slot start
    period = plan.l_ts * BMCD_UNIT_CYCLES;
    from_edge = traffic_start + period + phase;
    to_edge = traffic_start + frames * plan.frame_cycles();
    if (stall > 0) begin
      env.wait_until(from_edge);
      env.decoder.configure(READY_STALL, 50, stall, release_cycles);
      $display("INFO m_soft_tready low for %0d cycles, then high for %0d, from edge %0d", stall,
               release_cycles, from_edge);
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

// The same traffic with one stall beyond the limit from the block in which the bursts end
class bmcd_test_soft_overflow extends bmcd_test_soft_margin;
  function new(bmcd_env env);
    super.new(env, "soft_overflow");
    if (!$value$plusargs("stall=%d", stall)) stall = 33000;
    if (!$value$plusargs("stall_phase=%d", phase)) phase = 0;
    release_cycles = 1000000;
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

// A slot forced off across the switch of its next burst, so the following descriptor replaces it
// and the replaced one leaves as an erasure
class bmcd_test_replace extends bmcd_test;
  function new(bmcd_env env);
    super.new(env, "replace");
  endfunction

  virtual task body();
    bmcd_plan_bank plan;
    bmcd_check_result result;
    bmcd_frame frame;
    bmcd_expect item;
    bmcd_expect after;
    bit [BMCD_SLOTS-1:0] off;
    string fault;
    int slot;
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
    env.beam.noise_rms = env.settings.noise_rms;
    plan = env.generator.valid_plan(env.schedule.active, 4, 24, 100, 0, 0, 0);

    // The chosen slot has two bursts at rate code 0 in time slots 1 and 2 only
    slot = $urandom % BMCD_SLOTS;
    for (int t = 0; t < plan.n_ts; t++) plan.entry[t][slot] = '0;
    for (int t = 1; t <= 2; t++)
      plan.entry[t][slot] = bmcd_entry::pack(BMCD_TYPE_DATA, BMCD_RATE_4096, $urandom % 2,
                                             8 + $urandom % 40, $urandom % 4096);
    result = bmcd_plan_checker::check(plan, env.schedule.active);
    if (!result.passed() || result.doubtful) $fatal(1, "%s: plan rejected by the model", name);
    start_traffic(plan);
    next_frame();
    frame = env.schedule.current;

    // Force off from after the time slot 1 descriptor arrives until the time slot 2 one has. The
    // two edges lie clear of the units arriving at the lanes.
    off = '0;
    off[slot] = 1'b1;
    env.wait_until(frame.slot_start(0) + 1000);
    env.force_slots('0, off);
    env.wait_until(frame.slot_start(1) + (ISSUE_OFFSET + 1) * BMCD_UNIT_CYCLES + 200);
    env.force_slots('0, '0);
    $display("INFO slot %0d forced off from edge %0d to %0d", slot, frame.slot_start(0) + 1000,
             env.vif.cycle + 1);
    repeat (2) next_frame();
    env.check_counters();
    env.finish(env.schedule.current.start, 1);

    // The replaced burst gets one plan-error erasure, the next burst of the slot a clean record
    item = env.scoreboard.expects[bmcd_scoreboard::key_of(frame.epoch, frame.number, 1, slot)];
    after = env.scoreboard.expects[bmcd_scoreboard::key_of(frame.epoch, frame.number, 2, slot)];
    $display("MEASURE replaced_burst_records %0d model_replaced %0d model_expired %0d",
             item.count, env.chain.post.replaced, env.chain.post.expired);
    fault = bmcd_forced_rules::erased_fault(item);
    if (fault != "") fail($sformatf("replaced burst %s: %s", item.key, fault));
    if (after.count != 1 || after.record.cause != BMCD_CAUSE_NONE || !after.compared)
      fail($sformatf("burst %s after the replacement has no clean record compared with the model",
                     after.key));
    if (env.chain.post.replaced != 1 || env.chain.post.expired != 0)
      fail($sformatf("model replaced %0d and expired %0d descriptors, one replacement planned",
                     env.chain.post.replaced, env.chain.post.expired));
    if (env.scoreboard.compared == 0) fail("no record was compared with the model");
  endtask
endclass
