// Max-log LLR demapper

module bmcd_soft_llr #(
    parameter integer SIDE_W = 8
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [      11:0] cfg_llr_scale,
    input  wire              s_valid,
    input  wire              s_eight,
    input  wire [      31:0] s_current,
    input  wire [      31:0] s_previous,
    input  wire [SIDE_W-1:0] s_side,
    output reg               m_valid,
    output reg  [      23:0] m_llr,
    output reg  [SIDE_W-1:0] m_side
);

  localparam integer METRIC_W = 19;

  // Metric against each point, 8PSK spacing
  // Products keep only the bits of the rounded metric.
  /* verilator lint_off UNUSEDSIGNAL */
  function [8*METRIC_W-1:0] metrics;
    input [31:0] symbol;
    input eight;
    reg signed [METRIC_W+8:0] x;
    reg signed [METRIC_W+8:0] y;
    reg signed [METRIC_W+8:0] plus;
    reg signed [METRIC_W+8:0] minus;
    reg signed [METRIC_W+8:0] neg_plus;
    reg signed [METRIC_W+8:0] neg_minus;
    reg [METRIC_W-1:0] negative_x;
    reg [METRIC_W-1:0] negative_y;
    begin
      x = {{(METRIC_W - 7) {symbol[15]}}, symbol[15:0]};
      y = {{(METRIC_W - 7) {symbol[31]}}, symbol[31:16]};
      plus = (x + y) * 28'sd181;
      minus = (y - x) * 28'sd181;
      neg_plus = (-x - y) * 28'sd181;
      neg_minus = (x - y) * 28'sd181;
      negative_x = -x[METRIC_W-1:0];
      negative_y = -y[METRIC_W-1:0];
      if (eight) begin
        metrics = {
          neg_minus[METRIC_W+7:8],
          negative_y,
          neg_plus[METRIC_W+7:8],
          negative_x,
          minus[METRIC_W+7:8],
          y[METRIC_W-1:0],
          plus[METRIC_W+7:8],
          x[METRIC_W-1:0]
        };
      end else begin
        metrics = {
          {(4 * METRIC_W) {1'b0}}, negative_y, negative_x, y[METRIC_W-1:0], x[METRIC_W-1:0]
        };
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Clock each data stage only for the beat it takes
  wire [           6:0] stage_clk;

  // Stage 1, point metrics
  reg                   valid1_reg;
  reg                   eight1_reg;
  reg  [8*METRIC_W-1:0] current1_reg;
  reg  [8*METRIC_W-1:0] previous1_reg;
  reg  [    SIDE_W-1:0] side1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid1_reg <= 1'b0;
    end else begin
      valid1_reg <= s_valid;
    end
  end

  always @(posedge stage_clk[0]) begin
    eight1_reg    <= s_eight;
    current1_reg  <= metrics(s_current, s_eight);
    previous1_reg <= metrics(s_previous, s_eight);
    side1_reg     <= s_side;
  end

  // Stage 2, pair metrics and the better of each two pairs
  // Pairs p and p + 1 of one differential symbol n are compared here, and
  // stage 3 finishes the maximum over the four or eight pairs of n.
  reg signed [METRIC_W-1:0] half_best[0:7][0:3];
  integer n;
  integer p;
  reg signed [METRIC_W-1:0] pair_even;
  reg signed [METRIC_W-1:0] pair_odd;
  reg [2:0] q_even;
  reg [2:0] q_odd;

  always @(*) begin
    for (n = 0; n < 8; n = n + 1) begin
      for (p = 0; p < 8; p = p + 2) begin
        q_even = p[2:0] + n[2:0];
        q_odd  = p[2:0] + n[2:0] + 3'd1;
        if (!eight1_reg) begin
          q_even[2] = 1'b0;
          q_odd[2]  = 1'b0;
        end
        pair_even = $signed(previous1_reg[p*METRIC_W+:METRIC_W]) +
            $signed(current1_reg[q_even*METRIC_W+:METRIC_W]);
        pair_odd = $signed(previous1_reg[(p+1)*METRIC_W+:METRIC_W]) +
            $signed(current1_reg[q_odd*METRIC_W+:METRIC_W]);
        half_best[n][p/2] = (pair_odd > pair_even) ? pair_odd : pair_even;
      end
    end
  end

  reg                       valid2_reg;
  reg                       eight2_reg;
  reg     [32*METRIC_W-1:0] half2_reg;
  reg     [     SIDE_W-1:0] side2_reg;
  integer                   row;
  integer                   column;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid2_reg <= 1'b0;
    end else begin
      valid2_reg <= valid1_reg;
    end
  end

  always @(posedge stage_clk[1]) begin
    eight2_reg <= eight1_reg;
    side2_reg  <= side1_reg;
    for (row = 0; row < 8; row = row + 1) begin
      for (column = 0; column < 4; column = column + 1) begin
        half2_reg[(4*row+column)*METRIC_W+:METRIC_W] <= half_best[row][column];
      end
    end
  end

  // Stage 3, best pair for each differential symbol
  // QPSK uses pairs 0 to 3 of n = 0 to 3 only.
  reg signed [METRIC_W-1:0] best[0:7];
  reg signed [METRIC_W-1:0] low_best;
  reg signed [METRIC_W-1:0] high_best;
  reg signed [METRIC_W-1:0] part[0:3];
  integer k;
  integer target;

  always @(*) begin
    for (target = 0; target < 8; target = target + 1) begin
      for (k = 0; k < 4; k = k + 1) begin
        part[k] = $signed(half2_reg[(4*target+k)*METRIC_W+:METRIC_W]);
      end
      low_best  = (part[1] > part[0]) ? part[1] : part[0];
      high_best = (part[3] > part[2]) ? part[3] : part[2];
      if (eight2_reg && high_best > low_best) begin
        best[target] = high_best;
      end else begin
        best[target] = low_best;
      end
    end
  end

  reg                  valid3_reg;
  reg                  eight3_reg;
  reg [8*METRIC_W-1:0] best3_reg;
  reg [    SIDE_W-1:0] side3_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid3_reg <= 1'b0;
    end else begin
      valid3_reg <= valid2_reg;
    end
  end

  always @(posedge stage_clk[2]) begin
    eight3_reg <= eight2_reg;
    best3_reg  <= {best[7], best[6], best[5], best[4], best[3], best[2], best[1], best[0]};
    side3_reg  <= side2_reg;
  end

  // Stage 4, best of each bit value over the Gray labels
  reg signed [METRIC_W-1:0] zero_best[0:2];
  reg signed [METRIC_W-1:0] one_best[0:2];
  reg signed [METRIC_W-1:0] candidate;
  reg [2:0] gray;
  integer j;
  integer d;
  integer bit_lane;
  integer llr_lane;
  integer scale_lane;

  always @(*) begin
    for (j = 0; j < 3; j = j + 1) begin
      zero_best[j] = {1'b1, {(METRIC_W - 1) {1'b0}}};
      one_best[j]  = {1'b1, {(METRIC_W - 1) {1'b0}}};
    end
    for (d = 0; d < 8; d = d + 1) begin
      if (eight3_reg || d < 4) begin
        gray = d[2:0] ^ (d[2:0] >> 1);
        candidate = $signed(best3_reg[d*METRIC_W+:METRIC_W]);
        for (j = 0; j < 3; j = j + 1) begin
          if (gray[j]) begin
            if (candidate > one_best[j]) one_best[j] = candidate;
          end else begin
            if (candidate > zero_best[j]) zero_best[j] = candidate;
          end
        end
      end
    end
  end

  reg                       valid4_reg;
  reg                       eight4_reg;
  reg signed [METRIC_W-1:0] zero4_reg  [0:2];
  reg signed [METRIC_W-1:0] one4_reg   [0:2];
  reg        [  SIDE_W-1:0] side4_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid4_reg <= 1'b0;
    end else begin
      valid4_reg <= valid3_reg;
    end
  end

  always @(posedge stage_clk[3]) begin
    eight4_reg <= eight3_reg;
    for (bit_lane = 0; bit_lane < 3; bit_lane = bit_lane + 1) begin
      zero4_reg[bit_lane] <= zero_best[bit_lane];
      one4_reg[bit_lane]  <= one_best[bit_lane];
    end
    side4_reg <= side3_reg;
  end

  // Stage 5, bit LLRs
  reg                       valid5_reg;
  reg                       eight5_reg;
  reg signed [METRIC_W-1:0] llr5_reg   [0:2];
  reg        [  SIDE_W-1:0] side5_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid5_reg <= 1'b0;
    end else begin
      valid5_reg <= valid4_reg;
    end
  end

  always @(posedge stage_clk[4]) begin
    eight5_reg <= eight4_reg;
    for (llr_lane = 0; llr_lane < 3; llr_lane = llr_lane + 1) begin
      llr5_reg[llr_lane] <= zero4_reg[llr_lane] - one4_reg[llr_lane];
    end
    side5_reg <= side4_reg;
  end

  // Stage 6, scale
  localparam integer PRODUCT_W = METRIC_W + 13;

  reg                        valid6_reg;
  reg                        eight6_reg;
  reg signed [PRODUCT_W-1:0] product6_reg[0:2];
  reg        [   SIDE_W-1:0] side6_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid6_reg <= 1'b0;
    end else begin
      valid6_reg <= valid5_reg;
    end
  end

  always @(posedge stage_clk[5]) begin
    eight6_reg <= eight5_reg;
    for (scale_lane = 0; scale_lane < 3; scale_lane = scale_lane + 1) begin
      product6_reg[scale_lane] <= llr5_reg[scale_lane] * $signed({1'b0, cfg_llr_scale});
    end
    side6_reg <= side5_reg;
  end

  // Stage 7, round and saturate, first bit in the low byte
  /* verilator lint_off UNUSEDSIGNAL */
  function [7:0] limit;
    input signed [PRODUCT_W-1:0] product;
    reg signed [ PRODUCT_W-1:0] rounded;
    reg signed [PRODUCT_W-13:0] shifted;
    begin
      rounded = product + 2048;
      shifted = rounded[PRODUCT_W-1:12];
      if (shifted > 127) begin
        limit = 8'd127;
      end else if (shifted < -127) begin
        limit = 8'h81;
      end else begin
        limit = shifted[7:0];
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid <= 1'b0;
    end else begin
      m_valid <= valid6_reg;
    end
  end

  always @(posedge stage_clk[6]) begin
    if (eight6_reg) begin
      m_llr <= {limit(product6_reg[0]), limit(product6_reg[1]), limit(product6_reg[2])};
    end else begin
      m_llr <= {8'd0, limit(product6_reg[0]), limit(product6_reg[1])};
    end
    m_side <= side6_reg;
  end

  // Stage clocks
  wire [6:0] stage_valid = {
    valid6_reg, valid5_reg, valid4_reg, valid3_reg, valid2_reg, valid1_reg, s_valid
  };
  genvar stage;

  generate
    for (stage = 0; stage < 7; stage = stage + 1) begin : g_stage
      bmcd_clock_gate gate (
          .clk        (clk),
          .enable     (stage_valid[stage]),
          .test_enable(1'b0),
          .gated_clk  (stage_clk[stage])
      );
    end
  endgenerate

endmodule
