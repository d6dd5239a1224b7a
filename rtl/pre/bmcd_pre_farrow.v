// Cubic Farrow interpolator

module bmcd_pre_farrow #(
    parameter integer SIDE_W = 8
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              s_valid,
    input  wire [     127:0] s_samples,
    input  wire [       7:0] s_mu,
    input  wire [SIDE_W-1:0] s_side,
    output wire              m_valid,
    output wire [      31:0] m_data,
    output wire [SIDE_W-1:0] m_side
);

  // Stage clocks, gated at the end of the module
  localparam integer STAGE_COUNT = 5;
  localparam integer CLK_DIFFERENCES = 0;
  localparam integer CLK_CUBIC = 1;
  localparam integer CLK_SQUARE = 2;
  localparam integer CLK_LINEAR = 3;
  localparam integer CLK_SUM = 4;

  wire [STAGE_COUNT-1:0] stage_clk;

  // Stage 1, differences of the four samples
  reg                    valid1_reg;
  reg  [     SIDE_W-1:0] side1_reg;
  reg  [            7:0] mu1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid1_reg <= 1'b0;
    end else begin
      valid1_reg <= s_valid;
    end
  end

  always @(posedge stage_clk[CLK_DIFFERENCES]) begin
    if (s_valid) begin
      side1_reg <= s_side;
      mu1_reg   <= s_mu;
    end
  end

  // Stages 2 to 5 for each part
  wire [1:0] part_valid;
  genvar part;

  generate
    for (part = 0; part < 2; part = part + 1) begin : g_part
      wire signed [15:0] earlier = s_samples[part*16+:16];
      wire signed [15:0] centre = s_samples[32+part*16+:16];
      wire signed [15:0] after = s_samples[64+part*16+:16];
      wire signed [15:0] beyond = s_samples[96+part*16+:16];
      wire signed [20:0] earlier_w = {{5{earlier[15]}}, earlier};
      wire signed [20:0] centre_w = {{5{centre[15]}}, centre};
      wire signed [20:0] after_w = {{5{after[15]}}, after};
      wire signed [20:0] beyond_w = {{5{beyond[15]}}, beyond};

      reg signed  [20:0] cubic1_reg;
      reg signed  [20:0] square1_reg;
      reg signed  [20:0] linear1_reg;
      reg signed  [15:0] centre1_reg;

      always @(posedge stage_clk[CLK_DIFFERENCES]) begin
        if (s_valid) begin
          cubic1_reg  <= -earlier_w + 3 * centre_w - 3 * after_w + beyond_w;
          square1_reg <= 3 * earlier_w - 6 * centre_w + 3 * after_w;
          linear1_reg <= -2 * earlier_w - 3 * centre_w + 6 * after_w - beyond_w;
          centre1_reg <= centre;
        end
      end

      // Horner steps in mu
      wire signed [ 9:0] mu = {2'b00, mu1_reg};
      wire signed [30:0] cubic_product = cubic1_reg * mu;

      reg                valid2_reg;
      reg signed  [20:0] cubic2_reg;
      reg signed  [20:0] square2_reg;
      reg signed  [20:0] linear2_reg;
      reg signed  [15:0] centre2_reg;
      reg         [ 7:0] mu2_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          valid2_reg <= 1'b0;
        end else begin
          valid2_reg <= valid1_reg;
        end
      end

      always @(posedge stage_clk[CLK_CUBIC]) begin
        if (valid1_reg) begin
          cubic2_reg  <= cubic_product[28:8];
          square2_reg <= square1_reg;
          linear2_reg <= linear1_reg;
          centre2_reg <= centre1_reg;
          mu2_reg     <= mu1_reg;
        end
      end

      wire signed [21:0] square_sum = {cubic2_reg[20], cubic2_reg} + {square2_reg[20], square2_reg};
      wire signed [31:0] square_product = square_sum * $signed({2'b00, mu2_reg});

      reg valid3_reg;
      reg signed [21:0] square3_reg;
      reg signed [20:0] linear3_reg;
      reg signed [15:0] centre3_reg;
      reg [7:0] mu3_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          valid3_reg <= 1'b0;
        end else begin
          valid3_reg <= valid2_reg;
        end
      end

      always @(posedge stage_clk[CLK_SQUARE]) begin
        if (valid2_reg) begin
          square3_reg <= square_product[29:8];
          linear3_reg <= linear2_reg;
          centre3_reg <= centre2_reg;
          mu3_reg     <= mu2_reg;
        end
      end

      wire signed [22:0] linear_sum = {square3_reg[21], square3_reg} + {{2{linear3_reg[20]}}, linear3_reg};
      wire signed [32:0] linear_product = linear_sum * $signed({2'b00, mu3_reg});

      reg valid4_reg;
      reg signed [22:0] linear4_reg;
      reg signed [15:0] centre4_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          valid4_reg <= 1'b0;
        end else begin
          valid4_reg <= valid3_reg;
        end
      end

      always @(posedge stage_clk[CLK_LINEAR]) begin
        if (valid3_reg) begin
          linear4_reg <= linear_product[30:8];
          centre4_reg <= centre3_reg;
        end
      end

      // Divide by six with a rounded constant
      wire signed [37:0] sixth = linear4_reg * 38'sd5461 + 38'sd16384;
      wire signed [22:0] sixth_short = sixth[37:15];
      wire signed [23:0] sum = {{8{centre4_reg[15]}}, centre4_reg} + {sixth_short[22], sixth_short};

      reg valid5_reg;
      reg signed [15:0] value5_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          valid5_reg <= 1'b0;
        end else begin
          valid5_reg <= valid4_reg;
        end
      end

      always @(posedge stage_clk[CLK_SUM]) begin
        if (valid4_reg) begin
          if (sum > 24'sd32767) begin
            value5_reg <= 16'sh7fff;
          end else if (sum < -24'sd32768) begin
            value5_reg <= 16'sh8000;
          end else begin
            value5_reg <= sum[15:0];
          end
        end
      end

      assign part_valid[part] = valid5_reg;
      assign m_data[part*16+:16] = value5_reg;

      // Products are wider than their kept bits
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_bits = ^{cubic_product[30:29], cubic_product[7:0], square_product[31:30],
          square_product[7:0], linear_product[32:31], linear_product[7:0], sixth[14:0]};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // Side fields wait for the last stage
  reg [       3:0] side_valid_reg;
  reg [SIDE_W-1:0] side2_reg;
  reg [SIDE_W-1:0] side3_reg;
  reg [SIDE_W-1:0] side4_reg;
  reg [SIDE_W-1:0] side5_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      side_valid_reg <= 4'd0;
    end else begin
      side_valid_reg <= {side_valid_reg[2:0], valid1_reg};
    end
  end

  always @(posedge stage_clk[CLK_CUBIC]) begin
    if (valid1_reg) begin
      side2_reg <= side1_reg;
    end
  end

  always @(posedge stage_clk[CLK_SQUARE]) begin
    if (side_valid_reg[0]) begin
      side3_reg <= side2_reg;
    end
  end

  always @(posedge stage_clk[CLK_LINEAR]) begin
    if (side_valid_reg[1]) begin
      side4_reg <= side3_reg;
    end
  end

  always @(posedge stage_clk[CLK_SUM]) begin
    if (side_valid_reg[2]) begin
      side5_reg <= side4_reg;
    end
  end

  assign m_valid = part_valid[0];
  assign m_side  = side5_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_valid = ^{part_valid[1], side_valid_reg[3]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Clock each stage only when it loads
  // The valid bits stay on the free clock, and no gated flop is reset.
  wire [STAGE_COUNT-1:0] stage_enable = {side_valid_reg[2:0], valid1_reg, s_valid};

  genvar stage;
  generate
    for (stage = 0; stage < STAGE_COUNT; stage = stage + 1) begin : g_stage_gate
      bmcd_clock_gate gate (
          .clk        (clk),
          .enable     (stage_enable[stage]),
          .test_enable(1'b0),
          .gated_clk  (stage_clk[stage])
      );
    end
  endgenerate

endmodule
