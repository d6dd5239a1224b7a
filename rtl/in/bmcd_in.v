// Beam input conditioning

module bmcd_in (
    input wire clk,
    input wire rst_n,

    input wire        s_beam_tvalid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [31:0] s_beam_tdata,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire        tick_last,
    input wire [25:0] tick_tag,

    input wire        cfg_dc_enable,
    input wire [ 4:0] cfg_dc_shift,
    input wire [15:0] cfg_gain,
    input wire [ 5:0] cfg_sat_threshold,
    input wire [ 4:0] cfg_power_window,
    input wire        cfg_power_restart,

    input wire stat_clear_in_saturated,
    input wire stat_clear_out_saturated,
    input wire stat_clear_beam_gaps,

    output wire [31:0] stat_in_saturated,
    output wire [31:0] stat_out_saturated,
    output wire [31:0] stat_beam_gaps,
    output wire [22:0] stat_power,
    output wire [22:0] stat_peak,
    output wire        stat_power_update,

    output wire        m_valid,
    output wire [23:0] m_data,
    output wire        m_tick_last,
    output wire [25:0] m_tick_tag,
    output wire        m_tick_saturated
);

  `include "bmcd_defs.vh"

  localparam integer DC_W = 34;
  localparam integer ERROR_W = 35;
  localparam integer DC_FRAC_W = 24;
  localparam integer LEVEL_W = 16;
  localparam integer LEVEL_SHIFT = 20;
  localparam integer PRODUCT_W = 32;
  localparam integer PRODUCT_SHIFT = 14;
  localparam integer ROUND_W = 19;
  localparam integer SAT_COUNT_W = 6;
  localparam [4:0] DC_SHIFT_MIN = BMCD_DC_SHIFT_MIN[4:0];
  localparam [4:0] DC_SHIFT_MAX = BMCD_DC_SHIFT_MAX[4:0];
  localparam signed [BMCD_ADC_W-1:0] ADC_MIN = -(1 <<< (BMCD_ADC_W - 1));
  localparam signed [BMCD_ADC_W-1:0] ADC_MAX = (1 <<< (BMCD_ADC_W - 1)) - 1;
  localparam signed [ROUND_W-1:0] OUT_MAX = (1 <<< (BMCD_IN_W - 1)) - 1;
  localparam signed [ROUND_W-1:0] OUT_MIN = -((1 <<< (BMCD_IN_W - 1)) - 1);

  // Beam start
  // A cycle without tvalid only counts as a zero sample once the beam has
  // started, so the idle time between reset and the first sample is not a gap.
  reg  beam_started_reg;
  wire sample_present = s_beam_tvalid | beam_started_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beam_started_reg <= 1'b0;
    end else if (s_beam_tvalid) begin
      beam_started_reg <= 1'b1;
    end
  end

  // Capture stage
  wire signed [BMCD_ADC_W-1:0] beam_i = s_beam_tdata[BMCD_ADC_W-1:0];
  wire signed [BMCD_ADC_W-1:0] beam_q = s_beam_tdata[16+BMCD_ADC_W-1:16];
  wire beam_saturated = (beam_i == ADC_MIN) || (beam_i == ADC_MAX) ||
                        (beam_q == ADC_MIN) || (beam_q == ADC_MAX);

  reg capture_valid_reg;
  reg signed [BMCD_ADC_W-1:0] capture_i_reg;
  reg signed [BMCD_ADC_W-1:0] capture_q_reg;
  reg capture_saturated_reg;
  reg capture_gap_reg;
  reg capture_tick_reg;
  reg [BMCD_TAG_W-1:0] tag_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      capture_valid_reg <= 1'b0;
      capture_i_reg <= {BMCD_ADC_W{1'b0}};
      capture_q_reg <= {BMCD_ADC_W{1'b0}};
      capture_saturated_reg <= 1'b0;
      capture_gap_reg <= 1'b0;
      capture_tick_reg <= 1'b0;
    end else begin
      capture_valid_reg <= sample_present;
      capture_i_reg <= s_beam_tvalid ? beam_i : {BMCD_ADC_W{1'b0}};
      capture_q_reg <= s_beam_tvalid ? beam_q : {BMCD_ADC_W{1'b0}};
      capture_saturated_reg <= s_beam_tvalid & beam_saturated;
      capture_gap_reg <= beam_started_reg & ~s_beam_tvalid;
      capture_tick_reg <= sample_present & tick_last;
    end
  end

  // Ticks are far more than the pipeline depth apart, so one held copy of
  // the tag is enough to carry it to the output.
  always @(posedge clk) begin
    if (!rst_n) begin
      tag_hold_reg <= {BMCD_TAG_W{1'b0}};
    end else if (sample_present && tick_last) begin
      tag_hold_reg <= tick_tag;
    end
  end

  // Config copies
  reg [4:0] dc_shift_reg;
  reg [15:0] gain_reg;
  reg dc_enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dc_shift_reg <= DC_SHIFT_MIN;
      gain_reg <= 16'd0;
      dc_enable_reg <= 1'b0;
    end else begin
      if (cfg_dc_shift < DC_SHIFT_MIN) begin
        dc_shift_reg <= DC_SHIFT_MIN;
      end else if (cfg_dc_shift > DC_SHIFT_MAX) begin
        dc_shift_reg <= DC_SHIFT_MAX;
      end else begin
        dc_shift_reg <= cfg_dc_shift;
      end
      gain_reg <= cfg_gain;
      dc_enable_reg <= cfg_dc_enable;
    end
  end

  // DC loop stage
  // The estimate carries 24 fraction bits because the floored step leaves
  // a bias of 2^(k-25) ADC steps, which must stay small at a shift of 20.
  reg signed [DC_W-1:0] dc_i_reg;
  reg signed [DC_W-1:0] dc_q_reg;
  reg signed [ERROR_W-1:0] error_i_reg;
  reg signed [ERROR_W-1:0] error_q_reg;
  reg dc_valid_reg;
  reg dc_tick_reg;

  wire signed [ERROR_W-1:0] scaled_i = {
    capture_i_reg[BMCD_ADC_W-1], capture_i_reg, {DC_FRAC_W{1'b0}}
  };
  wire signed [ERROR_W-1:0] scaled_q = {
    capture_q_reg[BMCD_ADC_W-1], capture_q_reg, {DC_FRAC_W{1'b0}}
  };
  wire signed [ERROR_W-1:0] error_i = scaled_i - {dc_i_reg[DC_W-1], dc_i_reg};
  wire signed [ERROR_W-1:0] error_q = scaled_q - {dc_q_reg[DC_W-1], dc_q_reg};
  wire signed [ERROR_W-1:0] step_i = error_i >>> dc_shift_reg;
  wire signed [ERROR_W-1:0] step_q = error_q >>> dc_shift_reg;
  // Sums are one bit wider than the estimate they update
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ERROR_W-1:0] dc_i_next = {dc_i_reg[DC_W-1], dc_i_reg} + step_i;
  wire signed [ERROR_W-1:0] dc_q_next = {dc_q_reg[DC_W-1], dc_q_reg} + step_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // The estimate stays between the extreme scaled inputs, so dropping the
  // top bit of the 25-bit sum never loses information.
  always @(posedge clk) begin
    if (!rst_n) begin
      dc_i_reg <= {DC_W{1'b0}};
      dc_q_reg <= {DC_W{1'b0}};
    end else if (!dc_enable_reg) begin
      dc_i_reg <= {DC_W{1'b0}};
      dc_q_reg <= {DC_W{1'b0}};
    end else if (capture_valid_reg) begin
      dc_i_reg <= dc_i_next[DC_W-1:0];
      dc_q_reg <= dc_q_next[DC_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      dc_valid_reg <= 1'b0;
      dc_tick_reg  <= 1'b0;
      error_i_reg  <= {ERROR_W{1'b0}};
      error_q_reg  <= {ERROR_W{1'b0}};
    end else begin
      dc_valid_reg <= capture_valid_reg;
      dc_tick_reg  <= capture_tick_reg;
      error_i_reg  <= error_i;
      error_q_reg  <= error_q;
    end
  end

  // Saturation window
  reg [BMCD_TICK_CYCLES-1:0] sat_window_reg;
  reg [SAT_COUNT_W-1:0] sat_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sat_window_reg <= {BMCD_TICK_CYCLES{1'b0}};
      sat_count_reg  <= {SAT_COUNT_W{1'b0}};
    end else if (capture_valid_reg) begin
      sat_window_reg <= {sat_window_reg[BMCD_TICK_CYCLES-2:0], capture_saturated_reg};
      sat_count_reg <= sat_count_reg + {{(SAT_COUNT_W - 1) {1'b0}}, capture_saturated_reg} -
                       {{(SAT_COUNT_W - 1) {1'b0}}, sat_window_reg[BMCD_TICK_CYCLES-1]};
    end
  end

  // Level stage
  reg signed [LEVEL_W-1:0] level_i_reg;
  reg signed [LEVEL_W-1:0] level_q_reg;
  reg level_valid_reg;
  reg level_tick_reg;
  reg level_mark_reg;

  // Top bits of the rounded level are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ERROR_W-1:0] level_round_i = (error_i_reg + (1 <<< (LEVEL_SHIFT - 1))) >>> LEVEL_SHIFT;
  wire signed [ERROR_W-1:0] level_round_q = (error_q_reg + (1 <<< (LEVEL_SHIFT - 1))) >>> LEVEL_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      level_valid_reg <= 1'b0;
      level_tick_reg <= 1'b0;
      level_mark_reg <= 1'b0;
      level_i_reg <= {LEVEL_W{1'b0}};
      level_q_reg <= {LEVEL_W{1'b0}};
    end else begin
      level_valid_reg <= dc_valid_reg;
      level_tick_reg <= dc_tick_reg;
      level_mark_reg <= sat_count_reg > cfg_sat_threshold;
      level_i_reg <= level_round_i[LEVEL_W-1:0];
      level_q_reg <= level_round_q[LEVEL_W-1:0];
    end
  end

  // Gain multiply stage
  reg signed [PRODUCT_W-1:0] product_i_reg;
  reg signed [PRODUCT_W-1:0] product_q_reg;
  reg product_valid_reg;
  reg product_tick_reg;
  reg product_mark_reg;

  wire signed [16:0] gain_signed = {1'b0, gain_reg};
  // Products fit 32 bits because the level stays below 2^14
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [LEVEL_W+16:0] product_i = level_i_reg * gain_signed;
  wire signed [LEVEL_W+16:0] product_q = level_q_reg * gain_signed;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      product_valid_reg <= 1'b0;
      product_tick_reg <= 1'b0;
      product_mark_reg <= 1'b0;
      product_i_reg <= {PRODUCT_W{1'b0}};
      product_q_reg <= {PRODUCT_W{1'b0}};
    end else begin
      product_valid_reg <= level_valid_reg;
      product_tick_reg <= level_tick_reg;
      product_mark_reg <= level_mark_reg;
      product_i_reg <= product_i[PRODUCT_W-1:0];
      product_q_reg <= product_q[PRODUCT_W-1:0];
    end
  end

  // Round and clamp stage
  // Rounded products fit 19 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PRODUCT_W-1:0] out_round_i = (product_i_reg + (1 <<< (PRODUCT_SHIFT - 1))) >>> PRODUCT_SHIFT;
  wire signed [PRODUCT_W-1:0] out_round_q = (product_q_reg + (1 <<< (PRODUCT_SHIFT - 1))) >>> PRODUCT_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [ROUND_W-1:0] out_wide_i = out_round_i[ROUND_W-1:0];
  wire signed [ROUND_W-1:0] out_wide_q = out_round_q[ROUND_W-1:0];
  wire clamp_high_i = out_wide_i > OUT_MAX;
  wire clamp_low_i = out_wide_i < OUT_MIN;
  wire clamp_high_q = out_wide_q > OUT_MAX;
  wire clamp_low_q = out_wide_q < OUT_MIN;

  reg [BMCD_IN_W-1:0] out_i;
  reg [BMCD_IN_W-1:0] out_q;

  always @(*) begin
    if (clamp_high_i) begin
      out_i = OUT_MAX[BMCD_IN_W-1:0];
    end else if (clamp_low_i) begin
      out_i = OUT_MIN[BMCD_IN_W-1:0];
    end else begin
      out_i = out_wide_i[BMCD_IN_W-1:0];
    end
    if (clamp_high_q) begin
      out_q = OUT_MAX[BMCD_IN_W-1:0];
    end else if (clamp_low_q) begin
      out_q = OUT_MIN[BMCD_IN_W-1:0];
    end else begin
      out_q = out_wide_q[BMCD_IN_W-1:0];
    end
  end

  reg m_valid_reg;
  reg [2*BMCD_IN_W-1:0] m_data_reg;
  reg m_tick_last_reg;
  reg [BMCD_TAG_W-1:0] m_tick_tag_reg;
  reg m_tick_saturated_reg;
  reg out_clamped_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid_reg <= 1'b0;
      m_data_reg <= {2 * BMCD_IN_W{1'b0}};
      m_tick_last_reg <= 1'b0;
      m_tick_saturated_reg <= 1'b0;
      out_clamped_reg <= 1'b0;
    end else begin
      m_valid_reg <= product_valid_reg;
      m_data_reg <= {out_q, out_i};
      m_tick_last_reg <= product_tick_reg;
      m_tick_saturated_reg <= product_tick_reg & product_mark_reg;
      out_clamped_reg <= product_valid_reg &
                         (clamp_high_i | clamp_low_i | clamp_high_q | clamp_low_q);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_tick_tag_reg <= {BMCD_TAG_W{1'b0}};
    end else if (product_tick_reg) begin
      m_tick_tag_reg <= tag_hold_reg;
    end
  end

  assign m_valid = m_valid_reg;
  assign m_data = m_data_reg;
  assign m_tick_last = m_tick_last_reg;
  assign m_tick_tag = m_tick_tag_reg;
  assign m_tick_saturated = m_tick_saturated_reg;

  // Event counters
  bmcd_in_counter in_saturated_counter (
      .clk      (clk),
      .rst_n    (rst_n),
      .increment(capture_saturated_reg),
      .clear    (stat_clear_in_saturated),
      .count    (stat_in_saturated)
  );

  bmcd_in_counter out_saturated_counter (
      .clk      (clk),
      .rst_n    (rst_n),
      .increment(out_clamped_reg),
      .clear    (stat_clear_out_saturated),
      .count    (stat_out_saturated)
  );

  bmcd_in_counter beam_gap_counter (
      .clk      (clk),
      .rst_n    (rst_n),
      .increment(capture_gap_reg),
      .clear    (stat_clear_beam_gaps),
      .count    (stat_beam_gaps)
  );

  // Power and peak
  bmcd_in_power power_window (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(m_valid_reg),
      .s_data (m_data_reg),
      .window (cfg_power_window),
      .restart(cfg_power_restart),
      .power  (stat_power),
      .peak   (stat_peak),
      .update (stat_power_update)
  );

endmodule
