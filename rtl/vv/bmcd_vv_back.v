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
    output reg                m_valid,
    output wire               m_erase,
    output reg         [ 5:0] m_slot,
    output reg                m_eight,
    output reg                m_first,
    output reg                m_last,
    output reg         [31:0] m_current,
    output reg         [31:0] m_previous,
    output reg         [ 2:0] m_decision,
    output reg         [ 7:0] m_esn0,
    output reg         [ 8:0] m_marked,
    output reg                m_coef_error
);

  localparam integer SIDE_W = 6 + 12 + 15 + 5;
  localparam integer SU_W = 24;
  localparam integer SV_W = 38;
  localparam integer LATENCY = 27;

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

  // Slot number within the lane
  function [4:0] slot_index;
    input [5:0] slot;
    integer bit_number;
    integer out_bit;
    begin
      slot_index = 5'd0;
      out_bit = 0;
      for (bit_number = 0; bit_number < 6; bit_number = bit_number + 1) begin
        if (bit_number != LANE_BIT) begin
          slot_index[out_bit] = slot[bit_number];
          out_bit = out_bit + 1;
        end
      end
    end
  endfunction

  // Logarithm in 1/32 octave
  function [9:0] log_code;
    input [SV_W-1:0] value;
    integer bit_number;
    integer position;
    reg [SV_W+4:0] normal;
    reg [4:0] fraction;
    reg [4:0] table_value;
    begin
      position = 0;
      for (bit_number = 0; bit_number < SV_W; bit_number = bit_number + 1) begin
        if (value[bit_number]) begin
          position = bit_number;
        end
      end
      normal   = {value, 5'd0} >> position;
      fraction = normal[4:0];
      case (fraction)
        5'd0: table_value = 5'd0;
        5'd1: table_value = 5'd1;
        5'd2: table_value = 5'd3;
        5'd3: table_value = 5'd4;
        5'd4: table_value = 5'd5;
        5'd5: table_value = 5'd7;
        5'd6: table_value = 5'd8;
        5'd7: table_value = 5'd9;
        5'd8: table_value = 5'd10;
        5'd9: table_value = 5'd11;
        5'd10: table_value = 5'd13;
        5'd11: table_value = 5'd14;
        5'd12: table_value = 5'd15;
        5'd13: table_value = 5'd16;
        5'd14: table_value = 5'd17;
        5'd15: table_value = 5'd18;
        5'd16: table_value = 5'd19;
        5'd17: table_value = 5'd20;
        5'd18: table_value = 5'd21;
        5'd19, 5'd20: table_value = 5'd22;
        5'd21: table_value = 5'd23;
        5'd22: table_value = 5'd24;
        5'd23: table_value = 5'd25;
        5'd24: table_value = 5'd26;
        5'd25, 5'd26: table_value = 5'd27;
        5'd27: table_value = 5'd28;
        5'd28: table_value = 5'd29;
        5'd29: table_value = 5'd30;
        default: table_value = 5'd31;
      endcase
      log_code = {position[4:0], 5'd0} + {5'd0, table_value};
    end
  endfunction

  // Argument of the window sum
  wire              arg_valid;
  wire [      15:0] arg_angle;
  wire [      17:0] arg_magnitude;
  wire [SIDE_W-1:0] arg_side;

  bmcd_vv_cordic #(
      .IN_W  (17),
      .SIDE_W(SIDE_W)
  ) arg_cordic (
      .clk(clk),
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

  always @(posedge clk) begin
    if (arg_valid) begin
      arg0_reg  <= arg_angle;
      side0_reg <= arg_side;
    end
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

  always @(posedge clk) begin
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

  always @(posedge clk) begin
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

  // Stage 4, cosine and sine
  wire [11:0] near_value;
  wire [11:0] far_value;
  wire [ 7:0] quarter_offset = table3_reg[7:0];
  wire [ 8:0] far_index = 9'd256 - {1'b0, quarter_offset};

  bmcd_vv_quarter_table near_table (
      .index({1'b0, quarter_offset}),
      .value(near_value)
  );

  bmcd_vv_quarter_table far_table (
      .index(far_index),
      .value(far_value)
  );

  wire signed [12:0] near_signed = {1'b0, near_value};
  wire signed [12:0] far_signed = {1'b0, far_value};
  reg signed  [12:0] cosine;
  reg signed  [12:0] sine;

  always @(*) begin
    case (table3_reg[9:8])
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

  reg                        valid4_reg;
  reg        [   SIDE_W-1:0] side4_reg;
  reg        [         15:0] phase4_reg;
  reg        [          2:0] decision4_reg;
  reg        [          2:0] gray4_reg;
  reg signed [         12:0] cosine4_reg;
  reg signed [         12:0] sine4_reg;
  reg        [CONTEXT_W-1:0] context4_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid4_reg <= 1'b0;
    end else begin
      valid4_reg <= valid3_reg;
    end
  end

  always @(posedge clk) begin
    if (valid3_reg) begin
      side4_reg     <= side3_reg;
      phase4_reg    <= phase3_reg;
      decision4_reg <= decision3_reg;
      gray4_reg     <= gray3_reg;
      cosine4_reg   <= cosine;
      sine4_reg     <= sine;
      context4_reg  <= context3_reg;
    end
  end

  // Stage 5, rebuild the derotated symbol
  wire signed [         15:0] magnitude4 = {1'b0, side4_reg[32:18]};
  wire signed [         28:0] product_x = magnitude4 * cosine4_reg + 29'sd1024;
  wire signed [         28:0] product_y = magnitude4 * sine4_reg + 29'sd1024;

  reg                         valid5_reg;
  reg         [   SIDE_W-1:0] side5_reg;
  reg         [         15:0] phase5_reg;
  reg         [          2:0] decision5_reg;
  reg         [          2:0] gray5_reg;
  reg signed  [         15:0] x5_reg;
  reg signed  [         15:0] y5_reg;
  reg         [CONTEXT_W-1:0] context5_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid5_reg <= 1'b0;
    end else begin
      valid5_reg <= valid4_reg;
    end
  end

  always @(posedge clk) begin
    if (valid4_reg) begin
      side5_reg     <= side4_reg;
      phase5_reg    <= phase4_reg;
      decision5_reg <= decision4_reg;
      gray5_reg     <= gray4_reg;
      x5_reg        <= product_x[26:11];
      y5_reg        <= product_y[26:11];
      context5_reg  <= context4_reg;
    end
  end

  wire [5:0] slot5 = side5_reg[5:0];
  wire eight5 = side5_reg[33];

  // Stage 6, rotate onto the decision
  reg symbol_known_reg;
  reg [5:0] symbol_slot_reg;
  reg [31:0] symbol_state_reg;
  wire symbol_forward = symbol_known_reg & (symbol_slot_reg == slot5);
  wire [31:0] previous_symbol = symbol_forward ? symbol_state_reg : context5_reg[C_PREVIOUS+:32];
  wire [1:0] quarter = eight5 ? decision5_reg[2:1] : decision5_reg[1:0];
  wire odd_eighth = eight5 & decision5_reg[0];
  reg signed [15:0] rotated_x;
  reg signed [15:0] rotated_y;

  always @(*) begin
    case (quarter)
      2'd0: begin
        rotated_x = x5_reg;
        rotated_y = y5_reg;
      end
      2'd1: begin
        rotated_x = y5_reg;
        rotated_y = -x5_reg;
      end
      2'd2: begin
        rotated_x = -x5_reg;
        rotated_y = -y5_reg;
      end
      default: begin
        rotated_x = -y5_reg;
        rotated_y = x5_reg;
      end
    endcase
  end

  wire signed [16:0] eighth_sum = {rotated_x[15], rotated_x} + {rotated_y[15], rotated_y};
  wire signed [16:0] eighth_difference = {rotated_y[15], rotated_y} - {rotated_x[15], rotated_x};
  wire signed [25:0] eighth_u = eighth_sum * 26'sd181;
  wire signed [25:0] eighth_v = eighth_difference * 26'sd181;
  wire signed [15:0] in_phase = odd_eighth ? eighth_u[23:8] : rotated_x;
  wire signed [15:0] quadrature = odd_eighth ? eighth_v[23:8] : rotated_y;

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
      valid6_reg <= valid5_reg;
      if (valid5_reg) begin
        symbol_known_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (valid5_reg) begin
      side6_reg        <= side5_reg;
      phase6_reg       <= phase5_reg;
      decision6_reg    <= decision5_reg;
      gray6_reg        <= gray5_reg;
      current6_reg     <= {y5_reg, x5_reg};
      previous6_reg    <= previous_symbol;
      u6_reg           <= in_phase;
      v6_reg           <= quadrature;
      context6_reg     <= context5_reg;
      symbol_slot_reg  <= slot5;
      symbol_state_reg <= {y5_reg, x5_reg};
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

  always @(posedge clk) begin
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

  always @(posedge clk) begin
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

  // Stage 9, logarithms
  wire signed [  SU_W-1:0] su8 = sums8_reg[SU_W-1:0];
  wire        [  SV_W-1:0] sv8 = sums8_reg[SU_W+:SV_W];
  wire        [       8:0] count8 = sums8_reg[SU_W+SV_W+:9];

  reg                      valid9_reg;
  reg         [SIDE_W-1:0] side9_reg;
  reg         [       2:0] gray9_reg;
  reg         [      31:0] current9_reg;
  reg         [      31:0] previous9_reg;
  reg         [       9:0] marked_coef9_reg;
  reg         [       9:0] log_su9_reg;
  reg         [       9:0] log_sv9_reg;
  reg         [       9:0] log_count9_reg;
  reg                      no_signal9_reg;
  reg                      no_noise9_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid9_reg <= 1'b0;
    end else begin
      valid9_reg <= valid8_reg;
    end
  end

  always @(posedge clk) begin
    if (valid8_reg) begin
      side9_reg        <= side8_reg;
      gray9_reg        <= gray8_reg;
      current9_reg     <= current8_reg;
      previous9_reg    <= previous8_reg;
      marked_coef9_reg <= sums8_reg[SU_W+SV_W+9+:10];
      log_su9_reg      <= log_code({{(SV_W - SU_W) {1'b0}}, su8});
      log_sv9_reg      <= log_code(sv8);
      log_count9_reg   <= log_code({{(SV_W - 9) {1'b0}}, count8});
      no_signal9_reg   <= (su8 <= 0);
      no_noise9_reg    <= (sv8 == {SV_W{1'b0}});
    end
  end

  // Stage 10, log ratio
  wire signed [12:0] ratio = $signed(
      {2'b00, log_su9_reg, 1'b0}
  ) - $signed(
      {3'b000, log_count9_reg}
  ) - $signed(
      {3'b000, log_sv9_reg}
  ) - 13'sd32;

  reg valid10_reg;
  reg [SIDE_W-1:0] side10_reg;
  reg [2:0] gray10_reg;
  reg [31:0] current10_reg;
  reg [31:0] previous10_reg;
  reg [9:0] marked_coef10_reg;
  reg signed [12:0] ratio10_reg;
  reg no_signal10_reg;
  reg no_noise10_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid10_reg <= 1'b0;
    end else begin
      valid10_reg <= valid9_reg;
    end
  end

  always @(posedge clk) begin
    if (valid9_reg) begin
      side10_reg        <= side9_reg;
      gray10_reg        <= gray9_reg;
      current10_reg     <= current9_reg;
      previous10_reg    <= previous9_reg;
      marked_coef10_reg <= marked_coef9_reg;
      ratio10_reg       <= ratio;
      no_signal10_reg   <= no_signal9_reg;
      no_noise10_reg    <= no_noise9_reg;
    end
  end

  // Stage 11, quarter-decibel code
  wire signed [22:0] scaled = ratio10_reg * 23'sd771;
  wire signed [22:0] code_wide = (scaled >>> 11) + 23'sd40;
  reg [7:0] code;

  always @(*) begin
    if (no_signal10_reg) begin
      code = 8'd0;
    end else if (no_noise10_reg) begin
      code = 8'd255;
    end else if (code_wide < 0) begin
      code = 8'd0;
    end else if (code_wide > 23'sd255) begin
      code = 8'd255;
    end else begin
      code = code_wide[7:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid <= 1'b0;
    end else begin
      m_valid <= valid10_reg;
    end
  end

  always @(posedge clk) begin
    if (valid10_reg) begin
      m_slot       <= side10_reg[5:0];
      m_eight      <= side10_reg[33];
      m_first      <= side10_reg[34];
      m_last       <= side10_reg[35];
      m_current    <= current10_reg;
      m_previous   <= previous10_reg;
      m_decision   <= gray10_reg;
      m_esn0       <= code;
      m_marked     <= marked_coef10_reg[8:0];
      m_coef_error <= marked_coef10_reg[9];
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  // Erase tokens
  // They pass beside the datapath with its latency, so they keep their place
  // among the decisions and touch no slot state.
  reg [LATENCY-1:0] erase_delay_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      erase_delay_reg <= {LATENCY{1'b0}};
    end else begin
      erase_delay_reg <= {erase_delay_reg[LATENCY-2:0], s_erase};
    end
  end

  assign m_erase = erase_delay_reg[LATENCY-1];

endmodule
