// Phase loop, decision and Es/N0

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
    input  wire [11:0] s_angle,
    input  wire [14:0] s_magnitude,
    output wire [ 4:0] phase_index,
    output wire        phase_take,
    input  wire [15:0] start_phase,
    output reg         m_valid,
    output reg  [ 5:0] m_slot,
    output reg         m_eight,
    output reg         m_first,
    output reg         m_last,
    output reg  [31:0] m_current,
    output reg  [31:0] m_previous,
    output reg  [ 2:0] m_decision,
    output reg  [ 7:0] m_esn0,
    output reg  [ 8:0] m_marked,
    output reg         m_coef_error
);

  localparam integer PHASE_W = 22;
  localparam integer FREQ_W = 16;
  localparam integer LOOP_W = 3 + FREQ_W + PHASE_W;
  localparam integer SU_W = 24;
  localparam integer SV_W = 38;
  localparam integer SUMS_W = SU_W + SV_W + 9 + 9 + 1 + 32;
  localparam integer SIDE_W = 6 + 5;

  // Side field positions
  localparam integer S_FIRST = 6;
  localparam integer S_LAST = 7;
  localparam integer S_EIGHT = 8;
  localparam integer S_SATURATED = 9;
  localparam integer S_COEF = 10;

  // Sums word fields
  localparam integer W_SU = 0;
  localparam integer W_SV = W_SU + SU_W;
  localparam integer W_COUNT = W_SV + SV_W;
  localparam integer W_MARKED = W_COUNT + 9;
  localparam integer W_COEF = W_MARKED + 9;
  localparam integer W_SYMBOL = W_COEF + 1;

  // Rounded results and passed-on fields use only part of their bits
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
      valid1_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      side1_reg      <= {s_coef_error, s_saturated, s_eight, s_last, s_first, s_slot};
      angle1_reg     <= s_angle;
      magnitude1_reg <= s_magnitude;
    end
  end

  wire [5:0] slot1 = side1_reg[5:0];
  wire first1 = side1_reg[S_FIRST];
  wire eight1 = side1_reg[S_EIGHT];

  bmcd_ram_1r1w #(
      .DEPTH     (32),
      .WIDTH     (LOOP_W),
      .OUTPUT_REG(0)
  ) loop_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_enable  (s_valid),
      .read_address (slot_index(s_slot)),
      .read_data    (loop_read),
      .write_enable (valid1_reg),
      .write_address(slot_index(slot1)),
      .write_data   (loop_write)
  );

  assign phase_index = slot_index(slot1);
  assign phase_take  = valid1_reg & first1;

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
      if (valid1_reg) begin
        loop_known_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (valid1_reg) begin
      side2_reg      <= side1_reg;
      derotated2_reg <= derotated;
      decision2_reg  <= decision;
      gray2_reg      <= first1 ? 3'd0 : gray;
      magnitude2_reg <= magnitude1_reg;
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

  always @(posedge clk) begin
    if (valid2_reg) begin
      side3_reg      <= side2_reg;
      decision3_reg  <= decision2_reg;
      gray3_reg      <= gray2_reg;
      magnitude3_reg <= magnitude2_reg;
      table3_reg     <= index_sum[11:2];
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

  reg                     valid4_reg;
  reg        [SIDE_W-1:0] side4_reg;
  reg        [       2:0] decision4_reg;
  reg        [       2:0] gray4_reg;
  reg        [      14:0] magnitude4_reg;
  reg signed [      12:0] cosine4_reg;
  reg signed [      12:0] sine4_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid4_reg <= 1'b0;
    end else begin
      valid4_reg <= valid3_reg;
    end
  end

  always @(posedge clk) begin
    if (valid3_reg) begin
      side4_reg      <= side3_reg;
      decision4_reg  <= decision3_reg;
      gray4_reg      <= gray3_reg;
      magnitude4_reg <= magnitude3_reg;
      cosine4_reg    <= cosine;
      sine4_reg      <= sine;
    end
  end

  // Stage 5, rebuild the derotated symbol
  wire signed [      15:0] magnitude4 = {1'b0, magnitude4_reg};
  wire signed [      28:0] product_x = magnitude4 * cosine4_reg + 29'sd1024;
  wire signed [      28:0] product_y = magnitude4 * sine4_reg + 29'sd1024;

  reg                      valid5_reg;
  reg         [SIDE_W-1:0] side5_reg;
  reg         [       2:0] decision5_reg;
  reg         [       2:0] gray5_reg;
  reg signed  [      15:0] x5_reg;
  reg signed  [      15:0] y5_reg;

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
      decision5_reg <= decision4_reg;
      gray5_reg     <= gray4_reg;
      x5_reg        <= product_x[26:11];
      y5_reg        <= product_y[26:11];
    end
  end

  // Stage 6, rotate onto the decision
  wire eight5 = side5_reg[S_EIGHT];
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
      valid6_reg <= valid5_reg;
    end
  end

  always @(posedge clk) begin
    if (valid5_reg) begin
      side6_reg    <= side5_reg;
      gray6_reg    <= gray5_reg;
      current6_reg <= {y5_reg, x5_reg};
      u6_reg       <= odd_eighth ? eighth_u[23:8] : rotated_x;
      v6_reg       <= odd_eighth ? eighth_v[23:8] : rotated_y;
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

  always @(posedge clk) begin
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
      .write_enable (valid7_reg),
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
      previous8_reg  <= previous_symbol;
      sums8_reg      <= sums_write;
      sums_slot_reg  <= slot7;
      sums_state_reg <= sums_write;
    end
  end

  // Stage 9, logarithms
  wire signed [  SU_W-1:0] su8 = sums8_reg[W_SU+:SU_W];
  wire        [  SV_W-1:0] sv8 = sums8_reg[W_SV+:SV_W];
  wire        [       8:0] count8 = sums8_reg[W_COUNT+:9];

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
      marked_coef9_reg <= sums8_reg[W_MARKED+:10];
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
      m_eight      <= side10_reg[S_EIGHT];
      m_first      <= side10_reg[S_FIRST];
      m_last       <= side10_reg[S_LAST];
      m_current    <= current10_reg;
      m_previous   <= previous10_reg;
      m_decision   <= gray10_reg;
      m_esn0       <= code;
      m_marked     <= marked_coef10_reg[8:0];
      m_coef_error <= marked_coef10_reg[9];
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
