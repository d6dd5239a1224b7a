// Timing fraction and unique-word phase

module bmcd_pre_burst #(
    parameter integer LANE_BIT = 5
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        s_valid,
    input  wire        s_unique,
    input  wire [ 5:0] s_slot,
    input  wire [87:0] s_vector,
    input  wire [ 4:0] fraction_index,
    output wire [ 8:0] fraction,
    input  wire [ 4:0] phase_index,
    input  wire        phase_take,
    output wire [15:0] start_phase,
    output wire        phase_stale
);

  localparam integer SUM_W = 22;
  localparam integer ANGLE_IN_W = 24;
  localparam integer SIDE_W = 8;
  localparam integer JOB_CYCLES = 3 + 15;

  `include "bmcd_lane_slot.vh"

  // Clock the unit only while a job is inside it or a phase is taken
  // The count covers the three stages and every CORDIC stage, so the last
  // stage still sees the edge that clears its valid bit and writes the result.
  wire       angle_clk;
  reg  [4:0] job_count_reg;
  wire       angle_enable = ~rst_n | s_valid | (job_count_reg != 5'd0) | phase_take;

  bmcd_clock_gate angle_gate (
      .clk        (clk),
      .enable     (angle_enable),
      .test_enable(1'b0),
      .gated_clk  (angle_clk)
  );

  always @(posedge angle_clk) begin
    if (!rst_n) begin
      job_count_reg <= 5'd0;
    end else if (s_valid) begin
      job_count_reg <= JOB_CYCLES[4:0];
    end else if (job_count_reg != 5'd0) begin
      job_count_reg <= job_count_reg - 5'd1;
    end
  end

  // Stage 0, scale the tone sums to 16 bits
  // The four sums are shifted by one common amount that leaves the largest part
  // 15 significant bits at any signal level. A common scale does not change the
  // angle of the product.
  wire signed [SUM_W-1:0] sum_part[0:3];
  wire [SUM_W-2:0] spread[0:3];
  wire [SUM_W-2:0] spread_any = spread[0] | spread[1] | spread[2] | spread[3];
  reg [4:0] leading_zeros;
  integer position;

  genvar part;
  generate
    for (part = 0; part < 4; part = part + 1) begin : g_part
      assign sum_part[part] = s_vector[part*SUM_W+:SUM_W];
      assign spread[part]   = sum_part[part][SUM_W-2:0] ^ {(SUM_W - 1) {sum_part[part][SUM_W-1]}};
    end
  endgenerate

  // Count the leading zeros of the parts' common spread
  always @(*) begin
    leading_zeros = SUM_W[4:0] - 5'd1;
    for (position = 0; position < SUM_W - 1; position = position + 1) begin
      if (spread_any[position]) begin
        leading_zeros = SUM_W[4:0] - 5'd2 - position[4:0];
      end
    end
  end

  reg                    valid0_reg;
  reg                    unique0_reg;
  reg        [      5:0] slot0_reg;
  reg signed [SUM_W-1:0] part0_reg   [0:3];
  integer                index;

  always @(posedge angle_clk) begin
    if (!rst_n) begin
      valid0_reg <= 1'b0;
    end else begin
      valid0_reg <= s_valid;
    end
  end

  // Unique-word sums pass unscaled
  always @(posedge angle_clk) begin
    if (s_valid) begin
      unique0_reg <= s_unique;
      slot0_reg   <= s_slot;
      for (index = 0; index < 4; index = index + 1) begin
        part0_reg[index] <= s_unique ? sum_part[index] : sum_part[index] << leading_zeros;
      end
    end
  end

  // Stage 1, multiply the scaled tone sums
  wire signed [SUM_W-1:0] p_i = part0_reg[0];
  wire signed [SUM_W-1:0] p_q = part0_reg[1];
  wire signed [SUM_W-1:0] q_i = part0_reg[2];
  wire signed [SUM_W-1:0] q_q = part0_reg[3];
  wire signed [     15:0] p_i_short = p_i[SUM_W-1:6];
  wire signed [     15:0] p_q_short = p_q[SUM_W-1:6];
  wire signed [     15:0] q_i_short = q_i[SUM_W-1:6];
  wire signed [     15:0] q_q_short = q_q[SUM_W-1:6];

  reg                     valid1_reg;
  reg                     unique1_reg;
  reg         [      5:0] slot1_reg;
  reg signed  [     31:0] ii1_reg;
  reg signed  [     31:0] qq1_reg;
  reg signed  [     31:0] qi1_reg;
  reg signed  [     31:0] iq1_reg;

  always @(posedge angle_clk) begin
    if (!rst_n) begin
      valid1_reg <= 1'b0;
    end else begin
      valid1_reg <= valid0_reg;
    end
  end

  always @(posedge angle_clk) begin
    if (valid0_reg) begin
      unique1_reg <= unique0_reg;
      slot1_reg   <= slot0_reg;
      if (unique0_reg) begin
        ii1_reg <= {{(32 - SUM_W) {p_i[SUM_W-1]}}, p_i};
        qq1_reg <= 32'd0;
        qi1_reg <= {{(32 - SUM_W) {p_q[SUM_W-1]}}, p_q};
        iq1_reg <= 32'd0;
      end else begin
        ii1_reg <= p_i_short * q_i_short;
        qq1_reg <= p_q_short * q_q_short;
        qi1_reg <= p_q_short * q_i_short;
        iq1_reg <= p_i_short * q_q_short;
      end
    end
  end

  // Stage 2, product with the conjugate
  wire signed [          32:0] product_i = {ii1_reg[31], ii1_reg} + {qq1_reg[31], qq1_reg};
  wire signed [          32:0] product_q = {qi1_reg[31], qi1_reg} - {iq1_reg[31], iq1_reg};

  reg                          valid2_reg;
  reg         [    SIDE_W-1:0] side2_reg;
  reg signed  [ANGLE_IN_W-1:0] x2_reg;
  reg signed  [ANGLE_IN_W-1:0] y2_reg;

  always @(posedge angle_clk) begin
    if (!rst_n) begin
      valid2_reg <= 1'b0;
    end else begin
      valid2_reg <= valid1_reg;
    end
  end

  always @(posedge angle_clk) begin
    if (valid1_reg) begin
      if (unique1_reg) begin
        x2_reg <= ii1_reg[ANGLE_IN_W-1:0];
        y2_reg <= qi1_reg[ANGLE_IN_W-1:0];
      end else begin
        x2_reg <= product_i[32:9];
        y2_reg <= product_q[32:9];
      end
      side2_reg <= {1'b0, unique1_reg, slot1_reg};
    end
  end

  // Stage 3 onwards, angle
  wire                angle_valid;
  wire [        15:0] angle;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ANGLE_IN_W:0] angle_magnitude;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  SIDE_W-1:0] angle_side;
  wire                zero_input = (x2_reg == {ANGLE_IN_W{1'b0}}) & (y2_reg == {ANGLE_IN_W{1'b0}});

  bmcd_cordic #(
      .IN_W  (ANGLE_IN_W),
      .SIDE_W(SIDE_W)
  ) angle_cordic (
      .clk        (angle_clk),
      .rst_n      (rst_n),
      .s_valid    (valid2_reg),
      .s_x        (x2_reg),
      .s_y        (y2_reg),
      .s_side     ({zero_input, side2_reg[6:0]}),
      .m_valid    (angle_valid),
      .m_angle    (angle),
      .m_magnitude(angle_magnitude),
      .m_side     (angle_side)
  );

  // Results per slot
  wire [15:0] angle_result = angle_side[7] ? 16'd0 : angle;
  wire [16:0] angle_rounded = {1'b0, angle_result} + 17'd64;
  wire [ 8:0] fraction_code = 9'd0 - angle_rounded[15:7];
  wire [ 4:0] result_index = slot_index(angle_side[5:0]);

  reg  [ 8:0] fraction_reg                                  [0:31];
  reg  [15:0] phase_reg                                     [0:31];
  reg  [31:0] fresh_reg;

  always @(posedge angle_clk) begin
    if (angle_valid) begin
      if (angle_side[6]) begin
        phase_reg[result_index] <= angle_result;
      end else begin
        fraction_reg[result_index] <= fraction_code;
      end
    end
  end

  // A phase read before it was written means the lag is too short
  always @(posedge angle_clk) begin
    if (!rst_n) begin
      fresh_reg <= 32'd0;
    end else begin
      if (phase_take) begin
        fresh_reg[phase_index] <= 1'b0;
      end
      if (angle_valid && angle_side[6]) begin
        fresh_reg[result_index] <= 1'b1;
      end
    end
  end

  assign fraction = fraction_reg[fraction_index];
  assign start_phase = phase_reg[phase_index];
  assign phase_stale = phase_take & ~fresh_reg[phase_index];

  // Bits the unit does not use
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bits = ^{angle_rounded[16], angle_rounded[6:0], side2_reg[7], q_i[5:0], q_q[5:0],
      product_i[8:0], product_q[8:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
