// Viterbi-and-Viterbi window and sums

module bmcd_vv_front #(
    parameter integer LANE_BIT = 5,
    parameter integer DESC_W   = 68
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire       [       4:0] cfg_half_window,
    input  wire                    s_valid,
    input  wire                    s_marker,
    input  wire                    s_probe,
    input  wire       [       5:0] s_slot,
    input  wire       [      25:0] s_tag,
    input  wire       [      31:0] s_body,
    output reg                     m_valid,
    output reg        [       5:0] m_slot,
    output reg        [      11:0] m_angle,
    output reg        [      14:0] m_magnitude,
    output reg                     m_eight,
    output reg                     m_first,
    output reg                     m_last,
    output reg                     m_saturated,
    output reg                     m_coef_error,
    output reg signed [      16:0] m_sum_x,
    output reg signed [      16:0] m_sum_y,
    output reg                     m_erase,
    output reg                     m_desc_valid,
    output reg        [DESC_W-1:0] m_desc,
    output reg                     started,
    output reg                     missed,
    output wire                    crowded,
    output wire                    idle,
    output wire                    overrun
);

  `include "bmcd_defs.vh"

  // Descriptor width must match the shared definitions
  generate
    if (DESC_W != BMCD_DESC_W) begin : g_bad_desc_w
      bmcd_desc_width_mismatch mismatch ();
    end
  endgenerate

  localparam integer MAX_HALF = 16;
  localparam integer WINDOW = 2 * MAX_HALF + 1;
  localparam integer SUM_W = 17;

  // Window entry fields
  localparam integer ENTRY_W = 35;
  localparam integer E_ANGLE = 0;
  localparam integer E_MAGNITUDE = 12;
  localparam integer E_DATA = 27;
  localparam integer E_FIRST = 28;
  localparam integer E_LAST = 29;
  localparam integer E_ID = 30;
  localparam integer E_EIGHT = 32;
  localparam integer E_SATURATED = 33;
  localparam integer E_COEF = 34;

  // Context word fields
  localparam integer WINDOW_W = WINDOW * ENTRY_W;
  localparam integer C_DECIDE_X = WINDOW_W;
  localparam integer C_DECIDE_Y = C_DECIDE_X + SUM_W;
  localparam integer C_ARRIVE_X = C_DECIDE_Y + SUM_W;
  localparam integer C_ARRIVE_Y = C_ARRIVE_X + SUM_W;
  localparam integer C_ID = C_ARRIVE_Y + SUM_W;
  localparam integer C_PENDING_VALID = C_ID + 2;
  localparam integer C_PENDING_DESC = C_PENDING_VALID + 1;
  localparam integer C_REMAINING = C_PENDING_DESC + BMCD_DESC_W;
  localparam integer C_ARRIVE_EIGHT = C_REMAINING + BMCD_LEN_W;
  localparam integer C_ARRIVE_DESC = C_ARRIVE_EIGHT + 1;
  localparam integer C_NEXT_VALID = C_ARRIVE_DESC + BMCD_DESC_W;
  localparam integer C_NEXT_X = C_NEXT_VALID + 1;
  localparam integer C_NEXT_Y = C_NEXT_X + SUM_W;
  localparam integer C_NEXT_DESC = C_NEXT_Y + SUM_W;
  localparam integer CONTEXT_W = C_NEXT_DESC + BMCD_DESC_W;

  // M-th power vectors
  /* verilator lint_off UNUSEDSIGNAL */
  function [7:0] power_index;
    input [9:0] angle;
    input eight;
    reg [11:0] multiple;
    reg [11:0] rounded;
    begin
      multiple = eight ? {angle[8:0], 3'b000} : {angle[9:0], 2'b00};
      rounded = multiple + 12'd8;
      power_index = rounded[11:4];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Tick of a burst's last symbol
  function [BMCD_TICK_W-1:0] end_tick;
    input [BMCD_TICK_W-1:0] start;
    input [BMCD_LEN_W-1:0] length;
    input [BMCD_RATE_W-1:0] rate;
    reg [BMCD_TICK_W-1:0] steps;
    begin
      steps = {{(BMCD_TICK_W - BMCD_LEN_W) {1'b0}}, length - 9'd1};
      case (rate)
        BMCD_RATE_4096: end_tick = start + (steps << 1);
        BMCD_RATE_2048: end_tick = start + (steps << 2);
        default: end_tick = start + (steps << 3);
      endcase
    end
  endfunction

  // Symbol intake
  wire                          head_valid;
  wire                          head_probe;
  wire                          head_marker;
  wire        [            5:0] head_slot;
  wire        [ BMCD_TAG_W-1:0] head_tag;
  wire        [           11:0] head_angle;
  wire        [           14:0] head_magnitude;
  wire                          head_saturated;
  wire                          head_coef;
  wire                          head_relock;
  wire        [BMCD_DESC_W-1:0] head_desc;
  wire signed [           10:0] head_cos4;
  wire signed [           10:0] head_sin4;
  wire signed [           10:0] head_cos8;
  wire signed [           10:0] head_sin8;
  wire                          step;
  wire                          consume;
  wire                          mark;

  bmcd_vv_intake #(
      .DESC_W(DESC_W)
  ) intake (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_valid       (s_valid),
      .s_marker      (s_marker),
      .s_probe       (s_probe),
      .s_slot        (s_slot),
      .s_tag         (s_tag),
      .s_body        (s_body),
      .take          (consume | mark),
      .head_valid    (head_valid),
      .head_probe    (head_probe),
      .head_marker   (head_marker),
      .head_slot     (head_slot),
      .head_tag      (head_tag),
      .head_angle    (head_angle),
      .head_magnitude(head_magnitude),
      .head_saturated(head_saturated),
      .head_coef     (head_coef),
      .head_relock   (head_relock),
      .head_desc     (head_desc),
      .head_cos4     (head_cos4),
      .head_sin4     (head_sin4),
      .head_cos8     (head_cos8),
      .head_sin8     (head_sin8),
      .idle          (idle),
      .overrun       (overrun)
  );

  // Active context
  reg        [   WINDOW_W-1:0] window_reg;
  reg signed [      SUM_W-1:0] decide_x_reg;
  reg signed [      SUM_W-1:0] decide_y_reg;
  reg signed [      SUM_W-1:0] arrive_x_reg;
  reg signed [      SUM_W-1:0] arrive_y_reg;
  reg        [            1:0] id_reg;
  reg                          pending_valid_reg;
  reg        [BMCD_DESC_W-1:0] pending_desc_reg;
  reg        [ BMCD_LEN_W-1:0] remaining_reg;
  reg                          arrive_eight_reg;
  reg        [BMCD_DESC_W-1:0] arrive_desc_reg;
  reg        [BMCD_TICK_W-1:0] arrive_end_reg;
  reg                          next_valid_reg;
  reg signed [      SUM_W-1:0] next_x_reg;
  reg signed [      SUM_W-1:0] next_y_reg;
  reg        [BMCD_DESC_W-1:0] next_desc_reg;

  wire                         head_ready;
  wire                         same_slot;
  wire                         loading;
  wire                         load_valid;
  wire                         here = head_ready & same_slot;
  wire                         give_up_late;
  wire                         cut;
  assign mark = here & head_marker;
  assign step = here & ~head_marker & ~give_up_late & ~cut;

  // Clock the active context only when it loads or takes the head
  // Every step, marker, cut and give-up needs the head in the active slot, so
  // the context and the token fields hold still in every other cycle.
  wire active_clk;
  wire active_enable = ~rst_n | loading | here;

  bmcd_clock_gate active_gate (
      .clk        (clk),
      .enable     (active_enable),
      .test_enable(1'b0),
      .gated_clk  (active_clk)
  );

  // Context memory
  wire [CONTEXT_W-1:0] context_write = {
    next_desc_reg,
    next_y_reg,
    next_x_reg,
    next_valid_reg,
    arrive_desc_reg,
    arrive_eight_reg,
    remaining_reg,
    pending_desc_reg,
    pending_valid_reg,
    id_reg,
    arrive_y_reg,
    arrive_x_reg,
    decide_y_reg,
    decide_x_reg,
    window_reg
  };
  wire [CONTEXT_W-1:0] context_read;

  bmcd_vv_context #(
      .LANE_BIT(LANE_BIT),
      .WIDTH   (CONTEXT_W)
  ) context_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .head_valid(head_valid),
      .head_slot (head_slot),
      .write_data(context_write),
      .head_ready(head_ready),
      .same_slot (same_slot),
      .loading   (loading),
      .load_valid(load_valid),
      .read_data (context_read)
  );

  // Half window
  wire [4:0] half = (cfg_half_window > MAX_HALF[4:0]) ? MAX_HALF[4:0] : cfg_half_window;

  // Repeat a silence token as L symbols of no burst
  // Every burst that waits only for its lag symbols then makes its remaining
  // decisions, which the window sums take from the burst's own symbols alone.
  reg [4:0] drain_reg;
  wire drain_last = ~head_probe | (drain_reg + 5'd1 >= half);
  assign consume = step & drain_last;

  always @(posedge active_clk) begin
    if (!rst_n) begin
      drain_reg <= 5'd0;
    end else if (consume) begin
      drain_reg <= 5'd0;
    end else if (step) begin
      drain_reg <= drain_reg + 5'd1;
    end
  end

  // Classify the arriving symbol
  wire [BMCD_TICK_W-1:0] pending_start = pending_desc_reg[BMCD_DESC_START_LSB+:BMCD_TICK_W];
  wire [BMCD_FRAME_W-1:0] pending_frame = pending_desc_reg[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W];
  wire [BMCD_LEN_W-1:0] pending_length = pending_desc_reg[BMCD_DESC_LEN_LSB+:BMCD_LEN_W];
  wire pending_eight = (pending_desc_reg[BMCD_DESC_MOD_LSB+:BMCD_MOD_W] == BMCD_MOD_8PSK);
  wire starts = pending_valid_reg & ~head_probe & (head_tag == {pending_frame, pending_start});
  wire continues = ~starts & (remaining_reg != {BMCD_LEN_W{1'b0}});
  wire [1:0] new_id = starts ? id_reg + 2'd1 : id_reg;

  // Give up a pending burst whose first symbol has gone by
  // The frame difference is read as signed, so a pending burst is given up
  // by a later symbol only within 127 frames of its start.
  wire [BMCD_FRAME_W-1:0] frame_ahead = head_tag[BMCD_TAG_FRAME_LSB+:BMCD_FRAME_W] - pending_frame;
  wire tick_ahead = head_tag[BMCD_TAG_TICK_LSB+:BMCD_TICK_W] > pending_start;
  wire start_passed = (frame_ahead == {BMCD_FRAME_W{1'b0}}) ? tick_ahead : ~frame_ahead[BMCD_FRAME_W-1];
  assign give_up_late = here & ~head_marker & ~cut & pending_valid_reg & (start_passed | head_probe);

  // Cut a burst short of its symbols
  // The cut takes a cycle of its own, and the symbol that caused it is then
  // processed again, so it can still give up or start the pending burst.
  wire [BMCD_FRAME_W-1:0] end_frame_ahead = head_tag[BMCD_TAG_FRAME_LSB+:BMCD_FRAME_W]
      - arrive_desc_reg[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W];
  wire end_tick_ahead = head_tag[BMCD_TAG_TICK_LSB+:BMCD_TICK_W] > arrive_end_reg;
  wire end_passed = (end_frame_ahead == {BMCD_FRAME_W{1'b0}}) ? end_tick_ahead : ~end_frame_ahead[BMCD_FRAME_W-1];
  assign cut = here & ~head_marker & (remaining_reg != {BMCD_LEN_W{1'b0}})
      & (starts | end_passed | head_probe);

  // Arriving burst still open, or not yet opened
  wire [BMCD_FRAME_W-1:0] arrive_frame = arrive_desc_reg[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W];
  wire [BMCD_TICK_W-1:0] arrive_start = arrive_desc_reg[BMCD_DESC_START_LSB+:BMCD_TICK_W];
  reg undecided;
  reg unopened;
  integer scan;

  always @(*) begin
    undecided = remaining_reg != {BMCD_LEN_W{1'b0}};
    unopened  = 1'b0;
    for (scan = 0; scan < MAX_HALF; scan = scan + 1) begin
      if (scan < half && window_reg[scan*ENTRY_W+E_DATA] && window_reg[scan*ENTRY_W+E_ID+:2] == id_reg) begin
        undecided = 1'b1;
      end
      if (scan + 1 < half && window_reg[scan*ENTRY_W+E_DATA] && window_reg[scan*ENTRY_W+E_FIRST]
          && window_reg[scan*ENTRY_W+E_ID+:2] == id_reg) begin
        unopened = 1'b1;
      end
    end
  end

  // Markers and probes in stream order
  wire give_up_early = mark & ~head_relock & pending_valid_reg;
  wire abort = mark & head_relock;
  wire abort_pending = abort & pending_valid_reg & (head_tag == {pending_frame, pending_start});
  wire abort_open = abort & ~abort_pending & undecided & (head_tag == {arrive_frame, arrive_start});
  wire give_up = give_up_early | give_up_late;
  wire erase_now = give_up | abort_pending | abort_open | cut;
  reg [BMCD_DESC_W-1:0] given_up_desc;
  reg [BMCD_DESC_W-1:0] cut_desc;

  always @(*) begin
    given_up_desc = pending_desc_reg;
    given_up_desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK] = 1'b1;
    cut_desc = arrive_desc_reg;
    cut_desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK] = 1'b1;
  end

  reg [ENTRY_W-1:0] entry_new;
  always @(*) begin
    entry_new = {ENTRY_W{1'b0}};
    entry_new[E_ANGLE+:12] = head_angle;
    entry_new[E_MAGNITUDE+:15] = head_magnitude;
    entry_new[E_DATA] = starts | continues;
    entry_new[E_FIRST] = starts;
    entry_new[E_LAST] = starts ? (pending_length == 9'd1) : (remaining_reg == 9'd1);
    entry_new[E_ID+:2] = new_id;
    entry_new[E_EIGHT] = starts ? pending_eight : arrive_eight_reg;
    entry_new[E_SATURATED] = head_saturated;
    entry_new[E_COEF] = head_coef;
    if (!(starts | continues)) begin
      entry_new[E_LAST]  = 1'b0;
      entry_new[E_EIGHT] = 1'b0;
    end
  end

  // Pick the decided and the leaving symbols
  wire [ENTRY_W-1:0] window_entry[0:WINDOW-1];
  genvar position;
  generate
    for (position = 0; position < WINDOW; position = position + 1) begin : g_entry
      assign window_entry[position] = window_reg[position*ENTRY_W+:ENTRY_W];
    end
  endgenerate

  wire [5:0] decide_position = {1'b0, half} - 6'd1;
  wire [5:0] leave_position = {half, 1'b0};
  wire [ENTRY_W-1:0] entry_decide = (half == 5'd0) ? entry_new : window_entry[decide_position];
  wire [ENTRY_W-1:0] entry_leave = window_entry[leave_position];

  // Vector of the arriving symbol
  wire signed [10:0] new_cos = entry_new[E_EIGHT] ? head_cos8 : head_cos4;
  wire signed [10:0] new_sin = entry_new[E_EIGHT] ? head_sin8 : head_sin4;

  // Vector of the symbol that leaves at the next step
  // It is looked up one step ahead, from the entry that the shift will move
  // to the leave position, or from the window as it is loaded.
  wire [ENTRY_W-1:0] loaded_entry[0:WINDOW-1];
  generate
    for (position = 0; position < WINDOW; position = position + 1) begin : g_loaded
      assign loaded_entry[position] = context_read[position*ENTRY_W+:ENTRY_W];
    end
  endgenerate

  wire [5:0] before_leave = leave_position - 6'd1;
  wire [ENTRY_W-1:0] leave_source = loading ? loaded_entry[leave_position] : window_entry[before_leave];
  wire signed [10:0] source_cos;
  wire signed [10:0] source_sin;
  reg signed [10:0] leave_cos_reg;
  reg signed [10:0] leave_sin_reg;

  bmcd_vv_power_table leave_table (
      .index (power_index(leave_source[E_ANGLE+:10], leave_source[E_EIGHT])),
      .cosine(source_cos),
      .sine  (source_sin)
  );

  always @(posedge active_clk) begin
    if (loading || (step && half != 5'd0)) begin
      leave_cos_reg <= source_cos;
      leave_sin_reg <= source_sin;
    end else if (step) begin
      leave_cos_reg <= new_cos;
      leave_sin_reg <= new_sin;
    end
  end

  // Update the running sums
  wire decide_data = entry_decide[E_DATA];
  wire decide_first = decide_data & entry_decide[E_FIRST];
  wire add_decide = entry_new[E_DATA] & decide_data & (entry_new[E_ID+:2] == entry_decide[E_ID+:2]);
  wire add_arrive = entry_new[E_DATA] & ~add_decide;
  wire remove_decide = entry_leave[E_DATA] & decide_data & (entry_leave[E_ID+:2] == entry_decide[E_ID+:2]);

  // Park the arriving burst when the next one starts before its first decision
  // Its sum then waits beside the new burst's sum until its first decision.
  wire park = starts & unopened;
  wire take_next = decide_first & next_valid_reg;
  wire take_arrive = decide_first & ~next_valid_reg;
  assign crowded = step & park & next_valid_reg & ~take_next;

  wire signed [SUM_W-1:0] opened_x = next_valid_reg ? next_x_reg : arrive_x_reg;
  wire signed [SUM_W-1:0] opened_y = next_valid_reg ? next_y_reg : arrive_y_reg;
  wire signed [SUM_W-1:0] base_decide_x = decide_first ? opened_x : decide_x_reg;
  wire signed [SUM_W-1:0] base_decide_y = decide_first ? opened_y : decide_y_reg;
  wire signed [SUM_W-1:0] base_arrive_x = (take_arrive | park) ? {SUM_W{1'b0}} : arrive_x_reg;
  wire signed [SUM_W-1:0] base_arrive_y = (take_arrive | park) ? {SUM_W{1'b0}} : arrive_y_reg;
  wire signed [SUM_W-1:0] new_x = {{(SUM_W - 11) {new_cos[10]}}, new_cos};
  wire signed [SUM_W-1:0] new_y = {{(SUM_W - 11) {new_sin[10]}}, new_sin};
  wire signed [SUM_W-1:0] leave_x = {{(SUM_W - 11) {leave_cos_reg[10]}}, leave_cos_reg};
  wire signed [SUM_W-1:0] leave_y = {{(SUM_W - 11) {leave_sin_reg[10]}}, leave_sin_reg};
  wire signed [SUM_W-1:0] decide_x_next = base_decide_x + (add_decide ? new_x : {SUM_W{1'b0}})
      - (remove_decide ? leave_x : {SUM_W{1'b0}});
  wire signed [SUM_W-1:0] decide_y_next = base_decide_y + (add_decide ? new_y : {SUM_W{1'b0}})
      - (remove_decide ? leave_y : {SUM_W{1'b0}});
  wire signed [SUM_W-1:0] arrive_x_next = base_arrive_x + (add_arrive ? new_x : {SUM_W{1'b0}});
  wire signed [SUM_W-1:0] arrive_y_next = base_arrive_y + (add_arrive ? new_y : {SUM_W{1'b0}});

  // Descriptor of a burst whose first decision this is
  wire [BMCD_DESC_W-1:0] open_desc = (half == 5'd0) ? pending_desc_reg :
      (next_valid_reg ? next_desc_reg : arrive_desc_reg);

  // Window with the symbols of an aborted burst taken out
  reg [WINDOW_W-1:0] window_dropped;
  integer drop;

  always @(*) begin
    window_dropped = window_reg;
    for (drop = 0; drop < WINDOW; drop = drop + 1) begin
      if (window_reg[drop*ENTRY_W+E_ID+:2] == id_reg) begin
        window_dropped[drop*ENTRY_W+E_DATA] = 1'b0;
      end
    end
  end

  // Last ticks of a loaded and of a starting burst
  wire [BMCD_TICK_W-1:0] loaded_end = end_tick(
      context_read[C_ARRIVE_DESC+BMCD_DESC_START_LSB+:BMCD_TICK_W],
      context_read[C_ARRIVE_DESC+BMCD_DESC_LEN_LSB+:BMCD_LEN_W],
      context_read[C_ARRIVE_DESC+BMCD_DESC_RATE_LSB+:BMCD_RATE_W]
  );
  wire [BMCD_TICK_W-1:0] pending_end = end_tick(
      pending_start, pending_length, pending_desc_reg[BMCD_DESC_RATE_LSB+:BMCD_RATE_W]
  );

  // Load or step the active context
  always @(posedge active_clk) begin
    if (!rst_n) begin
      next_valid_reg <= 1'b0;
    end else if (loading) begin
      next_valid_reg <= load_valid & context_read[C_NEXT_VALID];
    end else if (step) begin
      next_valid_reg <= park | (next_valid_reg & ~decide_first);
    end
  end

  always @(posedge active_clk) begin
    if (!rst_n) begin
      pending_valid_reg <= 1'b0;
      remaining_reg     <= {BMCD_LEN_W{1'b0}};
    end else if (loading) begin
      pending_valid_reg <= load_valid & context_read[C_PENDING_VALID];
      remaining_reg <= load_valid ? context_read[C_REMAINING+:BMCD_LEN_W] : {BMCD_LEN_W{1'b0}};
    end else if (mark) begin
      pending_valid_reg <= ~head_relock | (pending_valid_reg & ~abort_pending);
      if (abort_open) begin
        remaining_reg <= {BMCD_LEN_W{1'b0}};
      end
    end else if (cut) begin
      remaining_reg <= {BMCD_LEN_W{1'b0}};
    end else if (give_up_late) begin
      pending_valid_reg <= 1'b0;
    end else if (step) begin
      if (starts) begin
        pending_valid_reg <= 1'b0;
        remaining_reg     <= pending_length - 9'd1;
      end else if (continues) begin
        remaining_reg <= remaining_reg - 9'd1;
      end
    end
  end

  always @(posedge active_clk) begin
    if (loading) begin
      if (load_valid) begin
        window_reg       <= context_read[WINDOW_W-1:0];
        decide_x_reg     <= context_read[C_DECIDE_X+:SUM_W];
        decide_y_reg     <= context_read[C_DECIDE_Y+:SUM_W];
        arrive_x_reg     <= context_read[C_ARRIVE_X+:SUM_W];
        arrive_y_reg     <= context_read[C_ARRIVE_Y+:SUM_W];
        id_reg           <= context_read[C_ID+:2];
        arrive_eight_reg <= context_read[C_ARRIVE_EIGHT];
        arrive_desc_reg  <= context_read[C_ARRIVE_DESC+:BMCD_DESC_W];
        arrive_end_reg   <= loaded_end;
        next_x_reg       <= context_read[C_NEXT_X+:SUM_W];
        next_y_reg       <= context_read[C_NEXT_Y+:SUM_W];
        next_desc_reg    <= context_read[C_NEXT_DESC+:BMCD_DESC_W];
      end else begin
        window_reg       <= {WINDOW_W{1'b0}};
        decide_x_reg     <= {SUM_W{1'b0}};
        decide_y_reg     <= {SUM_W{1'b0}};
        arrive_x_reg     <= {SUM_W{1'b0}};
        arrive_y_reg     <= {SUM_W{1'b0}};
        id_reg           <= 2'd0;
        arrive_eight_reg <= 1'b0;
        arrive_desc_reg  <= {BMCD_DESC_W{1'b0}};
        arrive_end_reg   <= {BMCD_TICK_W{1'b0}};
        next_x_reg       <= {SUM_W{1'b0}};
        next_y_reg       <= {SUM_W{1'b0}};
        next_desc_reg    <= {BMCD_DESC_W{1'b0}};
      end
      if (load_valid) begin
        pending_desc_reg <= context_read[C_PENDING_DESC+:BMCD_DESC_W];
      end else begin
        pending_desc_reg <= {BMCD_DESC_W{1'b0}};
      end
    end else if (mark) begin
      if (!head_relock) begin
        pending_desc_reg <= head_desc;
      end
      if (abort_open) begin
        window_reg   <= window_dropped;
        arrive_x_reg <= {SUM_W{1'b0}};
        arrive_y_reg <= {SUM_W{1'b0}};
      end
    end else if (cut) begin
      window_reg   <= window_dropped;
      arrive_x_reg <= {SUM_W{1'b0}};
      arrive_y_reg <= {SUM_W{1'b0}};
    end else if (step) begin
      window_reg   <= {window_reg[WINDOW_W-ENTRY_W-1:0], entry_new};
      decide_x_reg <= decide_x_next;
      decide_y_reg <= decide_y_next;
      arrive_x_reg <= arrive_x_next;
      arrive_y_reg <= arrive_y_next;
      id_reg       <= new_id;
      if (starts) begin
        arrive_eight_reg <= pending_eight;
        arrive_desc_reg  <= pending_desc_reg;
        arrive_end_reg   <= pending_end;
      end
      if (park) begin
        next_x_reg    <= arrive_x_reg;
        next_y_reg    <= arrive_y_reg;
        next_desc_reg <= arrive_desc_reg;
      end
    end
  end

  // Decision token
  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid      <= 1'b0;
      m_erase      <= 1'b0;
      m_desc_valid <= 1'b0;
      started      <= 1'b0;
      missed       <= 1'b0;
    end else begin
      m_valid      <= step & decide_data;
      m_erase      <= erase_now;
      m_desc_valid <= (step & decide_first) | erase_now;
      started      <= step & starts;
      missed       <= give_up;
    end
  end

  always @(posedge active_clk) begin
    if (step & decide_data) begin
      m_slot       <= head_slot;
      m_angle      <= entry_decide[E_ANGLE+:12];
      m_magnitude  <= entry_decide[E_MAGNITUDE+:15];
      m_eight      <= entry_decide[E_EIGHT];
      m_first      <= entry_decide[E_FIRST];
      m_last       <= entry_decide[E_LAST];
      m_saturated  <= entry_decide[E_SATURATED];
      m_coef_error <= entry_decide[E_COEF];
      m_sum_x      <= decide_x_next;
      m_sum_y      <= decide_y_next;
    end
    if (step & decide_first) begin
      m_desc <= open_desc;
    end else if (give_up) begin
      m_desc <= given_up_desc;
    end else if (cut) begin
      m_desc <= cut_desc;
    end else if (erase_now) begin
      m_desc <= head_desc;
    end
  end

endmodule
