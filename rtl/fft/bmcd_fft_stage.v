// FFT shuffle and butterfly stage

module bmcd_fft_stage #(
    parameter integer DELAY = 16,
    parameter integer ROTATE_BIT = -1,
    parameter integer HOLD_PATHS = 0
) (
    input wire clk,
    input wire rst_n,

    input wire        in_valid,
    input wire [ 4:0] in_count,
    input wire [35:0] in_a,
    input wire [35:0] in_b,
    input wire        hold_a,
    input wire        hold_b,

    output wire       next_valid,
    output wire [4:0] next_count,

    output wire        out_valid,
    output wire [ 4:0] out_count,
    output wire [35:0] out_a,
    output wire [35:0] out_b
);

  `include "bmcd_defs.vh"

  localparam integer PART_W = BMCD_FFT_W;
  localparam integer POINT_W = 2 * BMCD_FFT_W;
  localparam integer COUNT_W = 5;
  localparam integer SUM_W = PART_W + 2;
  localparam signed [SUM_W-1:0] PART_MAX = (1 <<< (PART_W - 1)) - 1;
  localparam signed [SUM_W-1:0] PART_MIN = -(1 <<< (PART_W - 1));
  localparam [COUNT_W-1:0] LAST_COUNT = 5'd31;

  wire [POINT_W-1:0] pair_a;
  wire [POINT_W-1:0] pair_b;

  generate
    if (DELAY == 0) begin : g_direct
      assign next_valid = in_valid;
      assign next_count = in_count;
      assign pair_a = in_a;
      assign pair_b = in_b;
    end else begin : g_shuffle
      localparam integer SWAP_BIT = $clog2(DELAY);
      localparam integer ADDR_W = (DELAY > 1) ? SWAP_BIT : 1;
      localparam integer START_INDEX = DELAY - 1;
      localparam [COUNT_W-1:0] START_COUNT = START_INDEX[COUNT_W-1:0];

      // Output window
      // The window opens DELAY cycles after the input window and runs for
      // 32 cycles. Ticks are at least 40 cycles apart, so two windows never
      // overlap.
      // The count rests at its last value between windows. With every bit
      // set it keeps the butterfly on the held delay banks while the next
      // tick fills them.
      reg window_active_reg;
      reg [COUNT_W-1:0] window_count_reg;
      wire window_start = in_valid && in_count == START_COUNT;
      wire window_last = window_count_reg == LAST_COUNT;

      always @(posedge clk) begin
        if (!rst_n) begin
          window_active_reg <= 1'b0;
          window_count_reg  <= LAST_COUNT;
        end else if (window_start) begin
          window_active_reg <= 1'b1;
          window_count_reg  <= {COUNT_W{1'b0}};
        end else if (window_active_reg) begin
          window_active_reg <= !window_last;
          if (!window_last) window_count_reg <= window_count_reg + 1'b1;
        end
      end

      assign next_valid = window_active_reg;
      assign next_count = window_count_reg;

      // Delay banks
      // Reads are issued one cycle ahead with the next window count. A bank
      // word is rewritten in the cycle it is used, after it has been read.
      wire [POINT_W-1:0] delayed_b;
      wire [POINT_W-1:0] delayed_a;
      wire in_swap = in_count[SWAP_BIT];
      wire window_swap = window_count_reg[SWAP_BIT];
      wire read_enable = window_start || (window_active_reg && !window_last);
      wire [ADDR_W-1:0] write_address = in_count[ADDR_W-1:0];
      wire [ADDR_W-1:0] read_address =
          window_start ? {ADDR_W{1'b0}} : window_count_reg[ADDR_W-1:0] + 1'b1;

      bmcd_fft_delay #(
          .DEPTH(DELAY),
          .WIDTH(POINT_W)
      ) delay_b (
          .clk          (clk),
          .rst_n        (rst_n),
          .write_enable (in_valid),
          .write_address(write_address),
          .write_data   (in_b),
          .read_enable  (read_enable),
          .read_address (read_address),
          .read_data    (delayed_b)
      );

      bmcd_fft_delay #(
          .DEPTH(DELAY),
          .WIDTH(POINT_W)
      ) delay_a (
          .clk          (clk),
          .rst_n        (rst_n),
          .write_enable (in_valid),
          .write_address(write_address),
          .write_data   (in_swap ? delayed_b : in_a),
          .read_enable  (read_enable),
          .read_address (read_address),
          .read_data    (delayed_a)
      );

      assign pair_a = delayed_a;
      assign pair_b = window_swap ? delayed_b : in_a;
    end
  endgenerate

  // Butterfly with optional -j on the lower operand
  wire rotate;

  generate
    if (ROTATE_BIT < 0) begin : g_plain
      assign rotate = 1'b0;
    end else begin : g_rotate
      assign rotate = next_count[ROTATE_BIT];
    end
  endgenerate

  // Zero the operands of a held path, so that its adders do not switch
  wire [POINT_W-1:0] sum_upper = hold_a ? {POINT_W{1'b0}} : pair_a;
  wire [POINT_W-1:0] sum_lower = hold_a ? {POINT_W{1'b0}} : pair_b;
  wire [POINT_W-1:0] diff_upper = hold_b ? {POINT_W{1'b0}} : pair_a;
  wire [POINT_W-1:0] diff_lower = hold_b ? {POINT_W{1'b0}} : pair_b;

  wire signed [PART_W-1:0] sum_a_re = sum_upper[PART_W-1:0];
  wire signed [PART_W-1:0] sum_a_im = sum_upper[POINT_W-1:PART_W];
  wire signed [PART_W-1:0] sum_c_re = sum_lower[PART_W-1:0];
  wire signed [PART_W-1:0] sum_c_im = sum_lower[POINT_W-1:PART_W];
  wire signed [PART_W-1:0] diff_a_re = diff_upper[PART_W-1:0];
  wire signed [PART_W-1:0] diff_a_im = diff_upper[POINT_W-1:PART_W];
  wire signed [PART_W-1:0] diff_c_re = diff_lower[PART_W-1:0];
  wire signed [PART_W-1:0] diff_c_im = diff_lower[POINT_W-1:PART_W];

  // Multiplying c by -j gives (c_im, -c_re), folded into the add or subtract
  wire signed [PART_W-1:0] sum_c_for_re = rotate ? sum_c_im : sum_c_re;
  wire signed [PART_W-1:0] sum_c_for_im = rotate ? sum_c_re : sum_c_im;
  wire signed [PART_W-1:0] diff_c_for_re = rotate ? diff_c_im : diff_c_re;
  wire signed [PART_W-1:0] diff_c_for_im = rotate ? diff_c_re : diff_c_im;

  function [PART_W-1:0] half_round;
    input signed [PART_W-1:0] left;
    input signed [PART_W-1:0] right;
    input subtract;
    reg signed [SUM_W-1:0] total;
    reg signed [SUM_W-1:0] halved;
    begin
      if (subtract) begin
        total = $signed({{2{left[PART_W-1]}}, left}) - $signed({{2{right[PART_W-1]}}, right}) +
            $signed({{(SUM_W - 1) {1'b0}}, 1'b1});
      end else begin
        total = $signed({{2{left[PART_W-1]}}, left}) + $signed({{2{right[PART_W-1]}}, right}) +
            $signed({{(SUM_W - 1) {1'b0}}, 1'b1});
      end
      halved = total >>> 1;
      if (halved > PART_MAX) begin
        half_round = PART_MAX[PART_W-1:0];
      end else if (halved < PART_MIN) begin
        half_round = PART_MIN[PART_W-1:0];
      end else begin
        half_round = halved[PART_W-1:0];
      end
    end
  endfunction

  wire [ PART_W-1:0] sum_re = half_round(sum_a_re, sum_c_for_re, 1'b0);
  wire [ PART_W-1:0] sum_im = half_round(sum_a_im, sum_c_for_im, rotate);
  wire [ PART_W-1:0] diff_re = half_round(diff_a_re, diff_c_for_re, 1'b1);
  wire [ PART_W-1:0] diff_im = half_round(diff_a_im, diff_c_for_im, !rotate);

  // Output banks
  reg  [POINT_W-1:0] out_a_reg;
  reg  [POINT_W-1:0] out_b_reg;
  reg  [COUNT_W-1:0] out_count_reg;

  generate
    if (HOLD_PATHS != 0) begin : g_path_banks
      wire bank_a_clk;
      wire bank_b_clk;

      // Clock each path only for the points it computes
      bmcd_clock_gate bank_a_gate (
          .clk        (clk),
          .enable     (next_valid & ~hold_a),
          .test_enable(1'b0),
          .gated_clk  (bank_a_clk)
      );

      bmcd_clock_gate bank_b_gate (
          .clk        (clk),
          .enable     (next_valid & ~hold_b),
          .test_enable(1'b0),
          .gated_clk  (bank_b_clk)
      );

      always @(posedge bank_a_clk) begin
        out_a_reg <= {sum_im, sum_re};
      end

      always @(posedge bank_b_clk) begin
        out_b_reg <= {diff_im, diff_re};
      end
    end else begin : g_bank
      wire bank_clk;

      bmcd_clock_gate bank_gate (
          .clk        (clk),
          .enable     (next_valid),
          .test_enable(1'b0),
          .gated_clk  (bank_clk)
      );

      always @(posedge bank_clk) begin
        out_a_reg <= {sum_im, sum_re};
        out_b_reg <= {diff_im, diff_re};
      end

      // Only the last stage holds paths
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_hold = hold_a | hold_b;
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  reg out_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_count_reg <= {COUNT_W{1'b0}};
    end else begin
      out_valid_reg <= next_valid;
      if (next_valid) begin
        out_count_reg <= next_count;
      end
    end
  end

  assign out_valid = out_valid_reg;
  assign out_count = out_count_reg;
  assign out_a = out_a_reg;
  assign out_b = out_b_reg;

endmodule
