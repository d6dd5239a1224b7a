// Idle frame tests

// One burst in slot 3 of a one-time-slot frame, then empty plans for 3 to 8 frames, for long_frames whole frames and for
// a long run of frames cut short by early strobes, before the burst comes back
class bmcd_test_idle_frames extends bmcd_test;
  int cut_frames;
  int long_frames;
  bmcd_plan_bank burst_plan;
  bmcd_plan_bank empty_plan;

  function new(bmcd_env env);
    super.new(env, "idle_frames");
    if (!$value$plusargs("cut_frames=%d", cut_frames)) cut_frames = 250;
    if (!$value$plusargs("long_frames=%d", long_frames)) long_frames = 0;
  endfunction

  // Make the one-burst plan and the empty plan
  function void make_plans();
    bmcd_check_result result;
    int length;
    burst_plan = new(1, slot_units(19));
    length = burst_plan.data_capacity(0);
    if (length > 38) length = 38;
    burst_plan.entry[0][3] = bmcd_entry::pack(BMCD_TYPE_DATA, 0, BMCD_MOD_QPSK, length, 3);
    burst_plan = env.generator.finish(burst_plan, "one burst");
    result = bmcd_plan_checker::check(burst_plan, env.schedule.active);
    if (!result.passed() || result.doubtful) $fatal(1, "%s: one-burst plan rejected by the model", name);
    empty_plan = new(1, slot_units(19));
    empty_plan = env.generator.finish(empty_plan, "empty");
  endfunction

  // Commit a plan now and run frames until it is active
  task switch_to(bmcd_plan_bank plan);
    bit passed;
    write_shadow(plan);
    commit_plan(plan, passed);
    if (!passed) fail($sformatf("plan %0d rejected by the model", plan.generation));
    while (env.schedule.busy()) next_frame();
    if (env.schedule.active != plan) fail($sformatf("plan %0d did not become active", plan.generation));
  endtask

  // Frames with the empty plan, then the burst again
  task idle_gap(int frames);
    $display("INFO %0d idle frames from %s", frames, env.schedule.current.describe());
    switch_to(empty_plan);
    repeat (frames - 1) next_frame();
    switch_to(burst_plan);
  endtask

  virtual task body();
    bmcd_frame frame;
    int gaps[$];
    int cut_length;
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
    env.beam.noise_rms = env.settings.noise_rms;
    make_plans();
    start_traffic(burst_plan);

    // Idle gaps of 3 to 8 frames in random order
    for (int frames = 3; frames <= 8; frames++) gaps.push_back(frames);
    gaps.shuffle();
    foreach (gaps[i]) idle_gap(gaps[i]);
    if (long_frames > 0) idle_gap(long_frames);

    // Idle frames cut short by early strobes
    switch_to(empty_plan);
    for (int f = 0; f < cut_frames; f++) begin
      frame = env.schedule.current;
      cut_length = 1200 + $urandom % 800;
      env.strobe.set(frame.number + 1, STROBE_EARLY, int'(frame.plan.frame_cycles()) - cut_length);
      while (env.schedule.current == frame) @(posedge env.vif.clk);
      if (f % 50 == 49) $display("INFO %0d frames cut, %s", f + 1, env.schedule.current.describe());
    end
    next_frame();
    next_frame();
    switch_to(burst_plan);
    next_frame();
    next_frame();
    $display("MEASURE idle_frames relocks %0d frames %0d", env.schedule.early,
             env.schedule.current.number);
    env.check_counters();
    env.finish(env.schedule.current.start, 1);
  endtask
endclass
