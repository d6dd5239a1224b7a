// Reset, bad input, decoder stall and strobe tests

// Reset in mid-traffic, then an APB access and a beam sample in the first cycle after it
class bmcd_test_reset_traffic extends bmcd_test;
  function new(bmcd_env env);
    super.new(env, "reset_traffic");
  endfunction

  virtual task body();
    bmcd_plan_bank first;
    bmcd_plan_bank second;
    bmcd_apb_result access;
    longint at;
    int records_before;
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
    env.beam.noise_rms = env.settings.noise_rms;
    first = env.generator.valid_plan(env.schedule.active, 4, slot_units(24), 100, 0, 0, 0);
    void'(bmcd_monitor_plans::mix(first, env.schedule.active, bmcd_monitor_plans::wanted()));
    start_traffic(first);
    next_frame();

    // Reset somewhere inside a frame while records are leaving
    at = env.schedule.current.start + 1000 + $urandom % int'(first.frame_cycles() - 2000);
    env.wait_until(at - 1);
    records_before = env.monitor.received;
    $display("INFO reset at edge %0d, %0d records so far", at, records_before);
    env.strobe.first_strobe = at + 8;
    env.reset(at, 8);

    // First cycle after reset: setup phase of a register read, the beam is valid
    env.apb.transfer(0, REG_ID, 0, 0, access);
    if (access.slverr || access.data != BMCD_ID_VALUE || access.waits != 0)
      fail($sformatf("ID read after reset gave %08h, PSLVERR %0d, %0d waits", access.data,
                     access.slverr, access.waits));
    if (access.access_cycle != at + 9)
      fail($sformatf("first access completed at edge %0d, expected %0d", access.access_cycle, at + 9));
    $display("INFO first read after reset done at edge %0d", access.access_cycle);
    shadow_image = new();

    // Nothing is planned until a new commit, so any record now is an error
    env.regs.wait_sweep();
    env.regs.write_coefficients(env.prototype);
    env.program_slot_path();
    env.check_status();
    second = env.generator.valid_plan(env.schedule.active, 4, slot_units(24), 100, 0, 0, 0);
    void'(bmcd_monitor_plans::mix(second, env.schedule.active, bmcd_monitor_plans::wanted()));
    write_shadow(second);
    begin
      bit passed;
      commit_plan(second, passed);
      if (!passed) fail("plan after reset rejected by the model");
    end
    while (env.schedule.busy()) next_frame();
    next_frame();
    next_frame();
    env.check_counters();
    env.finish(env.schedule.current.start, 1);
  endtask
endclass

// Saturated input, empty carriers and a decoder that stalls
class bmcd_test_bad_input extends bmcd_test;
  function new(bmcd_env env);
    super.new(env, "bad_input");
  endfunction

  virtual task body();
    bmcd_plan_bank first;
    bmcd_plan_bank quiet;
    bit passed;
    longint horizon;
    int limit;
    int empties;
    int missing;
    int dropped;
    int queued;
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
    env.beam.noise_rms = env.settings.noise_rms;
    empties = 0;
    for (int s = 0; s < BMCD_SLOTS; s += 1 + $urandom % 12) begin
      env.settings.empty_slot[s] = 1;
      empties++;
    end
    $display("MEASURE empty_slots %0d", empties);

    // Allow both erasure causes anywhere, the model decides each burst's cause bit for bit
    env.scoreboard.extra_causes = (1 << BMCD_CAUSE_NO_SIGNAL) | (1 << BMCD_CAUSE_SATURATION);
    first = env.generator.valid_plan(env.schedule.active, 4, slot_units(24), 100, 0, 0, 0);
    if (bmcd_monitor_plans::wanted() > 0 &&
        !bmcd_monitor_plans::place_silent(first, env.schedule.active, env.settings.empty_slot))
      fail("no synchronization burst fits an empty carrier");
    void'(bmcd_monitor_plans::mix(first, env.schedule.active, bmcd_monitor_plans::wanted()));
    start_traffic(first);
    next_frame();

    // Formatter held off for two frames, so the reports of two periods overflow its queue
    env.report_scoreboard.drops_allowed = 1;
    env.report_port.configure(READY_STALL, 0, int'(2 * first.frame_cycles()), 1 << 30);

    // One frame of input far above the ADC range
    env.settings.saturate_gain = 40.0;
    next_frame();
    env.settings.saturate_gain = 1.0;
    next_frame();

    // Decoder stall at the stated limit loses no record. The model decides every overflow
    // erasure and every drop in both stalls.
    limit = 2 * first.l_ts * BMCD_UNIT_CYCLES;
    env.decoder.configure(READY_STALL, 50, limit, 4 * limit);
    env.wait_edges(limit + 100);
    env.decoder.configure(READY_ALWAYS);
    next_frame();

    // A stall three times as long may drop records
    env.decoder.configure(READY_STALL, 50, 3 * limit, 8 * limit);
    env.wait_edges(3 * limit + 100);
    env.decoder.configure(READY_RANDOM, 30);
    next_frame();
    env.decoder.configure(READY_ALWAYS);
    env.report_port.configure(READY_RANDOM, 70);
    next_frame();
    $display("MEASURE longest_tready_low %0d", env.decoder.longest_low);

    // Stop the traffic, so that the record counters are read once the output has drained
    quiet = env.generator.valid_plan(env.schedule.active, first.n_ts, first.l_ts, 0, 0, 0, 0);
    write_shadow(quiet);
    commit_plan(quiet, passed);
    if (!passed) fail("empty plan rejected by the model");
    while (env.schedule.busy()) next_frame();
    next_frame();
    check_front_end();
    env.check_counters();
    horizon = env.schedule.current.start;
    env.finish(horizon, 1);
    if (env.scoreboard.erasures[BMCD_CAUSE_SATURATION] == 0) fail("no saturation erasure");
    if (env.scoreboard.erasures[BMCD_CAUSE_NO_SIGNAL] == 0) fail("no no-signal erasure");

    // Every planned burst without a record must be a counted drop
    if (env.vif.m_soft_tvalid !== 1'b0) fail("soft output still busy at the counter reads");
    missing = env.scoreboard.missing_count(horizon);
    env.regs.read_counter(REG_SOFT_DROPPED, dropped);
    env.regs.read_counter(REG_SOFT_RECORDS, queued);
    $display("MEASURE soft_dropped %0d planned_without_record %0d soft_records_counted %0d", dropped,
             missing, queued);
    if (dropped != missing)
      fail($sformatf("SOFT_DROPPED is %0d, %0d planned bursts have no record", dropped, missing));
    if (dropped != env.chain.packer.stat_dropped)
      fail($sformatf("SOFT_DROPPED is %0d, the model drops %0d records", dropped,
                     env.chain.packer.stat_dropped));
    if (queued != env.monitor.received)
      fail($sformatf("SOFT_RECORDS is %0d, %0d records received", queued, env.monitor.received));
    if (dropped == 0) fail("the long stall dropped no record");
    if (bmcd_monitor_plans::wanted() > 0 && env.report_scoreboard.dropped == 0)
      fail("the formatter stall dropped no report");
    if (bmcd_monitor_plans::wanted() > 0 &&
        env.monitor_path.count(BMCD_TYPE_SYNC, BMCD_CAUSE_NO_SIGNAL) == 0)
      fail("no synchronization burst missed with cause no signal");
    report_soft_counters();
  endtask

  // Demodulator and soft counters over APB
  task report_soft_counters();
    int value;
    string names[7] = '{"DEMOD_BURSTS", "DEMOD_ERASED", "DEMOD_MISSED", "SOFT_OVERFLOW",
                        "SOFT_NO_SIGNAL", "SOFT_SATURATION", "SOFT_RELOCK"};
    int addresses[7] = '{REG_DEMOD_BURSTS, REG_DEMOD_ERASED, REG_DEMOD_MISSED, REG_SOFT_OVERFLOW,
                         REG_SOFT_NO_SIGNAL, REG_SOFT_SATURATION, REG_SOFT_RELOCK};
    foreach (names[i]) begin
      env.regs.read_counter(addresses[i], value);
      $display("MEASURE %s %0d", names[i], value);
    end
  endtask
endclass

// Strobes on time, missing, early and late
class bmcd_test_strobe extends bmcd_test;
  function new(bmcd_env env);
    super.new(env, "strobe");
  endfunction

  virtual task body();
    bmcd_plan_bank first;
    bit [31:0] data;
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
    env.beam.noise_rms = env.settings.noise_rms;
    first = env.generator.valid_plan(env.schedule.active, 4, slot_units(24), 100, 0, 0, 0);
    void'(bmcd_monitor_plans::mix(first, env.schedule.active, bmcd_monitor_plans::wanted()));
    env.strobe.set(3, STROBE_MISSING);
    // Early and late strobes fall after the cutoff so the next frame's plan is already fixed
    env.strobe.set(5, STROBE_EARLY, 1000 + $urandom % 2000);
    env.strobe.set(8, STROBE_LATE, 500 + $urandom % 2000);
    start_traffic(first);
    for (int f = 0; f < 10; f++) begin
      next_frame();
      env.apb.read(REG_TIME_STATUS, data);
      if (!data[0]) fail("TIME_STATUS not locked");
    end
    env.apb.read(REG_INT_STATUS, data);
    if (!data[INT_STROBE_MISSING] || !data[INT_STROBE_EARLY] || !data[INT_STROBE_LATE])
      fail($sformatf("INT_STATUS %08h lacks a strobe cause", data));
    env.check_counters();
    env.finish(env.schedule.current.start, 1);
  endtask
endclass
