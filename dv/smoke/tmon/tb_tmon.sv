// Timing monitor smoke bench

`timescale 1ns / 1ps

module tb_tmon;

  `include "bmcd_defs.vh"

  localparam int DESC_W = BMCD_DESC_W;
  localparam real PI = 3.14159265358979;
  localparam int UNIQUE_WORD = 32'h2D766F08;
  localparam int REACH = 10;
  localparam int CANDIDATES = 2 * REACH + 1;
  localparam int WATCHDOG = 20_000_000;
  localparam int FRAME_TICKS = 6000;

  bit clk = 0;
  bit rst_n = 0;
  always #1 clk = ~clk;

  // Lanes
  logic                      s_valid         [2];
  logic                      s_marker        [2];
  logic [               5:0] s_slot          [2];
  logic [              25:0] s_tag           [2];
  logic [               1:0] s_rate          [2];
  logic                      s_on_time       [2];
  logic [              31:0] s_data          [2];
  logic [        DESC_W-1:0] s_desc          [2];
  logic                      relock;
  logic [              15:0] signal_level;
  logic [               5:0] uw_threshold;

  wire                       m_valid;
  wire  [               1:0] m_type;
  wire  [               2:0] m_cause;
  wire                       m_outside;
  wire  [              11:0] m_terminal;
  wire  [               7:0] m_frame;
  wire  [               5:0] m_slot;
  wire  [               4:0] m_time_slot;
  wire  [               4:0] m_offset;
  wire  [              15:0] m_fraction;
  wire  [              15:0] m_frequency;
  wire  [              31:0] stat_measured;
  wire  [              31:0] stat_no_monitor;
  wire  [              31:0] stat_no_signal;
  wire  [              31:0] stat_outside;
  wire  [              31:0] stat_lost;

  // Frame lengths, odd frames of odd_length ticks when it is set
  int                        odd_length = 0;
  logic [BMCD_LENGTHS_W-1:0] frame_lengths;

  function automatic int frame_length(int frame);
    return (odd_length != 0 && frame % 2 == 1) ? odd_length : FRAME_TICKS;
  endfunction

  always @(posedge clk) begin
    for (int entry = 0; entry < BMCD_LENGTH_FRAMES; entry++) begin
      frame_lengths[entry*BMCD_TICK_W+:BMCD_TICK_W] <= BMCD_TICK_W'(frame_length(entry));
    end
  end

  bmcd_tmon dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s0_valid             (s_valid[0]),
      .s0_marker            (s_marker[0]),
      .s0_slot              (s_slot[0]),
      .s0_tag               (s_tag[0]),
      .s0_rate              (s_rate[0]),
      .s0_on_time           (s_on_time[0]),
      .s0_data              (s_data[0]),
      .s0_saturated         (1'b0),
      .s0_coef_error        (1'b0),
      .s0_desc              (s_desc[0]),
      .s1_valid             (s_valid[1]),
      .s1_marker            (s_marker[1]),
      .s1_slot              (s_slot[1]),
      .s1_tag               (s_tag[1]),
      .s1_rate              (s_rate[1]),
      .s1_on_time           (s_on_time[1]),
      .s1_data              (s_data[1]),
      .s1_saturated         (1'b0),
      .s1_coef_error        (1'b0),
      .s1_desc              (s_desc[1]),
      .frame_relock         (relock),
      .frame_lengths        (frame_lengths),
      .cfg_signal_level     (signal_level),
      .cfg_uw_threshold     (uw_threshold),
      .m_meas_valid         (m_valid),
      .m_meas_type          (m_type),
      .m_meas_cause         (m_cause),
      .m_meas_outside       (m_outside),
      .m_meas_terminal      (m_terminal),
      .m_meas_frame         (m_frame),
      .m_meas_slot          (m_slot),
      .m_meas_time_slot     (m_time_slot),
      .m_meas_offset        (m_offset),
      .m_meas_fraction      (m_fraction),
      .m_meas_frequency     (m_frequency),
      .stat_clear_measured  (1'b0),
      .stat_clear_no_monitor(1'b0),
      .stat_clear_no_signal (1'b0),
      .stat_clear_outside   (1'b0),
      .stat_clear_lost      (1'b0),
      .stat_measured        (stat_measured),
      .stat_no_monitor      (stat_no_monitor),
      .stat_no_signal       (stat_no_signal),
      .stat_outside         (stat_outside),
      .stat_lost            (stat_lost)
  );

  // One lane beat as post sends it
  typedef struct {
    bit marker;
    int slot;
    logic [25:0] tag;
    int rate;
    bit on_time;
    int i;
    int q;
    logic [DESC_W-1:0] desc;
  } beat_t;

  // One burst, its samples and what the model expects
  class burst_c;
    int id;
    int slot;
    int kind;
    int len;
    int rate;
    int frame;
    int start;
    int terminal;
    int time_slot;
    int flags;
    real timing;
    real amplitude;
    real phase;
    real frequency;
    real sigma;
    int position[$];
    int sample_i[$];
    int sample_q[$];
    beat_t beats[$];
    int cursor;
    bit expect_valid;
    int expect_cause;
    bit expect_outside;
    int expect_offset;
    int expect_fraction;
    int expect_frequency;
    bit seen;
  endclass

  burst_c bursts[$];
  burst_c lane_bursts[2][$];
  int beats_seen;
  int failures;
  int beyond_flagged;

  // Random numbers
  function automatic real uniform();
    return (real'($urandom) + 0.5) / 4294967296.0;
  endfunction

  function automatic real gauss();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * PI * uniform());
  endfunction

  // Raised-cosine pulse, roll-off 0.25
  function automatic real pulse(real t);
    real sinc_value;
    real denominator;
    if (t > -1e-9 && t < 1e-9) return 1.0;
    sinc_value  = $sin(PI * t) / (PI * t);
    denominator = 1.0 - (0.5 * t) * (0.5 * t);
    if (denominator < 1e-9 && denominator > -1e-9) return sinc_value * PI / 4.0;
    return sinc_value * $cos(PI * 0.25 * t) / denominator;
  endfunction

  function automatic int symbol_sign(burst_c burst, int k);
    if (k < 0 || k >= burst.len) return 0;
    if (burst.kind == BMCD_TYPE_ACQ && k >= burst.len - 32)
      return UNIQUE_WORD[k-(burst.len-32)] ? -1 : 1;
    return (k % 2 == 0) ? 1 : -1;
  endfunction

  function automatic int clip16(real value);
    longint rounded = longint'($floor(value + 0.5));
    if (rounded > 32767) return 32767;
    if (rounded < -32768) return -32768;
    return int'(rounded);
  endfunction

  // Make the samples of a burst from 8 symbols ahead to its closing point
  function automatic void make_samples(burst_c burst);
    int last = (burst.kind == BMCD_TYPE_ACQ) ? 2 * burst.len + 16 : 2 * burst.len + 1;
    for (int n = -16; n <= last; n++) begin
      real t = n / 2.0;
      real value = 0.0;
      real angle = burst.phase + 2.0 * PI * burst.frequency * t;
      int  first = int'($floor(t - burst.timing)) - 9;
      for (int k = first; k <= first + 19; k++) begin
        int sign = symbol_sign(burst, k);
        if (sign != 0) value += sign * burst.amplitude * pulse(t - k - burst.timing);
      end
      burst.position.push_back(n);
      burst.sample_i.push_back(clip16(value * $cos(angle) + burst.sigma * gauss()));
      burst.sample_q.push_back(clip16(value * $sin(angle) + burst.sigma * gauss()));
    end
  endfunction

  function automatic logic [DESC_W-1:0] make_desc(burst_c burst);
    logic [DESC_W-1:0] desc = '0;
    desc[BMCD_DESC_TYPE_LSB+:BMCD_TYPE_W] = burst.kind[1:0];
    desc[BMCD_DESC_RATE_LSB+:BMCD_RATE_W] = burst.rate[1:0];
    desc[BMCD_DESC_LEN_LSB+:BMCD_LEN_W] = burst.len[8:0];
    desc[BMCD_DESC_TERMINAL_LSB+:BMCD_TERMINAL_W] = burst.terminal[11:0];
    desc[BMCD_DESC_SLOT_LSB+:BMCD_SLOT_W] = burst.slot[5:0];
    desc[BMCD_DESC_TS_LSB+:BMCD_TS_W] = burst.time_slot[4:0];
    desc[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W] = burst.frame[7:0];
    desc[BMCD_DESC_START_LSB+:BMCD_TICK_W] = burst.start[17:0];
    desc[BMCD_DESC_FLAGS_LSB+:BMCD_DESC_FLAGS_W] = burst.flags[3:0];
    return desc;
  endfunction

  // Tag of a sample at half-symbol position n, across the frame edge
  function automatic logic [25:0] make_tag(burst_c burst, int n);
    int tick = burst.start + n * (1 << burst.rate);
    int frame = burst.frame;
    if (tick < 0) begin
      tick += frame_length(frame - 1);
      frame -= 1;
    end else if (tick >= frame_length(frame)) begin
      tick -= frame_length(frame);
      frame += 1;
    end
    return {frame[7:0], tick[17:0]};
  endfunction

  function automatic void make_beats(burst_c burst);
    beat_t beat;
    beat.marker = 1;
    beat.slot = burst.slot;
    beat.tag = {burst.frame[7:0], burst.start[17:0]};
    beat.rate = burst.rate;
    beat.on_time = 0;
    beat.i = 0;
    beat.q = 0;
    beat.desc = make_desc(burst);
    burst.beats.push_back(beat);
    for (int index = 0; index < burst.position.size(); index++) begin
      beat.marker = 0;
      beat.tag = make_tag(burst, burst.position[index]);
      beat.on_time = (burst.position[index] % 2 == 0);
      beat.i = burst.sample_i[index];
      beat.q = burst.sample_q[index];
      beat.desc = '0;
      burst.beats.push_back(beat);
    end
  endfunction

  // Reference CORDIC and results, written from the monitor description
  int angle_step[14] = '{8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};

  function automatic void cordic(input longint x0, input longint y0, output int angle,
                                 output longint magnitude);
    longint x, y, z, next_x, next_y;
    if (x0 < 0) begin
      x = -x0;
      y = -y0;
      z = 32768;
    end else begin
      x = x0;
      y = y0;
      z = 0;
    end
    for (int i = 0; i < 14; i++) begin
      if (y >= 0) begin
        next_x = x + (y >>> i);
        next_y = y - (x >>> i);
        z = z + angle_step[i];
      end else begin
        next_x = x - (y >>> i);
        next_y = y + (x >>> i);
        z = z - angle_step[i];
      end
      x = next_x;
      y = next_y;
    end
    angle = int'(z & 65535);
    magnitude = x;
  endfunction

  function automatic int wrap16(longint value);
    longint low = value & 65535;
    return int'(low >= 32768 ? low - 65536 : low);
  endfunction

  function automatic void model(burst_c burst);
    longint e_i[2], e_q[2], o_i[2], o_q[2], c_i[CANDIDATES], c_q[CANDIDATES];
    longint p_x[3], p_y[3], q_x[3], q_y[3], level, magnitude, peak_magnitude[CANDIDATES];
    int p_angle[3], q_angle[3], low, measured, half, fraction, change, peak, offset;
    longint product, rounded, lower_neighbour, upper_neighbour, pair;
    bit beyond;
    bit acquisition = (burst.kind == BMCD_TYPE_ACQ);
    burst.expect_valid = 1;
    burst.expect_outside = 0;
    burst.expect_offset = 0;
    burst.expect_fraction = 0;
    burst.expect_frequency = 0;
    if (burst.flags != 0) begin
      burst.expect_cause = (burst.flags[BMCD_FLAG_PLAN_ERROR] || !burst.flags[BMCD_FLAG_RELOCK]) ?
          BMCD_CAUSE_PLAN_ERROR : BMCD_CAUSE_RELOCK;
      return;
    end
    if (acquisition && burst.len < 64) begin
      burst.expect_cause   = BMCD_CAUSE_NONE;
      burst.expect_outside = 1;
      return;
    end
    low = acquisition ? 16 : 0;
    measured = acquisition ? burst.len - 48 : burst.len;
    half = measured >> 1;
    foreach (e_i[h]) begin
      e_i[h] = 0;
      e_q[h] = 0;
      o_i[h] = 0;
      o_q[h] = 0;
    end
    foreach (c_i[c]) begin
      c_i[c] = 0;
      c_q[c] = 0;
    end
    foreach (burst.position[index]) begin
      int n = burst.position[index];
      int h = (n >= low + 2 * half) ? 1 : 0;
      int sign = (((n % 4) + 4) % 4 >= 2) ? -1 : 1;
      int j = n / 2 - (burst.len - 32 - REACH);
      if (n >= low && n < low + 2 * measured) begin
        if (n % 2 == 0) begin
          e_i[h] += sign * burst.sample_i[index];
          e_q[h] += sign * burst.sample_q[index];
        end else begin
          o_i[h] += sign * burst.sample_i[index];
          o_q[h] += sign * burst.sample_q[index];
        end
      end
      if (acquisition && n % 2 == 0 && n >= 0 && j >= 0 && j <= 31 + 2 * REACH) begin
        for (int c = 0; c < CANDIDATES; c++) begin
          if (j - c >= 0 && j - c <= 31) begin
            int word_sign = UNIQUE_WORD[j-c] ? -1 : 1;
            c_i[c] += word_sign * burst.sample_i[index];
            c_q[c] += word_sign * burst.sample_q[index];
          end
        end
      end
    end
    for (int h = 0; h < 3; h++) begin
      longint ei = (h == 2) ? e_i[0] + e_i[1] : e_i[h];
      longint eq = (h == 2) ? e_q[0] + e_q[1] : e_q[h];
      longint oi = (h == 2) ? o_i[0] + o_i[1] : o_i[h];
      longint oq = (h == 2) ? o_q[0] + o_q[1] : o_q[h];
      cordic(ei + oq, eq - oi, p_angle[h], p_x[h]);
      cordic(ei - oq, eq + oi, q_angle[h], q_x[h]);
    end
    level = p_x[2] + q_x[2];
    fraction = wrap16(q_angle[2] - p_angle[2]);
    change = wrap16((p_angle[1] + q_angle[1]) - (p_angle[0] + q_angle[0]));
    if (level < longint'(measured) * signal_level ||
        acquisition && (p_x[0] + q_x[0] < longint'(half) * signal_level ||
        p_x[1] + q_x[1] < longint'(measured - half) * signal_level)) begin
      burst.expect_cause   = BMCD_CAUSE_NO_SIGNAL;
      burst.expect_outside = acquisition;
      return;
    end
    burst.expect_cause = BMCD_CAUSE_NONE;
    if (measured >= 16) begin
      product = longint'(change) * ((131072 + measured) / (2 * measured));
      rounded = (product + 2048) >>> 12;
      if (rounded > 32767) rounded = 32767;
      if (rounded < -32768) rounded = -32768;
      burst.expect_frequency = int'(rounded);
    end
    burst.expect_fraction = fraction;
    if (acquisition) begin
      int dummy;
      peak = 0;
      for (int c = 0; c < CANDIDATES; c++) begin
        cordic(c_i[c], c_q[c], dummy, peak_magnitude[c]);
        if (peak_magnitude[c] > peak_magnitude[peak]) peak = c;
      end
      lower_neighbour = (peak == 0) ? 0 : peak_magnitude[peak-1];
      upper_neighbour = (peak == CANDIDATES - 1) ? 0 : peak_magnitude[peak+1];
      // Step towards the larger neighbour, then hold the timing within 8.25 symbols
      offset = peak - REACH;
      if (upper_neighbour > lower_neighbour && fraction < -24576) offset += 1;
      else if (upper_neighbour <= lower_neighbour && fraction > 24576) offset -= 1;
      beyond = offset > 8 || offset < -8 || offset == 8 && fraction > 16384 ||
          offset == -8 && fraction < -16384;
      if (beyond) beyond_flagged++;

      // Test the peak pair against the level of each half
      pair = peak_magnitude[peak] +
          ((upper_neighbour > lower_neighbour) ? upper_neighbour : lower_neighbour);
      if (pair * half < 2 * longint'(uw_threshold) * (p_x[0] + q_x[0]) ||
          pair * (measured - half) < 2 * longint'(uw_threshold) * (p_x[1] + q_x[1]) || beyond) begin
        burst.expect_outside   = 1;
        burst.expect_fraction  = 0;
        burst.expect_frequency = 0;
      end else begin
        burst.expect_offset = offset;
      end
    end
  endfunction

  // Drive the lanes, one block of 8 beats per burst in turn
  bit lanes_idle[2];
  bit hold_lane [2];

  task automatic drive_lane(int lane);
    int turn = 0;
    forever begin
      @(posedge clk);
      s_valid[lane]  <= 0;
      s_marker[lane] <= 0;
      lanes_idle[lane] = 1;
      if (lane_bursts[lane].size() == 0 || hold_lane[lane]) continue;
      lanes_idle[lane] = 0;
      if (turn >= lane_bursts[lane].size()) turn = 0;
      begin
        burst_c burst = lane_bursts[lane][turn];
        int count = (burst.cursor == 0) ? 1 : 8;
        for (int index = 0; index < count && burst.cursor < burst.beats.size(); index++) begin
          beat_t beat = burst.beats[burst.cursor];
          s_valid[lane] <= 1;
          s_marker[lane] <= beat.marker;
          s_slot[lane] <= beat.slot[5:0];
          s_tag[lane] <= beat.tag;
          s_rate[lane] <= beat.rate[1:0];
          s_on_time[lane] <= beat.on_time;
          s_data[lane] <= {beat.q[15:0], beat.i[15:0]};
          s_desc[lane] <= beat.desc;
          burst.cursor++;
          @(posedge clk);
          s_valid[lane]  <= 0;
          s_marker[lane] <= 0;
        end
        if (burst.cursor >= burst.beats.size()) lane_bursts[lane].delete(turn);
        else turn++;
      end
    end
  endtask

  // Check every beat against its burst
  always @(posedge clk) begin
    if (rst_n && m_valid) begin
      burst_c match;
      match = null;
      foreach (bursts[index]) begin
        if (!bursts[index].seen && bursts[index].slot == m_slot && bursts[index].frame[7:0] == m_frame &&
            bursts[index].time_slot == m_time_slot && bursts[index].terminal == m_terminal) begin
          match = bursts[index];
        end
      end
      beats_seen++;
      if (match == null) begin
        $display("ERROR unexpected beat slot %0d frame %0d terminal %0d", m_slot, m_frame,
                 m_terminal);
        failures++;
      end else begin
        match.seen = 1;
        if (m_type != match.kind[1:0] || m_cause != match.expect_cause[2:0] ||
            m_outside != match.expect_outside || $signed(
                m_offset
            ) != match.expect_offset || $signed(
                m_fraction
            ) != match.expect_fraction || $signed(
                m_frequency
            ) != match.expect_frequency) begin
          $display(
              "ERROR burst %0d: got type %0d cause %0d outside %0d offset %0d fraction %0d frequency %0d",
              match.id, m_type, m_cause, m_outside, $signed(m_offset), $signed(m_fraction),
              $signed(m_frequency));
          $display(
              "      expected type %0d cause %0d outside %0d offset %0d fraction %0d frequency %0d",
              match.kind, match.expect_cause, match.expect_outside, match.expect_offset,
              match.expect_fraction, match.expect_frequency);
          failures++;
        end
      end
    end
  end

  int next_id = 0;

  function automatic burst_c new_burst(int lane, int kind, int len, int rate, real timing,
                                       real esn0_db);
    burst_c burst = new();
    burst.id = next_id++;
    burst.kind = kind;
    burst.len = len;
    burst.rate = rate;
    burst.slot = lane * 32 + (burst.id % 32);
    burst.frame = 10 + burst.id / 8;
    burst.start = ((burst.id % 3) == 0) ? 0 : 8 * ($urandom_range(2, 300));

    // With frames of two lengths, end every third burst on its frame's last symbols
    if (odd_length != 0 && (burst.id % 3 == 1 || burst.start + len * (2 << rate) > frame_length(
            burst.frame
        )))
      burst.start = (frame_length(burst.frame) - len * (2 << rate)) / 8 * 8;
    burst.terminal = $urandom_range(0, 4095);
    burst.time_slot = burst.id % 32;
    burst.flags = 0;
    burst.timing = timing;
    burst.amplitude = 4000.0;
    burst.phase = 2.0 * PI * uniform();
    burst.frequency = (uniform() - 0.5) * 2e-3;
    burst.sigma = (esn0_db > 90.0) ? 0.0 :
        burst.amplitude / $sqrt(2.0 * $pow(10.0, esn0_db / 10.0));
    return burst;
  endfunction

  task automatic launch(burst_c batch[$]);
    foreach (batch[index]) begin
      make_samples(batch[index]);
      make_beats(batch[index]);
      model(batch[index]);
      bursts.push_back(batch[index]);
      lane_bursts[batch[index].slot/32].push_back(batch[index]);
    end
  endtask

  task automatic wait_all();
    int guard = 0;
    while (guard < 200000) begin
      bit pending = 0;
      foreach (bursts[index]) if (!bursts[index].seen) pending = 1;
      if (!pending && lane_bursts[0].size() == 0 && lane_bursts[1].size() == 0) break;
      @(posedge clk);
      guard++;
    end
    repeat (40) @(posedge clk);
  endtask

  // Timing error of a fraction against the truth, wrapped to half a symbol
  function automatic real timing_error(int fraction, real truth);
    real error = fraction / 65536.0 - truth;
    error -= $floor(error + 0.5);
    return error;
  endfunction

  task automatic run_sweep(int count, int rate);
    real sum_square = 0.0;
    real worst = 0.0;
    int  measured = 0;
    real bound = 1.0 / (2.0 * PI * 0.5 * $sqrt(2.0 * 128.0 * 10.0));
    for (int first = 0; first < count; first += 8) begin
      burst_c batch[$];
      for (int index = first; index < first + 8 && index < count; index++) begin
        real timing = -0.5 + (index + 0.5) / count;
        batch.push_back(new_burst(index % 2, BMCD_TYPE_SYNC, 128, rate, timing, 10.0));
      end
      launch(batch);
      wait_all();
      foreach (batch[index]) begin
        real error = timing_error(batch[index].expect_fraction, batch[index].timing);
        if (batch[index].expect_cause == BMCD_CAUSE_NONE) begin
          sum_square += error * error;
          measured++;
          if (error > worst || -error > worst) worst = error > 0 ? error : -error;
        end
      end
      $display("INFO sweep %0d of %0d bursts done, %0d beats", first + batch.size(), count,
               beats_seen);
    end
    $display(
        "MEASURE per-burst RMS timing error %.3f%% of a symbol over %0d bursts at Es/N0 10 dB (bound %.3f%%, limit 1%%)",
        100.0 * $sqrt(sum_square / measured), measured, 100.0 * bound);
    $display("MEASURE worst timing error %.3f%% of a symbol", 100.0 * worst);
    if (measured != count) begin
      $display("ERROR only %0d of %0d bursts measured", measured, count);
      failures++;
    end
    if ($sqrt(sum_square / measured) > 0.01) begin
      $display("ERROR RMS timing error above 1%% of a symbol");
      failures++;
    end

    // Noise-free bursts check bias and frequency
    begin
      burst_c batch[$];
      real worst_frequency = 0.0;
      for (int index = 0; index < 8; index++) begin
        batch.push_back(new_burst(index % 2, BMCD_TYPE_SYNC, 128, rate, -0.45 + 0.12 * index, 100.0
                        ));
      end
      launch(batch);
      wait_all();
      worst = 0.0;
      foreach (batch[index]) begin
        real error = timing_error(batch[index].expect_fraction, batch[index].timing);
        real frequency_error = batch[index].expect_frequency / 1048576.0 - batch[index].frequency;
        if (error < 0) error = -error;
        if (frequency_error < 0) frequency_error = -frequency_error;
        if (error > worst) worst = error;
        if (frequency_error > worst_frequency) worst_frequency = frequency_error;
      end
      $display("MEASURE noise-free timing error at most %.4f%% of a symbol", 100.0 * worst);
      $display("MEASURE noise-free frequency error at most %.2e cycle per symbol", worst_frequency);
      if (worst > 0.005 || worst_frequency > 2e-5) begin
        $display("ERROR noise-free error too large");
        failures++;
      end
    end
  endtask

  task automatic run_acquisition(int count, int far, int window_end, int rate);
    int right = 0;
    int in_window = 0;
    int flagged = 0;
    int outside = 0;
    int measured_before = stat_measured;
    int outside_before = stat_outside;
    int model_measured = 0;
    int model_outside = 0;
    for (int first = 0; first < count; first += 8) begin
      burst_c batch[$];
      for (int index = first; index < first + 8 && index < count; index++) begin
        int  whole = (index % 6 == 5) ? ((index % 4 < 2) ? 11 : -12) : $urandom_range(0, 16) - 8;
        real timing = whole + uniform() - 0.5;
        int  len = 128;

        // Place bursts at the window ends, with the fraction pointing out or in
        if (window_end != 0) begin
          len = $urandom_range(64, 128);
          timing = (index % 4 < 2) ? 7.5 + 0.125 * uniform() : 8.375 + 0.1 * uniform();
          if (index % 2 == 1) timing = -timing;
        end

        // Draw short bursts and offsets far outside, where the tone level misleads
        if (far != 0) begin
          len = $urandom_range(64, 128);
          if (index % 3 == 2) begin
            timing = 10.5 + 5.5 * uniform();
            if ($urandom_range(0, 1) == 1) timing = -timing;
          end
        end
        batch.push_back(new_burst(index % 2, BMCD_TYPE_ACQ, len, rate, timing, 10.0));
      end
      launch(batch);
      wait_all();
      // Inside within 8.2 symbols and outside beyond 8.3, either in between
      foreach (batch[index]) begin
        real timing = batch[index].timing;
        if (timing <= 8.2 && timing >= -8.2) begin
          real total = batch[index].expect_offset + batch[index].expect_fraction / 65536.0;
          in_window++;
          if (!batch[index].expect_outside && (total - timing < 0.1) && (timing - total < 0.1))
            right++;
          else
            $display(
                "INFO acquisition burst %0d at %.3f symbols read as %0d and %.3f, outside %0d",
                batch[index].id,
                timing,
                batch[index].expect_offset,
                batch[index].expect_fraction / 65536.0,
                batch[index].expect_outside
            );
        end else if (timing >= 8.3 || timing <= -8.3) begin
          outside++;
          if (batch[index].expect_outside) flagged++;
          else
            $display(
                "INFO acquisition burst %0d at %.3f symbols, length %0d, read as %0d and %.3f",
                batch[index].id,
                timing,
                batch[index].len,
                batch[index].expect_offset,
                batch[index].expect_fraction / 65536.0
            );
        end
        if (batch[index].expect_outside) model_outside++;
        else model_measured++;
      end
      $display("INFO acquisition %0d of %0d bursts done", first + batch.size(), count);
    end

    // A burst too short for the window
    begin
      burst_c batch[$];
      batch.push_back(new_burst(0, BMCD_TYPE_ACQ, 40, 0, 0.2, 100.0));
      launch(batch);
      wait_all();
    end
    model_outside++;
    $display("MEASURE acquisition offsets in the right whole symbol %0d of %0d", right, in_window);
    $display("MEASURE acquisition offsets outside the window flagged %0d of %0d", flagged, outside);
    $display("MEASURE acquisition bursts flagged beyond the window edge %0d", beyond_flagged);
    if (right != in_window || flagged != outside) begin
      $display("ERROR acquisition offsets wrong");
      failures++;
    end

    // Check that flagged beats count as outside and never as measured
    $display("MEASURE counters measured %0d outside %0d, model %0d and %0d",
             stat_measured - measured_before, stat_outside - outside_before, model_measured,
             model_outside);
    if (stat_measured - measured_before != model_measured ||
        stat_outside - outside_before != model_outside) begin
      $display("ERROR acquisition counters wrong");
      failures++;
    end
  endtask

  task automatic run_rules();
    burst_c batch[$];
    burst_c late;
    int no_monitor_before;

    // Nine bursts at once, the last marker finds no context
    for (int index = 0; index < 9; index++) begin
      batch.push_back(new_burst(
                      index % 2, (index % 3 == 0) ? BMCD_TYPE_ACQ : BMCD_TYPE_SYNC, 96, 0, 0.1, 20.0
                      ));
    end
    late = batch.pop_back();
    no_monitor_before = stat_no_monitor;
    launch(batch);
    repeat (60) @(posedge clk);
    late.expect_cause = BMCD_CAUSE_NO_MONITOR;
    begin
      burst_c single[$];
      single.push_back(late);
      make_samples(late);
      make_beats(late);
      late.expect_valid = 1;
      late.expect_outside = 0;
      late.expect_offset = 0;
      late.expect_fraction = 0;
      late.expect_frequency = 0;
      bursts.push_back(late);
      lane_bursts[late.slot/32].push_back(late);
    end
    wait_all();
    $display("MEASURE bursts missed with no monitor %0d", stat_no_monitor - no_monitor_before);
    if (stat_no_monitor - no_monitor_before != 1) begin
      $display("ERROR expected one burst without a monitor");
      failures++;
    end

    // Erased markers are reported at once
    batch = {};
    for (int index = 0; index < 4; index++) begin
      burst_c burst = new_burst(index % 2, BMCD_TYPE_SYNC, 64, 0, 0.0, 20.0);
      burst.flags = (index == 0) ? (1 << BMCD_FLAG_PLAN_ERROR) | (1 << BMCD_FLAG_ERASE) :
                    (index == 1) ? (1 << BMCD_FLAG_RELOCK) | (1 << BMCD_FLAG_ERASE) :
                    (index == 2) ? (1 << BMCD_FLAG_ERASE) :
                    (1 << BMCD_FLAG_PLAN_ERROR) | (1 << BMCD_FLAG_RELOCK) | (1 << BMCD_FLAG_ERASE);
      batch.push_back(burst);
    end
    launch(batch);
    wait_all();
    $display("INFO erased markers reported");

    // A re-lock in mid-burst closes every context
    batch = {};
    for (int index = 0; index < 6; index++) begin
      batch.push_back(new_burst(index % 2, BMCD_TYPE_SYNC, 200, 1, 0.0, 20.0));
    end
    launch(batch);
    repeat (300) @(posedge clk);
    foreach (batch[index]) begin
      batch[index].expect_cause = BMCD_CAUSE_RELOCK;
      batch[index].expect_fraction = 0;
      batch[index].expect_frequency = 0;
    end
    @(posedge clk);
    relock <= 1;
    @(posedge clk);
    relock <= 0;
    wait_all();
    $display("INFO re-lock closed %0d contexts", batch.size());

    // A stream that stops is timed out
    batch = {};
    batch.push_back(new_burst(0, BMCD_TYPE_SYNC, 128, 0, 0.0, 20.0));
    launch(batch);
    repeat (100) @(posedge clk);
    hold_lane[0] = 1;
    batch[0].expect_cause = BMCD_CAUSE_RELOCK;
    batch[0].expect_fraction = 0;
    batch[0].expect_frequency = 0;
    repeat (1200) @(posedge clk);
    lane_bursts[0].delete();
    hold_lane[0] = 0;
    wait_all();
    $display("INFO stopped stream timed out");

    // Noise alone is no signal
    batch = {};
    begin
      burst_c burst = new_burst(1, BMCD_TYPE_SYNC, 128, 0, 0.0, 10.0);
      burst.amplitude = 0.0;
      batch.push_back(burst);
    end
    launch(batch);
    wait_all();
    $display("MEASURE no-signal bursts %0d", stat_no_signal);
    if (stat_no_signal != 1) begin
      $display("ERROR noise-only burst not reported as no signal");
      failures++;
    end
  endtask

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

  initial begin
    string test;
    int count;
    int rate;
    int seed;
    int far;
    int window_end;
    if (!$value$plusargs("test=%s", test)) test = "sweep";
    if (!$value$plusargs("far=%d", far)) far = 0;
    if (!$value$plusargs("edge=%d", window_end)) window_end = 0;
    if (!$value$plusargs("bursts=%d", count)) count = 32;
    if (!$value$plusargs("rate=%d", rate)) rate = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("odd_length=%d", odd_length));
    if (odd_length != 0)
      $display("INFO frames of %0d ticks, odd frames of %0d ticks", FRAME_TICKS, odd_length);
    void'($urandom(seed));
    signal_level = 16'd2000;
    uw_threshold = 6'd6;
    relock = 0;
    for (int lane = 0; lane < 2; lane++) begin
      s_valid[lane]   = 0;
      s_marker[lane]  = 0;
      hold_lane[lane] = 0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1;
    fork
      drive_lane(0);
      drive_lane(1);
    join_none
    $display("INFO test %s", test);
    case (test)
      "sweep": run_sweep(count, rate);
      "acquisition": run_acquisition(count, far, window_end, rate);
      "rules": run_rules();
      default: $fatal(1, "unknown test %s", test);
    endcase
    foreach (bursts[index]) begin
      if (!bursts[index].seen) begin
        $display("ERROR burst %0d got no beat", bursts[index].id);
        failures++;
      end
    end
    $display("MEASURE beats %0d for %0d bursts", beats_seen, bursts.size());
    if (beats_seen != bursts.size()) failures++;
    if (stat_lost != 0) failures++;
    if (failures != 0) $fatal(1, "%0d failures", failures);
    $display("TEST PASSED");
    $finish;
  end

endmodule
