// Test plan cover points

module bmcd_cover_points (
    input logic        clk,
    input logic        rst_n,
    input logic        s_beam_tvalid,
    input logic        frame_strobe,
    input logic        s_apb_psel,
    input logic        m_soft_tvalid,
    input logic        m_soft_tready,
    input logic        m_soft_tlast,
    input logic        m_report_tvalid,
    input logic        m_report_tready,
    input logic        m_report_tlast,
    input logic [63:0] slot_enable,
    input logic        desc_valid,
    input logic [67:0] desc,
    input logic [ 5:0] cfg_n_ts,
    input logic [ 9:0] cfg_l_ts,
    input logic        event_commit_done,
    input logic        event_commit_rejected,
    input logic        event_early,
    input logic        event_late,
    input logic        event_missing,
    input logic        issue_error,
    input logic        frame_start,
    input logic        demod0_valid,
    input logic        demod0_coef_error,
    input logic        demod1_valid,
    input logic        demod1_coef_error,
    input logic        meas_valid,
    input logic [ 1:0] meas_type,
    input logic [ 2:0] meas_cause,
    input logic        meas_outside,
    input logic [31:0] stat_soft_overflow,
    input logic [31:0] stat_soft_no_signal,
    input logic [31:0] stat_soft_saturation,
    input logic [31:0] stat_soft_plan_error,
    input logic [31:0] stat_soft_relock,
    input logic        stat_soft_drop_event,
    input logic        stat_rpt_drop_event
);

  `include "bmcd_defs.vh"

  wire [1:0] desc_type = desc[BMCD_DESC_TYPE_LSB+:BMCD_TYPE_W];
  wire [1:0] desc_rate = desc[BMCD_DESC_RATE_LSB+:BMCD_RATE_W];
  wire [8:0] desc_length = desc[BMCD_DESC_LEN_LSB+:BMCD_LEN_W];
  wire [5:0] desc_slot = desc[BMCD_DESC_SLOT_LSB+:BMCD_SLOT_W];
  wire [4:0] desc_ts = desc[BMCD_DESC_TS_LSB+:BMCD_TS_W];
  wire [11:0] ts_capacity = 12'(cfg_l_ts) << (2 - desc_rate);
  wire last_ts = desc_ts == 5'(cfg_n_ts - 1);

  logic [63:0] seen_reg;
  logic [1:0] rate_reg[64];
  logic [4:0] ts_reg[64];
  logic [3:0] frames_since_commit_reg;

  // Remember the last burst issued in every slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_reg <= '0;
    end else if (desc_valid && desc_type != BMCD_TYPE_EMPTY) begin
      seen_reg[desc_slot] <= 1'b1;
      rate_reg[desc_slot] <= desc_rate;
      ts_reg[desc_slot]   <= desc_ts;
    end
  end

  // Count frame starts between commits
  always_ff @(posedge clk) begin
    if (!rst_n) frames_since_commit_reg <= 4'd15;
    else if (event_commit_done) frames_since_commit_reg <= 4'd0;
    else if (frame_start && frames_since_commit_reg != 4'd15)
      frames_since_commit_reg <= frames_since_commit_reg + 4'd1;
  end

  // Use cases
  full_load_all_slots_enabled :
  cover property (@(posedge clk) disable iff (!rst_n) &slot_enable);
  record_delivered :
  cover property (@(posedge clk) disable iff (!rst_n) m_soft_tvalid && m_soft_tready && m_soft_tlast);
  sync_burst_measured :
  cover property (@(posedge clk) disable iff (!rst_n)
      meas_valid && meas_type == BMCD_TYPE_SYNC && meas_cause == BMCD_CAUSE_NONE);
  acquisition_inside_window :
  cover property (@(posedge clk) disable iff (!rst_n)
      meas_valid && meas_type == BMCD_TYPE_ACQ && meas_cause == BMCD_CAUSE_NONE && !meas_outside);
  acquisition_outside_window :
  cover property (@(posedge clk) disable iff (!rst_n)
      meas_valid && meas_type == BMCD_TYPE_ACQ && meas_outside);
  timing_report_delivered :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_report_tvalid && m_report_tready && m_report_tlast);
  commit_in_consecutive_frames :
  cover property (@(posedge clk) disable iff (!rst_n)
      event_commit_done && frames_since_commit_reg == 4'd1);
  saturation_erasure :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(|stat_soft_saturation));
  no_signal_erasure :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(|stat_soft_no_signal));
  overflow_erasure :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(|stat_soft_overflow));
  soft_record_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) stat_soft_drop_event);

  // Invariants
  plan_swap_at_frame_start :
  cover property (@(posedge clk) disable iff (!rst_n) event_commit_done);
  sync_burst_missed_no_signal :
  cover property (@(posedge clk) disable iff (!rst_n)
      meas_valid && meas_type == BMCD_TYPE_SYNC && meas_cause == BMCD_CAUSE_NO_SIGNAL);
  sync_burst_missed_no_monitor :
  cover property (@(posedge clk) disable iff (!rst_n)
      meas_valid && meas_type == BMCD_TYPE_SYNC && meas_cause == BMCD_CAUSE_NO_MONITOR);

  // Corner cases
  rate_change_across_frame_edge :
  cover property (@(posedge clk) disable iff (!rst_n)
      desc_valid && desc_type != BMCD_TYPE_EMPTY && desc_ts == 5'd0 && seen_reg[desc_slot] &&
      ts_reg[desc_slot] == 5'(cfg_n_ts - 1) && rate_reg[desc_slot] != desc_rate);
  burst_ends_on_last_symbol :
  cover property (@(posedge clk) disable iff (!rst_n)
      desc_valid && desc_type == BMCD_TYPE_DATA && last_ts && 12'(desc_length) == ts_capacity);
  acquisition_with_monitors_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      meas_valid && meas_type == BMCD_TYPE_ACQ && meas_cause == BMCD_CAUSE_NO_MONITOR);
  coefficient_error_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
      (demod0_valid && demod0_coef_error) || (demod1_valid && demod1_coef_error));
  reset_in_traffic :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(|slot_enable));
  access_after_reset :
  cover property (@(posedge clk) rst_n && $past(!rst_n) && s_apb_psel);
  beam_and_strobe_after_reset :
  cover property (@(posedge clk) rst_n && $past(!rst_n) && s_beam_tvalid && frame_strobe);

  // Errors
  strobe_early :
  cover property (@(posedge clk) disable iff (!rst_n) event_early);
  strobe_late :
  cover property (@(posedge clk) disable iff (!rst_n) event_late);
  strobe_missing :
  cover property (@(posedge clk) disable iff (!rst_n) event_missing);
  commit_rejected :
  cover property (@(posedge clk) disable iff (!rst_n) event_commit_rejected);
  plan_error_on_issue :
  cover property (@(posedge clk) disable iff (!rst_n) issue_error);
  plan_error_erasure :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(|stat_soft_plan_error));
  relock_erasure :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(|stat_soft_relock));
  report_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) stat_rpt_drop_event);

endmodule

bind bmcd_top bmcd_cover_points cover_points (.*);
