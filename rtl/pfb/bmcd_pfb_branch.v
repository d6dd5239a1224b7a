// Polyphase branch arithmetic

module bmcd_pfb_branch (
    input  wire         clk,
    input  wire         product_enable,
    input  wire         sum_enable,
    input  wire         total_enable,
    input  wire [383:0] taps,
    input  wire [255:0] coefs,
    output wire [ 35:0] point
);

  `include "bmcd_defs.vh"

  localparam integer TAPS = BMCD_BRANCH_TAPS;
  localparam integer QUADS = TAPS / 4;
  localparam integer SAMPLE_W = BMCD_IN_W;
  localparam integer PRODUCT_W = BMCD_IN_W + BMCD_COEF_W;
  localparam integer QUAD_W = PRODUCT_W + 2;
  localparam integer ACC_W = BMCD_PFB_ACC_W;
  localparam integer OUT_W = BMCD_PFB_W;

  reg signed  [PRODUCT_W-1:0] product_i_reg [ 0:TAPS-1];
  reg signed  [PRODUCT_W-1:0] product_q_reg [ 0:TAPS-1];
  reg signed  [   QUAD_W-1:0] quad_i_reg    [0:QUADS-1];
  reg signed  [   QUAD_W-1:0] quad_q_reg    [0:QUADS-1];
  wire signed [   QUAD_W-1:0] product_i_wide[ 0:TAPS-1];
  wire signed [   QUAD_W-1:0] product_q_wide[ 0:TAPS-1];
  wire signed [    ACC_W-1:0] quad_i_wide   [0:QUADS-1];
  wire signed [    ACC_W-1:0] quad_q_wide   [0:QUADS-1];
  reg signed  [    ACC_W-1:0] total_i_reg;
  reg signed  [    ACC_W-1:0] total_q_reg;

  wire                        product_clk;
  wire                        sum_clk;
  wire                        total_clk;
  wire        [    OUT_W-1:0] point_i;
  wire        [    OUT_W-1:0] point_q;
  wire                        saturated_i;
  wire                        saturated_q;

  genvar tap;
  genvar quad;

  // Gate each stage
  bmcd_clock_gate product_gate (
      .clk        (clk),
      .enable     (product_enable),
      .test_enable(1'b0),
      .gated_clk  (product_clk)
  );

  bmcd_clock_gate sum_gate (
      .clk        (clk),
      .enable     (sum_enable),
      .test_enable(1'b0),
      .gated_clk  (sum_clk)
  );

  bmcd_clock_gate total_gate (
      .clk        (clk),
      .enable     (total_enable),
      .test_enable(1'b0),
      .gated_clk  (total_clk)
  );

  // Multiply each tap by its coefficient
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_product
      always @(posedge product_clk) begin
        product_i_reg[tap] <= $signed(
            taps[2*SAMPLE_W*tap+:SAMPLE_W]
        ) * $signed(
            coefs[BMCD_COEF_W*tap+:BMCD_COEF_W]
        );
        product_q_reg[tap] <= $signed(
            taps[2*SAMPLE_W*tap+SAMPLE_W+:SAMPLE_W]
        ) * $signed(
            coefs[BMCD_COEF_W*tap+:BMCD_COEF_W]
        );
      end

      assign product_i_wide[tap] = {
        {(QUAD_W - PRODUCT_W) {product_i_reg[tap][PRODUCT_W-1]}}, product_i_reg[tap]
      };
      assign product_q_wide[tap] = {
        {(QUAD_W - PRODUCT_W) {product_q_reg[tap][PRODUCT_W-1]}}, product_q_reg[tap]
      };
    end
  endgenerate

  // Sum groups of four products
  generate
    for (quad = 0; quad < QUADS; quad = quad + 1) begin : g_quad
      always @(posedge sum_clk) begin
        quad_i_reg[quad] <= product_i_wide[4*quad] + product_i_wide[4*quad+1] +
            product_i_wide[4*quad+2] + product_i_wide[4*quad+3];
        quad_q_reg[quad] <= product_q_wide[4*quad] + product_q_wide[4*quad+1] +
            product_q_wide[4*quad+2] + product_q_wide[4*quad+3];
      end

      assign quad_i_wide[quad] = {
        {(ACC_W - QUAD_W) {quad_i_reg[quad][QUAD_W-1]}}, quad_i_reg[quad]
      };
      assign quad_q_wide[quad] = {
        {(ACC_W - QUAD_W) {quad_q_reg[quad][QUAD_W-1]}}, quad_q_reg[quad]
      };
    end
  endgenerate

  // Sum the four groups
  always @(posedge total_clk) begin
    total_i_reg <= quad_i_wide[0] + quad_i_wide[1] + quad_i_wide[2] + quad_i_wide[3];
    total_q_reg <= quad_q_wide[0] + quad_q_wide[1] + quad_q_wide[2] + quad_q_wide[3];
  end

  // Round half up and saturate
  bmcd_round_shift #(
      .IN_W (ACC_W),
      .SHIFT(BMCD_PFB_SHIFT),
      .OUT_W(OUT_W)
  ) round_i (
      .value_in (total_i_reg),
      .value_out(point_i),
      .saturated(saturated_i)
  );

  bmcd_round_shift #(
      .IN_W (ACC_W),
      .SHIFT(BMCD_PFB_SHIFT),
      .OUT_W(OUT_W)
  ) round_q (
      .value_in (total_q_reg),
      .value_out(point_q),
      .saturated(saturated_q)
  );

  assign point = {point_q, point_i};

  // Saturation is not counted in this unit
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_saturated = saturated_i | saturated_q;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
