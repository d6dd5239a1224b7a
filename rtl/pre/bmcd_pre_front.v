// Preamble timing, unique-word search and sample history

module bmcd_pre_front #(
    parameter integer LANE_BIT = 5,
    parameter integer DESC_W   = 68
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              s_empty,
    input  wire [      98:0] s_entry,
    output wire              s_pop,
    output wire [       4:0] fraction_index,
    input  wire [       8:0] fraction,
    output reg               m_job_valid,
    output reg               m_job_unique,
    output reg  [       5:0] m_job_slot,
    output reg  [      87:0] m_job_vector,
    output reg               m_valid,
    output reg               m_erase,
    output reg  [       5:0] m_slot,
    output reg  [     127:0] m_samples,
    output reg  [       7:0] m_mu,
    output reg               m_first,
    output reg               m_last,
    output reg               m_eight,
    output reg  [       1:0] m_marks,
    output reg               m_open_valid,
    output reg  [DESC_W-1:0] m_open_desc,
    output reg               started,
    output reg               missed,
    output wire              overrun
);

  `include "bmcd_defs.vh"

  // Descriptor width must match the shared definitions
  generate
    if (DESC_W != BMCD_DESC_W) begin : g_bad_desc_w
      bmcd_desc_width_mismatch mismatch ();
    end
  endgenerate

  localparam integer SUM_W = 22;
  localparam integer TERM_W = 23;
  localparam integer OFFSETS = 9;
  localparam integer CORR_W = OFFSETS * 2 * SUM_W;
  localparam integer PAIR_W = 66;
  localparam integer PAIRS = 12;
  localparam integer HISTORY_W = PAIRS * PAIR_W;
  localparam integer COUNT_W = 7;
  localparam integer SPAN_EXTRA = 60;

  // Burst timeline in pairs
  localparam [COUNT_W-1:0] TONE_FIRST = 7'd6;
  localparam [COUNT_W-1:0] TONE_LAST = 7'd15;
  localparam [COUNT_W-1:0] CORR_BASE = 7'd21;
  localparam [COUNT_W-1:0] TERMS_FIRST = 7'd53;
  localparam [COUNT_W-1:0] TERMS_LAST = 7'd61;
  localparam [COUNT_W-1:0] COMPARE_FIRST = 7'd54;
  localparam [COUNT_W-1:0] COMPARE_LAST = 7'd62;

  // Pair entry fields
  localparam integer P_ON = 0;
  localparam integer P_OFF = 32;
  localparam integer P_MARKS = 64;

  // Context word fields
  localparam integer C_PENDING = 0;
  localparam integer C_PENDING_DESC = C_PENDING + 1;
  localparam integer C_ACQUIRE = C_PENDING_DESC + BMCD_DESC_W;
  localparam integer C_ACQUIRE_DESC = C_ACQUIRE + 1;
  localparam integer C_COUNT = C_ACQUIRE_DESC + BMCD_DESC_W;
  localparam integer C_TONE = C_COUNT + COUNT_W;
  localparam integer C_CORR = C_TONE + 4 * SUM_W;
  localparam integer C_TERM1 = C_CORR + CORR_W;
  localparam integer C_TERM2 = C_TERM1 + TERM_W;
  localparam integer C_BEST = C_TERM2 + TERM_W;
  localparam integer C_BEST_INDEX = C_BEST + TERM_W;
  localparam integer C_EMIT = C_BEST_INDEX + 4;
  localparam integer C_EMIT_WAIT = C_EMIT + 1;
  localparam integer C_EMIT_LEFT = C_EMIT_WAIT + 4;
  localparam integer C_EMIT_FIRST = C_EMIT_LEFT + BMCD_LEN_W;
  localparam integer C_EMIT_DESC = C_EMIT_FIRST + 1;
  localparam integer C_REMAINING = C_EMIT_DESC + BMCD_DESC_W;
  localparam integer C_END = C_REMAINING + BMCD_LEN_W;
  localparam integer C_HISTORY = C_END + BMCD_TICK_W;
  localparam integer CONTEXT_W = C_HISTORY + HISTORY_W;

  `include "bmcd_lane_slot.vh"

  // Unique word symbol
  function [1:0] unique_symbol;
    input [4:0] position;
    begin
      case (position)
        5'd1, 5'd9, 5'd12, 5'd14, 5'd19, 5'd21, 5'd23, 5'd31: unique_symbol = 2'd3;
        5'd2, 5'd10, 5'd16, 5'd18, 5'd22, 5'd25, 5'd29: unique_symbol = 2'd1;
        5'd5, 5'd11, 5'd15, 5'd17, 5'd30: unique_symbol = 2'd2;
        default: unique_symbol = 2'd0;
      endcase
    end
  endfunction

  // Absolute value of a correlator part
  function [SUM_W-1:0] magnitude_of;
    input [SUM_W-1:0] value;
    begin
      magnitude_of = value[SUM_W-1] ? (~value + 1'b1) : value;
    end
  endfunction

  // Entry at the head of the queue
  wire                         head_marker = s_entry[0];
  wire       [            5:0] head_slot = s_entry[6:1];
  wire       [            1:0] head_marks = s_entry[8:7];
  wire       [ BMCD_TAG_W-1:0] head_tag = s_entry[9+:BMCD_TAG_W];
  wire       [           31:0] head_off = s_entry[35+:32];
  wire       [           31:0] head_on = s_entry[67+:32];
  wire       [BMCD_DESC_W-1:0] head_desc = s_entry[9+:BMCD_DESC_W];
  wire                         head_probe = head_marker & s_entry[98];

  // Active context
  reg                          pending_reg;
  reg        [BMCD_DESC_W-1:0] pending_desc_reg;
  reg                          acquire_reg;
  reg        [BMCD_DESC_W-1:0] acquire_desc_reg;
  reg        [    COUNT_W-1:0] count_reg;
  reg signed [      SUM_W-1:0] tone_reg                                     [0:3];
  reg        [     CORR_W-1:0] corr_reg;
  reg        [     TERM_W-1:0] term1_reg;
  reg        [     TERM_W-1:0] term2_reg;
  reg        [     TERM_W-1:0] best_reg;
  reg        [            3:0] best_index_reg;
  reg                          emit_reg;
  reg        [            3:0] emit_wait_reg;
  reg        [ BMCD_LEN_W-1:0] emit_left_reg;
  reg                          emit_first_reg;
  reg        [BMCD_DESC_W-1:0] emit_desc_reg;
  reg        [ BMCD_LEN_W-1:0] remaining_reg;
  reg        [BMCD_TICK_W-1:0] end_reg;
  reg        [  HISTORY_W-1:0] history_reg;

  wire                         head_ready;
  wire                         same_slot;
  wire                         loading;
  wire                         load_valid;
  wire       [            5:0] active_slot;
  wire                         here = head_ready & same_slot;
  wire                         pair_here = here & ~head_marker;
  wire                         marker_step = here & head_marker;
  wire                         cut;
  wire                         give_up_late;
  wire                         pair_step = pair_here & ~cut & ~give_up_late;
  wire                         probe_end;

  assign s_pop = (marker_step & ~probe_end) | pair_step;
  assign fraction_index = slot_index(active_slot);

  // Context clocks, gated at the end of the module
  localparam integer BANK_COUNT = 2;
  localparam integer CLK_ACTIVE = 0;
  localparam integer CLK_SEARCH = 1;

  wire [BANK_COUNT-1:0] bank_clk;

  // Context memory
  wire [CONTEXT_W-1:0] context_write = {
    history_reg,
    end_reg,
    remaining_reg,
    emit_desc_reg,
    emit_first_reg,
    emit_left_reg,
    emit_wait_reg,
    emit_reg,
    best_index_reg,
    best_reg,
    term2_reg,
    term1_reg,
    corr_reg,
    tone_reg[3],
    tone_reg[2],
    tone_reg[1],
    tone_reg[0],
    count_reg,
    acquire_desc_reg,
    acquire_reg,
    pending_desc_reg,
    pending_reg
  };
  wire [CONTEXT_W-1:0] context_read;

  bmcd_pre_context #(
      .LANE_BIT(LANE_BIT),
      .WIDTH   (CONTEXT_W)
  ) context_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .head_valid (~s_empty),
      .head_slot  (head_slot),
      .write_data (context_write),
      .head_ready (head_ready),
      .same_slot  (same_slot),
      .loading    (loading),
      .load_valid (load_valid),
      .active_slot(active_slot),
      .read_data  (context_read)
  );

  // Burst start and pair number
  wire [BMCD_TICK_W-1:0] pending_start = pending_desc_reg[BMCD_DESC_START_LSB+:BMCD_TICK_W];
  wire [BMCD_FRAME_W-1:0] pending_frame = pending_desc_reg[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W];
  wire starts = pending_reg & (head_tag == {pending_frame, pending_start});
  wire acquiring = starts | acquire_reg;
  wire [COUNT_W-1:0] pair = starts ? {COUNT_W{1'b0}} : count_reg;

  // Last tick of the span, late allowance included
  wire [BMCD_LEN_W-1:0] pending_length = pending_desc_reg[BMCD_DESC_LEN_LSB+:BMCD_LEN_W];
  wire [BMCD_RATE_W-1:0] pending_rate = pending_desc_reg[BMCD_DESC_RATE_LSB+:BMCD_RATE_W];
  wire [BMCD_LEN_W-1:0] span_left = pending_length + (SPAN_EXTRA[BMCD_LEN_W-1:0] - 9'd1);
  wire [BMCD_TICK_W-1:0] span_ticks = {{(BMCD_TICK_W - BMCD_LEN_W) {1'b0}}, span_left}
      << (pending_rate + 2'd1);
  wire [BMCD_TICK_W-1:0] pending_end = pending_start + span_ticks;

  // Give up a pending burst whose first pair has gone by
  // The frame difference is read as signed, so only a tag within 127 frames
  // after the start counts as later.
  wire [BMCD_FRAME_W-1:0] head_frame = head_tag[BMCD_TAG_FRAME_LSB+:BMCD_FRAME_W];
  wire [BMCD_TICK_W-1:0] head_tick = head_tag[BMCD_TAG_TICK_LSB+:BMCD_TICK_W];
  wire [BMCD_FRAME_W-1:0] start_frame_ahead = head_frame - pending_frame;
  wire start_passed = (start_frame_ahead == {BMCD_FRAME_W{1'b0}}) ? (head_tick > pending_start)
      : ~start_frame_ahead[BMCD_FRAME_W-1];
  assign give_up_late = pair_here & ~cut & pending_reg & start_passed;

  // Cut the newest burst short of its span
  // A cut takes a cycle of its own and leaves the pair at the head, so the
  // pair can then give up or start the pending burst. A burst of one or two
  // data symbols is also cut when the next burst starts during its search,
  // because the slot holds one search state.
  wire [BMCD_FRAME_W-1:0] end_frame_ahead = head_frame
      - acquire_desc_reg[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W];
  wire end_passed = (end_frame_ahead == {BMCD_FRAME_W{1'b0}}) ? (head_tick > end_reg)
      : ~end_frame_ahead[BMCD_FRAME_W-1];
  wire incomplete = (remaining_reg != {BMCD_LEN_W{1'b0}});
  assign cut = pair_here & ((incomplete & (starts | end_passed)) | (acquire_reg & starts));

  // Markers and probes in stream order
  wire head_relock = head_desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK];
  wire abort = marker_step & head_relock & ~head_probe;
  wire [BMCD_FRAME_W+BMCD_TICK_W-1:0] head_named = {
    head_desc[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W], head_desc[BMCD_DESC_START_LSB+:BMCD_TICK_W]
  };
  wire [BMCD_FRAME_W+BMCD_TICK_W-1:0] acquire_named = {
    acquire_desc_reg[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W],
    acquire_desc_reg[BMCD_DESC_START_LSB+:BMCD_TICK_W]
  };
  wire [BMCD_FRAME_W+BMCD_TICK_W-1:0] emit_named = {
    emit_desc_reg[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W],
    emit_desc_reg[BMCD_DESC_START_LSB+:BMCD_TICK_W]
  };
  wire [BMCD_FRAME_W+BMCD_TICK_W-1:0] open_named = acquire_reg ? acquire_named : emit_named;
  wire give_up_early = marker_step & ~head_relock & ~head_probe & pending_reg;

  // End the open bursts of a silent slot, the sending one first
  // Each takes a cycle of its own with the probe left at the head, and the
  // probe then gives up the pending burst.
  assign probe_end = marker_step & head_probe & (acquire_reg | emit_reg);
  wire end_sending = probe_end & emit_reg;
  wire give_up_timed = marker_step & head_probe & ~probe_end & pending_reg;
  wire abort_pending = abort & pending_reg & (head_named == {pending_frame, pending_start});
  wire abort_open = abort & ~abort_pending & (acquire_reg | emit_reg) & (head_named == open_named);
  wire give_up = give_up_early | give_up_late | give_up_timed;
  wire erase_now = give_up | abort_pending | abort_open | cut | probe_end;
  reg [BMCD_DESC_W-1:0] erase_desc;

  always @(*) begin
    if (give_up) begin
      erase_desc = pending_desc_reg;
    end else if (cut) begin
      erase_desc = acquire_desc_reg;
    end else if (end_sending) begin
      erase_desc = emit_desc_reg;
    end else if (probe_end) begin
      erase_desc = acquire_desc_reg;
    end else begin
      erase_desc = head_desc;
    end
    erase_desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK] = 1'b1;
  end

  // Sample nearest each symbol, from the two previous pairs or the new one
  wire [PAIR_W-1:0] last_pair = history_reg[0+:PAIR_W];
  wire [PAIR_W-1:0] older_pair = history_reg[PAIR_W+:PAIR_W];
  reg [31:0] nearest;

  always @(*) begin
    case (fraction[8:7])
      2'd1: nearest = last_pair[P_OFF+:32];
      2'd2: nearest = older_pair[P_OFF+:32];
      default: nearest = last_pair[P_ON+:32];
    endcase
  end

  // Tone sums over pairs 6 to 15
  wire in_tone = acquiring & (pair >= TONE_FIRST) & (pair <= TONE_LAST);
  wire [4*SUM_W-1:0] tone_sums;
  wire signed [SUM_W-1:0] tone_next[0:3];

  bmcd_pre_tone #(
      .SUM_W(SUM_W)
  ) tone (
      .on_sample (head_on),
      .off_sample(head_off),
      .sums      ({tone_reg[3], tone_reg[2], tone_reg[1], tone_reg[0]}),
      .clear     (starts),
      .accumulate(in_tone),
      .odd_pair  (pair[0]),
      .sums_next (tone_sums)
  );

  assign tone_next[0] = tone_sums[0+:SUM_W];
  assign tone_next[1] = tone_sums[SUM_W+:SUM_W];
  assign tone_next[2] = tone_sums[2*SUM_W+:SUM_W];
  assign tone_next[3] = tone_sums[3*SUM_W+:SUM_W];

  // Correlate with the unique word at nine offsets
  wire signed [SUM_W-1:0] near_i = {{(SUM_W - 16) {nearest[15]}}, nearest[15:0]};
  wire signed [SUM_W-1:0] near_q = {{(SUM_W - 16) {nearest[31]}}, nearest[31:16]};
  reg [CORR_W-1:0] corr_next;
  integer offset;

  always @(*) begin
    corr_next = corr_reg;
    for (offset = 0; offset < OFFSETS; offset = offset + 1) begin : g_offset
      reg [COUNT_W-1:0] position;
      reg [1:0] symbol;
      reg signed [SUM_W-1:0] real_part;
      reg signed [SUM_W-1:0] imag_part;
      reg signed [SUM_W-1:0] sum_i;
      reg signed [SUM_W-1:0] sum_q;
      position = pair - CORR_BASE - offset[COUNT_W-1:0];
      symbol = unique_symbol(position[4:0]);
      real_part = symbol[1] ^ symbol[0] ? -near_i : near_i;
      imag_part = symbol[1] ? -near_q : near_q;
      sum_i = corr_reg[offset*2*SUM_W+:SUM_W];
      sum_q = corr_reg[offset*2*SUM_W+SUM_W+:SUM_W];
      if (starts) begin
        corr_next[offset*2*SUM_W+:2*SUM_W] = {2 * SUM_W{1'b0}};
      end else if (acquiring && pair >= CORR_BASE + offset[COUNT_W-1:0] && position < 7'd32) begin
        // Conjugate of the unique-word point, its parts taken as +-1
        corr_next[offset*2*SUM_W+:SUM_W] = sum_i + real_part + imag_part;
        corr_next[offset*2*SUM_W+SUM_W+:SUM_W] = sum_q + (symbol[1] ^ symbol[0] ? -near_q : near_q)
            - (symbol[1] ? -near_i : near_i);
      end
    end
  end

  // Magnitude terms of the candidate finished one pair earlier
  wire [3:0] terms_index = pair[3:0] - TERMS_FIRST[3:0];
  wire in_terms = acquire_reg & (pair >= TERMS_FIRST) & (pair <= TERMS_LAST);
  wire [SUM_W-1:0] candidate_i = corr_reg[terms_index*2*SUM_W+:SUM_W];
  wire [SUM_W-1:0] candidate_q = corr_reg[terms_index*2*SUM_W+SUM_W+:SUM_W];
  wire [SUM_W-1:0] abs_i = magnitude_of(candidate_i);
  wire [SUM_W-1:0] abs_q = magnitude_of(candidate_q);
  wire [TERM_W-1:0] term1_next = {1'b0, abs_i} + {2'b00, abs_q[SUM_W-1:1]};
  wire [TERM_W-1:0] term2_next = {1'b0, abs_q} + {2'b00, abs_i[SUM_W-1:1]};

  // Keep the peak, the earliest offset winning a tie
  wire [3:0] compare_index = pair[3:0] - COMPARE_FIRST[3:0];
  wire in_compare = acquire_reg & (pair >= COMPARE_FIRST) & (pair <= COMPARE_LAST);
  wire [TERM_W-1:0] candidate = (term1_reg > term2_reg) ? term1_reg : term2_reg;
  wire replace = in_compare & ((pair == COMPARE_FIRST) | (candidate > best_reg));
  wire [3:0] best_index_next = replace ? compare_index : best_index_reg;
  wire finish = in_compare & (pair == COMPARE_LAST);
  wire [SUM_W-1:0] peak_i = corr_reg[best_index_next*2*SUM_W+:SUM_W];
  wire [SUM_W-1:0] peak_q = corr_reg[best_index_next*2*SUM_W+SUM_W+:SUM_W];

  // Interpolation window, 11 pairs behind the newest
  wire [PAIR_W-1:0] pair_k = history_reg[10*PAIR_W+:PAIR_W];
  wire [PAIR_W-1:0] pair_before = history_reg[11*PAIR_W+:PAIR_W];
  wire [PAIR_W-1:0] pair_after = history_reg[9*PAIR_W+:PAIR_W];
  wire [127:0] window = fraction[8] ?
      {pair_k[P_OFF+:32], pair_k[P_ON+:32], pair_before[P_OFF+:32], pair_before[P_ON+:32]} :
      {pair_after[P_ON+:32], pair_k[P_OFF+:32], pair_k[P_ON+:32], pair_before[P_OFF+:32]};
  wire emit_now = pair_step & emit_reg & (emit_wait_reg == 4'd0);
  wire emit_eight = (emit_desc_reg[BMCD_DESC_MOD_LSB+:BMCD_MOD_W] == BMCD_MOD_8PSK);

  // Fields the window leaves out
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bits = ^{last_pair[P_MARKS+:2], older_pair[P_MARKS+:2], older_pair[P_ON+:32],
      fraction[6:0], pair_before[P_MARKS+:2], pair_after[P_OFF+:32], pair_after[P_MARKS+:2]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Two bursts may never send at once
  assign overrun = pair_step & finish & emit_reg;

  // Load or step the control fields
  always @(posedge bank_clk[CLK_ACTIVE]) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
      acquire_reg <= 1'b0;
      emit_reg    <= 1'b0;
    end else if (loading) begin
      pending_reg <= load_valid & context_read[C_PENDING];
      acquire_reg <= load_valid & context_read[C_ACQUIRE];
      emit_reg    <= load_valid & context_read[C_EMIT];
    end else if (end_sending) begin
      emit_reg <= 1'b0;
    end else if (probe_end) begin
      acquire_reg <= 1'b0;
    end else if (marker_step) begin
      pending_reg <= ~head_probe & (~head_relock | (pending_reg & ~abort_pending));
      if (abort_open) begin
        acquire_reg <= 1'b0;
        emit_reg    <= emit_reg & acquire_reg;
      end
    end else if (cut) begin
      acquire_reg <= 1'b0;
      emit_reg    <= emit_reg & acquire_reg;
    end else if (give_up_late) begin
      pending_reg <= 1'b0;
    end else if (pair_step) begin
      if (starts) begin
        pending_reg <= 1'b0;
      end
      if (finish) begin
        acquire_reg <= 1'b0;
      end else if (starts) begin
        acquire_reg <= 1'b1;
      end
      if (finish) begin
        emit_reg <= 1'b1;
      end else if (emit_now && emit_left_reg == 9'd1) begin
        emit_reg <= 1'b0;
      end
    end
  end

  // Load or step the data fields
  always @(posedge bank_clk[CLK_ACTIVE]) begin
    if (loading) begin
      if (load_valid) begin
        pending_desc_reg <= context_read[C_PENDING_DESC+:BMCD_DESC_W];
        acquire_desc_reg <= context_read[C_ACQUIRE_DESC+:BMCD_DESC_W];
        emit_wait_reg    <= context_read[C_EMIT_WAIT+:4];
        emit_left_reg    <= context_read[C_EMIT_LEFT+:BMCD_LEN_W];
        emit_first_reg   <= context_read[C_EMIT_FIRST];
        emit_desc_reg    <= context_read[C_EMIT_DESC+:BMCD_DESC_W];
        remaining_reg    <= context_read[C_REMAINING+:BMCD_LEN_W];
        end_reg          <= context_read[C_END+:BMCD_TICK_W];
        history_reg      <= context_read[C_HISTORY+:HISTORY_W];
      end else begin
        pending_desc_reg <= {BMCD_DESC_W{1'b0}};
        acquire_desc_reg <= {BMCD_DESC_W{1'b0}};
        emit_wait_reg    <= 4'd0;
        emit_left_reg    <= {BMCD_LEN_W{1'b0}};
        emit_first_reg   <= 1'b0;
        emit_desc_reg    <= {BMCD_DESC_W{1'b0}};
        remaining_reg    <= {BMCD_LEN_W{1'b0}};
        end_reg          <= {BMCD_TICK_W{1'b0}};
        history_reg      <= {HISTORY_W{1'b0}};
      end
    end else if (probe_end) begin
      if (!(emit_reg && acquire_reg)) begin
        remaining_reg <= {BMCD_LEN_W{1'b0}};
      end
    end else if (marker_step) begin
      if (!head_relock && !head_probe) begin
        pending_desc_reg <= head_desc;
      end
      if (abort_open) begin
        remaining_reg <= {BMCD_LEN_W{1'b0}};
      end
    end else if (cut) begin
      remaining_reg <= {BMCD_LEN_W{1'b0}};
    end else if (pair_step) begin
      history_reg <= {history_reg[HISTORY_W-PAIR_W-1:0], head_marks, head_off, head_on};
      if (starts) begin
        acquire_desc_reg <= pending_desc_reg;
        remaining_reg    <= span_left;
        end_reg          <= pending_end;
      end else if (incomplete) begin
        remaining_reg <= remaining_reg - 9'd1;
      end

      // Hand the finished burst to the sender
      if (finish) begin
        emit_wait_reg  <= best_index_next;
        emit_left_reg  <= acquire_desc_reg[BMCD_DESC_LEN_LSB+:BMCD_LEN_W];
        emit_first_reg <= 1'b1;
        emit_desc_reg  <= acquire_desc_reg;
      end else if (emit_reg && emit_wait_reg != 4'd0) begin
        emit_wait_reg <= emit_wait_reg - 4'd1;
      end else if (emit_now) begin
        emit_left_reg  <= emit_left_reg - 9'd1;
        emit_first_reg <= 1'b0;
      end
    end
  end

  // Load or step the search sums, which change only while a burst acquires
  always @(posedge bank_clk[CLK_SEARCH]) begin
    if (loading) begin
      if (load_valid) begin
        count_reg      <= context_read[C_COUNT+:COUNT_W];
        tone_reg[0]    <= context_read[C_TONE+:SUM_W];
        tone_reg[1]    <= context_read[C_TONE+SUM_W+:SUM_W];
        tone_reg[2]    <= context_read[C_TONE+2*SUM_W+:SUM_W];
        tone_reg[3]    <= context_read[C_TONE+3*SUM_W+:SUM_W];
        corr_reg       <= context_read[C_CORR+:CORR_W];
        term1_reg      <= context_read[C_TERM1+:TERM_W];
        term2_reg      <= context_read[C_TERM2+:TERM_W];
        best_reg       <= context_read[C_BEST+:TERM_W];
        best_index_reg <= context_read[C_BEST_INDEX+:4];
      end else begin
        count_reg      <= {COUNT_W{1'b0}};
        tone_reg[0]    <= {SUM_W{1'b0}};
        tone_reg[1]    <= {SUM_W{1'b0}};
        tone_reg[2]    <= {SUM_W{1'b0}};
        tone_reg[3]    <= {SUM_W{1'b0}};
        corr_reg       <= {CORR_W{1'b0}};
        term1_reg      <= {TERM_W{1'b0}};
        term2_reg      <= {TERM_W{1'b0}};
        best_reg       <= {TERM_W{1'b0}};
        best_index_reg <= 4'd0;
      end
    end else if (pair_step) begin
      if (acquiring) begin
        count_reg   <= pair + 7'd1;
        tone_reg[0] <= tone_next[0];
        tone_reg[1] <= tone_next[1];
        tone_reg[2] <= tone_next[2];
        tone_reg[3] <= tone_next[3];
        corr_reg    <= corr_next;
      end
      if (in_terms) begin
        term1_reg <= term1_next;
        term2_reg <= term2_next;
      end
      if (replace) begin
        best_reg       <= candidate;
        best_index_reg <= compare_index;
      end
    end
  end

  // Burst jobs for the angle unit
  always @(posedge clk) begin
    if (!rst_n) begin
      m_job_valid <= 1'b0;
    end else begin
      m_job_valid <= pair_step & ((in_tone & (pair == TONE_LAST)) | finish);
    end
  end

  always @(posedge bank_clk[CLK_ACTIVE]) begin
    if (pair_step) begin
      m_job_unique <= finish;
      m_job_slot   <= active_slot;
      if (finish) begin
        m_job_vector <= {{(2 * SUM_W) {1'b0}}, peak_q, peak_i};
      end else begin
        m_job_vector <= tone_sums;
      end
    end
  end

  // Interpolation jobs and opening descriptors
  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid      <= 1'b0;
      m_erase      <= 1'b0;
      m_open_valid <= 1'b0;
      started      <= 1'b0;
      missed       <= 1'b0;
    end else begin
      m_valid      <= emit_now | erase_now;
      m_erase      <= erase_now;
      m_open_valid <= (emit_now & emit_first_reg) | erase_now;
      started      <= pair_step & starts;
      missed       <= give_up;
    end
  end

  // Ordered erase beats take the symbol path
  always @(posedge bank_clk[CLK_ACTIVE]) begin
    if (erase_now) begin
      m_slot      <= active_slot;
      m_first     <= 1'b0;
      m_last      <= 1'b0;
      m_eight     <= 1'b0;
      m_marks     <= 2'b00;
      m_open_desc <= erase_desc;
    end else if (emit_now) begin
      m_slot      <= active_slot;
      m_samples   <= window;
      m_mu        <= fraction[7:0];
      m_first     <= emit_first_reg;
      m_last      <= (emit_left_reg == 9'd1);
      m_eight     <= emit_eight;
      m_marks     <= pair_k[P_MARKS+:2];
      m_open_desc <= emit_desc_reg;
    end
  end

  // Clock the context only when it loads or takes the head
  // Every step, marker, cut and give-up needs the head in the active slot, so
  // the context and the job fields hold still in every other cycle. The
  // search sums also hold while the slot has no burst acquiring.
  wire [BANK_COUNT-1:0] bank_enable;

  assign bank_enable[CLK_ACTIVE] = ~rst_n | loading | here;
  assign bank_enable[CLK_SEARCH] = loading | (here & acquiring);

  genvar bank;
  generate
    for (bank = 0; bank < BANK_COUNT; bank = bank + 1) begin : g_bank_gate
      bmcd_clock_gate gate (
          .clk        (clk),
          .enable     (bank_enable[bank]),
          .test_enable(1'b0),
          .gated_clk  (bank_clk[bank])
      );
    end
  endgenerate

endmodule
