// Slot 0 alone

// One rate in slot 0, full-length bursts alternating QPSK and 8PSK, SER near 1e-2
class bmcd_test_slot_zero extends bmcd_test_full_load;
  int  rate;
  int  slot;
  int  dc_enable;
  int  dc_shift;
  real esn0;
  real psk8_extra;

  function new(bmcd_env env);
    super.new(env, "slot_zero");
    if (!$value$plusargs("rate=%d", rate)) rate = 2;
    // Another slot gives a control run without the DC loop in the band
    if (!$value$plusargs("slot=%d", slot)) slot = 0;
    if (!$value$plusargs("dc_enable=%d", dc_enable)) dc_enable = 1;
    if (!$value$plusargs("dc_shift=%d", dc_shift)) dc_shift = BMCD_DC_SHIFT_MIN;
    if (!$value$plusargs("esn0=%f", esn0)) esn0 = 8.8;
    if (!$value$plusargs("psk8_extra=%f", psk8_extra)) psk8_extra = 5.3;
    if (!$value$plusargs("l_ts=%d", l_ts)) l_ts = 64;
    n_ts = 4;
    full_length = 1;
  endfunction

  virtual function void setup();
    env.settings.noise_rms = 40.0;
    env.settings.esn0_db = esn0;
    env.settings.psk8_extra_db = psk8_extra;
  endfunction

  function bmcd_plan_bank slot_zero_plan();
    bmcd_plan_bank plan;
    bmcd_check_result result;
    int length;
    plan   = new(n_ts, l_ts);
    length = plan.capacity(rate);
    for (int t = 0; t < n_ts; t++) begin
      plan.entry[t][slot] = bmcd_entry::pack(BMCD_TYPE_DATA, rate, t % 2, length, 1 + t);
    end
    result = bmcd_plan_checker::check(plan, env.schedule.active);
    if (!result.passed() || result.doubtful)
      $fatal(1, "%s: slot %0d plan fails the checker", name, slot);
    return env.generator.finish(plan, $sformatf("slot %0d", slot));
  endfunction

  virtual task body();
    bmcd_plan_bank plan;
    int symbols;
    setup();

    // Program the DC loop while the beam is still silent
    // The model takes the new setting at once and the RTL a few cycles later,
    // which only agree while the estimate stays at zero.
    env.apb.write(REG_IN_CFG, 32'(dc_shift) << 8 | 32'(dc_enable != 0));
    env.apb.read_expect(REG_IN_CFG, 32'(dc_shift) << 8 | 32'(dc_enable != 0), '1, "IN_CFG");
    env.chain.front.dc_enable = dc_enable != 0;
    env.chain.front.dc_shift  = dc_shift;
    $display("INFO DC loop enable %0d shift %0d", dc_enable, dc_shift);
    env.beam.noise_rms = env.settings.noise_rms;

    plan = slot_zero_plan();
    symbols = plan.capacity(rate);
    $display("INFO %s, rate code %0d, %0d symbols per burst", plan.describe(), rate, symbols);
    start_traffic(plan);
    run_until(traffic_start + cycles);
    check_front_end();
    env.check_counters();
    env.finish(traffic_start + cycles - plan.slot_ticks() * BMCD_TICK_CYCLES, 1);
    if (env.scoreboard.compared == 0) fail("no record was compared with the model");
    for (int m = 0; m < 2; m++)
      $display(
          "MEASURE %s worst_burst_errors %0d longest_error_run %0d",
          m ? "8psk" : "qpsk",
          env.scoreboard.burst_errors_max[m],
          env.scoreboard.burst_run_max[m]
      );
    report_ser(1.0, 1.5, 1);
  endtask
endclass
