// Frame-length change tests

localparam int LENGTH_L_TS = 19;
localparam int LENGTH_LONG_N_TS = 3;
localparam int LENGTH_SHORT_N_TS = 2;
// Cycles into a frame at which FRAME_CFG is written for the change
localparam int LENGTH_WRITE_OFFSET = 10;

// Bursts of a probe plan as slot, time slot from the end, type, rate code and length, with 0
// for a burst as long as its time slot
typedef struct {
  int slot;
  int from_end;
  int kind;
  int rate;
  int length;
} bmcd_length_probe_t;

// Frames that shorten and lengthen with bursts of the last time slot ending on the frame's last
// symbols, every record and report against the model
class bmcd_test_frame_length extends bmcd_interface_test;
  bmcd_length_probe_t probes[$];
  // Frames whose bursts and reports the test looks up at the end
  bmcd_frame checked[$];

  function new(bmcd_env env);
    super.new(env, "frame_length");
    probes = '{
        '{2, 0, BMCD_TYPE_DATA, 0, 0},
        '{35, 0, BMCD_TYPE_DATA, 1, 0},
        '{12, 0, BMCD_TYPE_SYNC, 0, 0},
        '{44, 0, BMCD_TYPE_SYNC, 1, 0},
        '{22, 0, BMCD_TYPE_ACQ, 0, 0},
        '{54, 0, BMCD_TYPE_ACQ, 0, 0},
        '{4, 1, BMCD_TYPE_DATA, 0, 40},
        '{46, 1, BMCD_TYPE_SYNC, 1, 0},
        '{37, 2, BMCD_TYPE_DATA, 1, 24},
        '{24, 2, BMCD_TYPE_ACQ, 0, 0}
    };
  endfunction

  // Probe bursts placed from the last time slot back, rejected plans being a test fault
  function bmcd_plan_bank length_plan(int n_ts, string label);
    bmcd_plan_bank plan;
    bmcd_check_result result;
    int t;
    int length;
    int terminal;
    plan = new(n_ts, LENGTH_L_TS);
    terminal = 0;
    foreach (probes[i]) begin
      t = n_ts - 1 - probes[i].from_end;
      if (t < 0) continue;
      length = (probes[i].length > 0) ? probes[i].length : plan.capacity(probes[i].rate);
      if (probes[i].kind == BMCD_TYPE_DATA) terminal = 200 + i;
      else terminal = bmcd_monitor_plans::first_terminal + i % bmcd_monitor_plans::terminals;
      plan.entry[t][probes[i].slot] = bmcd_entry::pack(probes[i].kind, probes[i].rate,
                                                       BMCD_MOD_QPSK, length, terminal);
    end
    plan = env.generator.finish(plan, label);
    result = bmcd_plan_checker::check(plan, env.schedule.active);
    if (!result.passed() || result.doubtful)
      $fatal(1, "%s: %s plan rejected by the model", name, label);
    return plan;
  endfunction

  // Write and commit a plan with its frame settings a few cycles into the current frame
  task change_at_start(bmcd_plan_bank plan, string what);
    bit passed;
    env.wait_until(env.schedule.current.start + LENGTH_WRITE_OFFSET);
    $display("INFO %s: FRAME_CFG N_TS %0d L_TS %0d from edge %0d, %0d to %0d cycles a frame",
             what, plan.n_ts, plan.l_ts, env.vif.cycle + 1, env.schedule.current.plan.frame_cycles(),
             plan.frame_cycles());
    write_shadow(plan);
    commit_plan(plan, passed);
    if (!passed) fail($sformatf("%s: plan %0d not passed", what, plan.generation));
  endtask

  virtual task body();
    bmcd_plan_bank long_plan;
    bmcd_plan_bank short_plan;
    bmcd_plan_bank empty_plan;
    bmcd_frame frame;
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
    env.beam.noise_rms = env.settings.noise_rms;
    long_plan = length_plan(LENGTH_LONG_N_TS, "long frames");
    start_traffic(long_plan);

    // Run frames 1 to 3 at the long length
    repeat (3) begin
      checked.push_back(env.schedule.current);
      next_frame();
    end

    // Shorten into an empty plan from frame 5 on
    checked.push_back(env.schedule.current);
    empty_plan = new(LENGTH_SHORT_N_TS, LENGTH_L_TS);
    empty_plan = env.generator.finish(empty_plan, "short and empty");
    change_at_start(empty_plan, "shorten");
    next_frame();
    expect_frame_ticks(env.schedule.current, LENGTH_SHORT_N_TS);

    // Short frames with bursts to the end, then lengthen again
    short_plan = length_plan(LENGTH_SHORT_N_TS, "short frames");
    change_at_start(short_plan, "short plan");
    next_frame();
    checked.push_back(env.schedule.current);
    long_plan = length_plan(LENGTH_LONG_N_TS, "long frames again");
    change_at_start(long_plan, "lengthen");
    next_frame();
    expect_frame_ticks(env.schedule.current, LENGTH_LONG_N_TS);
    checked.push_back(env.schedule.current);
    next_frame();
    frame = env.schedule.current;
    next_frame();
    env.check_counters();
    env.finish(frame.start, 1);
    check_probes();
  endtask

  function void expect_frame_ticks(bmcd_frame frame, int n_ts);
    expect_value($sformatf("frame %0d ticks", frame.number), frame.plan.frame_ticks(),
                 BMCD_UNIT_TICKS * n_ts * LENGTH_L_TS);
  endfunction

  // Every data burst of the checked frames recorded clean, and every monitor burst measured
  function void check_probes();
    int t;
    string key;
    int measured;
    measured = 0;
    foreach (checked[f])
      foreach (probes[i]) begin
        t = checked[f].plan.n_ts - 1 - probes[i].from_end;
        if (t < 0) continue;
        if (probes[i].kind == BMCD_TYPE_DATA) begin
          expect_clean(checked[f], t, probes[i].slot, $sformatf("data probe %0d", i));
          continue;
        end
        key = $sformatf("%0d:%0d/%0d/%0d", checked[f].epoch, checked[f].number % 256, t,
                        probes[i].slot);
        if (!env.monitor_path.outcome_count.exists(key) ||
            env.monitor_path.outcome_count[key] != 1) begin
          fail($sformatf("monitor probe %0d of frame %0d has no single outcome", i,
                         checked[f].number));
          continue;
        end
        measured++;
      end
    $display("MEASURE monitor_probes %0d", measured);
    check_outcomes();
  endfunction

  // No monitor burst of a checked frame missed, since no re-lock happens
  function void check_outcomes();
    bmcd_mon_meas meas;
    bit listed;
    foreach (env.monitor_path.outcomes[i]) begin
      meas = env.monitor_path.outcomes[i].meas;
      listed = 0;
      foreach (checked[f])
        if (checked[f].epoch == env.monitor_path.outcomes[i].epoch &&
            checked[f].number % 256 == meas.frame)
          listed = 1;
      if (!listed) continue;
      $display("INFO outcome frame %0d time slot %0d slot %0d cause %0d", meas.frame,
               meas.time_slot, meas.slot, meas.cause);
      if (meas.cause != BMCD_CAUSE_NONE)
        fail($sformatf("monitor burst of frame %0d slot %0d missed with cause %0d", meas.frame,
                       meas.slot, meas.cause));
    end
  endfunction
endclass
