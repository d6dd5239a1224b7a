// Netlist traffic runs

package bmcd_gate_pkg;

  import bmcd_model_pkg::*;
  import bmcd_top_pkg::*;
  import bmcd_env_pkg::*;
  import bmcd_tests_pkg::*;

  `include "bmcd_defs.vh"

  // Set by the test while the activity window is open
  bit dump_open = 0;

  // Bursts in every time slot of the chosen slots, the other slots idle
  class bmcd_test_power extends bmcd_test;
    int slots;
    int monitors;
    int n_ts;
    int l_ts;
    int warmup_frames;
    int window;
    bit drain;

    function new(bmcd_env env);
      super.new(env, "power");
      if (!$value$plusargs("slots=%d", slots)) slots = 64;
      if (!$value$plusargs("n_ts=%d", n_ts)) n_ts = 2;
      if (!$value$plusargs("l_ts=%d", l_ts)) l_ts = 24;
      if (!$value$plusargs("warmup_frames=%d", warmup_frames)) warmup_frames = 1;
      if (warmup_frames < 1) warmup_frames = 1;
      if (!$value$plusargs("window=%d", window)) window = 10000;
      if (!$value$plusargs("monitors=%d", monitors)) monitors = 8;
      drain = $test$plusargs("drain");
    endfunction

    // Turn data bursts into monitor bursts, taking the four slot classes s mod 4 in turn so
    // that the slots kept at 25% occupancy carry the same share of them as the whole band
    function int spread_monitors(bmcd_plan_bank plan);
      bmcd_check_result result;
      bit [31:0] saved;
      int t;
      int s;
      int kind;
      int rate;
      int placed;
      int kept;
      placed = 0;
      kept = 0;
      for (int tries = 0; tries < 400 * monitors && placed < monitors; tries++) begin
        t = $urandom % plan.n_ts;
        s = ($urandom % (BMCD_SLOTS / 4)) * 4 + placed % 4;
        saved = plan.entry[t][s];
        if (bmcd_entry::kind(saved) != BMCD_TYPE_DATA) continue;
        rate = bmcd_entry::rate(saved);
        kind = (($urandom % 100) < 30) ? BMCD_TYPE_ACQ : BMCD_TYPE_SYNC;
        plan.entry[t][s] = bmcd_entry::pack(kind, rate, BMCD_MOD_QPSK,
                                            bmcd_monitor_plans::length_for(plan, rate),
                                            bmcd_monitor_plans::first_terminal +
                                            $urandom % bmcd_monitor_plans::terminals);
        result = bmcd_plan_checker::check(plan, env.schedule.active);
        if (!result.passed() || result.doubtful) begin
          plan.entry[t][s] = saved;
        end else begin
          placed++;
          if (s % 4 == 0) kept++;
        end
      end
      $display("INFO %0d monitor bursts placed, %0d of them in the slots kept at 25%% occupancy",
               placed, kept);
      return placed;
    endfunction

    // Draw the full-load plan, then keep the chosen slots, spread evenly across the band, so
    // that a busy slot has the same rate, modulation and monitor bursts at every occupancy
    function bmcd_plan_bank occupied_plan();
      bmcd_plan_bank plan;
      bmcd_check_result result;
      int stride;
      int placed;
      stride = BMCD_SLOTS / slots;
      for (int attempt = 0; attempt < 20; attempt++) begin
        plan = env.generator.data_plan(env.schedule.active, n_ts, l_ts, 100, 1, 0);
        placed = spread_monitors(plan);
        for (int s = 0; s < BMCD_SLOTS; s++)
          if (s % stride != 0) env.generator.clear_slot(plan, s);
        result = bmcd_plan_checker::check(plan, env.schedule.active);
        if (result.passed() && !result.doubtful) begin
          $display("INFO attempt %0d, %0d monitor bursts in the full-load plan", attempt, placed);
          return plan;
        end
      end
      $fatal(1, "power: no valid plan for %0d slots", slots);
      return null;
    endfunction

    virtual task body();
      bmcd_plan_bank plan;
      longint opened;
      int busy;
      if (slots < 1 || BMCD_SLOTS % slots != 0)
        $fatal(1, "power: %0d slots do not divide the band", slots);
      env.settings.noise_rms = 10.0;
      env.settings.esn0_db = 20.0;
      env.beam.noise_rms = env.settings.noise_rms;
      env.decoder.configure(READY_ALWAYS);
      plan = occupied_plan();
      busy = 0;
      for (int s = 0; s < BMCD_SLOTS; s++) if (plan.slot_rate(s) >= 0) busy++;
      $display("INFO %s, %0d slots carry bursts", plan.describe(), busy);
      start_traffic(plan);

      // Open the window after whole frames of traffic
      repeat (warmup_frames) begin
        next_frame();
        env.check_status();
      end
      opened = env.vif.cycle;
      dump_open = 1;
      $display("INFO activity window of %0d cycles from edge %0d", window, opened + 1);
      env.wait_edges(window);
      dump_open = 0;
      $display("INFO activity window closed at edge %0d", env.vif.cycle + 1);

      // Score every burst that ended before the window closed, or those received so far
      if (drain) begin
        check_front_end();
        env.check_counters();
        env.finish(env.vif.cycle + 1 - plan.slot_ticks() * BMCD_TICK_CYCLES, 1);
      end else begin
        env.collect();
      end
      $display("MEASURE busy_slots %0d window_cycles %0d records_compared %0d", busy, window,
               env.scoreboard.compared);
      if (env.scoreboard.compared == 0) fail("no record was compared with the model");
    endtask
  endclass

endpackage
