// Closed timing loop

// Terminal clocks corrected from the timing reports
class bmcd_test_closed_loop extends bmcd_test_monitor_base;
  int  terminal_count;
  int  frames;
  int  round_trip;
  real limit;
  real drift_limit;
  real drift[int];
  int  corrections[int];
  // First frame whose period measures the latest correction, and when the third took effect
  int  valid_from[int];
  int  settled_from[int];
  real worst_settled[int];
  int  reports_seen;

  function new(bmcd_env env);
    super.new(env, "closed_loop");
    if (!$value$plusargs("frames=%d", frames)) frames = 17;
    if (!$value$plusargs("round_trip=%d", round_trip)) round_trip = 30000;
    terminal_count = 256;
    limit = 0.05;
    drift_limit = 0.002;
    reports_seen = 0;
  endfunction

  // The same monitor bursts as a plan, for the other half of the terminals
  function bmcd_plan_bank other_half(bmcd_plan_bank plan, int shift);
    bmcd_plan_bank other;
    bit [31:0] e;
    other = plan.copy();
    foreach (other.entry[t, s]) begin
      e = other.entry[t][s];
      if (!bmcd_entry::monitor(e)) continue;
      other.entry[t][s] = bmcd_entry::pack(
          bmcd_entry::kind(
              e
          ),
          bmcd_entry::rate(
              e
          ),
          bmcd_entry::modulation(
              e
          ),
          bmcd_entry::length(
              e
          ),
          bmcd_entry::terminal(
              e) + shift
      );
    end
    return env.generator.finish(other, "monitors, second half");
  endfunction

  // Frame number of the first period start at or after a frame
  function int period_start(int frame_number);
    int period;
    period = env.report_period_frames;
    return ((frame_number + period - 1) / period) * period;
  endfunction

  // Reports that arrived since the last call become corrections at once
  function void apply_reports(int frame_number);
    bmcd_report record;
    bmcd_terminal source;
    int first;
    while (reports_seen < env.report_scoreboard.arrivals.size()) begin
      record = env.report_scoreboard.arrivals[reports_seen];
      reports_seen++;
      if (record.kind != 1 || !drift.exists(record.terminal) || record.count() == 0) continue;

      // The period's first frame number, unwrapped near the current frame
      first = frame_number - ((frame_number - record.frame) % 256 + 256) % 256;
      if (first < valid_from[record.terminal]) continue;
      source = env.terminal(record.terminal);
      source.timing_offset -= fraction_of(record);
      corrections[record.terminal]++;
      valid_from[record.terminal] = period_start(frame_number + 1);
      if (corrections[record.terminal] == 3) settled_from[record.terminal] = frame_number + 1;
    end
  endfunction

  // Doppler drift up to the frame that the next placement puts on the beam
  function void advance(int frame_number);
    bmcd_terminal source;
    real offset;
    foreach (drift[terminal]) begin
      source = env.terminal(terminal);
      source.timing_offset += drift[terminal];
      offset = source.timing_offset;
      if (corrections[terminal] >= 3 && frame_number >= settled_from[terminal]) begin
        if (offset < 0.0) offset = -offset;
        if (offset > worst_settled[terminal]) worst_settled[terminal] = offset;
      end
    end
  endfunction

  virtual task body();
    bmcd_plan_bank plans[2];
    bmcd_terminal source;
    bit passed;
    int frame_number;
    int unsettled;
    int fewest;
    real worst;
    env.settings.noise_rms = 40.0;
    env.settings.esn0_db = 12.0;
    env.settings.max_frequency_ratio = 1e-3;
    env.beam.noise_rms = env.settings.noise_rms;
    env.report_port.configure(READY_ALWAYS);
    if (env.report_period_frames % 2 != 0)
      $fatal(1, "%s: a period must cover both plans, set +period_frames to an even number", name);

    // Two plans of 128 synchronization bursts, alternating by frame
    plans[1] = monitor_plan(32, 19, 0, BMCD_TYPE_SYNC, 64, 1, 100);
    plans[0] = other_half(plans[1], plans[1].bursts(BMCD_TYPE_SYNC));
    if (2 * plans[1].bursts(BMCD_TYPE_SYNC) != terminal_count)
      fail($sformatf(
           "%0d terminals fit two frames, %0d wanted",
           2 * plans[1].bursts(
               BMCD_TYPE_SYNC
           ),
           terminal_count
           ));
    $display("INFO %s and %s, period of %0d frames", plans[1].describe(), plans[0].describe(),
             env.report_period_frames);

    // Terminals start anywhere within 0.4 symbol and drift at their own rate
    for (int i = 0; i < terminal_count; i++) begin
      source = env.terminal(100 + i);
      source.timing_offset = 0.4 * (2.0 * ($urandom % 10001) / 10000.0 - 1.0);
      drift[100+i] = drift_limit * (2.0 * ($urandom % 10001) / 10000.0 - 1.0);
      corrections[100+i] = 0;
      valid_from[100+i] = 0;
      settled_from[100+i] = 0;
      worst_settled[100+i] = 0.0;
    end

    start_traffic(plans[1]);
    frame_number = 1;
    while (frame_number < frames) begin
      env.wait_until(env.schedule.current.start + round_trip);
      apply_reports(frame_number);
      advance(frame_number + 1);
      write_shadow(plans[(frame_number+1)%2]);
      commit_plan(plans[(frame_number+1)%2], passed);
      if (!passed) fail($sformatf("plan for frame %0d rejected", frame_number + 1));
      next_frame();
      frame_number = env.schedule.current.number;
    end
    env.finish(env.schedule.current.start, 1);

    // Three corrections for every terminal, and within the limit from then on
    unsettled = 0;
    fewest = 1 << 30;
    worst = 0.0;
    foreach (drift[terminal]) begin
      if (corrections[terminal] < fewest) fewest = corrections[terminal];
      if (corrections[terminal] < 3 || settled_from[terminal] > frames - 2) unsettled++;
      else if (worst_settled[terminal] > worst) worst = worst_settled[terminal];
      if (worst_settled[terminal] > limit)
        fail($sformatf(
             "terminal %0d at %0.4f symbol after three corrections",
             terminal,
             worst_settled[terminal]
             ));
    end
    $display("MEASURE closed_loop_terminals %0d fewest_corrections %0d unsettled %0d",
             drift.size(), fewest, unsettled);
    $display("MEASURE closed_loop_worst_after_three_pct %0.3f limit %0.1f", 100.0 * worst,
             100.0 * limit);
    if (unsettled != 0)
      fail($sformatf("%0d terminals had no three corrections with two frames to hold", unsettled));
  endtask
endclass
