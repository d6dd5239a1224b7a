// Viterbi-and-Viterbi symbol intake

module bmcd_vv_intake #(
    parameter integer DESC_W = 68
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    s_valid,
    input  wire                    s_marker,
    input  wire                    s_probe,
    input  wire       [       5:0] s_slot,
    input  wire       [      25:0] s_tag,
    input  wire       [      31:0] s_body,
    input  wire                    take,
    output reg                     head_valid,
    output wire                    head_probe,
    output wire                    head_marker,
    output wire       [       5:0] head_slot,
    output wire       [      25:0] head_tag,
    output wire       [      11:0] head_angle,
    output wire       [      14:0] head_magnitude,
    output wire                    head_saturated,
    output wire                    head_coef,
    output wire                    head_relock,
    output reg        [DESC_W-1:0] head_desc,
    output reg signed [      10:0] head_cos4,
    output reg signed [      10:0] head_sin4,
    output reg signed [      10:0] head_cos8,
    output reg signed [      10:0] head_sin8,
    output wire                    idle,
    output wire                    overrun
);

  `include "bmcd_defs.vh"

  localparam integer FIFO_W = 6 + BMCD_TAG_W + 32 + 2;
  localparam integer FIFO_DEPTH = 32;

  // Token body, a symbol or the descriptor fields of a marker
  localparam integer B_ANGLE = 0;
  localparam integer B_MAGNITUDE = 12;
  localparam integer B_SATURATED = 27;
  localparam integer B_COEF = 28;
  localparam integer B_RATE = 0;
  localparam integer B_MOD = 2;
  localparam integer B_LEN = 4;
  localparam integer B_TERMINAL = 13;
  localparam integer B_TS = 25;
  localparam integer B_RELOCK = 30;
  localparam integer B_COEF_FLAG = 31;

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

  // Symbol queue
  wire [FIFO_W-1:0] fifo_head;
  wire              fifo_empty;
  wire              fifo_full;
  wire              pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       5:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Clock the queue and the head only when a token moves
  wire              queue_clk;
  wire              queue_enable = ~rst_n | s_valid | pop | take;

  bmcd_clock_gate queue_gate (
      .clk        (clk),
      .enable     (queue_enable),
      .test_enable(1'b0),
      .gated_clk  (queue_clk)
  );

  bmcd_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_DEPTH)
  ) symbol_fifo (
      .clk      (queue_clk),
      .rst_n    (rst_n),
      .push     (s_valid),
      .push_data({s_probe, s_marker, s_body, s_tag, s_slot}),
      .pop      (pop),
      .head     (fifo_head),
      .empty    (fifo_empty),
      .full     (fifo_full),
      .count    (fifo_count)
  );

  assign overrun = s_valid & fifo_full;

  // Head register with both power vectors
  // The table lookups sit here, ahead of the step, to keep them out of the
  // running-sum loop.
  reg         [FIFO_W-1:0] head_reg;
  wire signed [      10:0] fifo_cos4;
  wire signed [      10:0] fifo_sin4;
  wire signed [      10:0] fifo_cos8;
  wire signed [      10:0] fifo_sin8;
  wire        [       9:0] fifo_angle = fifo_head[6+BMCD_TAG_W+:10];

  assign pop  = ~fifo_empty & (~head_valid | take);
  assign idle = fifo_empty & ~head_valid;

  bmcd_vv_power_table quad_table (
      .index (power_index(fifo_angle[9:0], 1'b0)),
      .cosine(fifo_cos4),
      .sine  (fifo_sin4)
  );

  bmcd_vv_power_table eight_table (
      .index (power_index(fifo_angle[9:0], 1'b1)),
      .cosine(fifo_cos8),
      .sine  (fifo_sin8)
  );

  always @(posedge queue_clk) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else if (pop) begin
      head_valid <= 1'b1;
    end else if (take) begin
      head_valid <= 1'b0;
    end
  end

  always @(posedge queue_clk) begin
    if (pop) begin
      head_reg  <= fifo_head;
      head_cos4 <= fifo_cos4;
      head_sin4 <= fifo_sin4;
      head_cos8 <= fifo_cos8;
      head_sin8 <= fifo_sin8;
    end
  end

  // Head fields
  wire [31:0] head_body = head_reg[6+BMCD_TAG_W+:32];

  assign head_slot = head_reg[5:0];
  assign head_tag = head_reg[6+:BMCD_TAG_W];
  assign head_probe = head_reg[FIFO_W-1];
  assign head_marker = head_reg[FIFO_W-2];
  assign head_angle = head_body[B_ANGLE+:12];
  assign head_magnitude = head_body[B_MAGNITUDE+:15];
  assign head_saturated = head_body[B_SATURATED];
  assign head_coef = head_body[B_COEF];
  assign head_relock = head_body[B_RELOCK];

  // Descriptor of a marker, rebuilt around its tag and slot
  always @(*) begin
    head_desc = {BMCD_DESC_W{1'b0}};
    head_desc[BMCD_DESC_TYPE_LSB+:BMCD_TYPE_W] = BMCD_TYPE_DATA;
    head_desc[BMCD_DESC_RATE_LSB+:BMCD_RATE_W] = head_body[B_RATE+:BMCD_RATE_W];
    head_desc[BMCD_DESC_MOD_LSB+:BMCD_MOD_W] = head_body[B_MOD+:BMCD_MOD_W];
    head_desc[BMCD_DESC_LEN_LSB+:BMCD_LEN_W] = head_body[B_LEN+:BMCD_LEN_W];
    head_desc[BMCD_DESC_TERMINAL_LSB+:BMCD_TERMINAL_W] = head_body[B_TERMINAL+:BMCD_TERMINAL_W];
    head_desc[BMCD_DESC_SLOT_LSB+:BMCD_SLOT_W] = head_slot;
    head_desc[BMCD_DESC_TS_LSB+:BMCD_TS_W] = head_body[B_TS+:BMCD_TS_W];
    head_desc[BMCD_DESC_FRAME_LSB+:BMCD_FRAME_W] = head_tag[BMCD_TAG_FRAME_LSB+:BMCD_FRAME_W];
    head_desc[BMCD_DESC_START_LSB+:BMCD_TICK_W] = head_tag[BMCD_TAG_TICK_LSB+:BMCD_TICK_W];
    head_desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_RELOCK] = head_relock;
    head_desc[BMCD_DESC_FLAGS_LSB+BMCD_FLAG_COEF_ERROR] = head_body[B_COEF_FLAG];
  end

endmodule
