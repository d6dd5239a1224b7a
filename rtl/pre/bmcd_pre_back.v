// Angle, phase loop, decision and Es/N0

module bmcd_pre_back #(
    parameter integer LANE_BIT = 5
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        s_valid,
    input  wire [ 5:0] s_slot,
    input  wire        s_first,
    input  wire        s_last,
    input  wire        s_eight,
    input  wire        s_saturated,
    input  wire        s_coef_error,
    input  wire        s_erase,
    input  wire [31:0] s_data,
    output wire [ 4:0] phase_index,
    output wire        phase_take,
    input  wire [15:0] start_phase,
    output wire        m_valid,
    output wire [ 5:0] m_slot,
    output wire        m_eight,
    output wire        m_first,
    output wire        m_last,
    output wire [31:0] m_current,
    output wire [31:0] m_previous,
    output wire [ 2:0] m_decision,
    output wire [ 7:0] m_esn0,
    output wire [ 8:0] m_marked,
    output wire        m_coef_error,
    output wire        m_erase
);

  localparam integer PHASE_W = 22;
  localparam integer FREQ_W = 16;
  localparam integer LOOP_W = 3 + FREQ_W + PHASE_W;
  localparam integer SU_W = 24;
  localparam integer SV_W = 38;
  localparam integer SUMS_W = SU_W + SV_W + 9 + 9 + 1 + 32;
  localparam integer SIDE_W = 6 + 6;
  localparam integer POLAR_STAGES = 15;

  // Stage clocks, in pipeline order
  localparam integer STAGE_COUNT = 9;
  localparam integer CLK_POLAR = 0;
  localparam integer CLK_TAKE = 1;
  localparam integer CLK_DECIDE = 2;
  localparam integer CLK_INDEX = 3;
  localparam integer CLK_REBUILD = 4;
  localparam integer CLK_ROTATE = 5;
  localparam integer CLK_ERROR = 6;
  localparam integer CLK_SUMS = 7;
  localparam integer CLK_ESN0 = 8;

  // Side field positions
  localparam integer S_FIRST = 6;
  localparam integer S_LAST = 7;
  localparam integer S_EIGHT = 8;
  localparam integer S_SATURATED = 9;
  localparam integer S_COEF = 10;
  localparam integer S_ERASE = 11;

  // Sums word fields
  localparam integer W_SU = 0;
  localparam integer W_SV = W_SU + SU_W;
  localparam integer W_COUNT = W_SV + SV_W;
  localparam integer W_MARKED = W_COUNT + 9;
  localparam integer W_COEF = W_MARKED + 9;
  localparam integer W_SYMBOL = W_COEF + 1;

  // Rounded results and passed-on fields use only part of their bits
  /* verilator lint_off UNUSEDSIGNAL */

  `include "bmcd_lane_slot.vh"

  // Stage clocks, gated at the end of the module
  wire [STAGE_COUNT-1:0] stage_clk;

  // Angle and magnitude of each symbol
  wire                   polar_valid;
  wire [           15:0] polar_angle;
  wire [           16:0] polar_magnitude;
  wire [     SIDE_W-1:0] polar_side;

  bmcd_cordic #(
      .IN_W  (16),
      .SIDE_W(SIDE_W)
  ) polar_cordic (
      .clk        (stage_clk[CLK_POLAR]),
      .rst_n      (rst_n),
      .s_valid    (s_valid),
      .s_x        (s_data[15:0]),
      .s_y        (s_data[31:16]),
      .s_side     ({s_erase, s_coef_error, s_saturated, s_eight, s_last, s_first, s_slot}),
      .m_valid    (polar_valid),
      .m_angle    (polar_angle),
      .m_magnitude(polar_magnitude),
      .m_side     (polar_side)
  );

  wire [15:0] angle_rounded = polar_angle + 16'd8;

  // Count the CORDIC stages still holding a symbol
  // The count covers every stage, so the last stage still sees the edge that
  // clears its valid bit.
  reg  [ 3:0] polar_count_reg;

  always @(posedge stage_clk[CLK_POLAR]) begin
    if (!rst_n) begin
      polar_count_reg <= 4'd0;
    end else if (s_valid) begin
      polar_count_reg <= POLAR_STAGES[3:0];
    end else begin
      polar_count_reg <= polar_count_reg - 4'd1;
    end
  end

  // Stage 1, loop state of the slot
  wire [LOOP_W-1:0] loop_read;
  reg  [LOOP_W-1:0] loop_write;

  reg               valid1_reg;
  reg  [SIDE_W-1:0] side1_reg;
  reg  [      11:0] angle1_reg;
  reg  [      14:0] magnitude1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid1_reg <= 1'b0;
    end else begin
      valid1_reg <= polar_valid;
    end
  end

  always @(posedge stage_clk[CLK_TAKE]) begin
    if (polar_valid) begin
      side1_reg      <= polar_side;
      angle1_reg     <= angle_rounded[15:4];
      magnitude1_reg <= polar_magnitude[16:2];
    end
  end

  wire [5:0] slot1 = side1_reg[5:0];
  wire first1 = side1_reg[S_FIRST];
  wire eight1 = side1_reg[S_EIGHT];
  wire symbol1 = valid1_reg & ~side1_reg[S_ERASE];

  bmcd_ram_1r1w #(
      .DEPTH     (32),
      .WIDTH     (LOOP_W),
      .OUTPUT_REG(0)
  ) loop_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_enable  (polar_valid),
      .read_address (slot_index(polar_side[5:0])),
      .read_data    (loop_read),
      .write_enable (symbol1),
      .write_address(slot_index(slot1)),
      .write_data   (loop_write)
  );

  assign phase_index = slot_index(slot1);
  assign phase_take  = symbol1 & first1;

  // A state written in the cycle of its read is forwarded
  reg loop_known_reg;
  reg [5:0] loop_slot_reg;
  reg [LOOP_W-1:0] loop_state_reg;
  wire loop_forward = loop_known_reg & (loop_slot_reg == slot1);
  wire [LOOP_W-1:0] loop_start = {3'd0, {FREQ_W{1'b0}}, start_phase, 6'd0};
  wire [LOOP_W-1:0] loop_before = first1 ? loop_start : (loop_forward ? loop_state_reg : loop_read);
  wire [PHASE_W-1:0] phase_before = loop_before[PHASE_W-1:0];
  wire signed [FREQ_W-1:0] freq_before = loop_before[PHASE_W+:FREQ_W];
  wire [2:0] decision_before = loop_before[PHASE_W+FREQ_W+:3];

  // Derotate, decide and measure the error
  wire [11:0] derotated = angle1_reg - phase_before[PHASE_W-1:PHASE_W-12];
  wire [2:0] decision_eight = derotated[11:9] + {2'b00, derotated[8]};
  wire [1:0] decision_four = derotated[11:10] + {1'b0, derotated[9]};
  wire [2:0] decision = eight1 ? decision_eight : {1'b0, decision_four};
  wire signed [9:0] error = eight1 ? {derotated[8], derotated[8:0]} : derotated[9:0];

  // Update frequency and phase
  wire signed [FREQ_W+1:0] freq_sum = {{2{freq_before[FREQ_W-1]}}, freq_before}
      + {{(FREQ_W - 10) {error[9]}}, error, 2'b00};
  reg signed [FREQ_W-1:0] freq_next;

  always @(*) begin
    if (freq_sum > 18'sd32767) begin
      freq_next = 16'sh7fff;
    end else if (freq_sum < -18'sd32768) begin
      freq_next = 16'sh8000;
    end else begin
      freq_next = freq_sum[FREQ_W-1:0];
    end
  end

  wire [PHASE_W-1:0] phase_next = phase_before + {{(PHASE_W - 17) {error[9]}}, error, 7'd0}
      + {{(PHASE_W - FREQ_W) {freq_next[FREQ_W-1]}}, freq_next};

  // Differential symbol and Gray bits
  wire [2:0] difference = decision - decision_before;
  wire [2:0] symbol_change = eight1 ? difference : {1'b0, difference[1:0]};
  wire [2:0] gray = symbol_change ^ {1'b0, symbol_change[2:1]};

  always @(*) begin
    loop_write = {decision, freq_next, phase_next};
  end

  reg              valid2_reg;
  reg [SIDE_W-1:0] side2_reg;
  reg [      11:0] derotated2_reg;
  reg [       2:0] decision2_reg;
  reg [       2:0] gray2_reg;
  reg [      14:0] magnitude2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid2_reg     <= 1'b0;
      loop_known_reg <= 1'b0;
    end else begin
      valid2_reg <= valid1_reg;
      if (symbol1) begin
        loop_known_reg <= 1'b1;
      end
    end
  end

  always @(posedge stage_clk[CLK_DECIDE]) begin
    if (valid1_reg) begin
      side2_reg      <= side1_reg;
      derotated2_reg <= derotated;
      decision2_reg  <= decision;
      gray2_reg      <= first1 ? 3'd0 : gray;
      magnitude2_reg <= magnitude1_reg;
    end
    if (symbol1) begin
      loop_slot_reg  <= slot1;
      loop_state_reg <= loop_write;
    end
  end

  // Stage 3, table index
  wire [      11:0] index_sum = derotated2_reg + 12'd2;

  reg               valid3_reg;
  reg  [SIDE_W-1:0] side3_reg;
  reg  [       2:0] decision3_reg;
  reg  [       2:0] gray3_reg;
  reg  [      14:0] magnitude3_reg;
  reg  [       9:0] table3_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid3_reg <= 1'b0;
    end else begin
      valid3_reg <= valid2_reg;
    end
  end

  always @(posedge stage_clk[CLK_INDEX]) begin
    if (valid2_reg) begin
      side3_reg      <= side2_reg;
      decision3_reg  <= decision2_reg;
      gray3_reg      <= gray2_reg;
      magnitude3_reg <= magnitude2_reg;
      table3_reg     <= index_sum[11:2];
    end
  end

  // Stages 4 and 5, rebuild the derotated symbol
  localparam integer REBUILD_W = 3 + 3 + SIDE_W;

  wire                        valid5;
  wire signed [         15:0] x5;
  wire signed [         15:0] y5;
  wire        [REBUILD_W-1:0] rebuild_side;

  bmcd_polar_rebuild #(
      .SIDE_W(REBUILD_W)
  ) rebuild (
      .clk        (stage_clk[CLK_REBUILD]),
      .rst_n      (rst_n),
      .s_valid    (valid3_reg),
      .s_index    (table3_reg),
      .s_magnitude(magnitude3_reg),
      .s_side     ({gray3_reg, decision3_reg, side3_reg}),
      .m_valid    (valid5),
      .m_x        (x5),
      .m_y        (y5),
      .m_side     (rebuild_side)
  );

  wire [SIDE_W-1:0] side5 = rebuild_side[SIDE_W-1:0];
  wire [2:0] decision5 = rebuild_side[SIDE_W+:3];
  wire [2:0] gray5 = rebuild_side[SIDE_W+3+:3];

  // Stage 6, rotate onto the decision
  wire eight5 = side5[S_EIGHT];
  wire signed [15:0] in_phase;
  wire signed [15:0] quadrature;

  bmcd_decision_rotate rotate (
      .x         (x5),
      .y         (y5),
      .decision  (decision5),
      .eight     (eight5),
      .in_phase  (in_phase),
      .quadrature(quadrature)
  );

  reg valid6_reg;
  reg [SIDE_W-1:0] side6_reg;
  reg [2:0] gray6_reg;
  reg [31:0] current6_reg;
  reg signed [15:0] u6_reg;
  reg signed [15:0] v6_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid6_reg <= 1'b0;
    end else begin
      valid6_reg <= valid5;
    end
  end

  always @(posedge stage_clk[CLK_ROTATE]) begin
    if (valid5) begin
      side6_reg    <= side5;
      gray6_reg    <= gray5;
      current6_reg <= {y5, x5};
      u6_reg       <= in_phase;
      v6_reg       <= quadrature;
    end
  end

  // Stage 7, error power, with the sums of the slot read
  wire       [SUMS_W-1:0] sums_read;
  reg        [SUMS_W-1:0] sums_write;

  reg                     valid7_reg;
  reg        [SIDE_W-1:0] side7_reg;
  reg        [       2:0] gray7_reg;
  reg        [      31:0] current7_reg;
  reg signed [      15:0] u7_reg;
  reg        [      31:0] v_squared7_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid7_reg <= 1'b0;
    end else begin
      valid7_reg <= valid6_reg;
    end
  end

  always @(posedge stage_clk[CLK_ERROR]) begin
    if (valid6_reg) begin
      side7_reg      <= side6_reg;
      gray7_reg      <= gray6_reg;
      current7_reg   <= current6_reg;
      u7_reg         <= u6_reg;
      v_squared7_reg <= v6_reg * v6_reg;
    end
  end

  wire [5:0] slot7 = side7_reg[5:0];
  wire first7 = side7_reg[S_FIRST];
  wire symbol7 = valid7_reg & ~side7_reg[S_ERASE];

  bmcd_ram_1r1w #(
      .DEPTH     (32),
      .WIDTH     (SUMS_W),
      .OUTPUT_REG(0)
  ) sums_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_enable  (valid6_reg),
      .read_address (slot_index(side6_reg[5:0])),
      .read_data    (sums_read),
      .write_enable (symbol7),
      .write_address(slot_index(slot7)),
      .write_data   (sums_write)
  );

  // Stage 8, burst sums
  reg sums_known_reg;
  reg [5:0] sums_slot_reg;
  reg [SUMS_W-1:0] sums_state_reg;
  wire sums_forward = sums_known_reg & (sums_slot_reg == slot7);
  wire [SUMS_W-1:0] sums_stored = sums_forward ? sums_state_reg : sums_read;
  wire [SUMS_W-1:0] sums_before = first7 ? {SUMS_W{1'b0}} : sums_stored;
  wire signed [SU_W-1:0] su_before = sums_before[W_SU+:SU_W];
  wire [SV_W-1:0] sv_before = sums_before[W_SV+:SV_W];
  wire [8:0] count_before = sums_before[W_COUNT+:9];
  wire [8:0] marked_before = sums_before[W_MARKED+:9];
  wire coef_before = sums_before[W_COEF];
  wire [31:0] previous_symbol = sums_stored[W_SYMBOL+:32];
  wire signed [SU_W-1:0] su_next = su_before + {{(SU_W - 16) {u7_reg[15]}}, u7_reg};
  wire [SV_W-1:0] sv_next = sv_before + {{(SV_W - 32) {1'b0}}, v_squared7_reg};
  wire [8:0] count_next = count_before + 9'd1;
  wire [8:0] marked_next = marked_before + {8'd0, side7_reg[S_SATURATED]};
  wire coef_next = coef_before | side7_reg[S_COEF];

  always @(*) begin
    sums_write = {current7_reg, coef_next, marked_next, count_next, sv_next, su_next};
  end

  reg              valid8_reg;
  reg [SIDE_W-1:0] side8_reg;
  reg [       2:0] gray8_reg;
  reg [      31:0] current8_reg;
  reg [      31:0] previous8_reg;
  reg [SUMS_W-1:0] sums8_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid8_reg     <= 1'b0;
      sums_known_reg <= 1'b0;
    end else begin
      valid8_reg <= valid7_reg;
      if (symbol7) begin
        sums_known_reg <= 1'b1;
      end
    end
  end

  always @(posedge stage_clk[CLK_SUMS]) begin
    if (valid7_reg) begin
      side8_reg     <= side7_reg;
      gray8_reg     <= gray7_reg;
      current8_reg  <= current7_reg;
      previous8_reg <= previous_symbol;
      sums8_reg     <= sums_write;
    end
    if (symbol7) begin
      sums_slot_reg  <= slot7;
      sums_state_reg <= sums_write;
    end
  end

  // Stages 9 to 11, Es/N0 code
  localparam integer RESULT_W = 10 + 32 + 32 + 3 + SIDE_W;

  wire [RESULT_W-1:0] result_side;

  bmcd_esn0_code #(
      .SIDE_W(RESULT_W)
  ) esn0_code (
      .clk         (stage_clk[CLK_ESN0]),
      .rst_n       (rst_n),
      .s_valid     (valid8_reg),
      .s_signal_sum(sums8_reg[W_SU+:SU_W]),
      .s_error_sum (sums8_reg[W_SV+:SV_W]),
      .s_count     (sums8_reg[W_COUNT+:9]),
      .s_side      ({sums8_reg[W_MARKED+:10], previous8_reg, current8_reg, gray8_reg, side8_reg}),
      .m_valid     (m_valid),
      .m_esn0      (m_esn0),
      .m_side      (result_side)
  );

  assign m_slot       = result_side[5:0];
  assign m_eight      = result_side[S_EIGHT];
  assign m_first      = result_side[S_FIRST];
  assign m_last       = result_side[S_LAST];
  assign m_decision   = result_side[SIDE_W+:3];
  assign m_current    = result_side[SIDE_W+3+:32];
  assign m_previous   = result_side[SIDE_W+35+:32];
  assign m_marked     = result_side[SIDE_W+67+:9];
  assign m_coef_error = result_side[SIDE_W+76];
  assign m_erase      = result_side[S_ERASE];

  /* verilator lint_on UNUSEDSIGNAL */

  // Follow the rebuild and Es/N0 stages, whose valid bits are inside them
  reg valid4_reg;
  reg valid9_reg;
  reg valid10_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid4_reg  <= 1'b0;
      valid9_reg  <= 1'b0;
      valid10_reg <= 1'b0;
    end else begin
      valid4_reg  <= valid3_reg;
      valid9_reg  <= valid8_reg;
      valid10_reg <= valid9_reg;
    end
  end

  // Clock each stage only when it loads
  // A stage built from a shared block clocks while a symbol is inside it and
  // for the cycle after, so its output valid bit is cleared. Reset is added
  // to every enable to reach the valid bits inside those blocks.
  wire [STAGE_COUNT-1:0] stage_enable;

  assign stage_enable[CLK_POLAR] = s_valid | (polar_count_reg != 4'd0);
  assign stage_enable[CLK_TAKE] = polar_valid;
  assign stage_enable[CLK_DECIDE] = valid1_reg;
  assign stage_enable[CLK_INDEX] = valid2_reg;
  assign stage_enable[CLK_REBUILD] = valid3_reg | valid4_reg | valid5;
  assign stage_enable[CLK_ROTATE] = valid5;
  assign stage_enable[CLK_ERROR] = valid6_reg;
  assign stage_enable[CLK_SUMS] = valid7_reg;
  assign stage_enable[CLK_ESN0] = valid8_reg | valid9_reg | valid10_reg | m_valid;

  genvar stage;
  generate
    for (stage = 0; stage < STAGE_COUNT; stage = stage + 1) begin : g_stage_gate
      bmcd_clock_gate gate (
          .clk        (clk),
          .enable     (~rst_n | stage_enable[stage]),
          .test_enable(1'b0),
          .gated_clk  (stage_clk[stage])
      );
    end
  endgenerate

endmodule
