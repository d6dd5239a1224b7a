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

  localparam integer PART_W = BMCD_FFT_W;
  localparam integer POINT_W = 2 * BMCD_FFT_W;
  localparam integer TWIDDLE_W = BMCD_TWIDDLE_W;
  localparam integer PRODUCT_W = PART_W + TWIDDLE_W;
  localparam integer SUM_W = PRODUCT_W + 1;
  localparam integer COUNT_W = 5;
  localparam integer EXPONENT_W = 6;
  localparam integer INDEX_W = 4 - 2 * STAGE;
  localparam integer SCALE_SHIFT = 2 * STAGE;
  localparam signed [SUM_W-1:0] ROUND_HALF = 1 <<< (BMCD_TWIDDLE_FRAC - 1);
  localparam signed [SUM_W-1:0] PART_MAX = (1 <<< (PART_W - 1)) - 1;
  localparam signed [SUM_W-1:0] PART_MIN = -(1 <<< (PART_W - 1));

  // Twiddle exponents
  // Path a holds the k2 = 0 points and path b the k2 = 1 points, so the
  // exponents are i * k1 and i * (k1 + 2) in units of 64 / N.
  wire [EXPONENT_W-1:0] index = {{(EXPONENT_W - INDEX_W) {1'b0}}, load_count[INDEX_W-1:0]};
  wire upper_half = load_count[INDEX_W];
  wire [EXPONENT_W-1:0] index_double = index << 1;
  wire [EXPONENT_W-1:0] exponent_a = (upper_half ? index : {EXPONENT_W{1'b0}}) << SCALE_SHIFT;
  wire [EXPONENT_W-1:0] exponent_b = (upper_half ? index_double + index : index_double) << SCALE_SHIFT;

  wire signed [TWIDDLE_W-1:0] table_a_re;
  wire signed [TWIDDLE_W-1:0] table_a_im;
  wire signed [TWIDDLE_W-1:0] table_b_re;
  wire signed [TWIDDLE_W-1:0] table_b_im;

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

  // Trivial twiddles
  // A twiddle of exactly 1 returns the point unchanged, so those points skip
  // the multipliers and travel in a bypass register. This is bit exact
  // because rnd(x * 2^14, 14) is x and needs no saturation.
  wire trivial_a = exponent_a == {EXPONENT_W{1'b0}};
  wire trivial_b = exponent_b == {EXPONENT_W{1'b0}};
  reg  trivial_a_reg;
  reg  trivial_b_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      trivial_a_reg <= 1'b0;
      trivial_b_reg <= 1'b0;
    end else if (load_valid) begin
      trivial_a_reg <= trivial_a;
      trivial_b_reg <= trivial_b;
    end
  end

  // Twiddle banks, loaded only for real rotations
  wire twiddle_a_clk;
  wire twiddle_b_clk;

  bmcd_clock_gate twiddle_a_gate (
      .clk        (clk),
      .enable     (load_valid & ~trivial_a),
      .test_enable(1'b0),
      .gated_clk  (twiddle_a_clk)
  );

  bmcd_clock_gate twiddle_b_gate (
      .clk        (clk),
      .enable     (load_valid & ~trivial_b),
      .test_enable(1'b0),
      .gated_clk  (twiddle_b_clk)
  );

  reg signed [TWIDDLE_W-1:0] twiddle_a_re_reg;
  reg signed [TWIDDLE_W-1:0] twiddle_a_im_reg;
  reg signed [TWIDDLE_W-1:0] twiddle_b_re_reg;
  reg signed [TWIDDLE_W-1:0] twiddle_b_im_reg;

  always @(posedge twiddle_a_clk) begin
    twiddle_a_re_reg <= table_a_re;
    twiddle_a_im_reg <= table_a_im;
  end

  always @(posedge twiddle_b_clk) begin
    twiddle_b_re_reg <= table_b_re;
    twiddle_b_im_reg <= table_b_im;
  end

  // Isolate the multiplier operands
  // A point with a trivial twiddle drives zero into the multipliers, so they
  // do not switch with data that is never used.
  wire rotate_a = in_valid & ~trivial_a_reg;
  wire rotate_b = in_valid & ~trivial_b_reg;
  wire [POINT_W-1:0] operand_a = in_a & {POINT_W{~trivial_a_reg}};
  wire [POINT_W-1:0] operand_b = in_b & {POINT_W{~trivial_b_reg}};

  wire signed [PART_W-1:0] a_re = operand_a[PART_W-1:0];
  wire signed [PART_W-1:0] a_im = operand_a[POINT_W-1:PART_W];
  wire signed [PART_W-1:0] b_re = operand_b[PART_W-1:0];
  wire signed [PART_W-1:0] b_im = operand_b[POINT_W-1:PART_W];

  // Product stage, one bank per path
  wire product_a_clk;
  wire product_b_clk;

  bmcd_clock_gate product_a_gate (
      .clk        (clk),
      .enable     (rotate_a),
      .test_enable(1'b0),
      .gated_clk  (product_a_clk)
  );

  bmcd_clock_gate product_b_gate (
      .clk        (clk),
      .enable     (rotate_b),
      .test_enable(1'b0),
      .gated_clk  (product_b_clk)
  );

  reg signed [PRODUCT_W-1:0] a_re_re_reg;
  reg signed [PRODUCT_W-1:0] a_im_im_reg;
  reg signed [PRODUCT_W-1:0] a_re_im_reg;
  reg signed [PRODUCT_W-1:0] a_im_re_reg;
  reg signed [PRODUCT_W-1:0] b_re_re_reg;
  reg signed [PRODUCT_W-1:0] b_im_im_reg;
  reg signed [PRODUCT_W-1:0] b_re_im_reg;
  reg signed [PRODUCT_W-1:0] b_im_re_reg;

  always @(posedge product_a_clk) begin
    a_re_re_reg <= a_re * twiddle_a_re_reg;
    a_im_im_reg <= a_im * twiddle_a_im_reg;
    a_re_im_reg <= a_re * twiddle_a_im_reg;
    a_im_re_reg <= a_im * twiddle_a_re_reg;
  end

  always @(posedge product_b_clk) begin
    b_re_re_reg <= b_re * twiddle_b_re_reg;
    b_im_im_reg <= b_im * twiddle_b_im_reg;
    b_re_im_reg <= b_re * twiddle_b_im_reg;
    b_im_re_reg <= b_im * twiddle_b_re_reg;
  end

  // Bypass banks for trivial twiddles
  wire bypass_a_clk;
  wire bypass_b_clk;

  bmcd_clock_gate bypass_a_gate (
      .clk        (clk),
      .enable     (in_valid & trivial_a_reg),
      .test_enable(1'b0),
      .gated_clk  (bypass_a_clk)
  );

  bmcd_clock_gate bypass_b_gate (
      .clk        (clk),
      .enable     (in_valid & trivial_b_reg),
      .test_enable(1'b0),
      .gated_clk  (bypass_b_clk)
  );

  reg [POINT_W-1:0] bypass_a_reg;
  reg [POINT_W-1:0] bypass_b_reg;

  always @(posedge bypass_a_clk) begin
    bypass_a_reg <= in_a;
  end

  always @(posedge bypass_b_clk) begin
    bypass_b_reg <= in_b;
  end

  reg product_valid_reg;
  reg product_trivial_a_reg;
  reg product_trivial_b_reg;
  reg [COUNT_W-1:0] product_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      product_valid_reg <= 1'b0;
      product_trivial_a_reg <= 1'b0;
      product_trivial_b_reg <= 1'b0;
      product_count_reg <= {COUNT_W{1'b0}};
    end else begin
      product_valid_reg <= in_valid;
      if (in_valid) begin
        product_trivial_a_reg <= trivial_a_reg;
        product_trivial_b_reg <= trivial_b_reg;
        product_count_reg <= in_count;
      end
    end
  end

  // Sum, round and saturate stage
  function [PART_W-1:0] round_part;
    input signed [PRODUCT_W-1:0] left;
    input signed [PRODUCT_W-1:0] right;
    input subtract;
    reg signed [SUM_W-1:0] total;
    reg signed [SUM_W-1:0] scaled;
    begin
      if (subtract) begin
        total = left - right + ROUND_HALF;
      end else begin
        total = left + right + ROUND_HALF;
      end
      scaled = total >>> BMCD_TWIDDLE_FRAC;
      if (scaled > PART_MAX) begin
        round_part = PART_MAX[PART_W-1:0];
      end else if (scaled < PART_MIN) begin
        round_part = PART_MIN[PART_W-1:0];
      end else begin
        round_part = scaled[PART_W-1:0];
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

  reg [POINT_W-1:0] out_a_reg;
  reg [POINT_W-1:0] out_b_reg;

  wire [POINT_W-1:0] rotated_a = {
    round_part(a_re_im_reg, a_im_re_reg, 1'b0), round_part(a_re_re_reg, a_im_im_reg, 1'b1)
  };
  wire [POINT_W-1:0] rotated_b = {
    round_part(b_re_im_reg, b_im_re_reg, 1'b0), round_part(b_re_re_reg, b_im_im_reg, 1'b1)
  };

  always @(posedge sum_clk) begin
    out_a_reg <= product_trivial_a_reg ? bypass_a_reg : rotated_a;
    out_b_reg <= product_trivial_b_reg ? bypass_b_reg : rotated_b;
  end

  reg out_valid_reg;
  reg [COUNT_W-1:0] out_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_count_reg <= {COUNT_W{1'b0}};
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
