// Preamble demodulator smoke bench

`timescale 1ns / 1ps

module tb_pre;

  `include "bmcd_defs.vh"

  localparam int LANES = 2;
  localparam int SLOTS_PER_LANE = 3;
  localparam int PERIOD = 320;
  localparam int PAIRS_PER_BLOCK = 4;
  localparam int PREAMBLE = 24;
  localparam int UNIQUE = 32;
  localparam int TICK_BASE = 1000;
  localparam real PI = 3.14159265358979;
  localparam int SPAN_EXTRA = 60;
  localparam int SEARCH_PAIRS = 63;
  localparam int EMIT_LAG = 67;
  localparam int MAX_BURSTS = 64;

  bit clk = 0;
  bit rst_n = 0;
  always #1 clk = ~clk;

  // Stimulus per lane
  logic                   s_valid           [LANES];
  logic                   s_marker          [LANES];
  logic [            5:0] s_slot            [LANES];
  logic [           25:0] s_tag             [LANES];
  logic                   s_on_time         [LANES];
  logic [           31:0] s_data            [LANES];
  logic                   s_saturated       [LANES];
  logic                   s_coef            [LANES];
  logic [BMCD_DESC_W-1:0] s_desc            [LANES];

  wire                    m_valid           [LANES];
  wire  [            1:0] m_kind            [LANES];
  wire  [            5:0] m_slot            [LANES];
  wire  [            1:0] m_mod             [LANES];
  wire  [           31:0] m_current         [LANES];
  wire  [           31:0] m_previous        [LANES];
  wire  [            2:0] m_decision        [LANES];
  wire                    m_last            [LANES];
  wire  [BMCD_DESC_W-1:0] m_desc            [LANES];
  wire  [            7:0] m_esn0            [LANES];
  wire  [            8:0] m_marked          [LANES];
  wire                    m_coef            [LANES];
  wire  [           31:0] stat_bursts;
  wire  [           31:0] stat_erased;
  wire  [           31:0] stat_missed;

  logic                   unit_start = 1'b0;

  bmcd_pre dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s0_valid         (s_valid[0]),
      .s0_marker        (s_marker[0]),
      .s0_slot          (s_slot[0]),
      .s0_tag           (s_tag[0]),
      .s0_rate          (2'd0),
      .s0_on_time       (s_on_time[0]),
      .s0_data          (s_data[0]),
      .s0_saturated     (s_saturated[0]),
      .s0_coef_error    (s_coef[0]),
      .s0_desc          (s_desc[0]),
      .s1_valid         (s_valid[1]),
      .s1_marker        (s_marker[1]),
      .s1_slot          (s_slot[1]),
      .s1_tag           (s_tag[1]),
      .s1_rate          (2'd0),
      .s1_on_time       (s_on_time[1]),
      .s1_data          (s_data[1]),
      .s1_saturated     (s_saturated[1]),
      .s1_coef_error    (s_coef[1]),
      .s1_desc          (s_desc[1]),
      .cfg_half_window  (5'd0),
      .unit_start       (unit_start),
      .stat_clear_bursts(1'b0),
      .stat_clear_erased(1'b0),
      .stat_clear_missed(1'b0),
      .stat_bursts      (stat_bursts),
      .stat_erased      (stat_erased),
      .stat_missed      (stat_missed),
      .m0_valid         (m_valid[0]),
      .m0_kind          (m_kind[0]),
      .m0_slot          (m_slot[0]),
      .m0_modulation    (m_mod[0]),
      .m0_current       (m_current[0]),
      .m0_previous      (m_previous[0]),
      .m0_decision      (m_decision[0]),
      .m0_last          (m_last[0]),
      .m0_desc          (m_desc[0]),
      .m0_esn0          (m_esn0[0]),
      .m0_marked        (m_marked[0]),
      .m0_coef_error    (m_coef[0]),
      .m1_valid         (m_valid[1]),
      .m1_kind          (m_kind[1]),
      .m1_slot          (m_slot[1]),
      .m1_modulation    (m_mod[1]),
      .m1_current       (m_current[1]),
      .m1_previous      (m_previous[1]),
      .m1_decision      (m_decision[1]),
      .m1_last          (m_last[1]),
      .m1_desc          (m_desc[1]),
      .m1_esn0          (m_esn0[1]),
      .m1_marked        (m_marked[1]),
      .m1_coef_error    (m_coef[1])
  );

  // One planned burst and what the terminal sent
  typedef struct {
    int start;
    int length;
    bit eight;
    real offset;
    logic [BMCD_DESC_W-1:0] desc;
    int fate;
    int sent[$];
  } burst_t;

  // What a slot was sent, in order
  typedef struct {
    int kind;
    int tick;
    int index;
  } event_t;

  localparam int EVENT_OPEN = 0;
  localparam int EVENT_ABORT = 1;
  localparam int EVENT_PAIR = 2;
  localparam int EVENT_PROBE = 3;
  localparam int SILENCE_UNITS = 16;
  localparam int UNIT_BEAT = 100;

  // Fates of a disturbed burst in the relock test
  localparam int FATE_NORMAL = 0;
  localparam int FATE_ABORT_SEARCH = 1;
  localparam int FATE_CUT_SEARCH = 2;
  localparam int FATE_ABORT_DATA = 3;
  localparam int FATE_CUT_DATA = 4;
  localparam int FATE_ABORT_PENDING = 5;
  localparam int FATE_GIVE_UP_EARLY = 6;
  localparam int FATE_GIVE_UP_LATE = 7;
  localparam int FATES = 8;

  event_t slot_events[64][$];
  int received_i[64][$];
  int received_q[64][$];
  bit received_saturated[64][$];
  bit received_coef[64][$];
  int drop_from[64][$];
  int drop_to[64][$];
  int abort_block[64][int];
  int fate_count[FATES];
  bit relock;
  bit untimed;
  bit spaced;

  burst_t bursts[64][$];
  int sample_i[64][$];
  int sample_q[64][$];
  bit sample_saturated[64][$];
  bit sample_coef[64][$];
  string expected[64][$];
  string observed[64][$];
  int sent_gray[64][$];
  real timing_square = 0.0;
  int timing_count = 0;
  int got_gray[64][$];

  int unique_word[UNIQUE] = '{
      0,
      3,
      1,
      0,
      0,
      2,
      0,
      0,
      0,
      3,
      1,
      2,
      3,
      0,
      3,
      2,
      1,
      2,
      1,
      3,
      0,
      3,
      1,
      3,
      0,
      1,
      0,
      0,
      0,
      1,
      2,
      3
  };
  int angle_step[14] = '{8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};

  // Reference arithmetic
  function automatic void cordic(input longint x0, input longint y0, output int angle,
                                 output longint magnitude);
    longint x, y, z, xn, yn;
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
        xn = x + (y >>> i);
        yn = y - (x >>> i);
        z  = z + angle_step[i];
      end else begin
        xn = x - (y >>> i);
        yn = y + (x >>> i);
        z  = z - angle_step[i];
      end
      x = xn;
      y = yn;
    end
    angle = int'(((z % 65536) + 65536) % 65536);
    magnitude = x;
  endfunction

  function automatic int angle24(longint x, longint y);
    int angle;
    longint unused_magnitude;
    if (x == 0 && y == 0) return 0;
    cordic(x, y, angle, unused_magnitude);
    return angle;
  endfunction

  function automatic int round_real(real value);
    return int'($floor(value + 0.5));
  endfunction

  function automatic int modulo(longint value, longint base);
    return int'(((value % base) + base) % base);
  endfunction

  function automatic int sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  function automatic int log_code(longint value);
    int table_f[32] = '{
        0,
        1,
        3,
        4,
        5,
        7,
        8,
        9,
        10,
        11,
        13,
        14,
        15,
        16,
        17,
        18,
        19,
        20,
        21,
        22,
        22,
        23,
        24,
        25,
        26,
        27,
        27,
        28,
        29,
        30,
        31,
        31
    };
    int position = 0;
    int fraction;
    for (int b = 0; b < 63; b++) if (value >= (longint'(1) << b)) position = b;
    if (position >= 5) fraction = int'((value >> (position - 5)) % 32);
    else fraction = int'((value << (5 - position)) % 32);
    return 32 * position + table_f[fraction];
  endfunction

  function automatic int farrow(int earlier, int centre, int after, int beyond, int mu);
    longint d3 = -earlier + 3 * centre - 3 * after + beyond;
    longint d2 = 3 * earlier - 6 * centre + 3 * after;
    longint d1 = -2 * earlier - 3 * centre + 6 * after - beyond;
    longint h3 = (d3 * mu) >>> 8;
    longint h2 = ((h3 + d2) * mu) >>> 8;
    longint h1 = ((h2 + d1) * mu) >>> 8;
    return sat16(centre + ((5461 * h1 + 16384) >>> 15));
  endfunction

  function automatic int magnitude_of(longint ci, longint cq);
    longint ai = ci < 0 ? -ci : ci;
    longint aq = cq < 0 ? -cq : cq;
    longint one = ai + (aq >>> 1);
    longint two = aq + (ai >>> 1);
    return int'(one > two ? one : two);
  endfunction

  function automatic string symbol_text(int slot, int x1, int y1, int x0, int y0, int gray,
                                        bit last, int eight);
    return $sformatf(
        "S slot=%0d mod=%0d cur=(%0d,%0d) prev=(%0d,%0d) gray=%0d last=%0d",
        slot,
        eight,
        x1,
        y1,
        x0,
        y0,
        gray,
        last
    );
  endfunction

  // Expected beats of one burst, from the specification's arithmetic
  function automatic int got_i(int slot, int n);
    return (n < received_i[slot].size()) ? received_i[slot][n] : 0;
  endfunction

  function automatic int got_q(int slot, int n);
    return (n < received_q[slot].size()) ? received_q[slot][n] : 0;
  endfunction

  // The pairs of a burst are the slot's pairs from its pair 0 on, in arrival order
  string model_beats[$];
  int model_grays[$];

  task automatic model_burst(int slot, burst_t burst, int first_pair, output int whole,
                             output real timing_error);
    int base = 2 * first_pair;
    int m = burst.eight ? 8 : 4;
    int b = burst.eight ? 9 : 10;
    longint p_i = 0, p_q = 0, q_i = 0, q_q = 0;
    longint pr_i, pr_q, qr_i, qr_q, w_i, w_q, spread;
    int z, r, shift, select, best_d, best_mag, theta, scale;
    longint corr_i[9], corr_q[9];
    longint phi, nu;
    int c_previous, x_previous, y_previous, marked, coef, code;
    longint su, sv;

    // Tone sums and fraction
    for (int n = 12; n <= 31; n++) begin
      longint xi = got_i(slot, base + n);
      longint xq = got_q(slot, base + n);
      case (n % 4)
        0: begin
          p_i += xi;
          p_q += xq;
          q_i += xi;
          q_q += xq;
        end
        1: begin
          p_i += xq;
          p_q -= xi;
          q_i -= xq;
          q_q += xi;
        end
        2: begin
          p_i -= xi;
          p_q -= xq;
          q_i -= xi;
          q_q -= xq;
        end
        default: begin
          p_i -= xq;
          p_q += xi;
          q_i += xq;
          q_q -= xi;
        end
      endcase
    end

    // Common scale that leaves the largest part 15 significant bits
    spread = (p_i < 0 ? ~p_i : p_i) | (p_q < 0 ? ~p_q : p_q) | (q_i < 0 ? ~q_i : q_i) |
        (q_q < 0 ? ~q_q : q_q);
    scale = 0;
    while (scale < 21 && spread >= (longint'(1) << scale)) scale++;
    pr_i = (p_i * (longint'(1) << (21 - scale))) >>> 6;
    pr_q = (p_q * (longint'(1) << (21 - scale))) >>> 6;
    qr_i = (q_i * (longint'(1) << (21 - scale))) >>> 6;
    qr_q = (q_q * (longint'(1) << (21 - scale))) >>> 6;
    w_i = pr_i * qr_i + pr_q * qr_q;
    w_q = pr_q * qr_i - pr_i * qr_q;
    z = angle24(w_i >>> 9, w_q >>> 9);
    r = modulo(-((z + 64) >> 7), 512);
    shift = (r >= 256) ? -1 : 0;
    if (r < 128) select = 0;
    else if (r < 256) select = 1;
    else if (r < 384) select = -1;
    else select = 0;

    // Unique-word correlation
    best_mag = -1;
    best_d   = 0;
    for (int d = -4; d <= 4; d++) begin
      corr_i[d+4] = 0;
      corr_q[d+4] = 0;
      for (int i = 0; i < UNIQUE; i++) begin
        int k = PREAMBLE + d + i;
        longint yi = got_i(slot, base + 2 * k + select);
        longint yq = got_q(slot, base + 2 * k + select);
        int vi = (unique_word[i] == 1 || unique_word[i] == 2) ? -1 : 1;
        int vq = (unique_word[i] >= 2) ? -1 : 1;
        corr_i[d+4] += yi * vi + yq * vq;
        corr_q[d+4] += yq * vi - yi * vq;
      end
      if (magnitude_of(corr_i[d+4], corr_q[d+4]) > best_mag) begin
        best_mag = magnitude_of(corr_i[d+4], corr_q[d+4]);
        best_d   = d;
      end
    end
    theta = angle24(corr_i[best_d+4], corr_q[best_d+4]);
    whole = best_d;
    timing_error = best_d + (r >= 256 ? r - 512 : r) / 512.0 - burst.offset;
    $display("INFO slot %0d burst at %0d offset %0.2f: fraction %0d/512, whole %0d", slot,
             burst.start, burst.offset, r, best_d);

    // Data symbols
    model_beats.delete();
    model_grays.delete();
    model_beats.push_back($sformatf("O slot=%0d mod=%0d desc=%h", slot, burst.eight, burst.desc));
    phi = longint'(theta) * 64;
    nu = 0;
    su = 0;
    sv = 0;
    marked = 0;
    coef = 0;
    for (int i = 0; i < burst.length; i++) begin
      int k = UNIQUE + PREAMBLE + best_d + i;
      int first = base + 2 * k + shift - 1;
      int mu = r % 256;
      int zi = farrow(
          got_i(
              slot, first
          ),
          got_i(
              slot, first + 1
          ),
          got_i(
              slot, first + 2
          ),
          got_i(
              slot, first + 3
          ),
          mu
      );
      int zq = farrow(
          got_q(
              slot, first
          ),
          got_q(
              slot, first + 1
          ),
          got_q(
              slot, first + 2
          ),
          got_q(
              slot, first + 3
          ),
          mu
      );
      int angle, a, mag, t, c, e, n, g, q, x, y, rr, xr, yr, u, v;
      longint magnitude;
      cordic(zi, zq, angle, magnitude);
      a   = ((angle + 8) >> 4) % 4096;
      mag = int'(magnitude >>> 2);
      t   = modulo(a - (phi >> 10), 4096);
      c   = ((t * m + 2048) >> 12) % m;
      e   = t % (1 << b);
      if (e >= (1 << (b - 1))) e -= (1 << b);
      nu = nu + 4 * e;
      if (nu > 32767) nu = 32767;
      if (nu < -32768) nu = -32768;
      phi = modulo(phi + 128 * e + nu, 1 << 22);
      n   = modulo(c - c_previous, m);
      g   = n ^ (n >> 1);
      q   = ((t + 2) >> 2) % 1024;
      x   = int'((longint'(mag) * round_real(2047.0 * $cos(2.0 * PI * q / 1024.0)) + 1024) >>> 11);
      y   = int'((longint'(mag) * round_real(2047.0 * $sin(2.0 * PI * q / 1024.0)) + 1024) >>> 11);
      if (i > 0) begin
        model_beats.push_back(
            symbol_text(slot, x, y, x_previous, y_previous, g, i == burst.length - 1, burst.eight));
        model_grays.push_back(burst.sent[i]);
      end
      rr = burst.eight ? (c >> 1) : c;
      case (rr)
        0: begin
          xr = x;
          yr = y;
        end
        1: begin
          xr = y;
          yr = -x;
        end
        2: begin
          xr = -x;
          yr = -y;
        end
        default: begin
          xr = -y;
          yr = x;
        end
      endcase
      if (burst.eight && (c % 2 == 1)) begin
        u = (181 * (xr + yr)) >>> 8;
        v = (181 * (yr - xr)) >>> 8;
      end else begin
        u = xr;
        v = yr;
      end
      su += u;
      sv += longint'(v) * v;
      marked += (base + 2 * k < received_saturated[slot].size()) ? received_saturated[slot][base+2*k] : 0;
      coef |= (base + 2 * k < received_coef[slot].size()) ? received_coef[slot][base+2*k] : 0;
      c_previous = c;
      x_previous = x;
      y_previous = y;
    end
    if (su <= 0) code = 0;
    else if (sv == 0) code = 255;
    else begin
      int ratio = 2 * log_code(su) - log_code(burst.length) - log_code(sv) - 32;
      code = 40 + ((771 * ratio) >>> 11);
      if (code < 0) code = 0;
      if (code > 255) code = 255;
    end
    model_beats.push_back(
        $sformatf(
        "C slot=%0d mod=%0d esn0=%0d marked=%0d coef=%0d", slot, burst.eight, code, marked, coef));
  endtask

  // Capture the output stream
  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (rst_n && m_valid[lane]) begin
        automatic int slot = m_slot[lane];
        automatic int eight = (m_mod[lane] == BMCD_MOD_8PSK);
        case (m_kind[lane])
          2'd0: begin
            observed[slot].push_back(symbol_text(
                                     slot,
                                     $signed(
                                         m_current[lane][15:0]
                                     ),
                                     $signed(
                                         m_current[lane][31:16]
                                     ),
                                     $signed(
                                         m_previous[lane][15:0]
                                     ),
                                     $signed(
                                         m_previous[lane][31:16]
                                     ),
                                     m_decision[lane],
                                     m_last[lane],
                                     eight
                                     ));
            got_gray[slot].push_back(m_decision[lane]);
          end
          2'd1:
          observed[slot].push_back($sformatf("O slot=%0d mod=%0d desc=%h", slot, eight, m_desc[lane]
                                   ));
          2'd2:
          observed[slot].push_back($sformatf(
                                   "C slot=%0d mod=%0d esn0=%0d marked=%0d coef=%0d",
                                   slot,
                                   eight,
                                   m_esn0[lane],
                                   m_marked[lane],
                                   m_coef[lane]
                                   ));
          default: observed[slot].push_back($sformatf("E slot=%0d desc=%h", slot, m_desc[lane]));
        endcase
      end
    end
  end

  // Cycle watchdog
  int cycle = 0;
  always @(posedge clk) begin
    cycle++;
    if (cycle > 3_000_000) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // Silence timers of the unit page, and the time from a marker to its erase beat
  bit armed[64];
  int age[64];
  int last_beat_cycle[64];
  int quiet_from[string];
  int marker_cycle[string];
  int erase_cycle[string];
  bit timed_key[string];

  function automatic string burst_key(int slot, logic [BMCD_DESC_W-1:0] desc);
    return $sformatf(
        "%0d %0d %0d",
        slot,
        desc[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W],
        desc[BMCD_DESC_START_LSB+:BMCD_TICK_W]
    );
  endfunction

  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++)
    if (rst_n && m_valid[lane] && m_kind[lane] == 2'd3)
      erase_cycle[burst_key(m_slot[lane], m_desc[lane])] = cycle;
  end

  function automatic void open_event(int slot, int tick, int index);
    slot_events[slot].push_back('{EVENT_OPEN, tick, index});
    marker_cycle[burst_key(slot, bursts[slot][index].desc)] = cycle;
  endfunction

  // Restart a slot's timer at every beat
  function automatic void beat_event(int slot);
    armed[slot] = 1;
    age[slot] = 0;
    last_beat_cycle[slot] = cycle;
  endfunction

  function automatic void unit_event();
    for (int slot = 0; slot < 64; slot++) begin
      if (armed[slot]) begin
        age[slot]++;
        if (age[slot] == SILENCE_UNITS) begin
          slot_events[slot].push_back('{EVENT_PROBE, last_beat_cycle[slot], 0});
          armed[slot] = 0;
        end
      end
    end
  endfunction

  function automatic logic [BMCD_DESC_W-1:0] make_desc(int slot, int rate, int length, bit eight,
                                                       int start_tick);
    logic [BMCD_DESC_W-1:0] desc = '0;
    desc[BMCD_DESC_TYPE_LSB+:BMCD_TYPE_W] = BMCD_TYPE_DATA;
    desc[BMCD_DESC_RATE_LSB+:BMCD_RATE_W] = rate[1:0];
    desc[BMCD_DESC_MOD_LSB+:BMCD_MOD_W] = eight ? BMCD_MOD_8PSK : BMCD_MOD_QPSK;
    desc[BMCD_DESC_LEN_LSB+:BMCD_LEN_W] = length[8:0];
    desc[BMCD_DESC_TERMINAL_LSB+:BMCD_TERMINAL_W] = $urandom_range(0, 4095);
    desc[BMCD_DESC_SLOT_LSB+:BMCD_SLOT_W] = slot[5:0];
    desc[BMCD_DESC_TS_LSB+:BMCD_TS_W] = $urandom_range(0, 31);
    desc[BMCD_DESC_START_LSB+:BMCD_TICK_W] = start_tick[17:0];
    return desc;
  endfunction

  function automatic real gaussian();
    real sum = 0.0;
    for (int i = 0; i < 12; i++) sum += $urandom_range(0, 65535) / 65536.0;
    return sum - 6.0;
  endfunction

  // Raised-cosine pulse with roll-off 0.25
  function automatic real raised_cosine(real t);
    real beta = 0.25;
    real sinc = (t == 0.0) ? 1.0 : $sin(PI * t) / (PI * t);
    real denominator = 1.0 - (2.0 * beta * t) ** 2;
    if (denominator < 1e-9 && denominator > -1e-9)
      return (PI / 4.0) * $sin(PI / (2.0 * beta)) / (PI / (2.0 * beta));
    return sinc * $cos(PI * beta * t) / denominator;
  endfunction

  // Build one slot's matched-filter samples
  task automatic build_slot(int slot, int symbols, real amplitude, real sigma, real frequency);
    real wave_i[], wave_q[];
    wave_i = new[2 * symbols];
    wave_q = new[2 * symbols];
    foreach (bursts[slot][index]) begin
      automatic burst_t burst = bursts[slot][index];
      automatic real phase = $urandom_range(0, 9999) / 10000.0;
      automatic int points[$];
      automatic int c = $urandom_range(0, burst.eight ? 7 : 3);
      for (int j = 0; j < PREAMBLE; j++) points.push_back(j % 2 == 0 ? 0 : 4);
      for (int j = 0; j < UNIQUE; j++) points.push_back(2 * unique_word[j] + 1);
      for (int i = 0; i < burst.length; i++) begin
        automatic int n = $urandom_range(0, burst.eight ? 7 : 3);
        if (i > 0) c = (c + n) % (burst.eight ? 8 : 4);
        bursts[slot][index].sent.push_back(n ^ (n >> 1));
        points.push_back(burst.eight ? c : 2 * c);
      end
      foreach (points[j]) begin
        automatic real centre = burst.start + burst.offset + j;
        automatic real angle = 2.0 * PI * (points[j] / 8.0 + phase + frequency * j);
        automatic int  low = int'($floor(2.0 * (centre - 9.0)));
        automatic int  high = int'($ceil(2.0 * (centre + 9.0)));
        for (int n = low; n <= high; n++) begin
          if (n >= 0 && n < 2 * symbols) begin
            automatic real pulse = amplitude * raised_cosine(n / 2.0 - centre);
            wave_i[n] += pulse * $cos(angle);
            wave_q[n] += pulse * $sin(angle);
          end
        end
      end
    end
    for (int n = 0; n < 2 * symbols; n++) begin
      sample_i[slot].push_back(sat16(round_real(wave_i[n] + sigma * gaussian())));
      sample_q[slot].push_back(sat16(round_real(wave_q[n] + sigma * gaussian())));
      sample_saturated[slot].push_back($urandom_range(0, 19) == 0);
      sample_coef[slot].push_back($urandom_range(0, 199) == 0);
    end
  endtask

  // Pairs of one slot per post block, 4, 2 or 1 at rate codes 0, 1 and 2
  int slot_pairs[64];

  function automatic bit dropped(int slot, int n);
    foreach (drop_from[slot][i]) if (n >= drop_from[slot][i] && n < drop_to[slot][i]) return 1;
    return 0;
  endfunction

  // Disturb every other burst as a re-lock flush would
  task automatic plan_fates(int slot, int rate);
    int pairs = slot_pairs[slot];
    int lead = (4 + pairs - 1) / pairs;
    for (int b = 0; b + 1 < bursts[slot].size(); b += 2) begin
      automatic int start = bursts[slot][b].start;
      automatic int length = bursts[slot][b].length;
      automatic int marker_n = 2 * (start - lead * pairs);
      automatic int resume_n = 2 * (bursts[slot][b+1].start - lead * pairs);
      automatic int fate = (b / 2 + slot) % FATES;
      automatic int cut_pair = 0;
      if ((fate == FATE_ABORT_DATA || fate == FATE_CUT_DATA) && length < 4) fate = FATE_CUT_SEARCH;
      if (fate == FATE_GIVE_UP_LATE && b > 0 &&
          bursts[slot][b-1].start + EMIT_LAG + 4 + bursts[slot][b-1].length >= start - 1)
        fate = FATE_GIVE_UP_EARLY;
      case (fate)
        FATE_ABORT_SEARCH, FATE_CUT_SEARCH: cut_pair = $urandom_range(1, SPAN_EXTRA);
        FATE_ABORT_DATA, FATE_CUT_DATA: begin
          // An abort may also come after the span, while the last symbols wait for pairs
          if (fate == FATE_ABORT_DATA && $urandom_range(0, 1) == 1) cut_pair = SPAN_EXTRA + length;
          else cut_pair = $urandom_range(SEARCH_PAIRS, SPAN_EXTRA - 1 + length);
        end
        default: ;
      endcase
      case (fate)
        FATE_ABORT_SEARCH, FATE_CUT_SEARCH, FATE_ABORT_DATA, FATE_CUT_DATA: begin
          drop_from[slot].push_back(2 * (start + cut_pair));
          drop_to[slot].push_back(resume_n);
          if (fate == FATE_ABORT_SEARCH || fate == FATE_ABORT_DATA)
            abort_block[slot][(2*(start+cut_pair)-1)/(2*pairs)] = b;
        end
        FATE_ABORT_PENDING, FATE_GIVE_UP_EARLY: begin
          drop_from[slot].push_back(marker_n);
          drop_to[slot].push_back(resume_n);
          if (fate == FATE_ABORT_PENDING) abort_block[slot][marker_n/(2*pairs)] = b;
        end
        FATE_GIVE_UP_LATE: begin
          drop_from[slot].push_back(2 * start - 2);
          drop_to[slot].push_back(2 * start + 2);
        end
        default: ;
      endcase
      bursts[slot][b].fate = fate;
      fate_count[fate]++;
    end
  endtask

  // Expected stream of a slot, walked as the unit page describes
  int walk_started = 0;
  int walk_erased = 0;
  int walk_missed = 0;
  int walk_timed = 0;
  int walk_silenced = 0;

  function automatic logic [BMCD_DESC_W-1:0] with_relock(logic [BMCD_DESC_W-1:0] desc);
    desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK] = 1'b1;
    return desc;
  endfunction

  function automatic string erase_text(int slot, logic [BMCD_DESC_W-1:0] desc);
    return $sformatf("E slot=%0d desc=%h", slot, desc);
  endfunction

  task automatic walk_slot(int slot);
    int ticks = 2 * (4 / slot_pairs[slot]);
    bit pending = 0;
    int pending_index = 0;
    int newest = -1;
    int live[$];
    int pair_count = 0;
    string beats[MAX_BURSTS][$];
    int grays[MAX_BURSTS][$];
    int whole[MAX_BURSTS];
    int taken[MAX_BURSTS];
    int emitted[MAX_BURSTS];
    real timing_error[MAX_BURSTS];
    foreach (slot_events[slot][e]) begin
      automatic event_t item = slot_events[slot][e];
      case (item.kind)
        EVENT_OPEN: begin
          if (pending) begin
            expected[slot].push_back(erase_text(slot, with_relock(bursts[slot][pending_index].desc)
                                     ));
            walk_erased++;
            walk_missed++;
          end
          pending = 1;
          pending_index = item.index;
        end
        EVENT_PROBE: begin
          // End the open bursts, oldest first, then give up the pending one
          foreach (live[i]) begin
            expected[slot].push_back(erase_text(slot, with_relock(bursts[slot][live[i]].desc)));
            quiet_from[burst_key(slot, bursts[slot][live[i]].desc)] = item.tick;
            walk_erased++;
            walk_silenced++;
          end
          live.delete();
          newest = -1;
          if (pending) begin
            expected[slot].push_back(erase_text(slot, with_relock(bursts[slot][pending_index].desc)
                                     ));
            timed_key[burst_key(slot, bursts[slot][pending_index].desc)] = 1;
            walk_erased++;
            walk_missed++;
            walk_timed++;
            pending = 0;
          end
        end
        EVENT_ABORT: begin
          if (pending && pending_index == item.index) begin
            pending = 0;
            expected[slot].push_back(erase_text(slot, with_relock(bursts[slot][item.index].desc)));
            walk_erased++;
          end else if (live.size() > 0 && live[$] == item.index) begin
            void'(live.pop_back());
            if (newest == item.index) newest = -1;
            expected[slot].push_back(erase_text(slot, with_relock(bursts[slot][item.index].desc)));
            walk_erased++;
          end
        end
        default: begin
          automatic
          bit
          starts = pending && item.tick == TICK_BASE + ticks * bursts[slot][pending_index].start;
          automatic int done[$];

          // Cut the newest burst short of its span
          if (newest >= 0) begin
            automatic burst_t burst = bursts[slot][newest];
            automatic
            int
            last_tick = TICK_BASE + ticks * (burst.start + SPAN_EXTRA - 1 + burst.length);
            automatic bit short_span = taken[newest] < SPAN_EXTRA + burst.length;
            automatic bit searching = taken[newest] < SEARCH_PAIRS;
            if ((short_span && (starts || item.tick > last_tick)) || (searching && starts)) begin
              foreach (live[i]) if (live[i] == newest) live.delete(i);
              expected[slot].push_back(erase_text(slot, with_relock(burst.desc)));
              walk_erased++;
              newest = -1;
            end
          end

          // Give up a pending burst whose start has gone by
          if (pending && item.tick > TICK_BASE + ticks * bursts[slot][pending_index].start) begin
            expected[slot].push_back(erase_text(slot, with_relock(bursts[slot][pending_index].desc)
                                     ));
            walk_erased++;
            walk_missed++;
            pending = 0;
          end

          // Start the pending burst
          if (starts) begin
            model_burst(slot, bursts[slot][pending_index], pair_count, whole[pending_index],
                        timing_error[pending_index]);
            beats[pending_index]   = model_beats;
            grays[pending_index]   = model_grays;
            taken[pending_index]   = 0;
            emitted[pending_index] = 0;
            live.push_back(pending_index);
            newest  = pending_index;
            pending = 0;
            walk_started++;
          end

          // Count the pair for every open burst and interpolate when due
          foreach (live[i]) begin
            automatic int b = live[i];
            automatic int pair = taken[b];
            taken[b]++;
            if (pair >= EMIT_LAG + whole[b] && emitted[b] < bursts[slot][b].length) begin
              expected[slot].push_back(beats[b][emitted[b]]);
              if (emitted[b] > 0) sent_gray[slot].push_back(grays[b][emitted[b]-1]);
              if (emitted[b] == 0) begin
                timing_square += timing_error[b] ** 2;
                timing_count++;
              end
              emitted[b]++;
              if (emitted[b] == bursts[slot][b].length) begin
                expected[slot].push_back(beats[b][bursts[slot][b].length]);
                done.push_back(b);
              end
            end
          end
          foreach (done[d]) foreach (live[i]) if (live[i] == done[d]) live.delete(i);
          pair_count++;
        end
      endcase
    end
  endtask

  initial begin
    int blocks;
    int sigma;
    real amplitude;
    int lane_slots[LANES][SLOTS_PER_LANE];
    int burst_index[64];
    real offsets[16] = '{
        -3.35,
        -4.0,
        0.0,
        0.35,
        -0.45,
        3.6,
        4.0,
        -3.3,
        -3.7,
        -3.4,
        2.6,
        -2.5,
        1.3,
        3.8,
        -4.4,
        -3.45
    };
    int offset_pick = 0;
    string run_notes = "";

    if (!$value$plusargs("blocks=%d", blocks)) blocks = 200;
    if (!$value$plusargs("sigma=%d", sigma)) sigma = 400;
    if (!$value$plusargs("amplitude=%f", amplitude)) amplitude = 6000.0;
    relock  = $test$plusargs("relock");
    untimed = $test$plusargs("untimed");
    spaced  = $test$plusargs("spaced");
    if (relock) run_notes = {run_notes, ", relock flushes"};
    if (spaced) run_notes = {run_notes, ", a free cycle after every beat"};
    $display("INFO %0d blocks, amplitude %0.0f, noise sigma %0d per rail%s", blocks, amplitude,
             sigma, run_notes);

    // Slot k of each lane runs at rate code k
    for (int lane = 0; lane < LANES; lane++) begin
      s_valid[lane]  = 0;
      s_marker[lane] = 0;
      for (int k = 0; k < SLOTS_PER_LANE; k++) begin
        lane_slots[lane][k] = lane * 32 + 5 * k + 2;
        slot_pairs[lane_slots[lane][k]] = PAIRS_PER_BLOCK >> k;
      end
    end

    // Plan the bursts 8 symbols apart and build the samples of every slot
    for (int lane = 0; lane < LANES; lane++) begin
      for (int k = 0; k < SLOTS_PER_LANE; k++) begin
        automatic int slot = lane_slots[lane][k];
        automatic int pairs = slot_pairs[slot];
        automatic int longest = (k == 2) ? 40 : 80;
        automatic int position = pairs * $urandom_range(8 / pairs + 1, 8 / pairs + 3);
        while (position + PREAMBLE + UNIQUE + longest + 24 < blocks * pairs) begin
          burst_t burst;
          burst.start  = position;
          burst.length = $urandom_range(1, longest);
          burst.eight  = $urandom_range(0, 1);
          burst.offset = offsets[offset_pick%16];
          offset_pick++;
          burst.desc =
              make_desc(slot, k, burst.length, burst.eight, TICK_BASE + (2 << k) * burst.start);
          bursts[slot].push_back(burst);
          position += PREAMBLE + UNIQUE + burst.length + 8;
          position = pairs * ((position + pairs - 1) / pairs);
        end
        build_slot(slot, blocks * pairs, amplitude, real'(sigma), 0.0005);
        burst_index[slot] = 0;
        if (bursts[slot].size() > MAX_BURSTS) $fatal(1, "too many bursts in slot %0d", slot);
        if (relock) plan_fates(slot, k);
      end
    end
    $display("INFO samples built");

    repeat (5) @(posedge clk);
    rst_n = 1;

    // Drive the lanes at the falling edge
    // The unit's gated clocks rise after the processes woken by the rising
    // edge, so inputs changed at that edge would reach the gated flops early.
    @(negedge clk);

    // Send one block per slot every 320 cycles, markers 4 symbols ahead rounded up to a block
    // Spaced runs leave every other cycle free, so that the lane pairs and
    // queues each beat in a cycle without input.
    for (int block = 0; block < blocks; block++) begin
      if (block % 100 == 0) $display("INFO block %0d of %0d", block, blocks);
      for (int beat = 0; beat < PERIOD; beat++) begin
        unit_start = (beat == UNIT_BEAT) && !untimed;
        if (unit_start) unit_event();
        for (int lane = 0; lane < LANES; lane++) begin
          automatic int window = spaced ? 20 : 10;
          automatic int k = beat / window;
          automatic int offset = spaced ? (beat % window) / 2 : beat % window;
          automatic bit free = spaced && (beat % 2 == 1);
          s_valid[lane]  = 0;
          s_marker[lane] = 0;
          if (k < SLOTS_PER_LANE && !free) begin
            automatic int slot = lane_slots[lane][k];
            automatic int pairs = slot_pairs[slot];
            automatic int lead = (4 + pairs - 1) / pairs;
            if (offset == 9 && abort_block[slot].exists(block)) begin
              automatic burst_t burst = bursts[slot][abort_block[slot][block]];
              s_valid[lane] = 1;
              s_marker[lane] = 1;
              s_slot[lane] = slot[5:0];
              s_tag[lane] = {8'd0, 18'(TICK_BASE + (2 << k) * burst.start)};
              s_desc[lane] = burst.desc;
              s_desc[lane][BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK] = 1'b1;
              s_on_time[lane] = 0;
              s_data[lane] = '0;
              s_saturated[lane] = 0;
              s_coef[lane] = 0;
              slot_events[slot].push_back('{EVENT_ABORT, TICK_BASE + (2 << k) * burst.start,
                                          abort_block[slot][block]});
              beat_event(slot);
            end else if (offset == 0 && burst_index[slot] < bursts[slot].size() &&
                bursts[slot][burst_index[slot]].start == (block + lead) * pairs) begin
              s_valid[lane] = 1;
              s_marker[lane] = 1;
              s_slot[lane] = slot[5:0];
              s_tag[lane] = {
                8'd0, 18'(TICK_BASE + (2 << k) * bursts[slot][burst_index[slot]].start)
              };
              s_desc[lane] = bursts[slot][burst_index[slot]].desc;
              s_on_time[lane] = 0;
              s_data[lane] = '0;
              s_saturated[lane] = 0;
              s_coef[lane] = 0;
              open_event(slot, TICK_BASE + (2 << k) * bursts[slot][burst_index[slot]].start,
                         burst_index[slot]);
              beat_event(slot);
              burst_index[slot]++;
            end else if (offset >= 1 && offset <= 2 * pairs && !dropped(
                    slot, block * 2 * pairs + offset - 1
                )) begin
              automatic int n = block * 2 * pairs + offset - 1;
              if (n % 2 == 0)
                slot_events[slot].push_back('{EVENT_PAIR, TICK_BASE + (1 << k) * n, 0});
              beat_event(slot);
              received_i[slot].push_back(sample_i[slot][n]);
              received_q[slot].push_back(sample_q[slot][n]);
              received_saturated[slot].push_back(sample_saturated[slot][n]);
              received_coef[slot].push_back(sample_coef[slot][n]);
              s_valid[lane] = 1;
              s_slot[lane] = slot[5:0];
              s_tag[lane] = {8'd0, 18'(TICK_BASE + (1 << k) * n)};
              s_on_time[lane] = (n % 2 == 0);
              s_saturated[lane] = sample_saturated[slot][n];
              s_coef[lane] = sample_coef[slot][n];
              s_desc[lane] = '0;
              s_data[lane] = {16'(sample_q[slot][n]), 16'(sample_i[slot][n])};
            end
          end
        end
        @(negedge clk);
      end
    end
    for (int lane = 0; lane < LANES; lane++) s_valid[lane] = 0;
    repeat (200) @(posedge clk);
    check_results(blocks);
  end

  task automatic check_results(int blocks);
    int errors = 0;
    int timed_latency = 0;
    int silence_latency = 0;
    int checked_bursts = 0;
    int checked_beats = 0;
    int symbol_errors = 0;
    int symbols = 0;
    int rate_bursts[3] = '{0, 0, 0};
    int eight_early = 0;
    real timing_limit;
    int error_permille;
    if (!$value$plusargs("timing_limit=%f", timing_limit)) timing_limit = 0.05;
    if (!$value$plusargs("error_permille=%d", error_permille)) error_permille = 10;
    for (int slot = 0; slot < 64; slot++) begin
      if (relock) begin
        walk_slot(slot);
        foreach (bursts[slot][b]) rate_bursts[slot_pairs[slot]==4?0 : slot_pairs[slot]==2?1 : 2]++;
        checked_bursts += bursts[slot].size();
        if (observed[slot].size() != expected[slot].size()) begin
          $display("ERROR slot %0d has %0d beats, expected %0d", slot, observed[slot].size(),
                   expected[slot].size());
          errors++;
        end
      end else
        foreach (bursts[slot][b]) begin
          if (bursts[slot][b].start + PREAMBLE + UNIQUE + bursts[slot][b].length + 16 <
            blocks * slot_pairs[slot]) begin
            automatic int  whole;
            automatic real timing_error;
            model_burst(slot, bursts[slot][b], bursts[slot][b].start, whole, timing_error);
            foreach (model_beats[i]) expected[slot].push_back(model_beats[i]);
            foreach (model_grays[i]) sent_gray[slot].push_back(model_grays[i]);
            timing_square += timing_error ** 2;
            timing_count++;
            checked_bursts++;
            rate_bursts[slot_pairs[slot]==4?0 : slot_pairs[slot]==2?1 : 2]++;
            if (bursts[slot][b].eight && bursts[slot][b].offset > -3.5 &&
              bursts[slot][b].offset < -3.2)
              eight_early++;
          end
        end
      for (int i = 0; i < expected[slot].size(); i++) begin
        if (i >= observed[slot].size()) begin
          $display("ERROR slot %0d missing beat %0d: %s", slot, i, expected[slot][i]);
          errors++;
          break;
        end
        if (observed[slot][i] != expected[slot][i]) begin
          if (errors < 10) begin
            $display("ERROR slot %0d beat %0d", slot, i);
            $display("   expected %s", expected[slot][i]);
            $display("   observed %s", observed[slot][i]);
          end
          errors++;
        end
        checked_beats++;
      end
      for (int i = 0; i < sent_gray[slot].size() && i < got_gray[slot].size(); i++) begin
        symbols++;
        if (sent_gray[slot][i] != got_gray[slot][i]) symbol_errors++;
      end
    end
    $display("MEASURE bursts_checked %0d", checked_bursts);
    $display("MEASURE beats_checked %0d", checked_beats);
    $display("MEASURE timing_rms_symbol %0.4f over %0d bursts",
             $sqrt(timing_square / timing_count), timing_count);
    $display("MEASURE data_symbols %0d symbol_errors %0d", symbols, symbol_errors);
    $display("MEASURE bursts_by_rate %0d %0d %0d, 8psk_near_minus_3.35 %0d", rate_bursts[0],
             rate_bursts[1], rate_bursts[2], eight_early);
    $display("MEASURE stat_bursts %0d stat_erased %0d stat_missed %0d", stat_bursts, stat_erased,
             stat_missed);
    if (checked_bursts == 0) $fatal(1, "no burst was checked");
    if (relock) begin
      $display(
          "MEASURE fates normal %0d abort_search %0d cut_search %0d abort_data %0d cut_data %0d",
          fate_count[FATE_NORMAL], fate_count[FATE_ABORT_SEARCH], fate_count[FATE_CUT_SEARCH],
          fate_count[FATE_ABORT_DATA], fate_count[FATE_CUT_DATA]);
      $display("MEASURE fates abort_pending %0d give_up_early %0d give_up_late %0d",
               fate_count[FATE_ABORT_PENDING], fate_count[FATE_GIVE_UP_EARLY],
               fate_count[FATE_GIVE_UP_LATE]);
      $display("MEASURE expected started %0d erased %0d missed %0d", walk_started, walk_erased,
               walk_missed);
      foreach (timed_key[key]) begin
        if (!erase_cycle.exists(key) || !marker_cycle.exists(key))
          $fatal(1, "no erase beat for the timed give-up of %s", key);
        if (erase_cycle[key] - marker_cycle[key] > timed_latency)
          timed_latency = erase_cycle[key] - marker_cycle[key];
      end
      $display("MEASURE timed_give_up %0d max_latency_from_marker %0d cycles", walk_timed,
               timed_latency);
      foreach (quiet_from[key]) begin
        if (!erase_cycle.exists(key)) $fatal(1, "no erase beat for the silent burst %s", key);
        if (erase_cycle[key] - quiet_from[key] > silence_latency)
          silence_latency = erase_cycle[key] - quiet_from[key];
      end
      $display("MEASURE open_bursts_ended_by_silence %0d max_latency_from_last_beat %0d cycles",
               walk_silenced, silence_latency);
      if (silence_latency > (SILENCE_UNITS + 1) * PERIOD)
        $fatal(
            1, "a silent burst was erased %0d cycles after its slot's last beat", silence_latency
        );
      if (!untimed && walk_silenced == 0) $fatal(1, "no open burst was ended by silence");
      if (!untimed && walk_timed == 0) $fatal(1, "no pending burst was given up by time");
      if (timed_latency > (SILENCE_UNITS + 1) * PERIOD)
        $fatal(1, "a timed give-up left %0d cycles after its marker", timed_latency);
      foreach (fate_count[f]) if (fate_count[f] == 0) $fatal(1, "fate %0d never drawn", f);
      if (stat_bursts != walk_started || stat_erased != walk_erased || stat_missed != walk_missed)
        $fatal(1, "counters differ from the model");
    end else if (stat_missed != 0) $fatal(1, "missed counter is %0d", stat_missed);
    if (errors != 0) $fatal(1, "%0d mismatches against the model", errors);
    if (symbols == 0) $fatal(1, "no data symbol was compared");
    foreach (rate_bursts[r]) if (rate_bursts[r] == 0) $fatal(1, "no burst at rate code %0d", r);
    if (symbol_errors * 1000 > symbols * error_permille)
      $fatal(1, "symbol error rate above %0d per mille", error_permille);
    if ($sqrt(timing_square / timing_count) > timing_limit)
      $fatal(1, "timing RMS above %0.3f symbol", timing_limit);
    $display("TEST PASSED");
    $finish;
  endtask

endmodule
