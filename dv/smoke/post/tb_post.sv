// Post smoke bench

module tb_post;

  `include "bmcd_defs.vh"
  `include "bmcd_filter_tables.vh"

  localparam int LEAD_DATA = 8;
  localparam int FRAME_TICKS = 256;
  localparam int TERMINALS = 16;
  localparam int MAX_BURSTS = 64;
  localparam int MIN_SPACING = 8 * 19;

  // Filter sizes and delays as the specification gives them
  localparam int N1 = BMCD_HB1_TAPS;
  localparam int N2 = BMCD_HB2_TAPS;
  localparam int N3 = BMCD_RRC_TAPS;
  localparam int K1 = (N1 + 1) / 4;
  localparam int K2 = (N2 + 1) / 4;
  localparam int S = (N3 - 1) / 4;
  localparam int F0 = 2 * S;
  localparam int F1 = (2 * K1 - 1) + 4 * S;
  localparam int F2 = (2 * K1 - 1) + 2 * (2 * K2 - 1) + 8 * S;

  logic   clk = 0;
  logic   rst_n = 0;
  longint cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  logic s_valid = 0, s_first = 0, s_saturated = 0, s_coef_error = 0;
  logic [5:0] s_bin_a = 0, s_bin_b = 0;
  logic [35:0] s_data_a = 0, s_data_b = 0;
  logic [25:0] s_tag = 0;
  logic desc_valid = 0;
  logic [BMCD_DESC_W-1:0] desc = 0;
  logic frame_relock = 0;
  logic [63:0] slot_enable = 0;
  logic term_req;
  logic [11:0] term_index;
  logic [15:0] term_freq;
  logic term_error;
  logic phase_req;
  logic [5:0] phase_slot;
  logic [15:0] phase_word;
  logic m_valid[2], m_marker[2], m_on_time[2], m_saturated[2], m_coef_error[2];
  logic [5:0] m_slot[2];
  logic [25:0] m_tag[2];
  logic [1:0] m_rate[2];
  logic [31:0] m_data[2];
  logic [67:0] m_desc[2];

  // Frame lengths, FRAME_TICKS up to change_frame and second_length from there on
  int change_frame = -1;
  int second_length = FRAME_TICKS;

  function automatic int frame_length(int frame);
    return (change_frame >= 0 && frame >= change_frame) ? second_length : FRAME_TICKS;
  endfunction

  function automatic int frame_origin(int frame);
    if (change_frame < 0 || frame <= change_frame) return frame * FRAME_TICKS;
    return change_frame * FRAME_TICKS + (frame - change_frame) * second_length;
  endfunction

  function automatic int frame_of(int absolute);
    int frame = 0;
    while (frame_origin(frame + 1) <= absolute) frame++;
    return frame;
  endfunction

  // Lengths of the frames around the input frame, as plan drives them
  logic [71:0] frame_lengths;

  always @(posedge clk) begin
    for (int offset = -2; offset <= 1; offset++) begin
      automatic int frame = int'(s_tag[25:18]) + offset;
      frame_lengths[((frame+4)%4)*18+:18] <= 18'(frame_length(frame < 0 ? 0 : frame));
    end
  end

  bmcd_post #(
      .MARKER_LEAD_DATA(LEAD_DATA)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (s_valid),
      .s_first      (s_first),
      .s_bin_a      (s_bin_a),
      .s_data_a     (s_data_a),
      .s_bin_b      (s_bin_b),
      .s_data_b     (s_data_b),
      .s_tag        (s_tag),
      .s_saturated  (s_saturated),
      .s_coef_error (s_coef_error),
      .s_hold_a     (1'b0),
      .s_hold_b     (1'b0),
      .desc_valid   (desc_valid),
      .desc         (desc),
      .frame_relock (frame_relock),
      .slot_enable  (slot_enable),
      .frame_lengths(frame_lengths),
      .term_req     (term_req),
      .term_index   (term_index),
      .term_freq    (term_freq),
      .term_error   (term_error),
      .phase_req    (phase_req),
      .phase_slot   (phase_slot),
      .phase_word   (phase_word),
      .m0_valid     (m_valid[0]),
      .m0_marker    (m_marker[0]),
      .m0_slot      (m_slot[0]),
      .m0_tag       (m_tag[0]),
      .m0_rate      (m_rate[0]),
      .m0_on_time   (m_on_time[0]),
      .m0_data      (m_data[0]),
      .m0_saturated (m_saturated[0]),
      .m0_coef_error(m_coef_error[0]),
      .m0_desc      (m_desc[0]),
      .m1_valid     (m_valid[1]),
      .m1_marker    (m_marker[1]),
      .m1_slot      (m_slot[1]),
      .m1_tag       (m_tag[1]),
      .m1_rate      (m_rate[1]),
      .m1_on_time   (m_on_time[1]),
      .m1_data      (m_data[1]),
      .m1_saturated (m_saturated[1]),
      .m1_coef_error(m_coef_error[1]),
      .m1_desc      (m_desc[1])
  );

  bind bmcd_post bmcd_post_checker post_checker (.*);

  // Lookup tables in csr
  logic [15:0] slot_phase[64];
  logic [15:0] term_table[TERMINALS];
  bit term_bad[TERMINALS];
  logic [15:0] term_pipe[4];
  logic term_error_pipe[4];
  logic [11:0] term_index_pipe[4];

  always @(posedge clk) begin
    phase_word <= phase_req ? slot_phase[phase_slot] : 16'hxxxx;
    term_pipe[0] <= term_table[term_index%TERMINALS];
    term_error_pipe[0] <= term_bad[term_index%TERMINALS];
    for (int i = 1; i < 4; i++) begin
      term_pipe[i] <= term_pipe[i-1];
      term_error_pipe[i] <= term_error_pipe[i-1];
    end
  end

  assign term_freq  = term_error_pipe[BMCD_TERM_LATENCY-1] ? 16'd0 : term_pipe[BMCD_TERM_LATENCY-1];
  assign term_error = term_error_pipe[BMCD_TERM_LATENCY-1];

  // Expected output beats
  typedef struct {
    bit marker;
    logic [25:0] tag;
    logic [1:0] rate;
    bit on_time;
    logic [31:0] data;
    bit saturated;
    bit coef_error;
    logic [67:0] desc;
  } beat_t;

  beat_t expected[64][$];

  typedef struct {
    int slot;
    logic [25:0] tag;
    logic [1:0] rate;
    logic [67:0] desc;
  } erase_t;

  erase_t erase_expected[$];
  int erase_sent = 0;
  int sent_total = 0;
  int erase_in_idle = 0;
  int compared_samples = 0;
  int compared_markers = 0;
  int compared_by_rate[3];
  int errors = 0;

  // Reference arithmetic
  function automatic longint rnd(longint value, int shift);
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function automatic int sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  int sine_table[513];

  function automatic int ticks_per_symbol(int rate);
    return rate == 0 ? 2 : rate == 1 ? 4 : 8;
  endfunction

  function automatic int filter_delay(int rate);
    return rate == 0 ? F0 : rate == 1 ? F1 : F2;
  endfunction

  // Burst plan
  typedef struct {
    int start;
    int rate;
    int kind;
    int length;
    int terminal;
    int lead;
    int switch_tick;
    int marker_tick;
    logic [67:0] desc;
  } burst_t;

  burst_t bursts[64][$];
  int send_index[64];
  int next_index[64];
  int switched_unit[64];
  bit marked[64][$];

  function automatic logic [67:0] pack_desc(burst_t b, int slot);
    logic [67:0] d = '0;
    d[BMCD_DESC_TYPE_LSB+:BMCD_TYPE_W] = 2'(b.kind);
    d[BMCD_DESC_RATE_LSB+:BMCD_RATE_W] = 2'(b.rate);
    d[BMCD_DESC_MOD_LSB+:BMCD_MOD_W] = 2'($urandom_range(1));
    d[BMCD_DESC_LEN_LSB+:BMCD_LEN_W] = 9'(b.length);
    d[BMCD_DESC_TERMINAL_LSB+:BMCD_TERMINAL_W] = 12'(b.terminal);
    d[BMCD_DESC_SLOT_LSB+:BMCD_SLOT_W] = 6'(slot);
    d[BMCD_DESC_TS_LSB+:BMCD_TS_W] = 5'((b.start - frame_origin(frame_of(b.start))) / 128);
    d[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W] = 8'(frame_of(b.start));
    d[BMCD_DESC_START_LSB+:BMCD_TICK_W] = 18'(b.start - frame_origin(frame_of(b.start)));
    return d;
  endfunction

  // Release tick on the time line of the run
  function automatic int release_of(burst_t b);
    int rate = b.rate == 3 ? 2 : b.rate;
    int symbol = ticks_per_symbol(rate);
    return b.start + (b.length - 1) * symbol + symbol / 2 + 12 + filter_delay(rate);
  endfunction

  // Plan bursts at least a minimum time slot apart, with the guard between rates
  task automatic plan_slot(int slot, int unit_count);
    int cursor = 8 * $urandom_range(4, 12);
    int last_end = -1000;
    int last_rate = -1;
    int last_kind = 0;
    int last_start = -1000;
    forever begin
      burst_t b;
      int tail;
      int symbol;
      if (last_rate >= 0 && $urandom_range(99) < 60) b.rate = last_rate;
      else b.rate = $urandom_range(99) < 10 ? 3 : $urandom_range(2);
      b.kind = $urandom_range(1, 3);
      b.length = $urandom_range(4, 40);
      b.terminal = $urandom_range(TERMINALS - 1);
      b.lead = (b.kind == BMCD_TYPE_DATA) ? LEAD_DATA : 8;
      symbol = ticks_per_symbol(b.rate == 3 ? 2 : b.rate);
      b.start = (cursor + 7) / 8 * 8;
      if (last_rate >= 0) begin
        int old_symbol = ticks_per_symbol(last_rate);
        int fill = filter_delay(b.rate == 3 ? 2 : b.rate) - 12;
        tail = (last_kind == BMCD_TYPE_ACQ ? 8 : 16) * old_symbol;
        if ((b.rate == 3 ? 2 : b.rate) != last_rate) begin
          int guard = tail + filter_delay(
              last_rate
          ) + 13 + b.lead * symbol + 8 * ((fill + 7 + 8) / 8 - 1);
          while (b.start - last_end < guard) b.start += 8;
        end
      end
      while (b.start < last_start + MIN_SPACING) b.start += 8;
      b.switch_tick = b.start - (b.lead * symbol + filter_delay(b.rate == 3 ? 2 : b.rate) - 12);
      b.marker_tick = b.start + (12 + filter_delay(b.rate == 3 ? 2 : b.rate) - b.lead * symbol);
      while (b.switch_tick < 32) begin
        b.start += 8;
        b.switch_tick += 8;
        b.marker_tick += 8;
      end
      if (b.marker_tick / 8 + 8 >= unit_count) break;

      // Keep the release within the frame after the start's, as a burst that fits its time slot does
      while (b.length > 1 && release_of(b) >= frame_origin(frame_of(b.start) + 2)) b.length--;
      b.desc = pack_desc(b, slot);
      bursts[slot].push_back(b);
      marked[slot].push_back(0);
      last_end = b.start + (b.length - 1) * symbol;
      last_rate = b.rate == 3 ? 2 : b.rate;
      last_kind = b.kind;
      last_start = b.start;
      cursor = $urandom_range(1) ? last_end + symbol : last_end + symbol * $urandom_range(1, 40);
    end
  endtask

  // Slot model state
  typedef struct {
    longint i;
    longint q;
  } cplx_t;

  int nco_phase[64];
  int nco_freq[64];
  int rate_now[64];
  bit marker_pending[64];
  int marker_at[64];
  burst_t current[64];
  int current_index[64];
  bit have_current[64];
  bit context_valid[64];
  bit open[64];
  bit word_pending[64];
  int word_value[64];
  int word_time[64];
  int release_time[64];
  bit flush_flag[64];
  cplx_t hist1[64][$];
  cplx_t hist2[64][$];
  cplx_t hist3[64][$];

  // Coverage of the switch rules
  int switches_delayed = 0;
  int switches_before_marker = 0;
  int words_mid_block = 0;
  int words_at_once = 0;
  int rate_closes = 0;
  int flush_markers = 0;
  int erase_markers = 0;
  int intake_erased = 0;
  int replaced = 0;
  int expired = 0;
  int erased_current = 0;

  // Directed slot kept forced off, with its descriptors sent at fixed units
  int forced_slot;
  int first_at;
  int second_at;

  // Re-lock in the cycle in which the forced slot's first expiry enters the erasure queue.
  // On an idle lane a unit arrives two cycles after the first bin pair of the next unit (P),
  // the expiry check follows in P + 3, its entry enters the queue in P + 6 and leaves in P + 8.
  localparam int RELOCK_PAIR = 6;
  localparam int EXPIRY_LEAVE = 8;
  bit expiry_relock;
  int expiry_relock_unit = -1;
  longint relock_cycle = -1;
  longint unit_first_cycle[int];
  longint expiry_leave_cycle[int];

  longint coef1[N1];
  longint coef2[N2];
  longint coef3[N3];

  function automatic cplx_t convolve(int slot, int filter, cplx_t x);
    cplx_t y;
    longint acc_i = 0, acc_q = 0;
    int frac = filter == 0 ? BMCD_HB1_FRAC : filter == 1 ? BMCD_HB2_FRAC : BMCD_RRC_FRAC;
    if (filter == 0) begin
      hist1[slot].push_front(x);
      while (hist1[slot].size() > N1) void'(hist1[slot].pop_back());
      for (int i = 0; i < hist1[slot].size(); i++) begin
        acc_i += coef1[i] * hist1[slot][i].i;
        acc_q += coef1[i] * hist1[slot][i].q;
      end
    end else if (filter == 1) begin
      hist2[slot].push_front(x);
      while (hist2[slot].size() > N2) void'(hist2[slot].pop_back());
      for (int i = 0; i < hist2[slot].size(); i++) begin
        acc_i += coef2[i] * hist2[slot][i].i;
        acc_q += coef2[i] * hist2[slot][i].q;
      end
    end else begin
      hist3[slot].push_front(x);
      while (hist3[slot].size() > N3) void'(hist3[slot].pop_back());
      for (int i = 0; i < hist3[slot].size(); i++) begin
        acc_i += coef3[i] * hist3[slot][i].i;
        acc_q += coef3[i] * hist3[slot][i].q;
      end
    end
    y.i = sat16(rnd(acc_i, frac));
    y.q = sat16(rnd(acc_q, frac));
    return y;
  endfunction

  function automatic logic [25:0] tag_of(int absolute);
    automatic int frame = frame_of(absolute);
    return {8'(frame), 18'(absolute - frame_origin(frame))};
  endfunction

  // Samples and flags per tick of the unit being modelled
  logic [35:0] unit_bins[8][64];
  bit unit_saturated[8];
  bit unit_coef_error[8];
  logic [63:0] unit_enable[int];

  function automatic int frequency_of(burst_t b);
    return term_bad[b.terminal] ? 0 : int'($signed(term_table[b.terminal]));
  endfunction

  // Flush marker of one descriptor
  function automatic void flush_marker(int s, logic [67:0] d, int r);
    beat_t m;
    m = '{
        marker: 1,
        tag: {d[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W], d[BMCD_DESC_START_LSB+:BMCD_TICK_W]},
        rate: 2'(r),
        on_time: 0,
        data: 0,
        saturated: 0,
        coef_error: 0,
        desc: d
    };
    expected[s].push_back(m);
    flush_markers++;
  endfunction

  // Flush block after a re-lock, current descriptor first and then the next one
  function automatic void flush_block(int s);
    logic [67:0] d;
    context_valid[s] = 1;
    if (have_current[s]) begin
      d = current[s].desc;
      d[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK] = 1'b1;
      if (marker_pending[s]) begin
        d[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE] = 1'b1;
        marked[s][current_index[s]] = 1;
      end
      flush_marker(s, d, rate_now[s]);
    end
    if (next_index[s] >= 0) begin
      burst_t b = bursts[s][next_index[s]];
      d = b.desc;
      d[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_COEF_ERROR] |= term_bad[b.terminal];
      d[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK] = 1'b1;
      d[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE] = 1'b1;
      marked[s][next_index[s]] = 1;
      flush_marker(s, d, b.rate == 3 ? 2 : b.rate);
      next_index[s] = -1;
    end
    flush_flag[s] = 0;
    have_current[s] = 0;
    marker_pending[s] = 0;
    word_pending[s] = 0;
    release_time[s] = 0;
    open[s] = 0;
  endfunction

  // Erasure of a next descriptor that never became current, with ERASE added
  function automatic void erase_pending(int s);
    burst_t b = bursts[s][next_index[s]];
    erase_t e;
    e.slot = s;
    e.tag  = tag_of(b.start);
    e.rate = 2'(b.rate == 3 ? 2 : b.rate);
    e.desc = b.desc;
    e.desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_COEF_ERROR] |= term_bad[b.terminal];
    e.desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE] = 1'b1;
    erase_expected.push_back(e);
    marked[s][next_index[s]] = 1;
    next_index[s] = -1;
  endfunction

  // Erase block of a burst that still owes its marker, the descriptor with ERASE added
  function automatic void erase_current(int s);
    erase_t e;
    e.slot = s;
    e.tag = tag_of(current[s].start);
    e.rate = 2'(rate_now[s]);
    e.desc = current[s].desc;
    e.desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE] = 1'b1;
    erase_expected.push_back(e);
    marked[s][current_index[s]] = 1;
    erased_current++;
    have_current[s]   = 0;
    marker_pending[s] = 0;
    word_pending[s]   = 0;
    release_time[s]   = 0;
  endfunction

  // Two data bursts at rate code 0 starting at ticks 200 and 600
  function automatic void plan_forced_slot(int s);
    int starts[2] = '{200, 600};
    bursts[s].delete();
    marked[s].delete();
    foreach (starts[i]) begin
      burst_t b;
      b.kind = BMCD_TYPE_DATA;
      b.rate = 0;
      b.length = 16;
      b.terminal = $urandom_range(TERMINALS - 1);
      b.lead = LEAD_DATA;
      b.start = starts[i];
      b.switch_tick = b.start - (b.lead * 2 + filter_delay(0) - 12);
      b.marker_tick = b.start + (12 + filter_delay(0) - b.lead * 2);
      b.desc = pack_desc(b, s);
      bursts[s].push_back(b);
      marked[s].push_back(0);
    end
  endfunction

  // Present one of the forced-off slot's descriptors, replacing a pending one
  task automatic send_forced(int s, int j);
    if (next_index[s] >= 0) begin
      $display("INFO cycle %0d: slot %0d descriptor of start %0d replaces the one of start %0d",
               cycle, s, bursts[s][j].start, bursts[s][next_index[s]].start);
      erase_pending(s);
      replaced++;
    end else begin
      $display("INFO cycle %0d: slot %0d descriptor of start %0d", cycle, s, bursts[s][j].start);
    end
    desc_valid <= 1;
    desc <= bursts[s][j].desc;
    next_index[s] = j;
    send_index[s] = j + 1;
    sent_total++;
  endtask

  task automatic model_unit(int unit);
    logic [63:0] enable = unit_enable[unit];
    for (int s = 0; s < 64; s++) open[s] &= enable[s];
    for (int s = 0; s < 64; s++) begin
      bit marker_now;
      int marker_k;
      bit send;
      bit take_word;
      bit switched;
      int word_k;
      if (flush_flag[s]) begin
        flush_block(s);
        continue;
      end

      // A burst owing its marker, or a pending descriptor, of a slot left out at or after its
      // start unit is erased
      if (!enable[s]) begin
        if (marker_pending[s] && unit >= current[s].start / 8) begin
          $display("INFO unit %0d: slot %0d burst of start %0d erased before its marker", unit, s,
                   current[s].start);
          erase_current(s);
        end
        if (next_index[s] >= 0 && unit >= bursts[s][next_index[s]].start / 8) begin
          $display("INFO unit %0d: slot %0d descriptor of start %0d expires", unit, s,
                   bursts[s][next_index[s]].start);
          erase_pending(s);
          expired++;
        end
        continue;
      end
      context_valid[s] = 1;
      take_word = 0;
      word_k = 0;

      // Switch once no marker and no word is owed
      switched = 0;
      if (next_index[s] >= 0 && unit >= bursts[s][next_index[s]].switch_tick / 8) begin
        burst_t b = bursts[s][next_index[s]];
        int new_rate = b.rate == 3 ? 2 : b.rate;
        int symbol = ticks_per_symbol(new_rate);
        int boundary = b.start + 12 - symbol / 2;
        if (marker_pending[s] || word_pending[s]) begin
          switches_delayed++;
          if (marker_pending[s]) switches_before_marker++;
        end else begin
          if (new_rate != rate_now[s]) begin
            open[s] = 0;
            rate_closes++;
          end
          if (!have_current[s] || boundary / 8 < unit || release_time[s] / 8 < unit) begin
            take_word = 1;
            words_at_once++;
          end else begin
            word_pending[s] = 1;
            word_time[s] = release_time[s] < boundary ? release_time[s] : boundary;
          end
          word_value[s] = frequency_of(b);
          release_time[s] = b.start + (b.length - 1) * symbol + symbol / 2 + 12 +
              filter_delay(new_rate);
          next_index[s] = -1;
          current_index[s] = send_index[s] - 1;
          switched_unit[s] = unit;
          current[s] = b;
          have_current[s] = 1;
          rate_now[s] = new_rate;
          current[s].desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_COEF_ERROR] |= term_bad[b.terminal];
          marker_pending[s] = 1;
          marker_at[s] = b.marker_tick;
          switched = 1;
        end
      end

      // A word owed from an earlier block is taken even while a switch waits for it
      if (!switched && word_pending[s] && unit >= word_time[s] / 8) begin
        take_word = 1;
        word_k = (word_time[s] / 8 == unit) ? word_time[s] % 8 : 0;
        if (word_k != 0) words_mid_block++;
        word_pending[s] = 0;
      end
      marker_now = marker_pending[s] && unit >= marker_at[s] / 8;
      marker_k   = (marker_at[s] / 8 == unit) ? marker_at[s] % 8 : 0;
      if (marker_now) begin
        marker_pending[s] = 0;
        marked[s][current_index[s]] = 1;
      end
      send = open[s];

      for (int k = 0; k < 8; k++) begin
        int t = 8 * unit + k;
        cplx_t x, y;
        bit have;
        int rate = rate_now[s];
        int angle, index, quadrant, offset, c, sn;
        if (marker_now && k == marker_k) begin
          beat_t m;
          m = '{
              marker: 1,
              tag: tag_of(current[s].start),
              rate: 2'(rate),
              on_time: 0,
              data: 0,
              saturated: 0,
              coef_error: 0,
              desc: current[s].desc
          };
          expected[s].push_back(m);
          send = 1;
        end

        // Rotator, the new word from tick position word_k on
        x.i = longint'(sat16(rnd(longint'($signed(unit_bins[k][s][17:0])), 2)));
        x.q = longint'(sat16(rnd(longint'($signed(unit_bins[k][s][35:18])), 2)));
        angle = (slot_phase[s] + (nco_phase[s] >> 6)) & 16'hffff;
        index = ((angle + 16) >> 5) & 2047;
        quadrant = index / 512;
        offset = index % 512;
        case (quadrant)
          0: begin
            c  = sine_table[512-offset];
            sn = sine_table[offset];
          end
          1: begin
            c  = -sine_table[offset];
            sn = sine_table[512-offset];
          end
          2: begin
            c  = -sine_table[512-offset];
            sn = -sine_table[offset];
          end
          default: begin
            c  = sine_table[offset];
            sn = -sine_table[512-offset];
          end
        endcase
        y.i = sat16(rnd(x.i * c + x.q * sn, 15));
        y.q = sat16(rnd(x.q * c - x.i * sn, 15));
        if (take_word && k >= word_k) nco_freq[s] = word_value[s];
        nco_phase[s] = (nco_phase[s] + nco_freq[s]) & ((1 << 22) - 1);

        // Halfbands and matched filter
        have = 1;
        if (rate >= 1) begin
          y = convolve(s, 0, y);
          have = ((t - 12 - (2 * K1 - 1)) % 2) == 0;
        end
        if (have && rate == 2) begin
          y = convolve(s, 1, y);
          have = ((t - 12 - (2 * K1 - 1) - 2 * (2 * K2 - 1)) % 4) == 0;
        end
        if (have) begin
          int corrected;
          y = convolve(s, 2, y);
          corrected = t - 12 - filter_delay(rate);
          if (send) begin
            beat_t o;
            o = '{
                marker: 0,
                tag: tag_of(corrected),
                rate: 2'(rate),
                on_time: (corrected % ticks_per_symbol(rate)) == 0,
                data: {16'(y.q), 16'(y.i)},
                saturated: unit_saturated[k],
                coef_error: unit_coef_error[k],
                desc: 0
            };
            expected[s].push_back(o);
          end
        end
      end
      if (marker_now) open[s] = 1;
    end
  endtask

  // Mark every slot that holds a descriptor for a flush
  function automatic void relock();
    for (int s = 0; s < 64; s++) flush_flag[s] = context_valid[s] || next_index[s] >= 0;
  endfunction

  // Send descriptors in the last cycles before a re-lock, so that they are still in the intake.
  // Each one must leave as an erasure marker with RELOCK and ERASE, because no lane saw it, and
  // must not replace the descriptor that the slot holds.
  task automatic send_before_relock(int count);
    for (int s = 0; s < 64 && intake_erased < count; s++) begin
      if (send_index[s] < bursts[s].size() && !flush_flag[s]) begin
        automatic burst_t b = bursts[s][send_index[s]];
        automatic erase_t e;
        desc_valid <= 1;
        desc <= b.desc;
        e.desc = b.desc;
        e.desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_COEF_ERROR] |= term_bad[b.terminal];
        e.desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK] = 1'b1;
        e.desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE] = 1'b1;
        e.slot = s;
        e.tag = tag_of(b.start);
        e.rate = 2'(b.rate == 3 ? 2 : b.rate);
        erase_expected.push_back(e);
        erase_sent++;
        marked[s][send_index[s]] = 1;
        send_index[s]++;
        sent_total++;
        intake_erased++;
        @(posedge clk);
      end
    end
  endtask

  // Note the cycles of unit starts, re-locks and forced-slot expiries
  always @(posedge clk) begin
    if (rst_n && s_valid && s_first && s_tag[2:0] == 3'd0)
      unit_first_cycle[(frame_origin(int'(s_tag[25:18]))+int'(s_tag[17:0]))/8] = cycle;
    if (rst_n && frame_relock) relock_cycle = cycle;
    for (int lane = 0; lane < 2; lane++) begin
      if (rst_n && m_valid[lane] && m_marker[lane] && int'(m_slot[lane]) == forced_slot &&
          m_desc[lane][BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE] &&
          !m_desc[lane][BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK])
        expiry_leave_cycle[(frame_origin(
          int'(m_tag[lane][25:18])
        )+int'(m_tag[lane][17:0]))/8] = cycle;
    end
  end

  // Compare every output beat with the model
  for (genvar lane = 0; lane < 2; lane++) begin : g_monitor
    always @(posedge clk) begin
      if (rst_n && m_valid[lane]) begin
        automatic int s = m_slot[lane];
        int found[$];
        beat_t want;

        // An erasure with RELOCK comes from the intake, a flush marker is in the slot's queue
        found = erase_expected.find_first_index(e) with (e.desc == m_desc[lane] && e.slot == s);
        if (s / 32 != lane) begin
          $display("ERROR lane %0d carried slot %0d", lane, s);
          errors++;
        end else if (m_marker[lane] && m_desc[lane][BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE] &&
                     (!m_desc[lane][BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK] || found.size() != 0)) begin
          if (found.size() == 0) begin
            $display("ERROR cycle %0d slot %0d: unexpected erase marker %h", cycle, s,
                     m_desc[lane]);
            errors++;
          end else if (erase_expected[found[0]].tag != m_tag[lane] ||
                       erase_expected[found[0]].rate != m_rate[lane] || m_data[lane] != 0 ||
                       m_on_time[lane] || m_saturated[lane] || m_coef_error[lane]) begin
            $display("ERROR cycle %0d slot %0d: erase marker with tag %h rate %0d", cycle, s,
                     m_tag[lane], m_rate[lane]);
            errors++;
          end else begin
            erase_expected.delete(found[0]);
            erase_markers++;
          end
        end else if (expected[s].size() == 0) begin
          $display("ERROR cycle %0d slot %0d: unexpected beat marker=%0d tag=%h", cycle, s,
                   m_marker[lane], m_tag[lane]);
          errors++;
        end else begin
          want = expected[s].pop_front();
          if (want.marker != m_marker[lane] || want.tag != m_tag[lane] || want.rate != m_rate[lane] ||
              want.on_time != m_on_time[lane] || want.data != m_data[lane] ||
              want.saturated != m_saturated[lane] || want.coef_error != m_coef_error[lane] ||
              want.desc != m_desc[lane]) begin
            $display(
                "ERROR cycle %0d slot %0d: got marker=%0d tag=%h rate=%0d on_time=%0d data=%h sat=%0d coef=%0d",
                cycle, s, m_marker[lane], m_tag[lane], m_rate[lane], m_on_time[lane], m_data[lane],
                m_saturated[lane], m_coef_error[lane]);
            $display(
                "      expected marker=%0d tag=%h rate=%0d on_time=%0d data=%h sat=%0d coef=%0d",
                want.marker, want.tag, want.rate, want.on_time, want.data, want.saturated,
                want.coef_error);
            errors++;
          end
          if (m_marker[lane]) compared_markers++;
          else begin
            compared_samples++;
            compared_by_rate[m_rate[lane]]++;
          end
        end
        if (errors > 10) $fatal(1, "too many mismatches");
      end
    end
  end

  // Watchdog
  longint limit;
  always @(posedge clk) begin
    if (cycle > limit) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // Stimulus
  initial begin
    int unit_total;
    int enable_percent;
    int seed;
    int pair_order[32];
    int relock_unit;
    int erase_pct;
    int intake_count;
    if (!$value$plusargs("units=%d", unit_total)) unit_total = 100;
    if (!$value$plusargs("forced_slot=%d", forced_slot)) forced_slot = -1;
    if (!$value$plusargs("first_at=%d", first_at)) first_at = 5;
    if (!$value$plusargs("second_at=%d", second_at)) second_at = 20;
    if (!$value$plusargs("relock_unit=%d", relock_unit)) relock_unit = -1;
    expiry_relock = $test$plusargs("expiry_relock");
    if (expiry_relock && (forced_slot < 0 || relock_unit >= 0))
      $fatal(1, "expiry_relock needs a forced slot and no relock_unit");
    if (!$value$plusargs("intake_at_relock=%d", intake_count)) intake_count = 0;
    if (intake_count > BMCD_TERM_LATENCY + 1)
      $fatal(1, "only %0d descriptors can be in the intake at a re-lock", BMCD_TERM_LATENCY + 1);
    if (!$value$plusargs("erase_pct=%d", erase_pct)) erase_pct = 0;
    if (!$value$plusargs("enable_pct=%d", enable_percent)) enable_percent = 100;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("change_frame=%d", change_frame));
    void'($value$plusargs("second_length=%d", second_length));
    if (change_frame >= 0)
      $display(
          "INFO frames of %0d ticks, from frame %0d on of %0d ticks",
          FRAME_TICKS,
          change_frame,
          second_length
      );
    void'($urandom(seed));
    limit = longint'(unit_total + 4) * 400 + 1000;

    for (int i = 0; i <= 512; i++)
    sine_table[i] = int'($floor(32767.0 * $sin(2.0 * 3.14159265358979323846 * i / 2048.0) + 0.5));
    for (int i = 0; i < N1; i++) coef1[i] = longint'(bmcd_hb1_coef(i));
    for (int i = 0; i < N2; i++) coef2[i] = longint'(bmcd_hb2_coef(i));
    for (int i = 0; i < N3; i++) coef3[i] = longint'(bmcd_rrc_coef(i));
    for (int s = 0; s < 64; s++) slot_phase[s] = 16'($urandom);
    for (int i = 0; i < TERMINALS; i++) begin
      term_table[i] = 16'($urandom_range(4000) - 2000);
      term_bad[i]   = $urandom_range(99) < 10;
    end
    for (int s = 0; s < 64; s++) begin
      if (!expiry_relock) plan_slot(s, unit_total);
      nco_phase[s] = 0;
      nco_freq[s] = 0;
      rate_now[s] = 0;
      marker_pending[s] = 0;
      open[s] = 0;
      send_index[s] = 0;
      next_index[s] = -1;
      switched_unit[s] = -100;
      have_current[s] = 0;
      context_valid[s] = 0;
      word_pending[s] = 0;
      release_time[s] = 0;
      flush_flag[s] = 0;
      current[s].desc = '0;
      current[s].start = 0;
    end
    for (int u = 0; u < unit_total; u++) begin
      logic [63:0] e;
      for (int s = 0; s < 64; s++) e[s] = !expiry_relock && $urandom_range(99) < enable_percent;
      if (forced_slot >= 0) e[forced_slot] = 1'b0;
      unit_enable[u] = e;
    end

    // Enable four bursts of five from the unit of their start to six units past that of their
    // marker, since a slot left out before the marker erases the burst and one left out after it
    // closes the burst's samples
    for (int s = 0; s < 64; s++)
    if (s != forced_slot)
      foreach (bursts[s][j])
      if ($urandom_range(4) != 0)
        for (int u = bursts[s][j].start / 8; u <= bursts[s][j].marker_tick / 8 + 6; u++)
        if (u < unit_total) unit_enable[u][s] = 1'b1;
    if (forced_slot >= 0) plan_forced_slot(forced_slot);
    if (expiry_relock) begin
      expiry_relock_unit = bursts[forced_slot][0].start / 8 + 1;
      $display("INFO re-lock with pair %0d of unit %0d, as the slot %0d expiry enters the queue",
               RELOCK_PAIR, expiry_relock_unit, forced_slot);
    end
    $display("INFO planned %0d bursts over %0d units", count_bursts(), unit_total);

    repeat (5) @(posedge clk);
    rst_n <= 1;
    repeat (3) @(posedge clk);

    for (int unit = 0; unit < unit_total; unit++) begin
      // Send the forced-off slot's descriptors at fixed units, pending or not
      if (forced_slot >= 0 && (unit == first_at || unit == second_at)) begin
        send_forced(forced_slot, unit == first_at ? 0 : 1);
        @(posedge clk);
      end

      // Send descriptors due in this unit, skipping bursts whose time has passed
      for (int s = 0; s < 64; s++) begin
        if (s == forced_slot) continue;
        while (send_index[s] < bursts[s].size() && next_index[s] < 0 &&
               unit > bursts[s][send_index[s]].switch_tick / 8 - 2) begin
          marked[s][send_index[s]] = 1;
          send_index[s]++;
        end
        // As plan does, send no descriptor before the frame ahead of its own reaches post
        if (send_index[s] < bursts[s].size() && next_index[s] < 0 && !flush_flag[s] &&
            unit >= switched_unit[s] + 2 && (relock_unit < 0 || unit < relock_unit || unit > relock_unit + 2) &&
            (change_frame < 0 || frame_of(
                bursts[s][send_index[s]].start
            ) <= frame_of(
                8 * unit - 1
            ) + 1)) begin
          automatic int j = send_index[s];
          if ($test$plusargs("verbose"))
            $display(
                "INFO cycle %0d descriptor slot %0d burst %0d start %0d rate %0d switch unit %0d",
                cycle,
                s,
                j,
                bursts[s][j].start,
                bursts[s][j].rate,
                bursts[s][j].switch_tick / 8
            );
          desc_valid <= 1;
          desc <= bursts[s][j].desc;
          next_index[s] = j;
          send_index[s]++;
          sent_total++;
          @(posedge clk);
        end
      end

      // Erasure-only descriptors for random slots
      if ($urandom_range(99) < erase_pct) begin
        automatic int slot = $urandom_range(63);
        automatic burst_t b;
        automatic erase_t e;
        b.kind = $urandom_range(3);
        b.rate = $urandom_range(3);
        b.length = $urandom_range(1, 256);
        b.terminal = $urandom_range(TERMINALS - 1);
        b.start = $urandom_range(FRAME_TICKS - 1) + FRAME_TICKS * $urandom_range(1);
        e.desc = pack_desc(b, slot);
        e.desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE] = 1'b1;
        e.desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_PLAN_ERROR] = 1'($urandom_range(1));
        desc_valid <= 1;
        desc <= e.desc;
        e.desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_COEF_ERROR] |= term_bad[b.terminal];
        e.slot = slot;
        e.tag  = tag_of(b.start);
        e.rate = 2'(b.rate == 3 ? 2 : b.rate);
        erase_expected.push_back(e);
        erase_sent++;
        if (unit > 0 && !unit_enable[unit-1][slot]) erase_in_idle++;
        @(posedge clk);
      end
      desc_valid <= 0;

      // Eight ticks of bins
      for (int k = 0; k < 8; k++) begin
        automatic int t = 8 * unit + k;
        automatic int start = int'(cycle);
        unit_saturated[k]  = $urandom_range(99) < 5;
        unit_coef_error[k] = $urandom_range(99) < 5;
        for (int i = 0; i < 32; i++) pair_order[i] = i;
        pair_order.shuffle();
        if (k == 4) slot_enable <= unit_enable[unit];
        for (int i = 0; i < 32; i++) begin
          automatic int low = pair_order[i];
          automatic bit swap = $urandom_range(1);
          logic [35:0] low_data, high_data;
          low_data = random_bin();
          high_data = random_bin();
          unit_bins[k][low] = low_data;
          unit_bins[k][low+32] = high_data;
          s_valid <= 1;
          s_first <= i == 0;
          s_bin_a <= swap ? 6'(low + 32) : 6'(low);
          s_bin_b <= swap ? 6'(low) : 6'(low + 32);
          s_data_a <= swap ? high_data : low_data;
          s_data_b <= swap ? low_data : high_data;
          s_tag <= tag_of(t);
          s_saturated <= unit_saturated[k];
          s_coef_error <= unit_coef_error[k];
          frame_relock <= unit == expiry_relock_unit && k == 0 && i == RELOCK_PAIR;
          @(posedge clk);
        end
        s_valid <= 0;
        s_first <= 0;
        frame_relock <= 0;
        while (int'(cycle) - start < 40 - 1) @(posedge clk);
      end

      // Re-lock while the lanes are idle, so the flush runs at the next hand-over
      if (unit == relock_unit) begin
        send_before_relock(intake_count);
        desc_valid   <= 0;
        frame_relock <= 1;
        @(posedge clk);
        frame_relock <= 0;
        relock();
        if (intake_count > 0)
          $display(
              "INFO unit %0d: %0d descriptors still in the intake at the re-lock",
              unit,
              intake_erased
          );
        $display("INFO unit %0d: re-lock, %0d slots marked for a flush", unit, count_flush());
      end

      // Mark the model's flushes after the mid-unit re-lock
      if (unit == expiry_relock_unit) begin
        relock();
        $display("INFO unit %0d: re-lock in cycle %0d", unit, relock_cycle);
      end

      // The model follows the same unit
      model_unit(unit);
      if (unit % 20 == 0)
        $display(
            "INFO unit %0d sent, %0d samples and %0d markers compared",
            unit,
            compared_samples,
            compared_markers
        );
    end

    // One more unit hands over the last one, then drain
    for (int k = 0; k < 8; k++) begin
      automatic int start = int'(cycle);
      for (int i = 0; i < 32; i++) begin
        s_valid <= 1;
        s_first <= i == 0;
        s_bin_a <= 6'(i);
        s_bin_b <= 6'(i + 32);
        s_tag   <= tag_of(8 * unit_total + k);
        @(posedge clk);
      end
      s_valid <= 0;
      while (int'(cycle) - start < 40 - 1) @(posedge clk);
      if (k == 0) slot_enable <= '0;
    end
    repeat (400) @(posedge clk);

    for (int s = 0; s < 64; s++) begin
      if (expected[s].size() != 0) begin
        $display("ERROR slot %0d: %0d expected beats never came", s, expected[s].size());
        errors++;
      end
    end
    if (erase_expected.size() != 0) begin
      $display("ERROR %0d erase markers never came", erase_expected.size());
      errors++;
    end

    // Every burst sent gets its marker, and every burst planned is sent or skipped
    for (int s = 0; s < 64; s++)
    for (int j = 0; j < bursts[s].size(); j++)
    if (!marked[s][j] && j < send_index[s]) begin
      $display("ERROR slot %0d burst %0d (start %0d rate %0d) got no marker", s, j,
               bursts[s][j].start, bursts[s][j].rate);
      errors++;
    end
    $display("MEASURE samples_compared %0d", compared_samples);
    $display("MEASURE markers_compared %0d", compared_markers);
    $display("MEASURE bursts_sent %0d", sent_total);
    $display("MEASURE switches_delayed %0d before_previous_marker %0d", switches_delayed,
             switches_before_marker);
    $display("MEASURE words_at_switch %0d words_mid_block %0d rate_closes %0d", words_at_once,
             words_mid_block, rate_closes);
    $display("MEASURE relock_flush_markers %0d", flush_markers);
    $display("MEASURE erase_markers %0d of %0d, %0d in idle slots", erase_markers, erase_sent,
             erase_in_idle);
    $display("MEASURE replaced %0d expired %0d erased_before_marker %0d", replaced, expired,
             erased_current);
    if (forced_slot >= 0 && replaced + expired == 0)
      $fatal(1, "the forced-off slot had no descriptor replaced or expired");
    if (relock_unit >= 0 && flush_markers == 0) $fatal(1, "the re-lock flushed no burst");
    $display("MEASURE intake_erased %0d", intake_erased);
    if (intake_count > 0 && intake_erased != intake_count)
      $fatal(
          1,
          "%0d of %0d descriptors were sent into the intake at the re-lock",
          intake_erased,
          intake_count
      );
    if (erase_pct > 0 && (erase_markers == 0 || (enable_percent < 100 && erase_in_idle == 0)))
      $fatal(1, "too few erase markers were checked");
    for (int r = 0; r < 3; r++)
    $display("MEASURE samples_compared_rate%0d %0d", r, compared_by_rate[r]);
    if (expiry_relock) check_expiry_relock();
    else if (compared_samples < 1000 || compared_markers < 10 || compared_by_rate[0] == 0 ||
             compared_by_rate[1] == 0 || compared_by_rate[2] == 0)
      $fatal(1, "too little traffic was compared");
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end

  // Both forced-slot descriptors expire at their cycle, the re-lock at the first one's entry
  task automatic check_expiry_relock();
    if (relock_cycle != unit_first_cycle[expiry_relock_unit] + RELOCK_PAIR) begin
      $display("ERROR re-lock in cycle %0d, first pair of unit %0d in cycle %0d", relock_cycle,
               expiry_relock_unit, unit_first_cycle[expiry_relock_unit]);
      errors++;
    end
    foreach (bursts[forced_slot][j]) begin
      automatic int start_unit = bursts[forced_slot][j].start / 8;
      automatic longint due = unit_first_cycle[start_unit+1] + EXPIRY_LEAVE;
      if (!expiry_leave_cycle.exists(start_unit)) begin
        $display("ERROR slot %0d descriptor of start %0d never expired", forced_slot,
                 bursts[forced_slot][j].start);
        errors++;
      end else if (expiry_leave_cycle[start_unit] != due) begin
        $display("ERROR slot %0d descriptor of start %0d expired in cycle %0d, due in %0d",
                 forced_slot, bursts[forced_slot][j].start, expiry_leave_cycle[start_unit], due);
        errors++;
      end else begin
        $display("INFO slot %0d descriptor of start %0d left as an expiry in cycle %0d",
                 forced_slot, bursts[forced_slot][j].start, due);
      end
    end
    $display("MEASURE expiry_relock_markers %0d", expiry_leave_cycle.size());
  endtask

  function automatic int count_flush();
    int total = 0;
    for (int s = 0; s < 64; s++) total += flush_flag[s];
    return total;
  endfunction

  function automatic int count_bursts();
    int total = 0;
    for (int s = 0; s < 64; s++) total += bursts[s].size();
    return total;
  endfunction

  function automatic logic [35:0] random_bin();
    int choice = $urandom_range(99);
    logic [17:0] i, q;
    if (choice < 2) begin
      i = 18'h1ffff;
      q = 18'h20000;
    end else begin
      i = 18'($signed($urandom_range(40000)) - 20000);
      q = 18'($signed($urandom_range(40000)) - 20000);
    end
    return {q, i};
  endfunction

endmodule
