// FFT twiddle rotator

module bmcd_fft_rotator #(
    parameter integer STAGE = 0
) (
    input wire clk,
    input wire rst_n,

    input wire       load_valid,
    input wire [4:0] load_count,

    input wire        in_valid,
    input wire [ 4:0] in_count,
    input wire [35:0] in_a,
    input wire [35:0] in_b,

    output wire        out_valid,
    output wire [ 4:0] out_count,
    output wire [35:0] out_a,
    output wire [35:0] out_b
);

  `include "bmcd_defs.vh"

  localparam integer PartW = BMCD_FFT_W;
  localparam integer PointW = 2 * BMCD_FFT_W;
  localparam integer TwiddleW = BMCD_TWIDDLE_W;
  localparam integer ProductW = PartW + TwiddleW;
  localparam integer SumW = ProductW + 1;
  localparam integer CountW = 5;
  localparam integer ExponentW = 6;
  localparam integer IndexW = 4 - 2 * STAGE;
  localparam integer ScaleShift = 2 * STAGE;
  localparam signed [SumW-1:0] RoundHalf = 1 <<< (BMCD_TWIDDLE_FRAC - 1);
  localparam signed [SumW-1:0] PartMax = (1 <<< (PartW - 1)) - 1;
  localparam signed [SumW-1:0] PartMin = -(1 <<< (PartW - 1));

  // Twiddle exponents
  // Path a holds the k2 = 0 points and path b the k2 = 1 points, so the
  // exponents are i * k1 and i * (k1 + 2) in units of 64 / N.
  wire [ExponentW-1:0] index = {{(ExponentW - IndexW) {1'b0}}, load_count[IndexW-1:0]};
  wire upper_half = load_count[IndexW];
  wire [ExponentW-1:0] index_double = index << 1;
  wire [ExponentW-1:0] exponent_a = (upper_half ? index : {ExponentW{1'b0}}) << ScaleShift;
  wire [ExponentW-1:0] exponent_b = (upper_half ? index_double + index : index_double) << ScaleShift;

  wire signed [TwiddleW-1:0] table_a_re;
  wire signed [TwiddleW-1:0] table_a_im;
  wire signed [TwiddleW-1:0] table_b_re;
  wire signed [TwiddleW-1:0] table_b_im;

  bmcd_fft_twiddle table_a (
      .exponent  (exponent_a),
      .twiddle_re(table_a_re),
      .twiddle_im(table_a_im)
  );

  bmcd_fft_twiddle table_b (
      .exponent  (exponent_b),
      .twiddle_re(table_b_re),
      .twiddle_im(table_b_im)
  );

  // Twiddle bank
  wire twiddle_clk;

  bmcd_clock_gate twiddle_gate (
      .clk        (clk),
      .enable     (load_valid),
      .test_enable(1'b0),
      .gated_clk  (twiddle_clk)
  );

  reg signed [TwiddleW-1:0] twiddle_a_re_reg;
  reg signed [TwiddleW-1:0] twiddle_a_im_reg;
  reg signed [TwiddleW-1:0] twiddle_b_re_reg;
  reg signed [TwiddleW-1:0] twiddle_b_im_reg;

  always @(posedge twiddle_clk) begin
    twiddle_a_re_reg <= table_a_re;
    twiddle_a_im_reg <= table_a_im;
    twiddle_b_re_reg <= table_b_re;
    twiddle_b_im_reg <= table_b_im;
  end

  // Product stage
  wire product_clk;

  bmcd_clock_gate product_gate (
      .clk        (clk),
      .enable     (in_valid),
      .test_enable(1'b0),
      .gated_clk  (product_clk)
  );

  wire signed [PartW-1:0] a_re = in_a[PartW-1:0];
  wire signed [PartW-1:0] a_im = in_a[PointW-1:PartW];
  wire signed [PartW-1:0] b_re = in_b[PartW-1:0];
  wire signed [PartW-1:0] b_im = in_b[PointW-1:PartW];

  reg signed [ProductW-1:0] a_re_re_reg;
  reg signed [ProductW-1:0] a_im_im_reg;
  reg signed [ProductW-1:0] a_re_im_reg;
  reg signed [ProductW-1:0] a_im_re_reg;
  reg signed [ProductW-1:0] b_re_re_reg;
  reg signed [ProductW-1:0] b_im_im_reg;
  reg signed [ProductW-1:0] b_re_im_reg;
  reg signed [ProductW-1:0] b_im_re_reg;

  always @(posedge product_clk) begin
    a_re_re_reg <= a_re * twiddle_a_re_reg;
    a_im_im_reg <= a_im * twiddle_a_im_reg;
    a_re_im_reg <= a_re * twiddle_a_im_reg;
    a_im_re_reg <= a_im * twiddle_a_re_reg;
    b_re_re_reg <= b_re * twiddle_b_re_reg;
    b_im_im_reg <= b_im * twiddle_b_im_reg;
    b_re_im_reg <= b_re * twiddle_b_im_reg;
    b_im_re_reg <= b_im * twiddle_b_re_reg;
  end

  reg product_valid_reg;
  reg [CountW-1:0] product_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      product_valid_reg <= 1'b0;
      product_count_reg <= {CountW{1'b0}};
    end else begin
      product_valid_reg <= in_valid;
      if (in_valid) begin
        product_count_reg <= in_count;
      end
    end
  end

  // Sum, round and saturate stage
  function [PartW-1:0] round_part;
    input signed [ProductW-1:0] left;
    input signed [ProductW-1:0] right;
    input subtract;
    reg signed [SumW-1:0] total;
    reg signed [SumW-1:0] scaled;
    begin
      if (subtract) begin
        total = $signed({left[ProductW-1], left}) - $signed({right[ProductW-1], right}) + RoundHalf;
      end else begin
        total = $signed({left[ProductW-1], left}) + $signed({right[ProductW-1], right}) + RoundHalf;
      end
      scaled = total >>> BMCD_TWIDDLE_FRAC;
      if (scaled > PartMax) begin
        round_part = PartMax[PartW-1:0];
      end else if (scaled < PartMin) begin
        round_part = PartMin[PartW-1:0];
      end else begin
        round_part = scaled[PartW-1:0];
      end
    end
  endfunction

  wire sum_clk;

  bmcd_clock_gate sum_gate (
      .clk        (clk),
      .enable     (product_valid_reg),
      .test_enable(1'b0),
      .gated_clk  (sum_clk)
  );

  reg [PointW-1:0] out_a_reg;
  reg [PointW-1:0] out_b_reg;

  always @(posedge sum_clk) begin
    out_a_reg <= {
      round_part(a_re_im_reg, a_im_re_reg, 1'b0), round_part(a_re_re_reg, a_im_im_reg, 1'b1)
    };
    out_b_reg <= {
      round_part(b_re_im_reg, b_im_re_reg, 1'b0), round_part(b_re_re_reg, b_im_im_reg, 1'b1)
    };
  end

  reg out_valid_reg;
  reg [CountW-1:0] out_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_count_reg <= {CountW{1'b0}};
    end else begin
      out_valid_reg <= product_valid_reg;
      if (product_valid_reg) begin
        out_count_reg <= product_count_reg;
      end
    end
  end

  assign out_valid = out_valid_reg;
  assign out_count = out_count_reg;
  assign out_a = out_a_reg;
  assign out_b = out_b_reg;

endmodule
