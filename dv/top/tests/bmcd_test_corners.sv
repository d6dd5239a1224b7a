// Corner-case tests

// Rate change in a slot across a frame edge, without the guard and with it
class bmcd_test_rate_edge extends bmcd_test;
  function new(bmcd_env env);
    super.new(env, "rate_edge");
  endfunction

  virtual task body();
    bmcd_plan_bank first;
    bmcd_plan_bank plan;
    int cause;
    bit passed;
    int changed;
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
    env.beam.noise_rms = env.settings.noise_rms;
    first = env.generator.valid_plan(env.schedule.active, 4, slot_units(32), 100, 0, 0, 1);
    void'(bmcd_monitor_plans::mix(first, env.schedule.active, bmcd_monitor_plans::wanted()));
    start_traffic(first);

    // Without the guard the commit is rejected and the active plan runs on
    plan = env.generator.broken_plan(env.schedule.active, BREAK_RATE_GUARD_EDGE, 4, slot_units(32),
                                       cause);
    write_shadow(plan);
    commit_plan(plan, passed);
    if (passed) fail("model passes a rate change without its guard");
    next_frame();

    // With quiet time slots ahead of the new rate the change is taken
    plan = env.generator.valid_plan(env.schedule.active, 4, slot_units(32), 100, 0, 0, 1);
    void'(bmcd_monitor_plans::mix(plan, env.schedule.active, bmcd_monitor_plans::wanted()));
    changed = 0;
    for (int s = 0; s < BMCD_SLOTS; s++)
      if (plan.slot_rate(s) != bmcd_plan_generator::last_rate(env.schedule.active, s)) changed++;
    $display("MEASURE rate_changes %0d slots", changed);
    if (changed == 0) fail("no slot changes rate");
    write_shadow(plan);
    commit_plan(plan, passed);
    if (!passed) fail("model rejects a guarded rate change");
    while (env.schedule.busy()) next_frame();
    next_frame();
    next_frame();
    env.check_counters();
    env.finish(env.schedule.current.start, 1);
  endtask
endclass

// Coefficient double-bit error during traffic, then its repair
class bmcd_test_coef_error extends bmcd_test;
  function new(bmcd_env env);
    super.new(env, "coef_error");
  endfunction

  // Row and tap that hold h[n]
  static function void location(int n, output int row, output int k);
    int branch;
    branch = n % BMCD_BRANCHES;
    k = n / BMCD_BRANCHES;
    if (branch >= BMCD_COEF_ROWS) begin
      branch = BMCD_BRANCHES - 1 - branch;
      k = (BMCD_PROTO_TAPS - 1 - n) / BMCD_BRANCHES;
    end
    row = branch;
  endfunction

  // Write one stored coefficient, and the same write into the model from its PREADY cycle
  task write_tap(int row, int k, bit inject);
    bmcd_apb_result result;
    int n;
    n = stored_index(row, k);
    env.apb.transfer(1, TABLE_COEF + 4 * n, 32'(env.prototype[n]) & 32'hFFFF, 4'hF, result);
    if (result.slverr) fail($sformatf("write of h[%0d] refused", n));
    env.chain.write_coefficient(row, k, env.prototype[n], inject, result.access_cycle);
    last_write = result.access_cycle;
  endtask

  // Stored coefficient of tap k of a row, the upper half of the prototype mirrored
  static function int stored_index(int row, int k);
    int index;
    index = BMCD_BRANCHES * k + row;
    return (index >= BMCD_PROTO_TAPS / 2) ? BMCD_PROTO_TAPS - 1 - index : index;
  endfunction

  longint last_write;

  virtual task body();
    bmcd_plan_bank first;
    longint broken_at;
    longint repaired_at;
    bit [31:0] data;
    int n;
    int row;
    int tap;
    int codeword;
    int flagged;
    int clean;
    longint begin_edge;
    longint end_edge;
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
    env.beam.noise_rms = env.settings.noise_rms;
    first = env.generator.valid_plan(env.schedule.active, 4, slot_units(24), 100, 0, 0, 0);
    void'(bmcd_monitor_plans::mix(first, env.schedule.active, bmcd_monitor_plans::wanted()));
    start_traffic(first);
    next_frame();

    // Rewrite one coefficient with two data bits inverted
    env.wait_edges(5000);
    n = $urandom % (BMCD_PROTO_TAPS / 2);
    location(n, row, tap);
    codeword = tap / 4;
    env.apb.write(REG_ECC_INJECT, 32'h3);
    write_tap(row, tap, 1);
    env.apb.write(REG_ECC_INJECT, 32'h0);
    broken_at = last_write;
    $display("INFO h[%0d] broken with PREADY at edge %0d, row %0d codeword %0d", n, broken_at, row,
             codeword);

    env.wait_edges(int'(first.frame_cycles()));
    env.apb.read(REG_COEF_ERROR_ROW, data);
    if (int'(data[4:0]) != row || int'(data[9:8]) != codeword)
      fail($sformatf("COEF_ERROR_ROW %08h, expected row %0d codeword %0d", data, row, codeword));
    env.apb.read(REG_INT_STATUS, data);
    if (!data[INT_COEF_UNCORRECTABLE]) fail("COEF_UNCORRECTABLE not raised");
    env.apb.read(REG_CNT_COEF_UNCORRECTABLE, data);
    $display("MEASURE coef_uncorrectable_reads %0d", data);
    if (data == 0) fail("no uncorrectable coefficient read counted");

    // Repair by writing every coefficient of the codeword in tap order, because a write to a
    // codeword with an uncorrectable error leaves its other coefficients zero or corrupt
    for (int k = 4 * codeword; k < 4 * codeword + 4; k++) write_tap(row, k, 0);
    repaired_at = last_write;
    $display("INFO h[%0d] repaired with PREADY at edge %0d", n, repaired_at);
    repeat (3) next_frame();
    env.finish(env.schedule.current.start, 1);

    // Bursts wholly inside the error carry the flag, bursts well after it do not
    flagged = 0;
    clean = 0;
    foreach (env.scoreboard.expects[k]) begin
      if (env.scoreboard.expects[k].record == null) continue;
      begin_edge = env.scoreboard.expects[k].frame.slot_start(env.scoreboard.expects[k].time_slot);
      end_edge = begin_edge + first.slot_ticks() * BMCD_TICK_CYCLES;
      if (begin_edge > broken_at + 4000 && end_edge < repaired_at) begin
        if ((env.scoreboard.expects[k].record.flags & (1 << BMCD_FLAG_COEF_ERROR)) == 0)
          fail($sformatf("burst %s inside the error has no coefficient flag", k));
        flagged++;
      end
      if (begin_edge > repaired_at + 8000) begin
        if ((env.scoreboard.expects[k].record.flags & (1 << BMCD_FLAG_COEF_ERROR)) != 0)
          fail($sformatf("burst %s after the repair has the coefficient flag", k));
        clean++;
      end
    end
    $display("MEASURE coef_flagged %0d clean_after %0d", flagged, clean);
    if (flagged == 0 || clean == 0) fail("the error window or the repair had no bursts to check");
  endtask
endclass
