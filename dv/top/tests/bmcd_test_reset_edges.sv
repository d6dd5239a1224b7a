// Short reset tests

// Power-up and mid-traffic resets of reset_edges edges, with every checker armed from the first
// cycle after each of them
class bmcd_test_reset_edges extends bmcd_test;
  int n_ts;

  function new(bmcd_env env);
    super.new(env, "reset_edges");
    if (!$value$plusargs("n_ts=%d", n_ts)) n_ts = 2;
  endfunction

  // Traffic plan with the monitor bursts asked for
  function bmcd_plan_bank traffic_plan();
    bmcd_plan_bank plan;
    plan = env.generator.valid_plan(env.schedule.active, n_ts, slot_units(24), 100, 0, 0, 0);
    void'(bmcd_monitor_plans::mix(plan, env.schedule.active, bmcd_monitor_plans::wanted()));
    return plan;
  endfunction

  virtual task body();
    bmcd_plan_bank plan;
    bmcd_apb_result access;
    longint at;
    bit passed;
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
    env.beam.noise_rms = env.settings.noise_rms;
    $display("INFO resets of %0d edges, N_TS %0d", reset_edges, n_ts);

    // Run traffic after the power-up reset
    start_traffic(traffic_plan());
    next_frame();

    // Reset inside a frame while records are leaving
    at = env.schedule.current.start + 1000 +
        $urandom % int'(env.schedule.active.frame_cycles() - 2000);
    env.wait_until(at - 1);
    $display("INFO reset at edge %0d, %0d records so far", at, env.monitor.received);
    env.strobe.first_strobe = at + reset_edges;
    env.reset(at, reset_edges);

    // Read ID with its setup phase in the first cycle after reset
    env.apb.transfer(0, REG_ID, 0, 0, access);
    if (access.slverr || access.data != BMCD_ID_VALUE || access.waits != 0)
      fail($sformatf("ID read after reset gave %08h, PSLVERR %0d, %0d waits", access.data,
                     access.slverr, access.waits));
    if (access.access_cycle != at + reset_edges + 1)
      fail($sformatf("first access completed at edge %0d, expected %0d", access.access_cycle,
                     at + reset_edges + 1));
    shadow_image = new();

    // Bring the block up again and run a new plan
    env.regs.wait_sweep();
    env.regs.write_coefficients(env.prototype);
    env.program_slot_path();
    env.check_status();
    plan = traffic_plan();
    write_shadow(plan);
    commit_plan(plan, passed);
    if (!passed) fail("plan after reset rejected by the model");
    while (env.schedule.busy()) next_frame();
    next_frame();
    next_frame();
    env.check_counters();
    env.finish(env.schedule.current.start, 1);
  endtask
endclass
