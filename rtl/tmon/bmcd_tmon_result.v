// Monitor result collector

module bmcd_tmon_result #(
    parameter integer CONTEXTS = 8,
    parameter integer MAG_W    = 27
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [          15:0] cfg_signal_level,
    input  wire [           5:0] cfg_uw_threshold,
    input  wire                  s_valid,
    input  wire [           2:0] s_context,
    input  wire [           4:0] s_job,
    input  wire [          15:0] s_angle,
    input  wire [     MAG_W-1:0] s_magnitude,
    input  wire [9*CONTEXTS-1:0] context_measured,
    input  wire [  CONTEXTS-1:0] context_acquisition,
    output reg                   m_valid,
    output reg  [           2:0] m_context,
    output reg  [           2:0] m_cause,
    output reg                   m_outside,
    output reg  [           4:0] m_offset,
    output reg  [          15:0] m_fraction,
    output reg  [          15:0] m_frequency
);

  `include "bmcd_defs.vh"

  localparam integer LEVEL_W = MAG_W + 1;
  localparam [4:0] JOB_LAST_CANDIDATE = 5'd16;
  localparam [4:0] JOB_P1 = 5'd17;
  localparam [4:0] JOB_Q1 = 5'd18;
  localparam [4:0] JOB_P2 = 5'd19;
  localparam [4:0] JOB_Q2 = 5'd20;
  localparam [4:0] JOB_P = 5'd21;
  localparam [4:0] JOB_Q = 5'd22;
  localparam [4:0] JOB_RELOCK = 5'd23;
  localparam [4:0] JOB_SHORT = 5'd24;

  // Reciprocal of the measured length, zero below 16
  wire [12:0] reciprocal[0:256];
  genvar length;
  generate
    for (length = 0; length <= 256; length = length + 1) begin : g_reciprocal
      if (length < 16) begin : g_none
        assign reciprocal[length] = 13'd0;
      end else begin : g_value
        localparam integer VALUE = (131072 + length) / (2 * length);
        assign reciprocal[length] = VALUE[12:0];
      end
    end
  endgenerate

  // Collect the angles and the unique-word peak
  reg  [       15:0] angle_p1_reg;
  reg  [       15:0] angle_q1_reg;
  reg  [       15:0] angle_p2_reg;
  reg  [       15:0] angle_q2_reg;
  reg  [       15:0] angle_p_reg;
  reg  [  MAG_W-1:0] magnitude_p_reg;
  reg  [  MAG_W-1:0] magnitude_half_reg;
  reg  [LEVEL_W-1:0] level_first_reg;
  reg  [LEVEL_W-1:0] level_second_reg;
  reg  [  MAG_W-1:0] peak_reg;
  reg  [        4:0] peak_index_reg;
  reg  [  MAG_W-1:0] before_reg;
  reg  [  MAG_W-1:0] after_reg;
  reg  [  MAG_W-1:0] previous_reg;

  wire               candidate = s_valid && (s_job <= JOB_LAST_CANDIDATE);
  wire               new_peak = (s_job == 5'd0) || (s_magnitude > peak_reg);
  wire               last = s_valid && (s_job >= JOB_Q);

  always @(posedge clk) begin
    if (candidate) begin
      previous_reg <= s_magnitude;
      if (new_peak) begin
        peak_reg       <= s_magnitude;
        peak_index_reg <= s_job;
        before_reg     <= (s_job == 5'd0) ? {MAG_W{1'b0}} : previous_reg;
        after_reg      <= {MAG_W{1'b0}};
      end else if (s_job == peak_index_reg + 5'd1) begin
        after_reg <= s_magnitude;
      end
    end
    if (s_valid) begin
      case (s_job)
        JOB_P1: begin
          angle_p1_reg       <= s_angle;
          magnitude_half_reg <= s_magnitude;
        end
        JOB_Q1: begin
          angle_q1_reg    <= s_angle;
          level_first_reg <= {1'b0, magnitude_half_reg} + {1'b0, s_magnitude};
        end
        JOB_P2: begin
          angle_p2_reg       <= s_angle;
          magnitude_half_reg <= s_magnitude;
        end
        JOB_Q2: begin
          angle_q2_reg     <= s_angle;
          level_second_reg <= {1'b0, magnitude_half_reg} + {1'b0, s_magnitude};
        end
        JOB_P: begin
          angle_p_reg     <= s_angle;
          magnitude_p_reg <= s_magnitude;
        end
        default: ;
      endcase
    end
  end

  // Pair neighbour, half the peak beyond the window
  wire [MAG_W-1:0] lower_neighbour = (peak_index_reg == 5'd0) ? peak_reg >> 1 : before_reg;
  wire [   MAG_W-1:0] upper_neighbour = (peak_index_reg == JOB_LAST_CANDIDATE) ? peak_reg >> 1 : after_reg;
  wire rising = (upper_neighbour > lower_neighbour);
  wire [MAG_W-1:0] near_neighbour = rising ? upper_neighbour : lower_neighbour;

  // Decide the side against three quarters of the peak at the window ends
  wire [MAG_W-1:0] end_level = (peak_reg >> 1) + (peak_reg >> 2);
  wire [MAG_W-1:0] lower_side = (peak_index_reg == 5'd0) ? end_level : before_reg;
  wire [MAG_W-1:0] upper_side = (peak_index_reg == JOB_LAST_CANDIDATE) ? end_level : after_reg;
  wire later = (upper_side > lower_side);

  // Stage 1, fraction, phase change and level
  reg first_valid_reg;
  reg [2:0] first_context_reg;
  reg first_relock_reg;
  reg first_short_reg;
  reg [15:0] first_fraction_reg;
  reg [15:0] first_change_reg;
  reg [LEVEL_W-1:0] first_level_reg;
  reg [LEVEL_W-1:0] first_level_first_reg;
  reg [LEVEL_W-1:0] first_level_second_reg;
  reg [LEVEL_W-1:0] first_pair_reg;
  reg [4:0] first_index_reg;
  reg first_later_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_valid_reg <= 1'b0;
    end else begin
      first_valid_reg <= last;
    end
  end

  always @(posedge clk) begin
    if (last) begin
      first_context_reg      <= s_context;
      first_relock_reg       <= (s_job == JOB_RELOCK);
      first_short_reg        <= (s_job == JOB_SHORT);
      first_fraction_reg     <= s_angle - angle_p_reg;
      first_change_reg       <= (angle_p2_reg + angle_q2_reg) - (angle_p1_reg + angle_q1_reg);
      first_level_reg        <= {1'b0, magnitude_p_reg} + {1'b0, s_magnitude};
      first_level_first_reg  <= level_first_reg;
      first_level_second_reg <= level_second_reg;
      first_pair_reg         <= {1'b0, peak_reg} + {1'b0, near_neighbour};
      first_index_reg        <= peak_index_reg;
      first_later_reg        <= later;
    end
  end

  // Stage 2, products and offset
  wire [8:0] measured = context_measured[first_context_reg*9+:9];
  wire [7:0] half_first = measured[8:1];
  wire [8:0] half_second = measured - {1'b0, half_first};
  wire acquisition = context_acquisition[first_context_reg];
  wire [4:0] peak_offset = first_index_reg - 5'd8;
  wire signed [15:0] fraction = $signed(first_fraction_reg);

  // Keep an end candidate from stepping outward, because its outer neighbour is a guess
  wire step_up = first_later_reg && (fraction < -16'sd24576) &&
      (first_index_reg != JOB_LAST_CANDIDATE);
  wire step_down = !first_later_reg && (fraction > 16'sd24576) && (first_index_reg != 5'd0);
  wire [4:0] offset = step_up ? peak_offset + 5'd1 : step_down ? peak_offset - 5'd1 : peak_offset;

  reg second_valid_reg;
  reg [2:0] second_context_reg;
  reg second_relock_reg;
  reg second_too_short_reg;
  reg second_acquisition_reg;
  reg second_short_reg;
  reg [15:0] second_fraction_reg;
  reg signed [29:0] second_product_reg;
  reg [LEVEL_W-1:0] second_level_reg;
  reg [24:0] second_need_reg;
  reg [LEVEL_W+7:0] second_pair_first_reg;
  reg [LEVEL_W+8:0] second_pair_second_reg;
  reg [LEVEL_W+5:0] second_need_first_reg;
  reg [LEVEL_W+5:0] second_need_second_reg;
  reg [4:0] second_offset_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      second_valid_reg <= 1'b0;
    end else begin
      second_valid_reg <= first_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (first_valid_reg) begin
      second_context_reg     <= first_context_reg;
      second_relock_reg      <= first_relock_reg;
      second_too_short_reg   <= first_short_reg;
      second_acquisition_reg <= acquisition;
      second_short_reg       <= (measured < 9'd16);
      second_fraction_reg    <= first_fraction_reg;
      second_product_reg     <= $signed(first_change_reg) * $signed({1'b0, reciprocal[measured]});
      second_level_reg       <= first_level_reg;
      second_need_reg        <= measured * cfg_signal_level;
      second_pair_first_reg  <= first_pair_reg * half_first;
      second_pair_second_reg <= first_pair_reg * half_second;
      second_need_first_reg  <= cfg_uw_threshold * first_level_first_reg;
      second_need_second_reg <= cfg_uw_threshold * first_level_second_reg;
      second_offset_reg      <= offset;
    end
  end

  // Stage 3, cause, flags and rounding
  wire signed [29:0] rounded = (second_product_reg + 30'sd2048) >>> 12;
  wire        [15:0] frequency = second_short_reg ? 16'd0 :
                                 (rounded > 30'sd32767) ? 16'h7fff :
                                 (rounded < -30'sd32768) ? 16'h8000 : rounded[15:0];
  wire no_signal = (second_level_reg < {3'd0, second_need_reg});

  // Each half level is doubled because the pair holds two candidates
  wire weak_first = (second_pair_first_reg < {1'b0, second_need_first_reg, 1'b0});
  wire weak_second = (second_pair_second_reg < {2'b0, second_need_second_reg, 1'b0});
  wire outside = second_acquisition_reg && (weak_first || weak_second);

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid <= 1'b0;
    end else begin
      m_valid <= second_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (second_valid_reg) begin
      m_context <= second_context_reg;
      m_outside <= 1'b0;
      m_offset <= 5'd0;
      m_fraction <= 16'd0;
      m_frequency <= 16'd0;
      if (second_relock_reg) begin
        m_cause <= BMCD_CAUSE_RELOCK;
      end else if (second_too_short_reg) begin
        m_cause   <= BMCD_CAUSE_NONE;
        m_outside <= 1'b1;
      end else if (no_signal) begin
        m_cause <= BMCD_CAUSE_NO_SIGNAL;
      end else begin
        m_cause <= BMCD_CAUSE_NONE;
        if (outside) begin
          m_outside <= 1'b1;
        end else begin
          m_offset    <= second_acquisition_reg ? second_offset_reg : 5'd0;
          m_fraction  <= second_fraction_reg;
          m_frequency <= frequency;
        end
      end
    end
  end

endmodule
