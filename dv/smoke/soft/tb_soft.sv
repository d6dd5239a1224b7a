// Soft output smoke bench

`timescale 1ns / 1ps

module tb_soft;

  `include "bmcd_defs.vh"

  localparam int LANES = 2;
  localparam int PERIOD = 320;
  localparam int SLOT_WORDS = 256;
  localparam int QUEUE_RECORDS = 384;
  // Places shared by records of every cause but plan error
  localparam int SHARED_RECORDS = 256;
  // Output transfers up to this many cycles after an input beat count as
  // released for that beat's space tests
  localparam int RELEASE_LAG = 7;

  localparam int KIND_SYMBOL = 0;
  localparam int KIND_OPEN = 1;
  localparam int KIND_CLOSE = 2;
  localparam int KIND_ERASE = 3;

  bit clk = 0;
  bit rst_n = 0;
  always #1 clk = ~clk;

  // Stimulus
  logic                   s_valid         [LANES];
  logic [            1:0] s_kind          [LANES];
  logic [            5:0] s_slot          [LANES];
  logic [            1:0] s_modulation    [LANES];
  logic [           31:0] s_current       [LANES];
  logic [           31:0] s_previous      [LANES];
  logic [            2:0] s_decision      [LANES];
  logic                   s_last          [LANES];
  logic [BMCD_DESC_W-1:0] s_desc          [LANES];
  logic [            7:0] s_esn0          [LANES];
  logic [            8:0] s_marked        [LANES];
  logic                   s_coef          [LANES];
  logic [           11:0] llr_scale;
  logic [            7:0] esn0_threshold;
  logic [            8:0] sat_threshold;
  logic                   clear;
  logic                   m_soft_tready;

  wire  [           31:0] stat_records;
  wire  [           31:0] stat_overflow;
  wire  [           31:0] stat_no_signal;
  wire  [           31:0] stat_saturation;
  wire  [           31:0] stat_plan_error;
  wire  [           31:0] stat_relock;
  wire  [           31:0] stat_dropped;
  wire                    stat_drop_event;
  wire                    m_soft_tvalid;
  wire  [           63:0] m_soft_tdata;
  wire                    m_soft_tlast;

  bmcd_soft dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s0_valid             (s_valid[0]),
      .s0_kind              (s_kind[0]),
      .s0_slot              (s_slot[0]),
      .s0_modulation        (s_modulation[0]),
      .s0_current           (s_current[0]),
      .s0_previous          (s_previous[0]),
      .s0_decision          (s_decision[0]),
      .s0_last              (s_last[0]),
      .s0_desc              (s_desc[0]),
      .s0_esn0              (s_esn0[0]),
      .s0_marked            (s_marked[0]),
      .s0_coef_error        (s_coef[0]),
      .s1_valid             (s_valid[1]),
      .s1_kind              (s_kind[1]),
      .s1_slot              (s_slot[1]),
      .s1_modulation        (s_modulation[1]),
      .s1_current           (s_current[1]),
      .s1_previous          (s_previous[1]),
      .s1_decision          (s_decision[1]),
      .s1_last              (s_last[1]),
      .s1_desc              (s_desc[1]),
      .s1_esn0              (s_esn0[1]),
      .s1_marked            (s_marked[1]),
      .s1_coef_error        (s_coef[1]),
      .cfg_llr_scale        (llr_scale),
      .cfg_esn0_threshold   (esn0_threshold),
      .cfg_sat_threshold    (sat_threshold),
      .stat_clear_records   (clear),
      .stat_clear_overflow  (clear),
      .stat_clear_no_signal (clear),
      .stat_clear_saturation(clear),
      .stat_clear_plan_error(clear),
      .stat_clear_relock    (clear),
      .stat_clear_dropped   (clear),
      .stat_records         (stat_records),
      .stat_overflow        (stat_overflow),
      .stat_no_signal       (stat_no_signal),
      .stat_saturation      (stat_saturation),
      .stat_plan_error      (stat_plan_error),
      .stat_relock          (stat_relock),
      .stat_dropped         (stat_dropped),
      .stat_drop_event      (stat_drop_event),
      .m_soft_tvalid        (m_soft_tvalid),
      .m_soft_tready        (m_soft_tready),
      .m_soft_tdata         (m_soft_tdata),
      .m_soft_tlast         (m_soft_tlast)
  );

  // One beat of the demodulator stream
  typedef struct {
    int cycle;
    int kind;
    int slot;
    bit eight;
    logic [31:0] current;
    logic [31:0] previous;
    logic [BMCD_DESC_W-1:0] desc;
    int esn0;
    int marked;
    bit coef;
  } beat_t;

  // One transfer at the output
  typedef struct {
    int cycle;
    logic [63:0] data;
    bit last;
  } transfer_t;

  // One record, as expected or as seen
  typedef struct {
    logic [63:0] beats[$];
    int release_cycle[$];
    int done_cycle;
  } record_t;

  beat_t lane_queue[LANES][$];
  beat_t beats[$];
  transfer_t transfers[$];
  int cycle = 0;
  int drop_pulses = 0;
  int clear_cycle = -1;
  int errors = 0;

  // Totals over all epochs
  int total_records = 0;
  int total_words = 0;
  int total_overflow = 0;
  int total_dropped = 0;
  int total_erased = 0;
  int erased_open = 0;
  int abort_rate = 0;
  int stale_rate = 0;
  int total_causes[8];
  int peak_words = 0;
  int peak_records = 0;

  // Capture both sides as the design sees them
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (s_valid[lane]) begin
          beat_t beat;
          beat.cycle = cycle;
          beat.kind = s_kind[lane];
          beat.slot = s_slot[lane];
          beat.eight = (s_modulation[lane] == BMCD_MOD_8PSK);
          beat.current = s_current[lane];
          beat.previous = s_previous[lane];
          beat.desc = s_desc[lane];
          beat.esn0 = s_esn0[lane];
          beat.marked = s_marked[lane];
          beat.coef = s_coef[lane];
          beats.push_back(beat);
        end
      end
      if (m_soft_tvalid && m_soft_tready) begin
        transfer_t transfer;
        transfer.cycle = cycle;
        transfer.data  = m_soft_tdata;
        transfer.last  = m_soft_tlast;
        transfers.push_back(transfer);
      end
      if (stat_drop_event) drop_pulses++;
    end
  end

  // Cycle watchdog
  int watchdog_limit = 4_000_000;
  always @(posedge clk) begin
    if (cycle > watchdog_limit) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // Reference LLRs
  function automatic longint metric(int x, int y, int q, bit eight);
    if (!eight) begin
      case (q)
        0: return x;
        1: return y;
        2: return -x;
        default: return -y;
      endcase
    end
    case (q)
      0: return x;
      1: return (longint'(181) * (x + y)) >>> 8;
      2: return y;
      3: return (longint'(181) * (y - x)) >>> 8;
      4: return -x;
      5: return (longint'(181) * (-x - y)) >>> 8;
      6: return -y;
      default: return (longint'(181) * (x - y)) >>> 8;
    endcase
  endfunction

  // LLRs of one symbol beat, first bit first
  function automatic void symbol_llrs(beat_t beat, int scale, ref int out[$]);
    int m = beat.eight ? 8 : 4;
    int b = beat.eight ? 3 : 2;
    int x0 = $signed(beat.previous[15:0]);
    int y0 = $signed(beat.previous[31:16]);
    int x1 = $signed(beat.current[15:0]);
    int y1 = $signed(beat.current[31:16]);
    for (int j = b - 1; j >= 0; j--) begin
      longint best[2] = '{-(longint'(1) << 40), -(longint'(1) << 40)};
      longint llr;
      longint scaled;
      for (int p = 0; p < m; p++) begin
        for (int q = 0; q < m; q++) begin
          int n = (q - p + m) % m;
          int g = n ^ (n >> 1);
          longint pair = metric(x0, y0, p, beat.eight) + metric(x1, y1, q, beat.eight);
          int bit_value = (g >> j) & 1;
          if (pair > best[bit_value]) best[bit_value] = pair;
        end
      end
      llr = best[0] - best[1];
      scaled = (llr * scale + 2048) >>> 12;
      if (scaled > 127) scaled = 127;
      if (scaled < -127) scaled = -127;
      out.push_back(int'(scaled));
    end
  endfunction

  // Header beats of a record
  function automatic logic [63:0] header0(int slot, logic [BMCD_DESC_W-1:0] desc, int cause,
                                          int esn0, bit coef);
    logic [63:0] beat = '0;
    logic [ 3:0] flags = desc[BMCD_DESC_FLAGS_LSB+:BMCD_DESC_FLAGS_W];
    if (coef) flags[BMCD_FLAG_COEF_ERROR] = 1'b1;
    beat[5:0]   = slot[5:0];
    beat[7:6]   = desc[BMCD_DESC_RATE_LSB+:2];
    beat[9:8]   = desc[BMCD_DESC_MOD_LSB+:2];
    beat[18:10] = desc[BMCD_DESC_LEN_LSB+:9];
    beat[23:19] = desc[BMCD_DESC_TS_LSB+:5];
    beat[31:24] = desc[BMCD_DESC_FRAME_LSB+:8];
    beat[43:32] = desc[BMCD_DESC_TERMINAL_LSB+:12];
    beat[46:44] = cause[2:0];
    beat[55:48] = esn0[7:0];
    beat[59:56] = flags;
    return beat;
  endfunction

  function automatic logic [63:0] header1(logic [BMCD_DESC_W-1:0] desc, int llr_count, int marked);
    logic [63:0] beat = '0;
    beat[17:0]  = desc[BMCD_DESC_START_LSB+:18];
    beat[27:18] = llr_count[9:0];
    beat[40:32] = marked[8:0];
    return beat;
  endfunction

  // Split the observed transfers into records at tlast
  function automatic void observed_records(ref record_t records[$]);
    record_t current;
    foreach (transfers[i]) begin
      current.beats.push_back(transfers[i].data);
      if (current.beats.size() > 2) current.release_cycle.push_back(transfers[i].cycle);
      if (transfers[i].last) begin
        current.done_cycle = transfers[i].cycle;
        records.push_back(current);
        current.beats.delete();
        current.release_cycle.delete();
      end
    end
  endfunction

  // Model one epoch from its input beats and the observed release times
  task automatic check_epoch(bit complete, bit count_check);
    record_t seen[$];
    record_t expected[$];
    int release_cycles[64][$];
    int release_index[64];
    int released[64];
    int done_cycles[$];
    int done_index = 0;
    int completed = 0;
    bit accepted_shared[$];
    int shared_accepted = 0;
    int shared_completed = 0;
    bit open[64];
    bit overflow[64];
    int written[64];
    int start[64];
    logic [BMCD_DESC_W-1:0] open_desc[64];
    int llrs[64][$];
    int accepted = 0;
    int counts[8];
    int dropped = 0;
    int dropped_cycles = 0;
    int last_drop_cycle = -1;
    int records_counted = 0;
    int dropped_counted = 0;
    int counts_counted[8];

    observed_records(seen);
    foreach (seen[r]) begin
      int slot = seen[r].beats[0][5:0];
      foreach (seen[r].release_cycle[w]) release_cycles[slot].push_back(seen[r].release_cycle[w]);
      done_cycles.push_back(seen[r].done_cycle);
    end
    for (int s = 0; s < 64; s++) begin
      release_index[s] = 0;
      released[s] = 0;
      open[s] = 0;
      overflow[s] = 0;
      written[s] = 0;
      start[s] = 0;
    end
    for (int c = 0; c < 8; c++) begin
      counts[c] = 0;
      counts_counted[c] = 0;
    end

    foreach (beats[i]) begin
      beat_t beat = beats[i];
      int s = beat.slot;
      int horizon = beat.cycle + RELEASE_LAG;
      while (release_index[s] < release_cycles[s].size() && release_cycles[s][release_index[s]] <= horizon) begin
        released[s]++;
        release_index[s]++;
      end
      while (done_index < done_cycles.size() && done_cycles[done_index] <= horizon) begin
        if (completed < accepted_shared.size() && accepted_shared[completed]) shared_completed++;
        completed++;
        done_index++;
      end
      case (beat.kind)
        KIND_OPEN: begin
          open[s] = 1;
          overflow[s] = 0;
          start[s] = written[s];
          open_desc[s] = beat.desc;
          llrs[s].delete();
        end
        KIND_SYMBOL: begin
          int earlier = llrs[s].size();
          symbol_llrs(beat, llr_scale, llrs[s]);
          if (earlier / 8 != llrs[s].size() / 8) store_word(s, written, released, overflow);
        end
        default: begin
          record_t record;
          int cause;
          int llr_count = 0;
          logic [BMCD_DESC_W-1:0] desc;
          bit accept;
          if (beat.kind == KIND_CLOSE) begin
            if (llrs[s].size() % 8 != 0) store_word(s, written, released, overflow);
            desc = open_desc[s];
            if (beat.marked > sat_threshold) cause = BMCD_CAUSE_SATURATION;
            else if (beat.esn0 < esn0_threshold) cause = BMCD_CAUSE_NO_SIGNAL;
            else if (overflow[s]) cause = BMCD_CAUSE_OVERFLOW;
            else cause = BMCD_CAUSE_NONE;
            if (cause == BMCD_CAUSE_NONE) llr_count = llrs[s].size();
            record.beats.push_back(header0(s, desc, cause, beat.esn0, beat.coef));
            record.beats.push_back(header1(desc, llr_count, beat.marked));
            for (int w = 0; w < (llr_count + 7) / 8; w++) begin
              logic [63:0] word = '0;
              for (int k = 0; k < 8 && 8 * w + k < llr_count; k++) begin
                word[8*k+:8] = 8'(llrs[s][8*w+k]);
              end
              record.beats.push_back(word);
            end
            open[s] = 0;
          end else begin
            desc = beat.desc;

            // An erase of the open burst gives its words back
            if (open[s] &&
                desc[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W] == open_desc[s][BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W] &&
                desc[BMCD_DESC_START_LSB+:BMCD_TICK_W] == open_desc[s][BMCD_DESC_START_LSB+:BMCD_TICK_W]) begin
              written[s] = start[s];
              open[s] = 0;
              llrs[s].delete();
              erased_open++;
            end
            if (desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_PLAN_ERROR]) cause = BMCD_CAUSE_PLAN_ERROR;
            else if (desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK]) cause = BMCD_CAUSE_RELOCK;
            else cause = BMCD_CAUSE_PLAN_ERROR;
            record.beats.push_back(header0(s, desc, cause, 0, 1'b0));
            record.beats.push_back(header1(desc, 0, 0));
          end
          accept = (accepted - completed) < QUEUE_RECORDS;
          if (cause != BMCD_CAUSE_PLAN_ERROR && shared_accepted - shared_completed >= SHARED_RECORDS)
            accept = 0;
          if (accept) begin
            accepted++;
            accepted_shared.push_back(cause != BMCD_CAUSE_PLAN_ERROR);
            if (cause != BMCD_CAUSE_PLAN_ERROR) shared_accepted++;
            if (accepted - completed > peak_records) peak_records = accepted - completed;
            counts[cause]++;
            if (beat.cycle > clear_cycle) begin
              records_counted++;
              counts_counted[cause]++;
            end
            expected.push_back(record);
          end else begin
            dropped++;
            if (beat.cycle > clear_cycle) dropped_counted++;
            if (beat.cycle != last_drop_cycle) dropped_cycles++;
            last_drop_cycle = beat.cycle;
          end
          if (beat.kind == KIND_CLOSE && (cause != BMCD_CAUSE_NONE || !accept))
            written[s] = start[s];
        end
      endcase
    end

    // Compare record by record
    if (seen.size() > expected.size()) begin
      $display("ERROR %0d records seen, only %0d expected", seen.size(), expected.size());
      errors++;
    end
    if (complete && seen.size() != expected.size()) begin
      $display("ERROR %0d records seen, %0d expected", seen.size(), expected.size());
      errors++;
    end
    foreach (seen[r]) begin
      if (r >= expected.size()) break;
      if (seen[r].beats.size() != expected[r].beats.size()) begin
        if (errors < 10)
          $display(
              "ERROR record %0d has %0d beats, expected %0d (header %h %h, expected %h %h)",
              r,
              seen[r].beats.size(),
              expected[r].beats.size(),
              seen[r].beats[0],
              seen[r].beats.size() > 1 ? seen[r].beats[1] : 64'd0,
              expected[r].beats[0],
              expected[r].beats[1]
          );
        errors++;
        continue;
      end
      foreach (seen[r].beats[b]) begin
        if (seen[r].beats[b] !== expected[r].beats[b]) begin
          if (errors < 10)
            $display(
                "ERROR record %0d beat %0d is %h, expected %h",
                r,
                b,
                seen[r].beats[b],
                expected[r].beats[b]
            );
          errors++;
        end
      end
      total_words += seen[r].beats.size() - 2;
    end
    total_records += seen.size();
    total_dropped += dropped;
    total_overflow += counts[BMCD_CAUSE_OVERFLOW];
    for (int c = 0; c < 8; c++) total_causes[c] += counts[c];
    $display("INFO epoch: %0d records expected, %0d seen, %0d dropped, %0d overflow",
             expected.size(), seen.size(), dropped, counts[BMCD_CAUSE_OVERFLOW]);

    // Counters of the final epoch
    if (count_check) begin
      check_counter("records", stat_records, records_counted);
      check_counter("overflow", stat_overflow, counts_counted[BMCD_CAUSE_OVERFLOW]);
      check_counter("no_signal", stat_no_signal, counts_counted[BMCD_CAUSE_NO_SIGNAL]);
      check_counter("saturation", stat_saturation, counts_counted[BMCD_CAUSE_SATURATION]);
      check_counter("plan_error", stat_plan_error, counts_counted[BMCD_CAUSE_PLAN_ERROR]);
      check_counter("relock", stat_relock, counts_counted[BMCD_CAUSE_RELOCK]);
      check_counter("dropped", stat_dropped, dropped_counted);
      if (drop_pulses != dropped_cycles) begin
        $display("ERROR %0d drop events, expected %0d", drop_pulses, dropped_cycles);
        errors++;
      end
    end
  endtask

  // Space test of one completed word
  function automatic void store_word(int s, ref int written[64], ref int released[64],
                                     ref bit overflow[64]);
    int occupied = written[s] - released[s];
    if (occupied > peak_words) peak_words = occupied;
    if (occupied >= SLOT_WORDS) overflow[s] = 1;
    else if (!overflow[s]) written[s]++;
  endfunction

  function automatic void check_counter(string name, logic [31:0] value, int expected);
    $display("INFO counter %s %0d", name, value);
    if (value != expected) begin
      $display("ERROR counter %s is %0d, expected %0d", name, value, expected);
      errors++;
    end
  endfunction

  // Burst generator, one state per slot
  int len_min, len_max, gap_min, gap_max, erase_rate, full_load, cause_rate;
  int symbols_per_block, active_per_lane;
  bit burst_open[64];
  int burst_left[64];
  bit burst_eight[64];
  int gap_left[64];
  logic [31:0] last_symbol[64];
  logic [BMCD_DESC_W-1:0] burst_desc[64];

  function automatic logic [BMCD_DESC_W-1:0] make_desc(int slot, int length, bit eight);
    logic [BMCD_DESC_W-1:0] desc = '0;
    desc[BMCD_DESC_TYPE_LSB+:BMCD_TYPE_W] = BMCD_TYPE_DATA;
    desc[BMCD_DESC_RATE_LSB+:BMCD_RATE_W] = 2'($urandom_range(0, 2));
    desc[BMCD_DESC_MOD_LSB+:BMCD_MOD_W] = eight ? BMCD_MOD_8PSK : BMCD_MOD_QPSK;
    desc[BMCD_DESC_LEN_LSB+:BMCD_LEN_W] = 9'(length);
    desc[BMCD_DESC_TERMINAL_LSB+:BMCD_TERMINAL_W] = 12'($urandom_range(0, 4095));
    desc[BMCD_DESC_SLOT_LSB+:BMCD_SLOT_W] = 6'(slot);
    desc[BMCD_DESC_TS_LSB+:BMCD_TS_W] = 5'($urandom_range(0, 31));
    desc[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W] = 8'($urandom_range(0, 255));
    desc[BMCD_DESC_START_LSB+:BMCD_TICK_W] = 18'($urandom_range(0, 262143));
    if ($urandom_range(0, 9) == 0) desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_COEF_ERROR] = 1'b1;
    return desc;
  endfunction

  function automatic logic [31:0] random_symbol();
    int amplitude = ($urandom_range(0, 19) == 0) ? 32767 : $urandom_range(500, 20000);
    int x = $urandom_range(0, 2 * amplitude) - amplitude;
    int y = $urandom_range(0, 2 * amplitude) - amplitude;
    if ($urandom_range(0, 99) == 0) x = -32768;
    return {16'(y), 16'(x)};
  endfunction

  function automatic beat_t empty_beat(int kind, int slot);
    beat_t beat;
    beat.cycle = 0;
    beat.kind = kind;
    beat.slot = slot;
    beat.eight = 0;
    beat.current = '0;
    beat.previous = '0;
    beat.desc = '0;
    beat.esn0 = 0;
    beat.marked = 0;
    beat.coef = 0;
    return beat;
  endfunction

  function automatic void close_burst(int slot);
    beat_t beat = empty_beat(KIND_CLOSE, slot);
    int pick = $urandom_range(0, 99);
    beat.eight  = burst_eight[slot];
    beat.esn0   = $urandom_range(esn0_threshold, 255);
    beat.marked = $urandom_range(0, sat_threshold);
    if (pick < cause_rate) beat.esn0 = $urandom_range(0, esn0_threshold - 1);
    else if (pick < 2 * cause_rate) beat.marked = $urandom_range(sat_threshold + 1, 256);
    beat.coef = ($urandom_range(0, 9) == 0);
    lane_queue[slot/32].push_back(beat);
    burst_open[slot] = 0;
    gap_left[slot]   = full_load ? 0 : $urandom_range(gap_min, gap_max);

    // Erase the burst just closed, which must keep its words
    if (stale_rate > 0 && $urandom_range(0, 999) < stale_rate) begin
      beat = empty_beat(KIND_ERASE, slot);
      beat.desc = burst_desc[slot];
      beat.desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK] = 1'b1;
      lane_queue[slot/32].push_back(beat);
    end
  endfunction

  // Abort the open burst with an erase beat of its descriptor
  function automatic void abort_burst(int slot);
    beat_t beat = empty_beat(KIND_ERASE, slot);
    beat.desc = burst_desc[slot];
    beat.desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK] = 1'b1;
    lane_queue[slot/32].push_back(beat);
    burst_open[slot] = 0;
    gap_left[slot]   = full_load ? 0 : $urandom_range(gap_min, gap_max);
  endfunction

  // Beats of one symbol time of a slot
  function automatic void slot_symbol(int slot);
    if (!burst_open[slot]) begin
      if (gap_left[slot] > 0) begin
        gap_left[slot]--;
      end else begin
        beat_t beat = empty_beat(KIND_OPEN, slot);
        int length = $urandom_range(len_min, len_max);
        burst_eight[slot] = full_load ? 1'b1 : 1'($urandom_range(0, 1));
        burst_desc[slot] = make_desc(slot, length, burst_eight[slot]);
        beat.eight = burst_eight[slot];
        beat.desc = burst_desc[slot];
        lane_queue[slot/32].push_back(beat);
        last_symbol[slot] = random_symbol();
        burst_open[slot]  = 1;
        burst_left[slot]  = length - 1;
        if (burst_left[slot] == 0) close_burst(slot);
      end
    end else if (abort_rate > 0 && $urandom_range(0, 999) < abort_rate) begin
      abort_burst(slot);
    end else begin
      beat_t beat = empty_beat(KIND_SYMBOL, slot);
      beat.eight = burst_eight[slot];
      beat.previous = last_symbol[slot];
      beat.current = random_symbol();
      last_symbol[slot] = beat.current;
      lane_queue[slot/32].push_back(beat);
      burst_left[slot]--;
      if (burst_left[slot] == 0) close_burst(slot);
    end
  endfunction

  // Beats of one 320-cycle block
  function automatic void generate_block();
    for (int slot = 0; slot < 64; slot++) begin
      if (slot % 32 >= active_per_lane) continue;
      for (int k = 0; k < symbols_per_block; k++) slot_symbol(slot);
      if ($urandom_range(0, 999) < erase_rate) begin
        beat_t beat = empty_beat(KIND_ERASE, slot);
        beat.desc = make_desc(slot, $urandom_range(1, 256), 1'($urandom_range(0, 1)));
        case ($urandom_range(
            0, 3
        ))
          0: beat.desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_PLAN_ERROR] = 1'b1;
          1: beat.desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK] = 1'b1;
          2: beat.desc[BMCD_DESC_FLAGS_LSB+:3] = 3'b011;
          default: beat.desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE] = 1'b1;
        endcase
        total_erased++;
        lane_queue[slot/32].push_back(beat);
      end
    end
  endfunction

  // Directed stall cases, each beat placed at its own cycle
  typedef struct {
    int cycle;
    beat_t beat;
  } timed_beat_t;

  timed_beat_t timed[$];
  int planned_records = 0;

  function automatic void place(int at, beat_t beat);
    timed_beat_t item;
    item.cycle = at;
    item.beat  = beat;
    timed.push_back(item);
  endfunction

  // Place an 8PSK burst with one symbol beat per step and its close after the last
  function automatic void place_burst(int slot, int rate, int length, int open_at, int step);
    beat_t beat = empty_beat(KIND_OPEN, slot);
    logic [31:0] previous = random_symbol();
    beat.eight = 1'b1;
    beat.desc = make_desc(slot, length, 1'b1);
    beat.desc[BMCD_DESC_RATE_LSB+:BMCD_RATE_W] = 2'(rate);
    place(open_at, beat);
    for (int k = 1; k < length; k++) begin
      beat = empty_beat(KIND_SYMBOL, slot);
      beat.eight = 1'b1;
      beat.previous = previous;
      beat.current = random_symbol();
      previous = beat.current;
      place(open_at + k * step, beat);
    end
    beat = empty_beat(KIND_CLOSE, slot);
    beat.eight = 1'b1;
    beat.esn0 = $urandom_range(esn0_threshold, 255);
    beat.marked = $urandom_range(0, sat_threshold);
    place(open_at + (length - 1) * step + 1, beat);
    planned_records++;
  endfunction

  // Place the erase beat of an uncorrectable plan entry
  function automatic void place_plan_error(int slot, int at);
    beat_t beat = empty_beat(KIND_ERASE, slot);
    beat.desc = make_desc(slot, $urandom_range(1, 256), 1'($urandom_range(0, 1)));
    beat.desc[BMCD_DESC_FLAGS_LSB+:BMCD_DESC_FLAGS_W] = '0;
    beat.desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_PLAN_ERROR] = 1'b1;
    beat.desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_ERASE] = 1'b1;
    place(at, beat);
    planned_records++;
  endfunction

  // Densest record schedule of a slot at the smallest time slot
  // The times follow a slot with L of 16 at L_TS 19: a 19-symbol burst at
  // rate code 2 in time slot 0 and one-symbol bursts at rate code 2 in time
  // slot 1 and rate code 0 in time slot 3 close in the window, and the plan
  // erases time slots 4 and 5 during the time slots before them. A lane's
  // slots are 9 cycles apart, as post sends their blocks.
  function automatic void place_plan_error_stall(int start, int slot_cycles);
    for (int slot = 0; slot < 64; slot++) begin
      int order = 9 * (slot % 32);
      place_burst(slot, 2, 19, start + 9760 + order, PERIOD);
      place_burst(slot, 2, 1, start + 15840 + order, 1);
      place_burst(slot, 0, 1, start + 21320 + order, 1);
      place_plan_error(slot, start + 3 * slot_cycles + PERIOD + 26 + slot);
      place_plan_error(slot, start + 4 * slot_cycles + PERIOD + 26 + slot);
    end
  endfunction

  // Fill both parts of the record queue, then offer four more records of each kind
  // Plan-error erase beats come one per cycle, as plan issues descriptors.
  function automatic void place_reserve_fill(int start);
    for (int round = 0; round < 4; round++) begin
      for (int slot = 0; slot < 64; slot++) begin
        place_burst(slot, 1, 1, start + 100 * round + 2 * (slot % 32), 1);
      end
    end
    for (int slot = 0; slot < 64; slot += 16) place_burst(slot, 1, 1, start + 500 + slot, 1);
    for (int round = 0; round < 2; round++) begin
      for (int slot = 0; slot < 64; slot++) begin
        place_plan_error(slot, start + 1000 + 100 * round + slot);
      end
    end
    for (int slot = 0; slot < 64; slot += 16) place_plan_error(slot, start + 1300 + slot);
  endfunction

  // Erase beats on both lanes in every cycle, four issues back to back
  // Each round is one time slot of uncorrectable entries in all 64 slots, with
  // both lanes sending their 32 erasures in the same cycles.
  function automatic void place_erase_both_lanes(int start);
    for (int round = 0; round < 4; round++) begin
      for (int slot = 0; slot < 64; slot++) begin
        place_plan_error(slot, start + 32 * round + (slot % 32));
      end
    end
  endfunction

  // Hand each placed beat to its lane once its cycle has come
  task automatic run_timed();
    int next = 0;
    timed.sort() with (item.cycle);
    while (next < timed.size() || lane_queue[0].size() > 0 || lane_queue[1].size() > 0) begin
      while (next < timed.size() && timed[next].cycle <= cycle) begin
        lane_queue[timed[next].beat.slot/32].push_back(timed[next].beat);
        next++;
      end
      drive_cycle(1);
    end
  endtask

  function automatic void restart_slots();
    for (int slot = 0; slot < 64; slot++) begin
      burst_open[slot] = 0;
      gap_left[slot]   = full_load ? 0 : $urandom_range(0, gap_max);
    end
    gap_left[0]  = 0;
    gap_left[32] = 0;
  endfunction

  // Drive one cycle at the falling edge
  string ready_mode;
  int stall_low, stall_high, stall_left, ready_percent;
  bit stall_state;
  bit stall_started;
  int low_run, longest_low;

  bit release_reset = 0;

  task automatic drive_cycle(bit generate_beats);
    @(negedge clk);
    if (release_reset) begin
      rst_n = 1;
      release_reset = 0;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      beat_t beat;
      s_valid[lane] = 0;
      s_kind[lane] = '0;
      s_slot[lane] = '0;
      s_modulation[lane] = '0;
      s_current[lane] = '0;
      s_previous[lane] = '0;
      s_decision[lane] = '0;
      s_last[lane] = 0;
      s_desc[lane] = '0;
      s_esn0[lane] = '0;
      s_marked[lane] = '0;
      s_coef[lane] = 0;
      if (generate_beats && lane_queue[lane].size() > 0) begin
        beat = lane_queue[lane].pop_front();
        if (ready_mode == "close" && beat.kind == KIND_CLOSE && !stall_started) begin
          stall_started = 1;
          stall_left = stall_low;
          $display("INFO tready low for %0d cycles from the first close, cycle %0d", stall_low,
                   cycle);
        end
        s_valid[lane] = 1;
        s_kind[lane]  = 2'(beat.kind);
        s_slot[lane]  = 6'(beat.slot);
        if (beat.kind != KIND_ERASE)
          s_modulation[lane] = beat.eight ? BMCD_MOD_8PSK : BMCD_MOD_QPSK;
        s_current[lane] = beat.current;
        s_previous[lane] = beat.previous;
        s_desc[lane] = (beat.kind == KIND_OPEN || beat.kind == KIND_ERASE) ? beat.desc : '0;
        if (beat.kind == KIND_CLOSE) begin
          s_esn0[lane]   = 8'(beat.esn0);
          s_marked[lane] = 9'(beat.marked);
          s_coef[lane]   = beat.coef;
        end
      end
    end
    case (ready_mode)
      "high":   m_soft_tready = 1;
      "random": m_soft_tready = ($urandom_range(0, 99) < ready_percent);
      "close": begin
        m_soft_tready = (stall_left == 0);
        if (stall_left > 0) stall_left--;
      end
      default: begin
        if (stall_left == 0) begin
          stall_state = !stall_state;
          stall_left = stall_state ? $urandom_range(500, stall_high) :
              $urandom_range(stall_low / 2, stall_low);
        end
        stall_left--;
        m_soft_tready = stall_state;
      end
    endcase
    if (m_soft_tready) low_run = 0;
    else begin
      low_run++;
      if (low_run > longest_low) longest_low = low_run;
    end
  endtask

  initial begin
    int blocks;
    int reset_block;
    int clear_block;
    int seed_scale;
    int idle;
    int last_transfers;
    int expect_overflow;
    int expect_drops;
    int l_ts;
    string pattern;
    bit stall_pattern;

    if (!$value$plusargs("blocks=%d", blocks)) blocks = 300;
    if (!$value$plusargs("len_min=%d", len_min)) len_min = 1;
    if (!$value$plusargs("len_max=%d", len_max)) len_max = 256;
    if (!$value$plusargs("gap_min=%d", gap_min)) gap_min = 0;
    if (!$value$plusargs("gap_max=%d", gap_max)) gap_max = 40;
    if (!$value$plusargs("erase=%d", erase_rate)) erase_rate = 10;
    if (!$value$plusargs("causes=%d", cause_rate)) cause_rate = 5;
    if (!$value$plusargs("full=%d", full_load)) full_load = 0;
    if (!$value$plusargs("symbols=%d", symbols_per_block)) symbols_per_block = 4;
    if (!$value$plusargs("active=%d", active_per_lane)) active_per_lane = 32;
    if (!$value$plusargs("ready=%s", ready_mode)) ready_mode = "high";
    if (!$value$plusargs("ready_percent=%d", ready_percent)) ready_percent = 60;
    if (!$value$plusargs("stall_low=%d", stall_low)) stall_low = 8000;
    if (!$value$plusargs("stall_high=%d", stall_high)) stall_high = 3000;
    if (!$value$plusargs("reset_block=%d", reset_block)) reset_block = -1;
    if (!$value$plusargs("clear_block=%d", clear_block)) clear_block = -1;
    if (!$value$plusargs("scale=%d", seed_scale)) seed_scale = $urandom_range(256, 4095);
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = 4_000_000;
    if (!$value$plusargs("aborts=%d", abort_rate)) abort_rate = 0;
    if (!$value$plusargs("stale=%d", stale_rate)) stale_rate = 0;
    if (!$value$plusargs("expect_overflow=%d", expect_overflow)) expect_overflow = 0;
    if (!$value$plusargs("expect_drops=%d", expect_drops)) expect_drops = -1;
    if (!$value$plusargs("l_ts=%d", l_ts)) l_ts = 19;
    if (!$value$plusargs("pattern=%s", pattern)) pattern = "";
    llr_scale = 12'(seed_scale);
    esn0_threshold = 8'd24;
    sat_threshold = 9'd12;
    clear = 0;
    m_soft_tready = 1;
    stall_left = 0;
    stall_state = 1;
    stall_started = 0;
    low_run = 0;
    longest_low = 0;
    $display("INFO %0d blocks, lengths %0d to %0d, ready %s, scale %0d, full load %0d", blocks,
             len_min, len_max, ready_mode, seed_scale, full_load);
    restart_slots();

    repeat (4) drive_cycle(0);
    rst_n = 1;

    // Directed stall of exactly two time slots from the first close
    if (pattern != "") begin
      stall_pattern = (pattern != "erase_both_lanes");
      ready_mode = stall_pattern ? "close" : "high";
      stall_low = stall_pattern ? 2 * l_ts * PERIOD : 0;
      blocks = 0;
      case (pattern)
        "plan_error_stall": place_plan_error_stall(cycle + 10, l_ts * PERIOD);
        "reserve_fill": place_reserve_fill(cycle + 10);
        "erase_both_lanes": place_erase_both_lanes(cycle + 10);
        default: $fatal(1, "unknown pattern %s", pattern);
      endcase
      $display("INFO pattern %s, %0d records planned, cycle %0d", pattern, planned_records, cycle);
      run_timed();
      while (stall_left > 0) drive_cycle(0);
    end

    for (int block = 0; block < blocks; block++) begin
      if (block % 50 == 0) $display("INFO block %0d of %0d, cycle %0d", block, blocks, cycle);

      // Clear the counters at a quiet point
      if (block == clear_block) begin
        while (lane_queue[0].size() > 0 || lane_queue[1].size() > 0) drive_cycle(1);
        repeat (40) drive_cycle(0);
        clear = 1;
        drive_cycle(0);
        clear_cycle = cycle + 1;
        clear = 0;
        $display("INFO counters cleared at cycle %0d", clear_cycle);
      end

      generate_block();
      for (int beat = 0; beat < PERIOD; beat++) begin
        // Reset in mid-block, with traffic in flight
        if (block == reset_block && beat == PERIOD / 2) begin
          @(negedge clk);
          rst_n = 0;
          @(posedge clk);
          $display("INFO reset at cycle %0d, checking the epoch before it", cycle);
          check_epoch(0, 0);
          beats.delete();
          transfers.delete();
          drop_pulses = 0;
          clear_cycle = -1;
          lane_queue[0].delete();
          lane_queue[1].delete();
          restart_slots();
          generate_block();
          repeat (3) drive_cycle(0);
          release_reset = 1;
          continue;
        end
        drive_cycle(1);
      end
    end

    // Finish the open bursts' beats and drain with tready high
    while (lane_queue[0].size() > 0 || lane_queue[1].size() > 0) drive_cycle(1);
    ready_mode = "high";
    idle = 0;
    last_transfers = transfers.size();
    while (idle < 2000) begin
      drive_cycle(0);
      if (transfers.size() == last_transfers) idle++;
      else idle = 0;
      last_transfers = transfers.size();
    end
    if (m_soft_tvalid) $fatal(1, "output still valid after the drain");

    check_epoch(1, 1);
    $display("MEASURE records_checked %0d", total_records);
    $display("MEASURE llr_beats_checked %0d", total_words);
    $display("MEASURE overflow_records %0d", total_overflow);
    $display("MEASURE no_signal_records %0d saturation_records %0d",
             total_causes[BMCD_CAUSE_NO_SIGNAL], total_causes[BMCD_CAUSE_SATURATION]);
    $display("MEASURE erase_records %0d",
             total_causes[BMCD_CAUSE_PLAN_ERROR] + total_causes[BMCD_CAUSE_RELOCK]);
    $display("MEASURE dropped_records %0d", total_dropped);
    $display("MEASURE open_bursts_erased %0d", erased_open);
    $display("MEASURE peak_slot_words %0d", peak_words);
    $display("MEASURE peak_queued_records %0d", peak_records);
    $display("MEASURE longest_tready_low %0d", longest_low);
    $display("MEASURE cycles %0d", cycle);
    if (total_records == 0) $fatal(1, "no record was checked");

    // Every planned record outside the expected drops was queued within the stall
    if (expect_drops >= 0) begin
      if (total_dropped != expect_drops || stat_dropped != 32'(expect_drops)) begin
        $display("ERROR %0d records dropped, counter %0d, expected %0d", total_dropped,
                 stat_dropped, expect_drops);
        errors++;
      end
      if (total_records != planned_records - expect_drops) begin
        $display("ERROR %0d records of %0d planned, %0d drops expected", total_records,
                 planned_records, expect_drops);
        errors++;
      end
      if (stall_pattern && longest_low != stall_low) begin
        $display("ERROR tready low for %0d cycles, the stall is %0d", longest_low, stall_low);
        errors++;
      end
      if (stall_pattern && peak_records != planned_records - expect_drops) begin
        $display("ERROR at most %0d records queued, the stall should hold %0d", peak_records,
                 planned_records - expect_drops);
        errors++;
      end
    end
    if (abort_rate > 0 && erased_open == 0) $fatal(1, "no erase beat met an open burst");
    if (expect_overflow && total_overflow == 0)
      $fatal(1, "no overflow erasure with tready low beyond the stated limit");
    if (full_load && !expect_overflow && total_overflow != 0)
      $fatal(1, "overflow at full load within the stated decoder stall");
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
