// Plan rewrite and plan checker tests

// A new plan every frame, committed at random points and around the cutoff
class bmcd_test_plan_rewrite extends bmcd_test;
  int frames;

  function new(bmcd_env env);
    super.new(env, "plan_rewrite");
    if (!$value$plusargs("frames=%d", frames)) frames = 10;
  endfunction

  // Next plan with a different burst in every slot's time slot 0
  function bmcd_plan_bank next_plan(bmcd_plan_bank active);
    bmcd_plan_bank plan;
    bmcd_check_result result;
    int rate;
    plan = env.generator.valid_plan(active, active.n_ts, active.l_ts, 60, 0, 1, 0);
    for (int s = 0; s < BMCD_SLOTS; s++) begin
      rate = bmcd_plan_generator::last_rate(plan, s);
      if (rate < 0) rate = bmcd_plan_generator::last_rate(active, s);
      if (rate < 0) continue;
      plan.entry[0][s] = bmcd_entry::pack(BMCD_TYPE_DATA, rate, $urandom % 2,
                                          env.generator.random_length(plan, rate, 0),
                                          $urandom % 4096);
    end
    result = bmcd_plan_checker::check(plan, active);
    if (!result.passed() || result.doubtful) $fatal(1, "%s: time slot 0 fill broke the plan", name);
    void'(bmcd_monitor_plans::mix(plan, active, bmcd_monitor_plans::wanted()));
    return plan;
  endfunction

  // Edge for the commit of this frame by the chosen case
  function longint commit_edge(bmcd_frame frame, int choice, output string what);
    longint cutoff;
    longint earliest;
    cutoff = frame.cutoff();
    earliest = cutoff - 64 * frame.plan.n_ts - CHECK_SLACK;
    case (choice)
      0: begin
        what = "random point before the cutoff";
        return frame.start + 2000 + $urandom % int'(earliest - frame.start - 4000);
      end
      1: begin
        what = "one cycle before the cutoff";
        return cutoff - 1;
      end
      2: begin
        what = "in the cutoff cycle";
        return cutoff;
      end
      3: begin
        what = "one cycle after the cutoff";
        return cutoff + 1;
      end
      default: begin
        what = "while the check may still run at the cutoff";
        return earliest + $urandom % (CHECK_SLACK + 64 * frame.plan.n_ts - 8);
      end
    endcase
  endfunction

  virtual task body();
    bmcd_plan_bank plan;
    bmcd_plan_bank first;
    bmcd_frame frame;
    bmcd_check_result result;
    bmcd_apb_result access;
    longint target;
    string what;
    int choice;
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
    env.beam.noise_rms = env.settings.noise_rms;
    first = env.generator.valid_plan(env.schedule.active, 4, slot_units(24), 100, 0, 0, 0);
    void'(bmcd_monitor_plans::mix(first, env.schedule.active, bmcd_monitor_plans::wanted()));
    start_traffic(first);

    for (int f = 0; f < frames; f++) begin
      frame = env.schedule.current;
      if (env.schedule.busy()) begin
        $display("INFO frame %0d keeps its pending commit", frame.number);
        next_frame();
        continue;
      end

      // Write the next plan, then commit it at the chosen edge
      plan = next_plan(env.schedule.active);
      write_shadow(plan);
      choice = (f < 5) ? f : $urandom % 5;
      target = commit_edge(frame, choice, what);
      if (env.vif.cycle + 3 >= target) begin
        $display("INFO frame %0d: shadow write ran past the commit point, committing late", frame.number);
        target = env.vif.cycle + 4;
      end
      env.wait_until(target - 1);
      env.commit(plan, result);
      $display("INFO frame %0d commit %s (edge %0d, cutoff %0d)", frame.number, what, target,
               frame.cutoff());

      // A shadow write while the commit is pending must be refused
      env.apb.expect_transfer(1, TABLE_PLAN + 4 * ($urandom % 2048), 32'h0, 4'hF, 1,
                              "shadow write while pending", access);
      next_frame();
    end
    while (env.schedule.busy()) next_frame();
    next_frame();
    env.check_counters();
    env.finish(env.schedule.current.start, 1);
  endtask
endclass

// Accept and reject of every checker rule, and the refused APB transfers
class bmcd_test_checker_rules extends bmcd_test;
  function new(bmcd_env env);
    super.new(env, "checker_rules");
  endfunction

  task reject(bmcd_break_e kind, int n_ts, int l_ts);
    bmcd_plan_bank plan;
    int cause;
    bit passed;
    plan = env.generator.broken_plan(env.schedule.active, kind, n_ts, l_ts, cause);
    write_shadow(plan);
    commit_plan(plan, passed);
    if (passed) fail($sformatf("model passes the %s plan", kind.name()));
    $display("INFO %s rejected as expected, cause bit %0d", kind.name(), cause);
  endtask

  task refused_transfers();
    bmcd_apb_result access;
    env.apb.expect_transfer(0, 'h0500, 0, 0, 1, "read of a reserved address", access);
    env.apb.expect_transfer(0, 'h00FC, 0, 0, 1, "read of an unmapped register", access);
    env.apb.expect_transfer(1, REG_ID, 32'h1, 4'hF, 1, "write to ID", access);
    env.apb.expect_transfer(1, REG_FRAME_CFG, bmcd_registers::frame_cfg(0, 19), 4'hF, 1,
                            "N_TS of 0", access);
    env.apb.expect_transfer(1, REG_FRAME_CFG, bmcd_registers::frame_cfg(33, 19), 4'hF, 1,
                            "N_TS of 33", access);
    env.apb.expect_transfer(1, REG_FRAME_CFG, bmcd_registers::frame_cfg(4, 18), 4'hF, 1,
                            "L_TS of 18", access);
    env.apb.expect_transfer(1, REG_IN_CFG, 32'h0000_0701, 4'hF, 1, "DC_SHIFT of 7", access);
    env.apb.expect_transfer(1, TABLE_COEF, 32'h0, 4'h3, 1, "table write with partial strobes",
                            access);
    env.apb.expect_transfer(1, REG_FRAME_CFG, bmcd_registers::frame_cfg(4, 24), 4'hF, 0,
                            "valid FRAME_CFG", access);
    shadow_image.n_ts = 4;
    shadow_image.l_ts = 24;
  endtask

  virtual task body();
    bmcd_plan_bank plan;
    bit passed;
    env.settings.noise_rms = 10.0;
    env.beam.noise_rms = env.settings.noise_rms;
    refused_transfers();

    // Rules that need no active plan, checked during frame 0
    env.strobe.first_strobe = env.vif.cycle + 100;
    for (int k = BREAK_RESERVED; k <= BREAK_RATE_GUARD; k++)
      if (k != BREAK_MONITOR_EDGE) reject(bmcd_break_e'(k), 4, 24);
    reject(BREAK_UNCORRECTABLE, 4, 24);

    // Eight acquisition windows spill into the next frame's time slot 0
    plan = env.generator.spilling_plan(4, 24);
    write_shadow(plan);
    commit_plan(plan, passed);
    if (!passed) fail("spilling plan rejected by the model");
    while (env.schedule.current == null || env.schedule.current.number < 1) begin
      if (env.schedule.current != null) next_frame();
      else @(posedge env.vif.clk);
    end
    reject(BREAK_MONITOR_EDGE, 4, 24);

    // A data plan after it, then a rate change across the frame edge without its guard
    plan = env.generator.valid_plan(env.schedule.active, 4, 24, 100, 0, 0, 0);
    write_shadow(plan);
    commit_plan(plan, passed);
    while (env.schedule.busy()) next_frame();
    next_frame();
    reject(BREAK_RATE_GUARD_EDGE, 4, 24);
    env.check_counters();
    env.finish(env.schedule.current.start, 0);
  endtask
endclass
