// Demodulator smoke bench

`timescale 1ns / 1ps

module tb_vv;

  `include "bmcd_defs.vh"

  localparam int LANES = 2;
  localparam int SLOTS_PER_LANE = 4;
  localparam int PERIOD = 320;
  localparam int TRAILER = 24;

  bit clk = 0;
  bit rst_n = 0;
  always #1 clk = ~clk;

  // Stimulus per lane
  logic                   s_valid     [LANES];
  logic                   s_marker    [LANES];
  logic [            5:0] s_slot      [LANES];
  logic [           25:0] s_tag       [LANES];
  logic                   s_on_time   [LANES];
  logic [           31:0] s_data      [LANES];
  logic                   s_saturated [LANES];
  logic                   s_coef      [LANES];
  logic [BMCD_DESC_W-1:0] s_desc      [LANES];
  logic [            4:0] half_window;
  logic                   unit_start;

  wire                    m_valid     [LANES];
  wire  [            1:0] m_kind      [LANES];
  wire  [            5:0] m_slot      [LANES];
  wire  [            1:0] m_mod       [LANES];
  wire  [           31:0] m_current   [LANES];
  wire  [           31:0] m_previous  [LANES];
  wire  [            2:0] m_decision  [LANES];
  wire                    m_last      [LANES];
  wire  [BMCD_DESC_W-1:0] m_desc      [LANES];
  wire  [            7:0] m_esn0      [LANES];
  wire  [            8:0] m_marked    [LANES];
  wire                    m_coef      [LANES];
  wire  [           31:0] stat_bursts;
  wire  [           31:0] stat_erased;
  wire  [           31:0] stat_missed;

  bmcd_vv dut (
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
      .cfg_half_window  (half_window),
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

  // One on-time sample as the bench sent it
  typedef struct {
    int i;
    int q;
    bit saturated;
    bit coef;
  } symbol_t;

  // One planned burst
  typedef struct {
    int start;
    int length;
    bit eight;
    bit skip;
    logic [BMCD_DESC_W-1:0] desc;
  } burst_t;

  // What a slot's stream carried, in order
  localparam int EVENT_SYMBOL = 0;
  localparam int EVENT_OPEN = 1;
  localparam int EVENT_ABORT = 2;
  localparam int EVENT_PROBE = 3;
  localparam int GIVE_UP_UNITS = 16;
  localparam int UNIT_BEAT = 100;

  typedef struct {
    int kind;
    int tag;
    logic [BMCD_DESC_W-1:0] desc;
  } event_t;

  // A burst the model opened, with the decisions made for it
  typedef struct {
    int s;
    int e;
    bit eight;
    logic [BMCD_DESC_W-1:0] desc;
    int decided;
    bit dropped;
  } opened_t;

  // One expected beat, a decision of a burst or an erase
  typedef struct {
    int burst;
    int k;
    string text;
  } item_t;

  symbol_t symbols[64][$];
  burst_t bursts[64][$];
  event_t events[64][$];
  string expected[64][$];
  string observed[64][$];
  string erase_expected[$];
  string erase_observed[$];
  int model_started = 0;
  int model_missed = 0;
  int model_cut = 0;
  int cuts_wanted = 0;
  int overlaps_wanted = 0;
  int cut_by_start = 0;
  int cut_and_given_up = 0;
  int model_ordered = 0;
  int model_parked = 0;
  int model_timed = 0;
  int quiet_wanted = 0;
  int timed_base[string];
  int erase_seen[string];
  int model_drained = 0;
  bit armed[64];
  int age[64];
  int last_beat[64];
  int tails_wanted = 0;
  int aborts_seen[4];

  // Reference arithmetic
  int angle_step[14] = '{8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};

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

  function automatic int round_real(real value);
    return int'($floor(value + 0.5));
  endfunction

  function automatic int modulo(longint value, longint base);
    return int'(((value % base) + base) % base);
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

  function automatic string erase_text(int slot, logic [BMCD_DESC_W-1:0] desc);
    return $sformatf("E slot=%0d desc=%h", slot, desc);
  endfunction

  function automatic int desc_tag(logic [BMCD_DESC_W-1:0] desc);
    return int'({desc[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W], desc[BMCD_DESC_START_LSB+:BMCD_TICK_W]});
  endfunction

  // A tag later than another, with the frame difference read as signed
  function automatic bit tag_later(int tag, int reference);
    int frame_ahead = ((tag >> BMCD_TICK_W) - (reference >> BMCD_TICK_W)) & 255;
    if (frame_ahead == 0) return (tag & 18'h3ffff) > (reference & 18'h3ffff);
    return frame_ahead < 128;
  endfunction

  // Tag of a burst's last symbol
  function automatic int end_tag(logic [BMCD_DESC_W-1:0] desc);
    int ticks = 2 << desc[BMCD_DESC_RATE_LSB+:BMCD_RATE_W];
    int last = int'(desc[BMCD_DESC_START_LSB+:BMCD_TICK_W]) +
        (int'(desc[BMCD_DESC_LEN_LSB+:BMCD_LEN_W]) - 1) * ticks;
    return int'({desc[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W], 18'(last)});
  endfunction

  // Beats of one burst for its decisions s to through: open, symbols, then close at e
  task automatic burst_beats(int slot, opened_t burst, int half, int through, ref string out[$]);
    int m = burst.eight ? 8 : 4;
    int w = burst.eight ? 13 : 14;
    int s = burst.s;
    int e = burst.e;
    int a[$], mag[$];
    int phi_previous, c_previous, x_previous, y_previous;
    longint su, sv;
    int marked, coef;
    int code;
    int known = (through + half < e) ? through + half : e;
    out.delete();
    out.push_back($sformatf("O slot=%0d mod=%0d desc=%h", slot, burst.eight, burst.desc));
    for (int j = s; j <= known; j++) begin
      int angle;
      longint magnitude;
      cordic(symbols[slot][j].i, symbols[slot][j].q, angle, magnitude);
      a.push_back(((angle + 8) >> 4) % 4096);
      mag.push_back(int'(magnitude >>> 2));
    end
    su = 0;
    sv = 0;
    marked = 0;
    coef = 0;
    for (int k = s; k <= through; k++) begin
      longint sx = 0, sy = 0;
      int arg, phi, previous, d_raw, d, t, c, n, g, q, x, y, r, xr, yr, u, v;
      longint unused_magnitude;
      int lo = (k - half > s) ? k - half : s;
      int hi = (k + half < e) ? k + half : e;
      for (int j = lo; j <= hi; j++) begin
        int p = ((((m * a[j-s]) % 4096) + 8) >> 4) % 256;
        sx += round_real(1023.0 * $cos(2.0 * 3.14159265358979 * p / 256.0));
        sy += round_real(1023.0 * $sin(2.0 * 3.14159265358979 * p / 256.0));
      end
      cordic(sx, sy, arg, unused_magnitude);
      previous = (k == s) ? 0 : phi_previous;
      d_raw = modulo((arg >> (16 - w)) - previous, 1 << w);
      d = (d_raw >= (1 << (w - 1))) ? d_raw - (1 << w) : d_raw;
      phi = modulo(previous + d, 65536);
      t = modulo(a[k-s] - (((phi + 8) >> 4) % 4096), 4096);
      c = ((t * m + 2048) >> 12) % m;
      n = modulo(c - c_previous, m);
      g = n ^ (n >> 1);
      q = ((t + 2) >> 2) % 1024;
      x = int'((longint'(mag[k-s]) *
                round_real(2047.0 * $cos(2.0 * 3.14159265358979 * q / 1024.0)) + 1024) >>> 11);
      y = int'((longint'(mag[k-s]) *
                round_real(2047.0 * $sin(2.0 * 3.14159265358979 * q / 1024.0)) + 1024) >>> 11);
      if (k > s)
        out.push_back(symbol_text(slot, x, y, x_previous, y_previous, g, k == e, burst.eight));
      r = burst.eight ? (c >> 1) : c;
      case (r)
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
      marked += symbols[slot][k].saturated;
      coef |= symbols[slot][k].coef;
      phi_previous = phi;
      c_previous   = c;
      x_previous   = x;
      y_previous   = y;
    end
    if (through < e) return;
    if (su <= 0) code = 0;
    else if (sv == 0) code = 255;
    else begin
      int ratio = 2 * log_code(su) - log_code(e - s + 1) - log_code(sv) - 32;
      code = 40 + ((771 * ratio) >>> 11);
      if (code < 0) code = 0;
      if (code > 255) code = 255;
    end
    out.push_back(
        $sformatf(
        "C slot=%0d mod=%0d esn0=%0d marked=%0d coef=%0d", slot, burst.eight, code, marked, coef));
  endtask

  // Walk a slot's stream as the demodulator page describes it
  task automatic model_slot(int slot, int half);
    opened_t opened[$];
    item_t items[$];
    bit pending = 0;
    logic [BMCD_DESC_W-1:0] pending_desc;
    int arrived = 0;
    foreach (events[slot][i]) begin
      event_t ev = events[slot][i];
      case (ev.kind)
        EVENT_SYMBOL: begin
          int k = arrived - half;
          int newest = opened.size() - 1;
          bit was_cut = 0;
          if (newest >= 0 && !opened[newest].dropped && arrived <= opened[newest].e) begin
            bit by_start = pending && ev.tag == desc_tag(pending_desc);
            if (by_start || tag_later(ev.tag, end_tag(opened[newest].desc))) begin
              logic [BMCD_DESC_W-1:0] cut_desc = opened[newest].desc;
              cut_desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK] = 1'b1;
              items.push_back('{-1, 0, erase_text(slot, cut_desc)});
              opened[newest].dropped = 1;
              model_cut++;
              was_cut = 1;
              if (by_start && !tag_later(ev.tag, end_tag(opened[newest].desc))) cut_by_start++;
            end
          end
          if (pending && tag_later(ev.tag, desc_tag(pending_desc))) begin
            logic [BMCD_DESC_W-1:0] given_up = pending_desc;
            given_up[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK] = 1'b1;
            items.push_back('{-1, 0, erase_text(slot, given_up)});
            model_missed++;
            cut_and_given_up += was_cut;
            pending = 0;
          end
          if (pending && ev.tag == desc_tag(pending_desc)) begin
            opened_t burst;
            foreach (opened[b])
            if (!opened[b].dropped && opened[b].s > arrived - half) model_parked++;
            burst.s = arrived;
            burst.e = arrived + int'(pending_desc[BMCD_DESC_LEN_LSB+:BMCD_LEN_W]) - 1;
            burst.eight = (pending_desc[BMCD_DESC_MOD_LSB+:BMCD_MOD_W] == BMCD_MOD_8PSK);
            burst.desc = pending_desc;
            burst.decided = -1;
            burst.dropped = 0;
            opened.push_back(burst);
            model_started++;
            pending = 0;
          end
          arrived++;
          foreach (opened[b]) begin
            if (!opened[b].dropped && k >= opened[b].s && k <= opened[b].e) begin
              opened[b].decided = k;
              items.push_back('{b, k, ""});
            end
          end
        end
        EVENT_PROBE: begin
          // Silence token: cut, give up, then L symbols of no burst
          int newest = opened.size() - 1;
          if (newest >= 0 && !opened[newest].dropped && arrived <= opened[newest].e) begin
            logic [BMCD_DESC_W-1:0] cut_desc = opened[newest].desc;
            cut_desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK] = 1'b1;
            items.push_back('{-1, 0, erase_text(slot, cut_desc)});
            opened[newest].dropped = 1;
            model_cut++;
          end
          if (pending) begin
            logic [BMCD_DESC_W-1:0] given_up = pending_desc;
            given_up[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK] = 1'b1;
            items.push_back('{-1, 0, erase_text(slot, given_up)});
            timed_base[$sformatf("%0d %0d", slot, desc_tag(pending_desc))] = ev.tag;
            model_missed++;
            model_timed++;
            pending = 0;
          end
          for (int n = 0; n < ((half > 0) ? half : 1); n++) begin
            int k = arrived - half;
            arrived++;
            foreach (opened[b]) begin
              if (!opened[b].dropped && k >= opened[b].s && k <= opened[b].e) begin
                opened[b].decided = k;
                items.push_back('{b, k, ""});
                if (k == opened[b].e) model_drained++;
              end
            end
          end
        end
        EVENT_OPEN: begin
          if (pending) begin
            logic [BMCD_DESC_W-1:0] given_up = pending_desc;
            given_up[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK] = 1'b1;
            items.push_back('{-1, 0, erase_text(slot, given_up)});
            model_missed++;
          end
          pending = 1;
          pending_desc = ev.desc;
        end
        default: begin
          int last = opened.size() - 1;
          if (pending && ev.tag == desc_tag(pending_desc)) begin
            pending = 0;
            items.push_back('{-1, 0, erase_text(slot, ev.desc)});
            aborts_seen[0]++;
          end else if (last >= 0 && !opened[last].dropped && opened[last].e > arrived - 1 - half && ev.tag == desc_tag(
                  opened[last].desc
              )) begin
            opened[last].dropped = 1;
            items.push_back('{-1, 0, erase_text(slot, ev.desc)});
            aborts_seen[(opened[last].decided>=opened[last].s)?2 : 1]++;
          end else begin
            aborts_seen[3]++;
          end
        end
      endcase
    end

    // Expand the decisions into beats
    begin
      string beats[$][$];
      foreach (opened[b]) begin
        string out[$];
        if (opened[b].decided >= opened[b].s)
          burst_beats(slot, opened[b], half, opened[b].decided, out);
        beats.push_back(out);
      end
      foreach (items[i]) begin
        if (items[i].burst < 0) begin
          expected[slot].push_back(items[i].text);
          model_ordered++;
        end else begin
          opened_t burst = opened[items[i].burst];
          expected[slot].push_back(beats[items[i].burst][items[i].k-burst.s]);
          if (items[i].k == burst.e)
            expected[slot].push_back(beats[items[i].burst][burst.e-burst.s+1]);
        end
      end
    end
  endtask

  // Decision latency from the on-time sample of symbol k + L
  int cycle = 0;
  int sample_cycle[64][$];
  int arrival_of[64][int];
  int decided[64];
  int max_latency = 0;

  function automatic void note_decision(int slot, bit open, logic [BMCD_DESC_W-1:0] desc);
    int k;
    if (open) decided[slot] = arrival_of[slot][desc_tag(desc)];
    else decided[slot]++;
    k = decided[slot] + int'(half_window);
    if (k < sample_cycle[slot].size() && sample_cycle[slot][k] >= 0 &&
        cycle - sample_cycle[slot][k] > max_latency)
      max_latency = cycle - sample_cycle[slot][k];
  endfunction

  // Capture the output stream
  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (rst_n && m_valid[lane]) begin
        automatic int slot = m_slot[lane];
        automatic int eight = (m_mod[lane] == BMCD_MOD_8PSK);
        automatic
        logic [BMCD_DESC_FLAGS_W-1:0]
        flags = m_desc[lane][BMCD_DESC_FLAGS_LSB+:BMCD_DESC_FLAGS_W];
        if (m_kind[lane] == 2'd0 || m_kind[lane] == 2'd1)
          note_decision(slot, m_kind[lane] == 2'd1, m_desc[lane]);
        case (m_kind[lane])
          2'd0:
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
          default: begin
            if (m_mod[lane] != 2'd0) $fatal(1, "erase beat with modulation %0d", m_mod[lane]);
            if (flags[BMCD_FLAG_ERASE] || flags[BMCD_FLAG_PLAN_ERROR])
              erase_observed.push_back(erase_text(slot, m_desc[lane]));
            else begin
              observed[slot].push_back(erase_text(slot, m_desc[lane]));
              erase_seen[$sformatf("%0d %0d", slot, desc_tag(m_desc[lane]))] = cycle;
            end
          end
        endcase
      end
    end
  end

  // Cycle watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > 3_000_000) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  int slot_rate[64];
  int frame_of[64];
  int tick_offset[64];

  function automatic logic [BMCD_DESC_W-1:0] make_desc(int slot, int length, bit eight,
                                                       int start_tick);
    logic [BMCD_DESC_W-1:0] desc = '0;
    desc[BMCD_DESC_TYPE_LSB+:BMCD_TYPE_W] = BMCD_TYPE_DATA;
    desc[BMCD_DESC_RATE_LSB+:BMCD_RATE_W] = 2'(slot_rate[slot]);
    desc[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W] = 8'(frame_of[slot]);
    desc[BMCD_DESC_MOD_LSB+:BMCD_MOD_W] = eight ? BMCD_MOD_8PSK : BMCD_MOD_QPSK;
    desc[BMCD_DESC_LEN_LSB+:BMCD_LEN_W] = length[8:0];
    desc[BMCD_DESC_TERMINAL_LSB+:BMCD_TERMINAL_W] = $urandom_range(0, 4095);
    desc[BMCD_DESC_SLOT_LSB+:BMCD_SLOT_W] = slot[5:0];
    desc[BMCD_DESC_TS_LSB+:BMCD_TS_W] = $urandom_range(0, 31);
    desc[BMCD_DESC_START_LSB+:BMCD_TICK_W] = start_tick[17:0];
    if ($urandom_range(0, 9) == 0) desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_COEF_ERROR] = 1'b1;
    return desc;
  endfunction

  // A marker that is erased at once or ignored, and the erase beat it should give
  function automatic logic [BMCD_DESC_W-1:0] side_marker(int slot, output bit gives_erase);
    logic [BMCD_DESC_W-1:0] desc = make_desc(
        slot, $urandom_range(1, 256), 1'($urandom_range(0, 1)), $urandom_range(0, 262143)
    );
    logic [1:0] burst_type = 2'($urandom_range(0, 3));
    logic [3:0] flags;
    case ($urandom_range(
        0, 5
    ))
      0: flags = 4'b1000;
      1: flags = 4'b1010;
      2: flags = 4'b1001;
      3: flags = 4'b0001;
      4: flags = 4'b0010;
      default: flags = 4'b0000;
    endcase
    if (flags == 4'b0010 || flags == 4'b0000)
      burst_type = 2'($urandom_range(0, 1)) ? BMCD_TYPE_SYNC : BMCD_TYPE_ACQ;
    desc[BMCD_DESC_TYPE_LSB+:BMCD_TYPE_W] = burst_type;
    desc[BMCD_DESC_FLAGS_LSB+:BMCD_DESC_FLAGS_W] = flags;
    gives_erase = flags[BMCD_FLAG_PLAN_ERROR] || (flags[BMCD_FLAG_ERASE] && burst_type == BMCD_TYPE_DATA);
    return desc;
  endfunction

  // Opening marker
  function automatic void open_event(int slot, logic [BMCD_DESC_W-1:0] desc);
    events[slot].push_back('{EVENT_OPEN, desc_tag(desc), desc});
  endfunction

  // Time-base unit start, with the silence tokens of timers that run out
  function automatic void unit_event();
    for (int slot = 0; slot < 64; slot++) begin
      if (armed[slot]) begin
        age[slot]++;
        if (age[slot] == GIVE_UP_UNITS) begin
          events[slot].push_back('{EVENT_PROBE, last_beat[slot], '0});
          armed[slot] = 0;

          // Symbols of no burst that the token stands for
          for (int n = 0; n < ((half_window > 0) ? int'(half_window) : 1); n++) begin
            symbols[slot].push_back('{0, 0, 0, 0});
            sample_cycle[slot].push_back(-1);
          end
        end
      end
    end
  endfunction

  function automatic int gaussian(int sigma);
    int sum = 0;
    for (int i = 0; i < 12; i++) sum += $urandom_range(0, 4095);
    return ((sum - 6 * 4096) * sigma) / 4096;
  endfunction

  initial begin
    int half;
    int blocks;
    int noise;
    int aborts;
    int skips;
    int phantoms;
    int sides;
    int cuts;
    int jumps;
    int overlaps;
    int tails;
    int quiet;
    int quiet_until[64];
    bit tail_cut[64][int];
    bit lead_kept[64][int];
    int gap_start[64];
    int gap_end[64];
    int gaps = 0;
    int frame_jumps = 0;
    int overlap_markers = 0;
    int burst_index[64];
    logic [BMCD_DESC_W-1:0] last_desc[64];
    bit has_last[64];
    real phase[64];
    int lane_slots[LANES][SLOTS_PER_LANE];

    if (!$value$plusargs("half=%d", half)) half = 8;
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 200;
    if (!$value$plusargs("noise=%d", noise)) noise = 600;
    if (!$value$plusargs("aborts=%d", aborts)) aborts = 0;
    if (!$value$plusargs("skips=%d", skips)) skips = 0;
    if (!$value$plusargs("phantoms=%d", phantoms)) phantoms = 0;
    if (!$value$plusargs("sides=%d", sides)) sides = 0;
    if (!$value$plusargs("cuts=%d", cuts)) cuts = 0;
    if (!$value$plusargs("jumps=%d", jumps)) jumps = 0;
    if (!$value$plusargs("overlaps=%d", overlaps)) overlaps = 0;
    if (!$value$plusargs("tails=%d", tails)) tails = 0;
    if (!$value$plusargs("quiet=%d", quiet)) quiet = 0;
    quiet_wanted = quiet;
    tails_wanted = tails;
    cuts_wanted = cuts;
    overlaps_wanted = overlaps;
    half_window = half[4:0];
    $display("INFO half window %0d, %0d blocks, noise %0d", half, blocks, noise);
    $display(
        "INFO per mille: aborts %0d, skipped starts %0d, phantom markers %0d, side markers %0d",
        aborts, skips, phantoms, sides);
    $display("INFO per mille: gaps %0d, frame jumps in gaps %0d, overlapping markers %0d", cuts,
             jumps, overlaps);
    $display("INFO per mille: gaps from a burst's end to 8 symbols before the next start %0d",
             tails);
    $display("INFO per mille: phantom markers followed by 24 silent blocks %0d", quiet);

    for (int lane = 0; lane < LANES; lane++) begin
      s_valid[lane]  = 0;
      s_marker[lane] = 0;
      for (int k = 0; k < SLOTS_PER_LANE; k++) lane_slots[lane][k] = lane * 32 + 3 * k + 1;
    end

    // Plan the bursts of every slot
    for (int slot = 0; slot < 64; slot++) begin
      automatic int position = $urandom_range(2, 10);
      slot_rate[slot] = $urandom_range(0, 2);
      frame_of[slot] = $urandom_range(0, 255);
      tick_offset[slot] = 0;
      gap_start[slot] = 0;
      gap_end[slot] = 0;
      quiet_until[slot] = 0;
      armed[slot] = 0;
      age[slot] = 0;
      phase[slot] = $urandom_range(0, 6283) / 1000.0;
      burst_index[slot] = 0;
      has_last[slot] = 0;
      while (position < blocks * 4 - 20) begin
        burst_t burst;
        int spacing;
        burst.start  = position;
        burst.length = ($urandom_range(0, 9) == 0) ? $urandom_range(1, 3) : $urandom_range(4, 80);
        burst.eight  = $urandom_range(0, 1);
        burst.skip   = ($urandom_range(0, 999) < skips);
        burst.desc   = make_desc(slot, burst.length, burst.eight, 0);
        bursts[slot].push_back(burst);
        spacing = burst.length + $urandom_range(0, 12);
        if (spacing < 12) spacing = 12;
        if (spacing < half) spacing = half;
        position += spacing;
      end

      // Keep the 8 symbols ahead of every start, as post delivers them after a flush
      foreach (bursts[slot][b]) begin
        for (int j = 1; j <= 8; j++) lead_kept[slot][bursts[slot][b].start-j] = 1;
        if (b > 0 && $urandom_range(0, 999) < tails) begin
          automatic burst_t previous = bursts[slot][b-1];
          for (
              int j = previous.start + previous.length + $urandom_range(0, 2);
              j < bursts[slot][b].start - 8;
              j++
          )
          tail_cut[slot][j] = 1;
        end
      end
    end

    repeat (5) @(posedge clk);
    rst_n = 1;

    // Drive the lanes at the falling edge
    // The unit's gated clocks rise after the processes woken by the rising
    // edge, so inputs changed at that edge would reach the gated flops early.
    @(negedge clk);

    // Send blocks of 8 samples, 4 symbols, per slot, with a free beat after them
    for (int block = 0; block < blocks; block++) begin
      if (block % 50 == 0) $display("INFO block %0d of %0d", block, blocks);

      // Cut some slots off for a while, as a re-lock flush does
      for (int lane = 0; lane < LANES; lane++) begin
        for (int k = 0; k < SLOTS_PER_LANE; k++) begin
          automatic int slot = lane_slots[lane][k];
          if (block * 4 >= gap_end[slot] && $urandom_range(0, 999) < cuts) begin
            gap_start[slot] = block * 4 + $urandom_range(0, 3);
            gap_end[slot]   = gap_start[slot] + $urandom_range(1, 40);
            gaps++;
            if ($urandom_range(0, 999) < jumps) begin
              frame_of[slot] = (frame_of[slot] + 1) % 256;
              tick_offset[slot] = (2 << slot_rate[slot]) * gap_start[slot];
              frame_jumps++;
            end
          end
        end
      end
      for (int beat = 0; beat < PERIOD; beat++) begin
        unit_start = (beat == UNIT_BEAT);
        if (unit_start) unit_event();
        for (int lane = 0; lane < LANES; lane++) begin
          automatic int k = beat / 10;
          automatic int offset = beat % 10;
          s_valid[lane] = 0;
          s_marker[lane] = 0;
          s_on_time[lane] = 0;
          s_data[lane] = '0;
          s_saturated[lane] = 0;
          s_coef[lane] = 0;
          if (k < SLOTS_PER_LANE) begin
            automatic int slot = lane_slots[lane][k];
            if (block < quiet_until[slot]) begin
              // Drop the bursts planned inside a silence
              while (burst_index[slot] < bursts[slot].size() &&
                     bursts[slot][burst_index[slot]].start <= block * 4 + 8)
              burst_index[slot]++;
            end else if (offset == 0 && burst_index[slot] < bursts[slot].size() &&
                bursts[slot][burst_index[slot]].start <= block * 4 + 8) begin
              automatic burst_t burst = bursts[slot][burst_index[slot]];
              automatic int start_tick = (2 << slot_rate[slot]) * burst.start - tick_offset[slot];
              burst.desc[BMCD_DESC_START_LSB+:BMCD_TICK_W] = 18'(start_tick + burst.skip);
              burst.desc[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W] = 8'(frame_of[slot]);
              s_valid[lane] = 1;
              s_marker[lane] = 1;
              s_slot[lane] = slot[5:0];
              s_desc[lane] = burst.desc;
              burst_index[slot]++;
              if ($urandom_range(0, 15) == 0) begin
                s_desc[lane] = make_desc(slot, 5, 1'b0, 0);
                s_desc[lane][BMCD_DESC_FLAGS_LSB+BMCD_FLAG_PLAN_ERROR] = 1'b1;
                erase_expected.push_back(erase_text(slot, s_desc[lane]));
              end else begin
                open_event(slot, burst.desc);
                last_desc[slot] = burst.desc;
                has_last[slot]  = 1;
              end
              s_tag[lane] = 26'(desc_tag(s_desc[lane]));
            end else if (offset >= 1 && offset <= 8 && (lead_kept[slot].exists(
                    (block * 8 + offset - 1) / 2
                ) || !(tail_cut[slot].exists(
                    (block * 8 + offset - 1) / 2
                ) || ((block * 8 + offset - 1) / 2 >= gap_start[slot] &&
                      (block * 8 + offset - 1) / 2 < gap_end[slot])))) begin
              automatic int half_symbol = block * 8 + offset - 1;
              automatic int tick = (1 << slot_rate[slot]) * half_symbol - tick_offset[slot];
              automatic bit on_time = (half_symbol % 2 == 0);
              s_valid[lane] = 1;
              s_slot[lane] = slot[5:0];
              s_tag[lane] = {8'(frame_of[slot]), 18'(tick)};
              s_on_time[lane] = on_time;
              s_saturated[lane] = ($urandom_range(0, 19) == 0);
              s_coef[lane] = ($urandom_range(0, 199) == 0);
              s_desc[lane] = '0;
              if (on_time) begin
                automatic int points = 8;
                automatic int point = $urandom_range(0, points - 1);
                automatic real angle = phase[slot] + 2.0 * 3.14159265358979 * point / points;
                symbol_t symbol;
                phase[slot] += 0.004;
                symbol.i = round_real(6000.0 * $cos(angle)) + gaussian(noise);
                symbol.q = round_real(6000.0 * $sin(angle)) + gaussian(noise);
                symbol.saturated = s_saturated[lane];
                symbol.coef = s_coef[lane];
                symbols[slot].push_back(symbol);
                arrival_of[slot][int'(s_tag[lane])] = sample_cycle[slot].size();
                sample_cycle[slot].push_back(cycle);
                events[slot].push_back('{EVENT_SYMBOL, int'(s_tag[lane]), '0});
                s_data[lane] = {16'(symbol.q), 16'(symbol.i)};
              end else begin
                s_data[lane] = {16'(gaussian(noise)), 16'(gaussian(noise))};
              end
            end else if (offset == 9) begin
              automatic int pick = $urandom_range(0, 999);
              s_slot[lane] = slot[5:0];
              if (pick < aborts) begin
                // Abort the slot's newest burst, or a descriptor it never had
                s_desc[lane] = has_last[slot] && $urandom_range(0, 3) != 0 ? last_desc[slot] :
                    make_desc(slot, 10, 1'b0, 2 * $urandom_range(0, blocks * 4));
                s_desc[lane][BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK] = 1'b1;
                events[slot].push_back('{EVENT_ABORT, desc_tag(s_desc[lane]), s_desc[lane]});
                s_valid[lane] = 1;
              end else if (pick < aborts + phantoms) begin
                // Open a burst whose start is never on time
                s_desc[lane] = make_desc(
                    slot,
                    $urandom_range(
                        1, 40
                    ),
                    1'($urandom_range(
                        0, 1
                    )),
                    (1 << slot_rate[slot]) * (block * 8 + 2 * $urandom_range(
                        0, 6) + 9) - tick_offset[slot]
                );
                open_event(slot, s_desc[lane]);
                s_valid[lane] = 1;
                if ($urandom_range(0, 999) < quiet) quiet_until[slot] = block + 25;
              end else if (pick < aborts + phantoms + overlaps) begin
                // Open a burst inside the slot's newest burst, so that its start cuts it
                automatic int current = burst_index[slot] - 1;
                automatic int start = (block + 1) * 4 + $urandom_range(2, 6);
                automatic int apart = (half > 12) ? half : 12;
                if (current >= 0 && start >= bursts[slot][current].start + apart &&
                    start < bursts[slot][current].start + bursts[slot][current].length &&
                    (burst_index[slot] >= bursts[slot].size() ||
                     bursts[slot][burst_index[slot]].start >= start + apart)) begin
                  s_desc[lane] = make_desc(
                      slot,
                      $urandom_range(
                          1, 60
                      ),
                      1'($urandom_range(
                          0, 1
                      )),
                      (2 << slot_rate[slot]) * start - tick_offset[slot]
                  );
                  open_event(slot, s_desc[lane]);
                  last_desc[slot] = s_desc[lane];
                  s_valid[lane]   = 1;
                  overlap_markers++;
                end
              end else if (pick < aborts + phantoms + overlaps + sides) begin
                automatic bit gives_erase;
                s_desc[lane] = side_marker(slot, gives_erase);
                if (gives_erase) erase_expected.push_back(erase_text(slot, s_desc[lane]));
                s_valid[lane] = 1;
              end
              s_marker[lane] = s_valid[lane];
              s_tag[lane] = 26'(desc_tag(s_desc[lane]));
            end
          end
          if (s_valid[lane]) begin
            armed[s_slot[lane]] = 1;
            age[s_slot[lane]] = 0;
            last_beat[s_slot[lane]] = cycle;
          end
        end
        @(negedge clk);
      end
    end
    for (int lane = 0; lane < LANES; lane++) s_valid[lane] = 0;
    repeat (200) @(posedge clk);
    $display("MEASURE gaps %0d frame_jumps %0d overlapping_markers %0d", gaps, frame_jumps,
             overlap_markers);
    if (jumps > 0 && frame_jumps == 0) $fatal(1, "no gap changed the frame number");
    check_results(half);
  end

  task automatic check_results(int half);
    int errors = 0;
    int checked_beats = 0;
    int ordered_seen = 0;
    int timed_latency = 0;
    for (int slot = 0; slot < 64; slot++) begin
      model_slot(slot, half);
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
      if (observed[slot].size() > expected[slot].size()) begin
        $display("ERROR slot %0d has %0d extra beats, first %s", slot,
                 observed[slot].size() - expected[slot].size(),
                 observed[slot][expected[slot].size()]);
        errors++;
      end
      foreach (observed[slot][i]) if (observed[slot][i].substr(0, 0) == "E") ordered_seen++;
    end
    erase_expected.sort();
    erase_observed.sort();
    if (erase_observed != erase_expected) begin
      $display("ERROR %0d immediate erase beats, expected %0d", erase_observed.size(),
               erase_expected.size());
      errors++;
    end
    $display("MEASURE bursts_opened %0d", model_started);
    $display("MEASURE beats_checked %0d", checked_beats);
    $display("MEASURE max_decision_latency %0d cycles", max_latency);
    $display("MEASURE erase_beats immediate %0d ordered %0d", erase_observed.size(), ordered_seen);
    $display("MEASURE given_up %0d", model_missed);
    $display("MEASURE started_before_previous_opened %0d", model_parked);
    $display("MEASURE cut %0d by_start_only %0d with_give_up %0d", model_cut, cut_by_start,
             cut_and_given_up);
    $display("MEASURE aborts pending %0d open_undecided %0d open_decided %0d ignored %0d",
             aborts_seen[0], aborts_seen[1], aborts_seen[2], aborts_seen[3]);
    $display("MEASURE stat_bursts %0d stat_erased %0d stat_missed %0d", stat_bursts, stat_erased,
             stat_missed);
    foreach (timed_base[key]) begin
      if (!erase_seen.exists(key)) $fatal(1, "no erase beat for the timed give-up of %s", key);
      if (erase_seen[key] - timed_base[key] > timed_latency)
        timed_latency = erase_seen[key] - timed_base[key];
    end
    $display("MEASURE silence give_up %0d closed %0d max_latency_from_last_beat %0d cycles",
             model_timed, model_drained, timed_latency);
    if (quiet_wanted > 0 && model_timed == 0) $fatal(1, "no pending burst was given up by time");
    if (quiet_wanted > 0 && model_drained == 0) $fatal(1, "no burst was closed by a silence token");
    if (timed_latency > (GIVE_UP_UNITS + 1) * PERIOD)
      $fatal(1, "a timed give-up left %0d cycles after the slot's last beat", timed_latency);
    if (model_started == 0) $fatal(1, "no burst was opened");
    if (cuts_wanted > 0 && model_cut == 0) $fatal(1, "no burst was cut");
    if (overlaps_wanted > 0 && cut_by_start == 0) $fatal(1, "no burst was cut by a start alone");
    if (tails_wanted > 0 && model_parked == 0)
      $fatal(1, "no burst started before the previous one was opened");
    if (max_latency > 64) $fatal(1, "a decision left %0d cycles after symbol k + L", max_latency);
    if (stat_bursts != model_started) $fatal(1, "bursts counter is %0d", stat_bursts);
    if (stat_missed != model_missed) $fatal(1, "missed counter is %0d", stat_missed);
    if (stat_erased != erase_expected.size() + model_ordered)
      $fatal(1, "erased counter is %0d", stat_erased);
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  endtask

endmodule
