// Symbol rebuild from angle and magnitude

module bmcd_polar_rebuild #(
    parameter integer SIDE_W = 1
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    s_valid,
    input  wire       [       9:0] s_index,
    input  wire       [      14:0] s_magnitude,
    input  wire       [SIDE_W-1:0] s_side,
    output reg                     m_valid,
    output reg signed [      15:0] m_x,
    output reg signed [      15:0] m_y,
    output reg        [SIDE_W-1:0] m_side
);

  // Stage 1, cosine and sine
  wire [11:0] near_value;
  wire [11:0] far_value;
  wire [ 7:0] quarter_offset = s_index[7:0];
  wire [ 8:0] far_index = 9'd256 - {1'b0, quarter_offset};

  bmcd_quarter_table near_table (
      .index({1'b0, quarter_offset}),
      .value(near_value)
  );

  bmcd_quarter_table far_table (
      .index(far_index),
      .value(far_value)
  );

  wire signed [12:0] near_signed = {1'b0, near_value};
  wire signed [12:0] far_signed = {1'b0, far_value};
  reg signed  [12:0] cosine;
  reg signed  [12:0] sine;

  always @(*) begin
    case (s_index[9:8])
      2'd0: begin
        cosine = near_signed;
        sine   = far_signed;
      end
      2'd1: begin
        cosine = -far_signed;
        sine   = near_signed;
      end
      2'd2: begin
        cosine = -near_signed;
        sine   = -far_signed;
      end
      default: begin
        cosine = far_signed;
        sine   = -near_signed;
      end
    endcase
  end

  reg                     valid1_reg;
  reg        [SIDE_W-1:0] side1_reg;
  reg        [      14:0] magnitude1_reg;
  reg signed [      12:0] cosine1_reg;
  reg signed [      12:0] sine1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid1_reg <= 1'b0;
    end else begin
      valid1_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      side1_reg      <= s_side;
      magnitude1_reg <= s_magnitude;
      cosine1_reg    <= cosine;
      sine1_reg      <= sine;
    end
  end

  // Stage 2, scale by the magnitude
  wire signed [15:0] magnitude = {1'b0, magnitude1_reg};
  wire signed [28:0] product_x = magnitude * cosine1_reg + 29'sd1024;
  wire signed [28:0] product_y = magnitude * sine1_reg + 29'sd1024;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid <= 1'b0;
    end else begin
      m_valid <= valid1_reg;
    end
  end

  always @(posedge clk) begin
    if (valid1_reg) begin
      m_side <= side1_reg;
      m_x    <= product_x[26:11];
      m_y    <= product_y[26:11];
    end
  end

  // Rounding drops the low bits and the products never reach the top two
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_product = ^{product_x[28:27], product_x[10:0], product_y[28:27], product_y[10:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
