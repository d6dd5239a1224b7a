// Common test flow

// One wrong decision gives two wrong differential symbols, so a clean burst may have two
localparam int CLEAN_BURST_ERRORS = 2;
localparam real CLEAN_SER = 1e-3;

class bmcd_test;
  bmcd_env env;
  string name;
  bmcd_plan_bank shadow_image;
  longint traffic_start;
  int errors;
  int reset_edges;

  function new(bmcd_env env, string name);
    this.env = env;
    this.name = name;
    shadow_image = new();
    traffic_start = 0;
    errors = 0;
    reset_edges = 20;
  endfunction

  virtual task body();
  endtask

  function void fail(string text);
    $display("ERROR: %s: %s", name, text);
    errors++;
  endfunction

  task run();
    $display("INFO test %s", name);
    env.start();
    power_up();
    body();
    report();
  endtask

  function void report();
    int total;
    total = errors + env.total_errors();
    $display("MEASURE apb_transfers %0d refused %0d wait_cycles %0d", env.apb.transfers,
             env.apb.refused, env.apb.wait_cycles);
    $display("MEASURE soft_records %0d soft_beats %0d report_beats %0d bursts_sent %0d",
             env.monitor.received, env.monitor.beats, env.monitor.report_beats, env.bursts_sent);
    if (total != 0) $fatal(1, "%s: %0d errors", name, total);
  endfunction

  // Time slot for a build S length, widened in build A so that the longest burst at rate code 2
  // keeps its build S length
  static function int slot_units(int length);
    return BUILD_A ? length + PREAMBLE_HEADER + PREAMBLE_GAP : length;
  endfunction

  // Reset from the first edges, then identity, sweep and coefficients
  task power_up();
    if (reset_edges > 1) begin
      env.reset(1, reset_edges);
    end else begin
      // Set the window by hand, because wait_until cannot be asked for edge 1 before it passes
      env.reset_from = 1;
      env.reset_to = 2;
      @(posedge env.vif.clk);
    end
    env.bring_up();
  endtask

  // Write the shadow entries that differ from what it holds
  task write_shadow(bmcd_plan_bank plan);
    int refused;
    bit rejected;
    refused = 0;
    if (plan.n_ts != shadow_image.n_ts || plan.l_ts != shadow_image.l_ts) begin
      env.apb.write(REG_FRAME_CFG, bmcd_registers::frame_cfg(plan.n_ts, plan.l_ts));
      shadow_image.n_ts = plan.n_ts;
      shadow_image.l_ts = plan.l_ts;
    end
    for (int t = 0; t < PLAN_TIME_SLOTS; t++)
      for (int s = 0; s < BMCD_SLOTS; s++) begin
        // Write an entry again after an upset of its bank or an uncorrectable write
        if (plan.entry[t][s] == shadow_image.entry[t][s] && !plan.broken[t][s] &&
            !shadow_image.broken[t][s] && env.shadow_upset(t, s) == 0)
          continue;
        if (plan.broken[t][s]) env.apb.write(REG_ECC_INJECT, 32'h3);
        env.regs.write_plan_entry(t, s, plan.entry[t][s], rejected);
        if (plan.broken[t][s]) env.apb.write(REG_ECC_INJECT, 32'h0);
        if (rejected) refused++;
        else begin
          shadow_image.entry[t][s] = plan.entry[t][s];
          shadow_image.broken[t][s] = plan.broken[t][s];
          env.plan_entry_written(t, s);
        end
      end
    if (refused != 0) fail($sformatf("%0d shadow writes refused for plan %0d", refused, plan.generation));
  endtask

  // Commit a plan and check the verdict; returns whether the model passes it
  task commit_plan(bmcd_plan_bank plan, output bit passed);
    bmcd_check_result result;
    env.commit(plan, result);
    passed = 0;
    if (result == null) return;
    env.await_verdict(result, plan);
    passed = result.passed();
  endtask

  // Settle this frame's cutoff and wait for the next frame to start
  task next_frame();
    bmcd_frame frame;
    bmcd_plan_bank previous_active;
    frame = env.schedule.current;
    previous_active = env.schedule.active;
    if (env.vif.cycle + 1 < frame.cutoff() + 2) env.settle_cutoff();
    while (env.schedule.current == frame) @(posedge env.vif.clk);
    if (env.schedule.active != previous_active) shadow_image = previous_active.copy();
    $display("INFO %s at edge %0d", env.schedule.current.describe(), env.vif.cycle + 1);
  endtask

  // First plan: written and committed before the first strobe, active from frame 1
  task start_traffic(bmcd_plan_bank plan);
    bit passed;
    write_shadow(plan);
    commit_plan(plan, passed);
    if (!passed) $fatal(1, "%s: first plan rejected by the model", name);
    env.strobe.first_strobe = env.vif.cycle + 100;
    while (env.schedule.current == null) @(posedge env.vif.clk);
    $display("INFO frame 0 from edge %0d", env.schedule.current.start);
    next_frame();
    traffic_start = env.schedule.current.start;
  endtask

  // Run whole frames until an edge
  task run_until(longint target);
    while (env.vif.cycle + 1 < target) begin
      next_frame();
      env.check_status();
    end
  endtask

  // Beam and counters after traffic
  task check_front_end();
    bit [31:0] data;
    env.apb.read(REG_BEAM_GAPS, data);
    $display("MEASURE beam_gaps %0d", data);
    if (env.beam_valid && data != 0) fail($sformatf("%0d beam gaps with the beam always valid", data));
    env.apb.read(REG_IN_SATURATED, data);
    $display("MEASURE in_saturated %0d adc_clipped %0d", data, env.beam.clipped);
  endtask

  // Symbol errors of clean traffic at 20 dB, per burst and over the run
  function void check_clean_errors();
    longint symbols;
    longint wrong;
    symbols = env.scoreboard.symbols[0] + env.scoreboard.symbols[1];
    wrong = env.scoreboard.symbol_errors[0] + env.scoreboard.symbol_errors[1];
    $display("MEASURE bursts_over_limit %0d limit %0d symbols %0d symbol_errors %0d",
             env.scoreboard.bursts_over_limit, CLEAN_BURST_ERRORS, symbols, wrong);
    if (env.scoreboard.bursts_over_limit > 0)
      fail($sformatf("%0d bursts with more than %0d symbol errors",
                     env.scoreboard.bursts_over_limit, CLEAN_BURST_ERRORS));
    if (symbols == 0) fail("no symbol was scored");
    else if (real'(wrong) / symbols > CLEAN_SER)
      fail($sformatf("%0d symbol errors in %0d symbols", wrong, symbols));
    report_ser(1.0, 1.5, 0);
  endfunction

  // Erasure and drop counters of clean traffic, all zero
  task check_no_erasures();
    int value;
    string names[8] = '{"DEMOD_ERASED", "DEMOD_MISSED", "SOFT_OVERFLOW", "SOFT_NO_SIGNAL",
                        "SOFT_SATURATION", "SOFT_PLAN_ERROR", "SOFT_RELOCK", "SOFT_DROPPED"};
    int addresses[8] = '{REG_DEMOD_ERASED, REG_DEMOD_MISSED, REG_SOFT_OVERFLOW, REG_SOFT_NO_SIGNAL,
                         REG_SOFT_SATURATION, REG_SOFT_PLAN_ERROR, REG_SOFT_RELOCK,
                         REG_SOFT_DROPPED};
    foreach (names[i]) begin
      env.regs.read_counter(addresses[i], value);
      $display("MEASURE %s %0d", names[i], value);
      if (value != 0) fail($sformatf("%s is %0d on clean traffic", names[i], value));
    end
  endtask

  // Symbol error rate of differentially encoded M-PSK with coherent detection
  static function real mpsk_ser(int points, real esn0);
    real sum;
    real theta;
    real limit;
    int steps;
    real pi;
    pi = 3.14159265358979323846;
    steps = 2000;
    limit = pi * (points - 1) / points;
    sum = 0.0;
    for (int i = 0; i < steps; i++) begin
      theta = (i + 0.5) * limit / steps;
      sum += $exp(-esn0 * ($sin(pi / points) ** 2) / ($sin(theta) ** 2));
    end
    return sum * limit / steps / pi;
  endfunction

  static function real de_ser(int points, real esn0_db);
    real single;
    single = mpsk_ser(points, 10.0 ** (esn0_db / 10.0));
    return 2.0 * single - single * single;
  endfunction

  static function real equivalent_esn0(int points, real rate);
    real low;
    real high;
    real middle;
    low = -5.0;
    high = 30.0;
    middle = 0.0;
    for (int i = 0; i < 60; i++) begin
      middle = 0.5 * (low + high);
      if (de_ser(points, middle) > rate) low = middle;
      else high = middle;
    end
    return middle;
  endfunction

  // Measured SER per modulation against theory at the set Es/N0
  function void report_ser(real limit_qpsk_db, real limit_8psk_db, bit enforce);
    real rate;
    real set_db;
    real loss;
    for (int m = 0; m < 2; m++) begin
      set_db = env.settings.esn0_db + (m ? env.settings.psk8_extra_db : 0.0);
      rate = (env.scoreboard.symbols[m] > 0) ?
          real'(env.scoreboard.symbol_errors[m]) / env.scoreboard.symbols[m] : 0.0;
      $display("MEASURE %s symbols %0d symbol_errors %0d ser %0.5f theory %0.5f at %0.2f dB",
               m ? "8psk" : "qpsk", env.scoreboard.symbols[m], env.scoreboard.symbol_errors[m],
               rate, de_ser(m ? 8 : 4, set_db), set_db);
      if (!enforce) continue;
      if (env.scoreboard.symbols[m] == 0) begin
        fail($sformatf("no %s symbols scored", m ? "8PSK" : "QPSK"));
        continue;
      end
      if (env.scoreboard.symbol_errors[m] == 0) begin
        fail($sformatf("no %s symbol errors, the Es/N0 is too high to measure", m ? "8PSK" : "QPSK"));
        continue;
      end
      loss = set_db - equivalent_esn0(m ? 8 : 4, rate);
      $display("MEASURE %s implementation_loss_db %0.2f limit %0.1f", m ? "8psk" : "qpsk", loss,
               m ? limit_8psk_db : limit_qpsk_db);
      if (loss > (m ? limit_8psk_db : limit_qpsk_db))
        fail($sformatf("%s loss %0.2f dB", m ? "8PSK" : "QPSK", loss));
    end
  endfunction
endclass
