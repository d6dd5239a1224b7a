// Phase unwrap, decision and Es/N0

module bmcd_vv_back #(
    parameter integer LANE_BIT = 5
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               s_valid,
    input  wire               s_erase,
    input  wire        [ 5:0] s_slot,
    input  wire        [11:0] s_angle,
    input  wire        [14:0] s_magnitude,
    input  wire               s_eight,
    input  wire               s_first,
    input  wire               s_last,
    input  wire               s_saturated,
    input  wire               s_coef_error,
    input  wire signed [16:0] s_sum_x,
    input  wire signed [16:0] s_sum_y,
    output wire               m_valid,
    output wire               m_erase,
    output wire        [ 5:0] m_slot,
    output wire               m_eight,
    output wire               m_first,
    output wire               m_last,
    output wire        [31:0] m_current,
    output wire        [31:0] m_previous,
    output wire        [ 2:0] m_decision,
    output wire        [ 7:0] m_esn0,
    output wire        [ 8:0] m_marked,
    output wire               m_coef_error
);

  localparam integer SIDE_W = 6 + 12 + 15 + 5;
  localparam integer SU_W = 24;
  localparam integer SV_W = 38;
  localparam integer LATENCY = 27;
  localparam integer ARG_STAGES = 15;

  // Stage clocks, in pipeline order
  localparam integer STAGE_COUNT = 10;
  localparam integer CLK_WAIT0 = 0;
  localparam integer CLK_WAIT1 = 1;
  localparam integer CLK_UNWRAP = 2;
  localparam integer CLK_DECIDE = 3;
  localparam integer CLK_REBUILD = 4;
  localparam integer CLK_ROTATE = 5;
  localparam integer CLK_ERROR = 6;
  localparam integer CLK_SUMS = 7;
  localparam integer CLK_ESN0 = 8;
  localparam integer CLK_ERASE = 9;

  // Context word fields
  localparam integer C_PHASE = 0;
  localparam integer C_DECISION = 16;
  localparam integer C_PREVIOUS = 19;
  localparam integer C_SU = 51;
  localparam integer C_SV = C_SU + SU_W;
  localparam integer C_COUNT = C_SV + SV_W;
  localparam integer C_MARKED = C_COUNT + 9;
  localparam integer C_COEF = C_MARKED + 9;
  localparam integer CONTEXT_W = C_COEF + 1;

  // Rounded results, products and passed-on fields use only part of their bits
  /* verilator lint_off UNUSEDSIGNAL */

  `include "bmcd_lane_slot.vh"

  // Argument of the window sum
  wire              arg_valid;
  wire [      15:0] arg_angle;
  wire [      17:0] arg_magnitude;
  wire [SIDE_W-1:0] arg_side;
  wire              arg_clk;

  bmcd_cordic #(
      .IN_W  (17),
      .SIDE_W(SIDE_W)
  ) arg_cordic (
      .clk(arg_clk),
      .rst_n(rst_n),
      .s_valid(s_valid),
      .s_x(s_sum_x),
      .s_y(s_sum_y),
      .s_side({s_coef_error, s_saturated, s_last, s_first, s_eight, s_magnitude, s_angle, s_slot}),
      .m_valid(arg_valid),
      .m_angle(arg_angle),
      .m_magnitude(arg_magnitude),
      .m_side(arg_side)
  );

  // Clock the CORDIC while a sum is inside it
  // The count covers every stage, so the last stage still sees the edge that
  // clears its valid bit.
  reg [3:0] arg_count_reg;
  wire arg_enable = ~rst_n | s_valid | (arg_count_reg != 4'd0);

  bmcd_clock_gate arg_gate (
      .clk        (clk),
      .enable     (arg_enable),
      .test_enable(1'b0),
      .gated_clk  (arg_clk)
  );

  always @(posedge arg_clk) begin
    if (!rst_n) begin
      arg_count_reg <= 4'd0;
    end else if (s_valid) begin
      arg_count_reg <= ARG_STAGES[3:0];
    end else begin
      arg_count_reg <= arg_count_reg - 4'd1;
    end
  end

  // Context memory, read as the argument leaves the CORDIC
  wire [CONTEXT_W-1:0] context_read;
  reg  [CONTEXT_W-1:0] context_write;
  reg                  write_reg;
  reg  [          5:0] write_slot_reg;

  bmcd_ram_1r1w #(
      .DEPTH(32),
      .WIDTH(CONTEXT_W)
  ) context_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_enable  (arg_valid),
      .read_address (slot_index(arg_side[5:0])),
      .read_data    (context_read),
      .write_enable (write_reg),
      .write_address(slot_index(write_slot_reg)),
      .write_data   (context_write)
  );

  // Stages 0 and 1, wait for the context
  reg              valid0_reg;
  reg [      15:0] arg0_reg;
  reg [SIDE_W-1:0] side0_reg;
  reg              valid1_reg;
  reg [      15:0] arg1_reg;
  reg [SIDE_W-1:0] side1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid0_reg <= 1'b0;
      valid1_reg <= 1'b0;
    end else begin
      valid0_reg <= arg_valid;
      valid1_reg <= valid0_reg;
    end
  end

  // Stage clocks, gated at the end of the module
  wire [STAGE_COUNT-1:0] stage_clk;

  // Take angle 0 for a zero sum, the only input with a zero magnitude
  always @(posedge stage_clk[CLK_WAIT0]) begin
    if (arg_valid) begin
      arg0_reg  <= (arg_magnitude == 18'd0) ? 16'd0 : arg_angle;
      side0_reg <= arg_side;
    end
  end

  always @(posedge stage_clk[CLK_WAIT1]) begin
    if (valid0_reg) begin
      arg1_reg  <= arg0_reg;
      side1_reg <= side0_reg;
    end
  end

  wire [5:0] slot1 = side1_reg[5:0];
  wire eight1 = side1_reg[33];
  wire first1 = side1_reg[34];

  // Stage 2, unwrap
  reg phase_known_reg;
  reg [5:0] phase_slot_reg;
  reg [15:0] phase_state_reg;
  wire phase_forward = phase_known_reg & (phase_slot_reg == slot1);
  wire [15:0] phase_before = first1 ? 16'd0 : (phase_forward ? phase_state_reg : context_read[C_PHASE+:16]);
  wire [15:0] phase_base = eight1 ? {3'b000, arg1_reg[15:3]} : {2'b00, arg1_reg[15:2]};
  wire [15:0] phase_step_raw = phase_base - phase_before;
  wire [15:0] phase_step = eight1 ? {{3{phase_step_raw[12]}}, phase_step_raw[12:0]}
                                  : {{2{phase_step_raw[13]}}, phase_step_raw[13:0]};
  wire [15:0] phase = phase_before + phase_step;

  reg valid2_reg;
  reg [SIDE_W-1:0] side2_reg;
  reg [15:0] phase2_reg;
  reg [CONTEXT_W-1:0] context2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid2_reg      <= 1'b0;
      phase_known_reg <= 1'b0;
    end else begin
      valid2_reg <= valid1_reg;
      if (valid1_reg) begin
        phase_known_reg <= 1'b1;
      end
    end
  end

  always @(posedge stage_clk[CLK_UNWRAP]) begin
    if (valid1_reg) begin
      side2_reg       <= side1_reg;
      phase2_reg      <= phase;
      context2_reg    <= context_read;
      phase_slot_reg  <= slot1;
      phase_state_reg <= phase;
    end
  end

  wire [5:0] slot2 = side2_reg[5:0];
  wire [11:0] angle2 = side2_reg[17:6];
  wire eight2 = side2_reg[33];
  wire first2 = side2_reg[34];

  // Stage 3, derotate and decide
  reg decision_known_reg;
  reg [5:0] decision_slot_reg;
  reg [2:0] decision_state_reg;
  wire decision_forward = decision_known_reg & (decision_slot_reg == slot2);
  wire [2:0] decision_before = decision_forward ? decision_state_reg : context2_reg[C_DECISION+:3];
  wire [15:0] phase_rounded = phase2_reg + 16'd8;
  wire [11:0] derotated = angle2 - phase_rounded[15:4];
  wire [11:0] decision_sum = derotated + (eight2 ? 12'd256 : 12'd512);
  wire [2:0] decision = eight2 ? decision_sum[11:9] : {1'b0, decision_sum[11:10]};
  wire [2:0] difference_raw = decision - decision_before;
  wire [2:0] difference = eight2 ? difference_raw : {1'b0, difference_raw[1:0]};
  wire [2:0] gray = difference ^ (difference >> 1);
  wire [11:0] table_sum = derotated + 12'd2;
  wire [9:0] table_index = table_sum[11:2];

  reg valid3_reg;
  reg [SIDE_W-1:0] side3_reg;
  reg [15:0] phase3_reg;
  reg [2:0] decision3_reg;
  reg [2:0] gray3_reg;
  reg [9:0] table3_reg;
  reg [CONTEXT_W-1:0] context3_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid3_reg         <= 1'b0;
      decision_known_reg <= 1'b0;
    end else begin
      valid3_reg <= valid2_reg;
      if (valid2_reg) begin
        decision_known_reg <= 1'b1;
      end
    end
  end

  always @(posedge stage_clk[CLK_DECIDE]) begin
    if (valid2_reg) begin
      side3_reg          <= side2_reg;
      phase3_reg         <= phase2_reg;
      decision3_reg      <= decision;
      gray3_reg          <= first2 ? 3'd0 : gray;
      table3_reg         <= table_index;
      context3_reg       <= context2_reg;
      decision_slot_reg  <= slot2;
      decision_state_reg <= decision;
    end
  end

  // Stages 4 and 5, rebuild the derotated symbol
  localparam integer REBUILD_W = CONTEXT_W + 3 + 3 + 16 + SIDE_W;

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
      .s_magnitude(side3_reg[32:18]),
      .s_side     ({context3_reg, gray3_reg, decision3_reg, phase3_reg, side3_reg}),
      .m_valid    (valid5),
      .m_x        (x5),
      .m_y        (y5),
      .m_side     (rebuild_side)
  );

  wire [SIDE_W-1:0] side5 = rebuild_side[SIDE_W-1:0];
  wire [15:0] phase5 = rebuild_side[SIDE_W+:16];
  wire [2:0] decision5 = rebuild_side[SIDE_W+16+:3];
  wire [2:0] gray5 = rebuild_side[SIDE_W+19+:3];
  wire [CONTEXT_W-1:0] context5 = rebuild_side[SIDE_W+22+:CONTEXT_W];
  wire [5:0] slot5 = side5[5:0];
  wire eight5 = side5[33];

  // Stage 6, rotate onto the decision
  reg symbol_known_reg;
  reg [5:0] symbol_slot_reg;
  reg [31:0] symbol_state_reg;
  wire symbol_forward = symbol_known_reg & (symbol_slot_reg == slot5);
  wire [31:0] previous_symbol = symbol_forward ? symbol_state_reg : context5[C_PREVIOUS+:32];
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
  reg [15:0] phase6_reg;
  reg [2:0] decision6_reg;
  reg [2:0] gray6_reg;
  reg [31:0] current6_reg;
  reg [31:0] previous6_reg;
  reg signed [15:0] u6_reg;
  reg signed [15:0] v6_reg;
  reg [CONTEXT_W-1:0] context6_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid6_reg       <= 1'b0;
      symbol_known_reg <= 1'b0;
    end else begin
      valid6_reg <= valid5;
      if (valid5) begin
        symbol_known_reg <= 1'b1;
      end
    end
  end

  always @(posedge stage_clk[CLK_ROTATE]) begin
    if (valid5) begin
      side6_reg        <= side5;
      phase6_reg       <= phase5;
      decision6_reg    <= decision5;
      gray6_reg        <= gray5;
      current6_reg     <= {y5, x5};
      previous6_reg    <= previous_symbol;
      u6_reg           <= in_phase;
      v6_reg           <= quadrature;
      context6_reg     <= context5;
      symbol_slot_reg  <= slot5;
      symbol_state_reg <= {y5, x5};
    end
  end

  // Stage 7, error power
  reg                        valid7_reg;
  reg        [   SIDE_W-1:0] side7_reg;
  reg        [         15:0] phase7_reg;
  reg        [          2:0] decision7_reg;
  reg        [          2:0] gray7_reg;
  reg        [         31:0] current7_reg;
  reg        [         31:0] previous7_reg;
  reg signed [         15:0] u7_reg;
  reg        [         31:0] v_squared7_reg;
  reg        [CONTEXT_W-1:0] context7_reg;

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
      phase7_reg     <= phase6_reg;
      decision7_reg  <= decision6_reg;
      gray7_reg      <= gray6_reg;
      current7_reg   <= current6_reg;
      previous7_reg  <= previous6_reg;
      u7_reg         <= u6_reg;
      v_squared7_reg <= v6_reg * v6_reg;
      context7_reg   <= context6_reg;
    end
  end

  wire [5:0] slot7 = side7_reg[5:0];
  wire first7 = side7_reg[34];
  wire saturated7 = side7_reg[36];
  wire coef7 = side7_reg[37];

  // Stage 8, burst sums
  reg sums_known_reg;
  reg [5:0] sums_slot_reg;
  reg [SU_W+SV_W+18:0] sums_state_reg;
  wire sums_forward = sums_known_reg & (sums_slot_reg == slot7);
  wire [SU_W+SV_W+18:0] sums_before = first7 ? {(SU_W + SV_W + 19) {1'b0}} :
      (sums_forward ? sums_state_reg : context7_reg[C_SU+:SU_W+SV_W+19]);
  wire signed [SU_W-1:0] su_before = sums_before[SU_W-1:0];
  wire [SV_W-1:0] sv_before = sums_before[SU_W+:SV_W];
  wire [8:0] count_before = sums_before[SU_W+SV_W+:9];
  wire [8:0] marked_before = sums_before[SU_W+SV_W+9+:9];
  wire coef_before = sums_before[SU_W+SV_W+18];
  wire signed [SU_W-1:0] su_next = su_before + {{(SU_W - 16) {u7_reg[15]}}, u7_reg};
  wire [SV_W-1:0] sv_next = sv_before + {{(SV_W - 32) {1'b0}}, v_squared7_reg};
  wire [8:0] count_next = count_before + 9'd1;
  wire [8:0] marked_next = marked_before + {8'd0, saturated7};
  wire coef_next = coef_before | coef7;
  wire [SU_W+SV_W+18:0] sums_next = {coef_next, marked_next, count_next, sv_next, su_next};

  reg valid8_reg;
  reg [SIDE_W-1:0] side8_reg;
  reg [2:0] gray8_reg;
  reg [31:0] current8_reg;
  reg [31:0] previous8_reg;
  reg [SU_W+SV_W+18:0] sums8_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid8_reg     <= 1'b0;
      sums_known_reg <= 1'b0;
      write_reg      <= 1'b0;
    end else begin
      valid8_reg <= valid7_reg;
      write_reg  <= valid7_reg;
      if (valid7_reg) begin
        sums_known_reg <= 1'b1;
      end
    end
  end

  always @(posedge stage_clk[CLK_SUMS]) begin
    if (valid7_reg) begin
      side8_reg      <= side7_reg;
      gray8_reg      <= gray7_reg;
      current8_reg   <= current7_reg;
      previous8_reg  <= previous7_reg;
      sums8_reg      <= sums_next;
      sums_slot_reg  <= slot7;
      sums_state_reg <= sums_next;
      write_slot_reg <= slot7;
      context_write  <= {sums_next, current7_reg, decision7_reg, phase7_reg};
    end
  end

  // Stages 9 to 11, Es/N0 code
  localparam integer RESULT_W = 10 + 32 + 32 + 3 + SIDE_W;

  wire [RESULT_W-1:0] result_side;

  bmcd_esn0_code #(
      .SIDE_W(RESULT_W)
  ) esn0_code (
      .clk(stage_clk[CLK_ESN0]),
      .rst_n(rst_n),
      .s_valid(valid8_reg),
      .s_signal_sum(sums8_reg[SU_W-1:0]),
      .s_error_sum(sums8_reg[SU_W+:SV_W]),
      .s_count(sums8_reg[SU_W+SV_W+:9]),
      .s_side({sums8_reg[SU_W+SV_W+9+:10], previous8_reg, current8_reg, gray8_reg, side8_reg}),
      .m_valid(m_valid),
      .m_esn0(m_esn0),
      .m_side(result_side)
  );

  assign m_slot       = result_side[5:0];
  assign m_eight      = result_side[33];
  assign m_first      = result_side[34];
  assign m_last       = result_side[35];
  assign m_decision   = result_side[SIDE_W+:3];
  assign m_current    = result_side[SIDE_W+3+:32];
  assign m_previous   = result_side[SIDE_W+35+:32];
  assign m_marked     = result_side[SIDE_W+67+:9];
  assign m_coef_error = result_side[SIDE_W+76];

  /* verilator lint_on UNUSEDSIGNAL */

  // Erase tokens
  // They pass beside the datapath with its latency, so they keep their place
  // among the decisions and touch no slot state.
  reg [LATENCY-1:0] erase_delay_reg;

  always @(posedge stage_clk[CLK_ERASE]) begin
    if (!rst_n) begin
      erase_delay_reg <= {LATENCY{1'b0}};
    end else begin
      erase_delay_reg <= {erase_delay_reg[LATENCY-2:0], s_erase};
    end
  end

  assign m_erase = erase_delay_reg[LATENCY-1];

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

  assign stage_enable[CLK_WAIT0] = arg_valid;
  assign stage_enable[CLK_WAIT1] = valid0_reg;
  assign stage_enable[CLK_UNWRAP] = valid1_reg;
  assign stage_enable[CLK_DECIDE] = valid2_reg;
  assign stage_enable[CLK_REBUILD] = valid3_reg | valid4_reg | valid5;
  assign stage_enable[CLK_ROTATE] = valid5;
  assign stage_enable[CLK_ERROR] = valid6_reg;
  assign stage_enable[CLK_SUMS] = valid7_reg;
  assign stage_enable[CLK_ESN0] = valid8_reg | valid9_reg | valid10_reg | m_valid;
  assign stage_enable[CLK_ERASE] = s_erase | (erase_delay_reg != {LATENCY{1'b0}});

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
