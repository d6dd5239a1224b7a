// Monitor result collector

module bmcd_tmon_result #(
    parameter integer CONTEXTS = 8,
    parameter integer MAG_W    = 27
) (
    clk,
    rst_n,
    cfg_signal_level,
    cfg_uw_threshold,
    s_valid,
    s_context,
    s_job,
    s_angle,
    s_magnitude,
    context_measured,
    context_acquisition,
    m_valid,
    m_context,
    m_cause,
    m_outside,
    m_offset,
    m_fraction,
    m_frequency
);

  `include "bmcd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [BMCD_SIGNAL_LEVEL_W-1:0] cfg_signal_level;
  input wire [BMCD_UW_THRESHOLD_W-1:0] cfg_uw_threshold;
  input wire s_valid;
  input wire [BMCD_CONTEXT_W-1:0] s_context;
  input wire [BMCD_JOB_W-1:0] s_job;
  input wire [BMCD_ANGLE_W-1:0] s_angle;
  input wire [MAG_W-1:0] s_magnitude;
  input wire [BMCD_MEASURED_W*CONTEXTS-1:0] context_measured;
  input wire [CONTEXTS-1:0] context_acquisition;
  output reg m_valid;
  output reg [BMCD_CONTEXT_W-1:0] m_context;
  output reg [BMCD_CAUSE_W-1:0] m_cause;
  output reg m_outside;
  output reg [BMCD_OFFSET_W-1:0] m_offset;
  output reg [BMCD_FRACTION_W-1:0] m_fraction;
  output reg [BMCD_MEAS_FREQ_W-1:0] m_frequency;

  localparam integer LEVEL_W = MAG_W + 1;
  localparam integer HALF_W = BMCD_MEASURED_W - 1;
  localparam integer RECIPROCAL_W = 13;
  localparam integer PRODUCT_W = 30;
  localparam integer NEED_W = BMCD_MEASURED_W + BMCD_SIGNAL_LEVEL_W;
  localparam integer MIN_MEASURED = 16;
  localparam integer MAX_MEASURED = 1 << (BMCD_MEASURED_W - 1);
  localparam integer LAST_CANDIDATE = BMCD_UW_CANDIDATES - 1;
  localparam [BMCD_JOB_W-1:0] JOB_LAST_CANDIDATE = LAST_CANDIDATE[BMCD_JOB_W-1:0];
  localparam [BMCD_JOB_W-1:0] JOB_P1 = BMCD_UW_CANDIDATES[BMCD_JOB_W-1:0];
  localparam [BMCD_JOB_W-1:0] JOB_Q1 = JOB_P1 + 1;
  localparam [BMCD_JOB_W-1:0] JOB_P2 = JOB_P1 + 2;
  localparam [BMCD_JOB_W-1:0] JOB_Q2 = JOB_P1 + 3;
  localparam [BMCD_JOB_W-1:0] JOB_P = JOB_P1 + 4;
  localparam [BMCD_JOB_W-1:0] JOB_Q = JOB_P1 + 5;
  localparam [BMCD_JOB_W-1:0] JOB_RELOCK = JOB_P1 + 6;
  localparam [BMCD_JOB_W-1:0] JOB_SHORT = JOB_P1 + 7;

  // Offsets and fractions of the window rule, in whole symbols and 2^-16 symbol
  localparam [BMCD_OFFSET_W-1:0] REACH = BMCD_UW_REACH[BMCD_OFFSET_W-1:0];
  localparam signed [BMCD_OFFSET_W-1:0] WINDOW_HIGH = BMCD_UW_WINDOW[BMCD_OFFSET_W-1:0];
  localparam integer WINDOW_LOW_VALUE = -BMCD_UW_WINDOW;
  localparam signed [BMCD_OFFSET_W-1:0] WINDOW_LOW = WINDOW_LOW_VALUE[BMCD_OFFSET_W-1:0];
  localparam signed [BMCD_FRACTION_W-1:0] STEP_FRACTION = 24576;
  localparam signed [BMCD_FRACTION_W-1:0] EDGE_FRACTION = 16384;

  // Reciprocal of the measured length, zero below 16
  wire [RECIPROCAL_W-1:0] reciprocal[0:MAX_MEASURED];
  genvar length;
  generate
    for (length = 0; length <= MAX_MEASURED; length = length + 1) begin : g_reciprocal
      if (length < MIN_MEASURED) begin : g_none
        assign reciprocal[length] = {RECIPROCAL_W{1'b0}};
      end else begin : g_value
        localparam integer VALUE = (131072 + length) / (2 * length);
        assign reciprocal[length] = VALUE[RECIPROCAL_W-1:0];
      end
    end
  endgenerate

  // Collect the angles and the unique-word peak
  reg  [BMCD_ANGLE_W-1:0] angle_p1_reg;
  reg  [BMCD_ANGLE_W-1:0] angle_q1_reg;
  reg  [BMCD_ANGLE_W-1:0] angle_p2_reg;
  reg  [BMCD_ANGLE_W-1:0] angle_q2_reg;
  reg  [BMCD_ANGLE_W-1:0] angle_p_reg;
  reg  [       MAG_W-1:0] magnitude_p_reg;
  reg  [       MAG_W-1:0] magnitude_half_reg;
  reg  [     LEVEL_W-1:0] level_first_reg;
  reg  [     LEVEL_W-1:0] level_second_reg;
  reg  [       MAG_W-1:0] peak_reg;
  reg  [  BMCD_JOB_W-1:0] peak_index_reg;
  reg  [       MAG_W-1:0] before_reg;
  reg  [       MAG_W-1:0] after_reg;
  reg  [       MAG_W-1:0] previous_reg;

  wire                    candidate = s_valid && (s_job <= JOB_LAST_CANDIDATE);
  wire                    new_peak = (s_job == {BMCD_JOB_W{1'b0}}) || (s_magnitude > peak_reg);
  wire                    last = s_valid && (s_job >= JOB_Q);

  // Candidates beyond the ends count as zero
  always @(posedge clk) begin
    if (candidate) begin
      previous_reg <= s_magnitude;
      if (new_peak) begin
        peak_reg       <= s_magnitude;
        peak_index_reg <= s_job;
        before_reg     <= (s_job == {BMCD_JOB_W{1'b0}}) ? {MAG_W{1'b0}} : previous_reg;
        after_reg      <= {MAG_W{1'b0}};
      end else if (s_job == peak_index_reg + 1'b1) begin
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

  // Pair the peak with its larger neighbour
  wire rising = (after_reg > before_reg);
  wire [MAG_W-1:0] near_neighbour = rising ? after_reg : before_reg;

  // Stage 1, fraction, phase change and level
  reg first_valid_reg;
  reg [BMCD_CONTEXT_W-1:0] first_context_reg;
  reg first_relock_reg;
  reg first_short_reg;
  reg [BMCD_FRACTION_W-1:0] first_fraction_reg;
  reg [BMCD_ANGLE_W-1:0] first_change_reg;
  reg [LEVEL_W-1:0] first_level_reg;
  reg [LEVEL_W-1:0] first_level_first_reg;
  reg [LEVEL_W-1:0] first_level_second_reg;
  reg [LEVEL_W-1:0] first_pair_reg;
  reg [BMCD_JOB_W-1:0] first_index_reg;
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
      first_later_reg        <= rising;
    end
  end

  // Stage 2, products and offset
  wire [BMCD_MEASURED_W-1:0] measured = context_measured[first_context_reg*BMCD_MEASURED_W+:BMCD_MEASURED_W];
  wire [HALF_W-1:0] half_first = measured[BMCD_MEASURED_W-1:1];
  wire [BMCD_MEASURED_W-1:0] half_second = measured - {1'b0, half_first};
  wire acquisition = context_acquisition[first_context_reg];
  wire signed [BMCD_OFFSET_W-1:0] peak_offset = first_index_reg - REACH;
  wire signed [BMCD_FRACTION_W-1:0] fraction = $signed(first_fraction_reg);

  // Step a whole symbol towards the larger neighbour when the fraction lies near half a symbol
  wire step_up = first_later_reg && (fraction < -STEP_FRACTION);
  wire step_down = !first_later_reg && (fraction > STEP_FRACTION);
  wire signed [BMCD_OFFSET_W-1:0] offset = step_up ? peak_offset + 1'b1 :
                                           step_down ? peak_offset - 1'b1 : peak_offset;

  // A timing beyond 8.25 symbols lies outside the window
  wire beyond = (offset > WINDOW_HIGH) || (offset < WINDOW_LOW) ||
                (offset == WINDOW_HIGH && fraction > EDGE_FRACTION) ||
                (offset == WINDOW_LOW && fraction < -EDGE_FRACTION);

  reg second_valid_reg;
  reg [BMCD_CONTEXT_W-1:0] second_context_reg;
  reg second_relock_reg;
  reg second_too_short_reg;
  reg second_acquisition_reg;
  reg second_short_reg;
  reg second_beyond_reg;
  reg [BMCD_FRACTION_W-1:0] second_fraction_reg;
  reg signed [PRODUCT_W-1:0] second_product_reg;
  reg [LEVEL_W-1:0] second_level_reg;
  reg [NEED_W-1:0] second_need_reg;
  reg [LEVEL_W+HALF_W-1:0] second_pair_first_reg;
  reg [LEVEL_W+BMCD_MEASURED_W-1:0] second_pair_second_reg;
  reg [LEVEL_W+BMCD_UW_THRESHOLD_W-1:0] second_need_first_reg;
  reg [LEVEL_W+BMCD_UW_THRESHOLD_W-1:0] second_need_second_reg;
  reg [BMCD_OFFSET_W-1:0] second_offset_reg;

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
      second_short_reg       <= (measured < MIN_MEASURED[BMCD_MEASURED_W-1:0]);
      second_beyond_reg      <= beyond;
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
  wire signed [PRODUCT_W-1:0] rounded = (second_product_reg + 2048) >>> 12;
  wire [BMCD_MEAS_FREQ_W-1:0] frequency = second_short_reg ? {BMCD_MEAS_FREQ_W{1'b0}} :
                                          (rounded > 32767) ? 16'h7fff :
                                          (rounded < -32768) ? 16'h8000 :
                                          rounded[BMCD_MEAS_FREQ_W-1:0];
  wire no_signal = (second_level_reg < {{(LEVEL_W - NEED_W) {1'b0}}, second_need_reg});

  // Each half level is doubled because the pair holds two candidates
  wire weak_first = (second_pair_first_reg < {1'b0, second_need_first_reg, 1'b0});
  wire weak_second = (second_pair_second_reg < {2'b0, second_need_second_reg, 1'b0});
  wire outside = second_acquisition_reg && (weak_first || weak_second || second_beyond_reg);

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
      m_offset <= {BMCD_OFFSET_W{1'b0}};
      m_fraction <= {BMCD_FRACTION_W{1'b0}};
      m_frequency <= {BMCD_MEAS_FREQ_W{1'b0}};
      if (second_relock_reg) begin
        m_cause <= BMCD_CAUSE_RELOCK;
      end else if (second_too_short_reg) begin
        m_cause   <= BMCD_CAUSE_NONE;
        m_outside <= 1'b1;
      end else if (no_signal) begin
        // An acquisition burst without signal may have left the measured region, so flag it too
        m_cause   <= BMCD_CAUSE_NO_SIGNAL;
        m_outside <= second_acquisition_reg;
      end else begin
        m_cause <= BMCD_CAUSE_NONE;
        if (outside) begin
          m_outside <= 1'b1;
        end else begin
          m_offset    <= second_acquisition_reg ? second_offset_reg : {BMCD_OFFSET_W{1'b0}};
          m_fraction  <= second_fraction_reg;
          m_frequency <= frequency;
        end
      end
    end
  end

endmodule
