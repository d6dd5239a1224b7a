// Monitor bench tests, included in the environment class

static int ALL_SLOTS[8] = '{3, 9, 17, 30, 32, 40, 51, 63};

// Error of a fraction against the set offset, wrapped to half a symbol
static function real wrapped_error(int fraction, real timing_offset);
  real deviation;
  deviation = fraction / 65536.0 - timing_offset;
  deviation -= $floor(deviation + 0.5);
  return deviation;
endfunction

// Synchronization bursts with offsets swept across a symbol at one rate
task automatic test_sweep();
  int rate;
  int count;
  int lengths[3] = '{40, 72, 144};
  real deviation;
  real sum;
  real square_sum;
  real frequency_square_sum;
  real rms;
  real upper;
  real mean;
  real frequency_rms;
  real worst;
  int measured;
  string label;
  string suffix;
  bmcd_tmon_burst burst;
  if (!$value$plusargs("rate=%d", rate)) rate = 0;
  if (!$value$plusargs("bursts=%d", count)) count = 256;
  $display("INFO sweep rate %0d, %0d bursts of 128 symbols at Es/N0 %0.1f dB, level %0.0f", rate,
           count, esn0_db, level);
  start(lengths[rate], 4);

  // Offsets on a grid of 1/64 symbol from -0.5, permuted over slots and time slots
  for (int index = 0; index < count; index++) begin
    burst = plan(
        ALL_SLOTS[index%8],
        rate,
        BMCD_TYPE_SYNC,
        128,
        index / 8,
        -0.5 + ((index * 29) % 64) / 64.0
    );
    burst.expect_cause = BMCD_CAUSE_NONE;
  end
  play();
  check_outcomes();
  check_counters();

  // Timing and frequency figures
  sum = 0.0;
  square_sum = 0.0;
  frequency_square_sum = 0.0;
  worst = 0.0;
  measured = 0;
  foreach (bursts[b]) begin
    if (bursts[b].seen == null || bursts[b].seen.cause != BMCD_CAUSE_NONE) continue;
    deviation = wrapped_error(bursts[b].seen.fraction, bursts[b].timing_offset);
    sum += deviation;
    square_sum += deviation * deviation;
    if (deviation > worst) worst = deviation;
    if (-deviation > worst) worst = -deviation;
    frequency_square_sum += (bursts[b].seen.frequency / 1048576.0 - bursts[b].frequency) ** 2;
    measured++;
  end
  if (measured != count) error($sformatf("%0d of %0d bursts measured", measured, count));
  if (measured == 0) $fatal(1, "sweep: nothing measured");
  rms = $sqrt(square_sum / measured);
  mean = sum / measured;
  upper = rms / (1.0 - 1.645 / $sqrt(2.0 * measured));
  frequency_rms = $sqrt(frequency_square_sum / measured);
  $display("INFO rate %0d, %0d bursts measured", rate, measured);
  // Figures of the self check are not results, and noise-free figures get their own names
  label = (inject > 0) ? "INFO" : "MEASURE";
  suffix = (esn0_db > 30.0) ? "_noise_free" : "";
  $display("%s tmon_timing_rms_percent%s %0.3f", label, suffix, 100.0 * rms);
  $display("%s tmon_timing_rms_upper95_percent%s %0.3f", label, suffix, 100.0 * upper);
  $display("%s tmon_timing_mean_percent%s %0.3f", label, suffix, 100.0 * mean);
  $display("%s tmon_timing_worst_percent%s %0.3f", label, suffix, 100.0 * worst);
  $display("%s tmon_frequency_rms_cycles_per_symbol%s %0.6f", label, suffix, frequency_rms);
  if (rms > 0.01) error($sformatf("timing RMS %0.3f%% above 1%%", 100.0 * rms));
  if (upper > 0.01) error($sformatf("timing RMS upper bound %0.3f%% above 1%%", 100.0 * upper));
  if (frequency_rms > 1.0 / (8 * 128))
    error($sformatf("frequency RMS %0.6f beyond 1/(8 m)", frequency_rms));
endtask

// Smaller of the two unique-word ratios of the outside rule, from the model's sums
static function real word_ratio(bmcd_mon_meas meas, int length);
  int  symbols;
  int  first_half;
  real first;
  real second;
  symbols = length - 48;
  first_half = symbols >>> 1;
  if (meas.level_first <= 0 || meas.level_second <= 0) return 0.0;
  first  = real'(meas.pair) * first_half / (2.0 * meas.level_first);
  second = real'(meas.pair) * (symbols - first_half) / (2.0 * meas.level_second);
  return (first < second) ? first : second;
endfunction

// Acquisition bursts inside and outside the window, at all three rates
task automatic test_acquisition();
  int count;
  int rates[8] = '{0, 1, 2, 0, 1, 2, 0, 1};
  real timing_offset;
  real fraction;
  real deviation;
  real square_sum;
  int whole;
  int window_count;
  int window_right;
  int outside_count;
  int outside_flag_count;
  int outside_percent;
  int far_percent;
  int far_count;
  int far_flag_count;
  int far_missed;
  int outside_faint;
  int short_burst;
  real ratio;
  real window_ratio_min;
  real outside_ratio_max;
  int end_peaks;
  int end_moves;
  bmcd_tmon_burst burst;
  bit far[int];
  real window;
  int window_edge;
  if (!$value$plusargs("bursts=%d", count)) count = 96;
  if (!$value$plusargs("outside_percent=%d", outside_percent)) outside_percent = 0;
  if (!$value$plusargs("far_percent=%d", far_percent)) far_percent = 0;
  if (!$value$plusargs("short=%d", short_burst)) short_burst = 0;
  if (!$value$plusargs("window=%f", window)) window = 8.2;
  if (!$value$plusargs("edge=%d", window_edge)) window_edge = 0;
  $display(
      "INFO acquisition, %0d bursts at Es/N0 %0.1f dB, %0d%% 10.5 to 16 and %0d%% 16 to 20 symbols off",
      count, esn0_db, outside_percent, far_percent);
  start(176, 2);

  // Draw the far range only when asked, so that the other runs keep their random sequence
  for (int index = 0; index < count; index++) begin
    far[index] = 1'b0;
    if ($urandom % 100 < outside_percent) begin
      timing_offset = 10.5 + ($urandom % 5501) / 1000.0;
      if ($urandom % 2) timing_offset = -timing_offset;
    end else if (far_percent > 0 && $urandom % 100 < far_percent) begin
      timing_offset = 16.0 + (1 + $urandom % 4000) / 1000.0;
      if ($urandom % 2) timing_offset = -timing_offset;
      far[index] = 1'b1;
    end else if (window_edge) begin
      timing_offset = 7.5 + ($urandom % 126) / 1000.0;
      if ($urandom % 2) timing_offset = -timing_offset;
    end else begin
      do begin
        whole = int'($urandom % 17) - 8;
        if ($urandom % 2) fraction = ($urandom % 1000) / 1000.0 - 0.5;
        else fraction = (($urandom % 2) ? 1.0 : -1.0) * (0.44 + ($urandom % 600) / 10000.0);
        timing_offset = whole + fraction;
      end while (timing_offset > window || timing_offset < -window);
    end
    burst = plan(
        ALL_SLOTS[index%8],
        rates[index%8],
        BMCD_TYPE_ACQ,
        64 + $urandom % 65,
        index / 8,
        timing_offset
    );
    if (index == 5 && short_burst) burst.length = 60;
    burst.expect_cause   = BMCD_CAUSE_NONE;
    burst.expect_outside = (burst.length < 64 || timing_offset > 8.3 || timing_offset < -8.3);

    // Far outside the burst may also be flagged for want of signal in one half
    if (timing_offset > 10.0 || timing_offset < -10.0) begin
      burst.expect_cause   = -1;
      burst.expect_outside = 1;
    end
  end
  play();
  check_outcomes();
  check_counters();

  // Whole symbol right when offset plus fraction lies within a quarter symbol of the set offset
  window_count = 0;
  window_right = 0;
  outside_count = 0;
  outside_flag_count = 0;
  far_count = 0;
  far_flag_count = 0;
  far_missed = 0;
  outside_faint = 0;
  window_ratio_min = 1.0e9;
  outside_ratio_max = 0.0;
  square_sum = 0.0;
  end_peaks = 0;
  end_moves = 0;
  foreach (bursts[b]) begin
    if (bursts[b].seen == null) continue;
    ratio = word_ratio(bursts[b].seen, bursts[b].length);

    // Check the offset range and count peaks on the window edge
    if (bursts[b].seen.offset < -8 || bursts[b].seen.offset > 8)
      error($sformatf("offset %0d beyond the window for %s", bursts[b].seen.offset,
                      bursts[b].describe()));
    if (!bursts[b].seen.outside && bursts[b].seen.cause == BMCD_CAUSE_NONE &&
        (bursts[b].seen.peak == 2 || bursts[b].seen.peak == 18)) begin
      end_peaks++;
      if (bursts[b].seen.offset != bursts[b].seen.peak - 10) end_moves++;
    end
    if (bursts[b].timing_offset > 16.0 || bursts[b].timing_offset < -16.0) begin
      far_count++;
      if (bursts[b].seen.outside) far_flag_count++;
      if (bursts[b].seen.cause == BMCD_CAUSE_NO_SIGNAL) far_missed++;
      continue;
    end
    if (bursts[b].expect_outside && bursts[b].seen.cause == BMCD_CAUSE_NO_SIGNAL) outside_faint++;
    if (bursts[b].expect_outside) begin
      outside_count++;
      if (bursts[b].seen.outside) outside_flag_count++;
      if (bursts[b].length >= 64 && ratio > outside_ratio_max) outside_ratio_max = ratio;
      continue;
    end
    if (ratio < window_ratio_min) window_ratio_min = ratio;
    window_count++;
    deviation = bursts[b].seen.offset + bursts[b].seen.fraction / 65536.0 -
      bursts[b].timing_offset;
    if (!bursts[b].seen.outside && deviation < 0.25 && deviation > -0.25) begin
      window_right++;
      square_sum += deviation * deviation;
    end else begin
      error($sformatf(
            "acquisition offset %0d fraction %0d outside %0d for %s",
            bursts[b].seen.offset,
            bursts[b].seen.fraction,
            bursts[b].seen.outside,
            bursts[b].describe()
            ));
    end
  end
  $display("MEASURE tmon_acq_whole_symbol_right %0d of %0d", window_right, window_count);
  $display("MEASURE tmon_acq_outside_flagged %0d of %0d", outside_flag_count, outside_count);
  $display("MEASURE tmon_acq_outside_no_signal %0d", outside_faint);
  if (window_count > 0) $display("MEASURE tmon_acq_window_ratio_min %0.2f", window_ratio_min);
  if (outside_count > 0) $display("MEASURE tmon_acq_outside_ratio_max %0.2f", outside_ratio_max);
  if (far_percent > 0) begin
    $display("MEASURE tmon_acq_far_flagged %0d of %0d", far_flag_count, far_count);
    $display("MEASURE tmon_acq_far_no_signal %0d of %0d", far_missed, far_count);
  end
  $display("MEASURE tmon_acq_edge_peaks %0d", end_peaks);
  $display("MEASURE tmon_acq_edge_inward_moves %0d", end_moves);
  if (window_right > 0)
    $display(
        "MEASURE tmon_acq_timing_rms_percent %0.3f", 100.0 * $sqrt(square_sum / window_right)
    );
  if (window_count == 0 || outside_count == 0 && outside_percent > 0 ||
      far_count == 0 && far_percent > 0)
    error("acquisition run without the planned kinds of burst");
endtask

// Eight busy contexts, two contexts in one slot, flagged and data markers
task automatic test_contexts();
  bmcd_tmon_burst burst;
  int kinds[2] = '{BMCD_TYPE_SYNC, BMCD_TYPE_ACQ};
  gap_percent = 0;
  $display("INFO contexts, rate 0, markers in lock-step on both lanes");
  start(40, 8);

  // Eight bursts, then a ninth and tenth marker in the same unit
  foreach (ALL_SLOTS[index]) begin
    burst = plan(ALL_SLOTS[index], 0, kinds[index%2], 128, 0, 0.02 * index - 0.07);
    burst.expect_cause = BMCD_CAUSE_NONE;
  end
  burst = plan(31, 0, BMCD_TYPE_ACQ, 96, 0, 0.1);
  burst.expect_cause = BMCD_CAUSE_NO_MONITOR;
  burst = plan(52, 0, BMCD_TYPE_SYNC, 128, 0, -0.1);
  burst.expect_cause = BMCD_CAUSE_NONE;

  // Slot 52 comes before slot 63 in lane 1, so slot 63 finds no context
  by_key[bursts[7].key()].expect_cause = BMCD_CAUSE_NO_MONITOR;

  // Full time slots, so the next markers arrive while these contexts are open
  foreach (LANE0_SLOTS[index]) begin
    if (index >= 2) continue;
    burst = plan(LANE0_SLOTS[index], 0, BMCD_TYPE_SYNC, 160, 1, 0.03);
    burst.expect_cause = BMCD_CAUSE_NONE;
    burst = plan(LANE1_SLOTS[index], 0, BMCD_TYPE_SYNC, 160, 1, -0.03);
    burst.expect_cause = BMCD_CAUSE_NONE;
  end
  foreach (LANE0_SLOTS[index]) begin
    if (index >= 2) continue;
    burst = plan(LANE0_SLOTS[index], 0, BMCD_TYPE_ACQ, 128, 2, 1.3);
    burst.expect_cause = BMCD_CAUSE_NONE;
    burst = plan(LANE1_SLOTS[index], 0, BMCD_TYPE_SYNC, 128, 2, 0.25);
    burst.expect_cause = BMCD_CAUSE_NONE;
  end
  burst = plan(17, 0, BMCD_TYPE_ACQ, 128, 2, -2.2);
  burst.expect_cause = BMCD_CAUSE_NO_MONITOR;

  // Flagged markers and a data marker
  burst = plan(3, 0, BMCD_TYPE_SYNC, 128, 3, 0.0);
  burst.flags[BMCD_FLAG_ERASE] = 1'b1;
  burst.expect_cause = BMCD_CAUSE_PLAN_ERROR;
  burst = plan(9, 0, BMCD_TYPE_SYNC, 128, 3, 0.0);
  burst.flags[BMCD_FLAG_RELOCK] = 1'b1;
  burst.expect_cause = NO_BEAT;
  burst = plan(32, 0, BMCD_TYPE_ACQ, 128, 3, 0.0);
  burst.flags[BMCD_FLAG_PLAN_ERROR] = 1'b1;
  burst.flags[BMCD_FLAG_RELOCK] = 1'b1;
  burst.expect_cause = BMCD_CAUSE_PLAN_ERROR;
  burst = plan(40, 0, BMCD_TYPE_SYNC, 128, 3, 0.0);
  burst.flags[BMCD_FLAG_RELOCK] = 1'b1;
  burst.flags[BMCD_FLAG_ERASE] = 1'b1;
  burst.expect_cause = BMCD_CAUSE_RELOCK;
  burst = plan(17, 0, BMCD_TYPE_SYNC, 128, 3, 0.0);
  burst.flags[BMCD_FLAG_COEF_ERROR] = 1'b1;
  burst.expect_cause = BMCD_CAUSE_NONE;
  burst = plan(30, 0, BMCD_TYPE_DATA, 128, 3, 0.0);
  burst = plan(51, 0, BMCD_TYPE_EMPTY, 128, 3, 0.0);

  // Recovery on every slot
  foreach (ALL_SLOTS[index]) begin
    burst = plan(ALL_SLOTS[index], 0, kinds[(index+1)%2], 128, 4, 0.4 - 0.1 * index);
    burst.expect_cause = BMCD_CAUSE_NONE;
  end
  play();
  check_outcomes();
  check_counters();
  $display("MEASURE tmon_no_monitor_misses %0d", vif.stat_no_monitor);
  if (model.no_monitor != 3)
    error($sformatf("%0d no-monitor misses, stated 3", model.no_monitor));
endtask

// Empty carriers with and without noise among measured bursts
task automatic test_no_signal();
  bmcd_tmon_burst burst;
  $display("INFO no signal, rate 1");
  start(72, 4);
  for (int time_slot = 0; time_slot < 2; time_slot++) begin
    foreach (ALL_SLOTS[index]) begin
      burst = plan(
          ALL_SLOTS[index],
          1,
          (index % 4 == 3) ? BMCD_TYPE_ACQ : BMCD_TYPE_SYNC,
          128,
          time_slot,
          0.1 * index - 0.35
      );
      burst.expect_cause = BMCD_CAUSE_NONE;
      if ((index == 0 || index == 2 || index == 4) && time_slot == 0 ||
        (index == 2 || index == 3) && time_slot == 1) begin
        burst.level = 0.0;
        burst.expect_cause = BMCD_CAUSE_NO_SIGNAL;
        burst.expect_outside = (index == 3);
      end
    end
  end

  // Slot 17 carries nothing at all, the others noise
  streams[17].noise_rms = 0.0;
  play();
  check_outcomes();
  check_counters();
  $display("MEASURE tmon_no_signal_misses %0d", vif.stat_no_signal);
  if (model.no_signal != 5) error($sformatf("%0d no-signal misses, stated 5", model.no_signal));
  if (model.outside != 1) error($sformatf("%0d bursts flagged outside, stated 1", model.outside));

  // Clear every counter
  vif.stat_clear = '1;
  idle(2);
  model.measured = 0;
  model.no_signal = 0;
  model.outside = 0;
  model.no_monitor = 0;
  check_counters();
endtask

// Reset with open contexts and a queued miss, then traffic from the first cycle
task automatic test_reset();
  bmcd_tmon_burst burst;
  int kinds[2] = '{BMCD_TYPE_SYNC, BMCD_TYPE_ACQ};
  gap_percent = 0;
  $display("INFO reset in mid-traffic, rate 0");
  start(40, 4);
  for (int time_slot = 0; time_slot < 3; time_slot++)
    foreach (ALL_SLOTS[index])
      void'(plan(
          ALL_SLOTS[index],
          0,
          kinds[(index+time_slot)%2],
          128,
          time_slot,
          ($urandom % 1000) / 1000.0 - 0.5
      ));
  burst   = plan(31, 0, BMCD_TYPE_ACQ, 128, 1, 0.0);
  cut_key = burst.key();
  play();
  if (stop_cycle < 0) $fatal(1, "reset: the cut marker never left");
  $display("INFO reset at cycle %0d with %0d open contexts, %0d beats so far", cycle,
           model.open_contexts(), beats);
  if (model.open_contexts() != 8) error("reset: contexts not all open at the cut");
  stop_cycle = -1;
  cut_key = -1;
  clear_segment();
  by_key.delete();
  reset_dut(8);

  // Bursts again, with markers on both lanes in the first cycle after reset
  frame0 = 100;
  for (int time_slot = 0; time_slot < 3; time_slot++) begin
    foreach (ALL_SLOTS[index]) begin
      burst = plan(
          ALL_SLOTS[index],
          0,
          kinds[(index+time_slot+1)%2],
          128,
          time_slot,
          ($urandom % 1000) / 1000.0 - 0.5
      );
      burst.expect_cause = BMCD_CAUSE_NONE;
      burst.expect_outside = 0;
    end
  end
  play();
  check_outcomes();
  check_counters();
endtask

// Acquisition bursts at set offsets around the window edge and beyond, both signs
task automatic test_acquisition_grid();
  real offsets[9] = '{7.5, 8.0, 8.5, 9.0, 10.0, 10.5, 12.0, 16.0, 20.0};
  int rates[8] = '{0, 1, 2, 0, 1, 2, 0, 1};
  int repeats;
  int index;
  int total[string];
  int good[string];
  string label;
  real deviation;
  bmcd_tmon_burst burst;
  if (!$value$plusargs("repeats=%d", repeats)) repeats = 4;
  $display("INFO acquisition grid, %0d bursts per offset and sign at Es/N0 %0.1f dB", repeats,
           esn0_db);
  start(176, 2);

  // Inside the window the burst is measured, beyond it flagged with any cause
  index = 0;
  foreach (offsets[step]) begin
    for (int sign = 1; sign >= -1; sign -= 2) begin
      for (int copy = 0; copy < repeats; copy++) begin
        burst = plan(
            ALL_SLOTS[index%8],
            rates[index%8],
            BMCD_TYPE_ACQ,
            64 + $urandom % 65,
            index / 8,
            sign * offsets[step]
        );
        burst.expect_cause   = (offsets[step] <= 8.0) ? BMCD_CAUSE_NONE : -1;
        burst.expect_outside = (offsets[step] <= 8.0) ? 0 : 1;
        index++;
      end
    end
  end
  play();
  check_outcomes();
  check_counters();

  // Tally each offset, and check the whole symbol of every burst inside
  foreach (bursts[b]) begin
    if (bursts[b].seen == null) continue;
    label = $sformatf("%0.1f", bursts[b].timing_offset);
    if (!total.exists(label)) begin
      total[label] = 0;
      good[label]  = 0;
    end
    total[label]++;
    if (bursts[b].expect_outside == 1) begin
      if (bursts[b].seen.outside) good[label]++;
      continue;
    end
    deviation = bursts[b].seen.offset + bursts[b].seen.fraction / 65536.0 -
        bursts[b].timing_offset;
    if (!bursts[b].seen.outside && deviation < 0.25 && deviation > -0.25) good[label]++;
    else
      error($sformatf(
            "offset %0d fraction %0d outside %0d for %s",
            bursts[b].seen.offset,
            bursts[b].seen.fraction,
            bursts[b].seen.outside,
            bursts[b].describe()
            ));
  end
  foreach (total[key]) begin
    if (key.atoreal() > 8.0 || key.atoreal() < -8.0)
      $display("MEASURE tmon_acq_grid %s symbols: flagged %0d of %0d", key, good[key], total[key]);
    else
      $display("MEASURE tmon_acq_grid %s symbols: right whole symbol %0d of %0d", key, good[key],
               total[key]);
  end
  if (bursts.size() != 2 * repeats * 9) error("grid run without every burst");
endtask

// Re-lock with eight open contexts, abort markers and an erased burst in every slot
task automatic test_relock();
  int late_slots[2] = '{5, 37};
  bmcd_tmon_burst opened[$];
  bmcd_tmon_burst erased[$];
  bmcd_tmon_burst burst;
  bmcd_tmon_beat_t lane_beats[2];
  int depth_max;
  int waited;
  bit [BMCD_DESC_FLAGS_W-1:0] flags;
  gap_percent = 0;
  depth_max = 0;
  $display("INFO re-lock with 8 open contexts, then 64 erased markers at two per cycle");
  start(40, 8);

  // Open eight contexts, one marker per lane every 8 cycles
  foreach (ALL_SLOTS[index]) begin
    burst = plan(ALL_SLOTS[index], 0, BMCD_TYPE_SYNC, 128, 0, 0.0);
    burst.expect_cause = BMCD_CAUSE_RELOCK;
    opened.push_back(burst);
  end
  for (int index = 0; index < 4; index++) begin
    for (int lane = 0; lane < 2; lane++) lane_beats[lane] = marker_beat(opened[4*lane+index]);
    tick(lane_beats);
    idle(7);
  end
  idle(20);
  if (model.open_contexts() != 8) error("re-lock: eight contexts not open");

  // Re-lock, then two bursts open after it
  vif.frame_relock = 1'b1;
  model.relock(cycle);
  idle(1);
  vif.frame_relock = 1'b0;
  idle(60);
  if (model.busy() != 0) error("re-lock: contexts not freed");
  foreach (late_slots[lane]) begin
    burst = plan(late_slots[lane], 0, BMCD_TYPE_SYNC, 128, 0, 0.0);
    burst.expect_cause = BMCD_CAUSE_RELOCK;
    opened.push_back(burst);
    lane_beats[lane] = marker_beat(burst);
  end
  tick(lane_beats);
  idle(8);

  // Abort markers for all ten, of which only the two opened late still hold a context
  for (int index = 0; index < 5; index++) begin
    for (int lane = 0; lane < 2; lane++) begin
      burst = (index < 4) ? opened[4*lane+index] : opened[8+lane];
      flags = burst.flags;
      burst.flags[BMCD_FLAG_RELOCK] = 1'b1;
      lane_beats[lane] = marker_beat(burst);
      burst.flags = flags;
    end
    tick(lane_beats);
  end

  // Erased synchronization markers in every slot, both lanes in every cycle
  for (int slot = 0; slot < 64; slot++) begin
    burst = plan(slot, 0, BMCD_TYPE_SYNC, 128, 1, 0.0);
    burst.flags[BMCD_FLAG_RELOCK] = 1'b1;
    burst.flags[BMCD_FLAG_ERASE] = 1'b1;
    burst.expect_cause = BMCD_CAUSE_RELOCK;
    erased.push_back(burst);
  end
  for (int index = 0; index < 32; index++) begin
    for (int lane = 0; lane < 2; lane++) lane_beats[lane] = marker_beat(erased[32*lane+index]);
    tick(lane_beats);
    if (vif.miss_depth > depth_max) depth_max = vif.miss_depth;
  end

  // Wait for every beat
  waited = 0;
  while (model.expected.size() > 0 && waited < 4000) begin
    idle(1);
    if (vif.miss_depth > depth_max) depth_max = vif.miss_depth;
    waited++;
  end
  idle(600);
  foreach (model.expected[key]) error($sformatf("no beat for %s", model.expected[key].show()));
  check_outcomes();
  check_counters();
  $display("MEASURE tmon_relock_beats %0d for %0d bursts", beats, opened.size() + erased.size());
  $display("MEASURE tmon_relock_miss_queue_max %0d of 64", depth_max);
  $display("MEASURE tmon_relock_drain_cycles %0d", waited);
  if (beats != opened.size() + erased.size())
    error($sformatf("%0d beats for %0d bursts", beats, opened.size() + erased.size()));
  if (erased.size() != 64) error("re-lock: not every slot erased");
endtask

// Contexts whose slot stops after the opening marker
task automatic test_stopped();
  bmcd_tmon_burst opened[2];
  bmcd_tmon_beat_t lane_beats[2];
  longint close_cycle;
  int acquisition;
  int lengths[2] = '{128, 128};
  string kind_name;
  gap_percent = 0;
  if (!$value$plusargs("acquisition=%d", acquisition)) acquisition = 0;

  // A short acquisition burst on lane 0 gets a relock beat without the outside flag
  kind_name = "synchronization";
  if (acquisition) begin
    lengths   = '{60, 96};
    kind_name = "acquisition";
  end
  $display("INFO two %s markers, then no beat of either slot for 1,200 cycles", kind_name);
  start(40, 8);

  // Open one context per lane
  foreach (lane_beats[lane]) begin
    opened[lane] = plan(ALL_SLOTS[4*lane], 0, acquisition ? BMCD_TYPE_ACQ : BMCD_TYPE_SYNC,
                        lengths[lane], 0, 0.0);
    opened[lane].expect_cause = BMCD_CAUSE_RELOCK;
    opened[lane].expect_outside = 0;
    lane_beats[lane] = marker_beat(opened[lane]);
  end
  tick(lane_beats);
  close_cycle = cycle + bmcd_mon_model::TIME_OUT;
  if (model.open_contexts() != 2) error("stopped: two contexts not open");

  // Wait past the time-out with both streams stopped
  idle(1200);
  foreach (model.expected[key]) error($sformatf("no beat for %s", model.expected[key].show()));
  if (model.busy() != 0) error($sformatf("stopped: %0d contexts still held", model.busy()));
  check_outcomes();
  check_counters();

  // Check that each empty job left after the close, context 0 first
  if (opened[0].seen != null && opened[1].seen != null) begin
    $display("INFO time-out beats at cycles %0d and %0d, close at cycle %0d", opened[0].seen.cycle,
             opened[1].seen.cycle, close_cycle);
    if (opened[0].seen.cycle < close_cycle + 21)
      error($sformatf("stopped: beat %0d cycles after the close, before its empty job",
                      opened[0].seen.cycle - close_cycle));
    if (opened[1].seen.cycle <= opened[0].seen.cycle)
      error("stopped: context 1 left before context 0");
  end
endtask

// Zero sample of a burst at half-symbol position n, rate 0
function bmcd_tmon_beat_t zero_sample(bmcd_tmon_burst burst, int n);
  bmcd_tmon_beat_t beat;
  beat = idle_beat();
  beat.valid = 1'b1;
  beat.marker = 1'b0;
  beat.slot = burst.slot;
  beat.tag = tag_of(burst.origin + n);
  beat.rate = 0;
  beat.on_time = (n % 2 == 0);
  beat.data = '0;
  beat.desc = '0;
  return beat;
endfunction

// Context whose slot pauses up to the time-out, then closes on its last sample
task automatic test_paused();
  bmcd_tmon_burst burst;
  bmcd_tmon_burst data_burst;
  bmcd_tmon_beat_t lane_beats[2];
  bmcd_tmon_beat_t restart[3];
  int gaps[3] = '{1000, 1024, 1000};
  gap_percent = 0;
  void'($value$plusargs("gap=%d", gaps[1]));
  $display("INFO one context, beats of its slot after gaps of %0d, %0d and %0d cycles", gaps[0],
           gaps[1], gaps[2]);
  start(40, 8);
  burst = plan(ALL_SLOTS[0], 0, BMCD_TYPE_SYNC, 128, 0, 0.0);
  burst.expect_cause = BMCD_CAUSE_NO_SIGNAL;
  data_burst = plan(ALL_SLOTS[0], 0, BMCD_TYPE_DATA, 128, 1, 0.0);

  // A data marker, a sample inside the region and the closing sample
  restart[0] = marker_beat(data_burst);
  restart[1] = zero_sample(burst, 1);
  restart[2] = zero_sample(burst, 2 * burst.length - 1);

  // Open the context on lane 0
  lane_beats[0] = marker_beat(burst);
  lane_beats[1] = idle_beat();
  tick(lane_beats);

  // Send each beat after its gap, counted from the previous beat
  foreach (gaps[index]) begin
    idle(gaps[index] - 1);
    if (model.open_contexts() != 1)
      error($sformatf("paused: context closed before beat %0d", index));
    lane_beats[0] = restart[index];
    tick(lane_beats);
    $display("INFO paused: beat %0d at cycle %0d after %0d cycles", index, cycle, gaps[index]);
  end

  // Wait for the result
  idle(600);
  foreach (model.expected[key]) error($sformatf("no beat for %s", model.expected[key].show()));
  if (model.busy() != 0) error($sformatf("paused: %0d contexts still held", model.busy()));
  check_outcomes();
  check_counters();
endtask
