// Control registers

module bmcd_csr_settings (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        reg_write,
    input  wire [13:0] word_reg,
    input  wire [31:0] wdata_reg,
    input  wire [63:0] plan_slot_enable,
    input  wire [63:0] plan_slot_enable_early,
    output reg  [ 5:0] cfg_n_ts,
    output reg  [ 9:0] cfg_l_ts,
    output reg         commit_request,
    output reg  [ 1:0] ecc_inject,
    output reg  [31:0] upset_data,
    output reg  [ 6:0] upset_check,
    output reg  [10:0] upset_entry,
    output reg  [15:0] scrub_period,
    output reg  [63:0] force_on,
    output reg  [63:0] force_off,
    output reg  [63:0] slot_enable,
    output reg  [63:0] slot_idle,
    output reg         cfg_dc_enable,
    output reg  [ 4:0] cfg_dc_shift,
    output reg  [15:0] cfg_gain,
    output reg  [ 5:0] cfg_sat_threshold,
    output reg  [ 4:0] cfg_power_window,
    output reg         cfg_power_restart,
    output reg         stat_clear_in_saturated,
    output reg         stat_clear_out_saturated,
    output reg         stat_clear_beam_gaps,
    output reg  [ 4:0] cfg_half_window,
    output reg  [11:0] cfg_llr_scale,
    output reg  [ 7:0] cfg_esn0_threshold,
    output reg  [ 8:0] cfg_soft_sat_threshold,
    output reg  [15:0] cfg_signal_level,
    output reg  [ 5:0] cfg_uw_threshold,
    output reg  [ 7:0] cfg_period_frames
);

  `include "bmcd_defs.vh"

  localparam [4:0] DC_SHIFT_MIN = BMCD_DC_SHIFT_MIN[4:0];

  // Register words
  localparam [13:0] WORD_FRAME_CFG = 14'h002;
  localparam [13:0] WORD_PLAN_COMMIT = 14'h004;
  localparam [13:0] WORD_ECC_INJECT = 14'h00A;
  localparam [13:0] WORD_PLAN_UPSET_DATA = 14'h00B;
  localparam [13:0] WORD_PLAN_UPSET_CHECK = 14'h00C;
  localparam [13:0] WORD_PLAN_UPSET = 14'h00D;
  localparam [13:0] WORD_SCRUB_PERIOD = 14'h020;
  localparam [13:0] WORD_IN_CFG = 14'h040;
  localparam [13:0] WORD_IN_GAIN = 14'h041;
  localparam [13:0] WORD_IN_SAT_THRESHOLD = 14'h042;
  localparam [13:0] WORD_IN_POWER = 14'h043;
  localparam [13:0] WORD_IN_SATURATED = 14'h044;
  localparam [13:0] WORD_OUT_SATURATED = 14'h045;
  localparam [13:0] WORD_BEAM_GAPS = 14'h046;
  localparam [13:0] WORD_FORCE_ON_LOW = 14'h080;
  localparam [13:0] WORD_FORCE_ON_HIGH = 14'h081;
  localparam [13:0] WORD_FORCE_OFF_LOW = 14'h082;
  localparam [13:0] WORD_FORCE_OFF_HIGH = 14'h083;
  localparam [13:0] WORD_DEMOD_CFG = 14'h0C0;
  localparam [13:0] WORD_LLR_SCALE = 14'h0C1;
  localparam [13:0] WORD_ESN0_THRESHOLD = 14'h0C2;
  localparam [13:0] WORD_SOFT_SAT_THRESHOLD = 14'h0C3;
  localparam [13:0] WORD_SIGNAL_LEVEL = 14'h100;
  localparam [13:0] WORD_UW_THRESHOLD = 14'h101;
  localparam [13:0] WORD_PERIOD_FRAMES = 14'h102;

  // Writable registers and one-cycle pulses
  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_n_ts <= 6'd16;
      cfg_l_ts <= 10'd64;
      commit_request <= 1'b0;
      ecc_inject <= 2'd0;
      upset_data <= 32'd0;
      upset_check <= 7'd0;
      upset_entry <= 11'd0;
      scrub_period <= 16'h1000;
      force_on <= 64'd0;
      force_off <= 64'd0;
      cfg_dc_enable <= 1'b1;
      cfg_dc_shift <= DC_SHIFT_MIN;
      cfg_gain <= 16'h1000;
      cfg_sat_threshold <= 6'd8;
      cfg_power_window <= 5'd16;
      cfg_power_restart <= 1'b0;
      stat_clear_in_saturated <= 1'b0;
      stat_clear_out_saturated <= 1'b0;
      stat_clear_beam_gaps <= 1'b0;
      cfg_half_window <= 5'd16;
      cfg_llr_scale <= 12'd1024;
      cfg_esn0_threshold <= 8'd0;
      cfg_soft_sat_threshold <= 9'd256;
      cfg_signal_level <= 16'd64;
      cfg_uw_threshold <= 6'd6;
      cfg_period_frames <= 8'd4;
    end else begin
      commit_request <= reg_write & (word_reg == WORD_PLAN_COMMIT) & wdata_reg[0];
      cfg_power_restart <= reg_write & (word_reg == WORD_IN_POWER) & wdata_reg[8];
      stat_clear_in_saturated <= reg_write & (word_reg == WORD_IN_SATURATED);
      stat_clear_out_saturated <= reg_write & (word_reg == WORD_OUT_SATURATED);
      stat_clear_beam_gaps <= reg_write & (word_reg == WORD_BEAM_GAPS);
      if (reg_write) begin
        case (word_reg)
          WORD_FRAME_CFG: begin
            cfg_n_ts <= wdata_reg[5:0];
            cfg_l_ts <= wdata_reg[25:16];
          end
          WORD_ECC_INJECT: ecc_inject <= wdata_reg[1:0];
          WORD_PLAN_UPSET_DATA: upset_data <= wdata_reg;
          WORD_PLAN_UPSET_CHECK: upset_check <= wdata_reg[6:0];
          WORD_PLAN_UPSET: upset_entry <= wdata_reg[10:0];
          WORD_SCRUB_PERIOD: scrub_period <= wdata_reg[15:0];
          WORD_IN_CFG: begin
            cfg_dc_enable <= wdata_reg[0];
            cfg_dc_shift  <= wdata_reg[12:8];
          end
          WORD_IN_GAIN: cfg_gain <= wdata_reg[15:0];
          WORD_IN_SAT_THRESHOLD: cfg_sat_threshold <= wdata_reg[5:0];
          WORD_IN_POWER: cfg_power_window <= wdata_reg[4:0];
          WORD_FORCE_ON_LOW: force_on[31:0] <= wdata_reg;
          WORD_FORCE_ON_HIGH: force_on[63:32] <= wdata_reg;
          WORD_FORCE_OFF_LOW: force_off[31:0] <= wdata_reg;
          WORD_FORCE_OFF_HIGH: force_off[63:32] <= wdata_reg;
          WORD_DEMOD_CFG: cfg_half_window <= wdata_reg[4:0];
          WORD_LLR_SCALE: cfg_llr_scale <= wdata_reg[11:0];
          WORD_ESN0_THRESHOLD: cfg_esn0_threshold <= wdata_reg[7:0];
          WORD_SOFT_SAT_THRESHOLD: cfg_soft_sat_threshold <= wdata_reg[8:0];
          WORD_SIGNAL_LEVEL: cfg_signal_level <= wdata_reg[15:0];
          WORD_UW_THRESHOLD: cfg_uw_threshold <= wdata_reg[5:0];
          WORD_PERIOD_FRAMES: cfg_period_frames <= wdata_reg[7:0];
          default: begin
          end
        endcase
      end
    end
  end

  // Slot-enable vector, and the slots idle in the coming unit
  // Force off is left out of the idle vector, because a slot released
  // during a unit is processed with that unit's samples.
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_enable <= 64'd0;
      slot_idle   <= {64{1'b1}};
    end else begin
      slot_enable <= (plan_slot_enable | force_on) & ~force_off;
      slot_idle   <= ~(plan_slot_enable_early | force_on);
    end
  end

endmodule
