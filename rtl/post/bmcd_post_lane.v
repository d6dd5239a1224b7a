// Post lane

module bmcd_post_lane #(
    parameter integer LANE = 0
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 71:0] frame_lengths,
    input  wire         unit_start,
    input  wire         unit_buffer,
    input  wire [  7:0] unit_frame,
    input  wire [ 14:0] unit_index,
    input  wire [ 31:0] unit_enable,
    input  wire         frame_relock,
    input  wire         erase_push,
    input  wire [ 69:0] erase_record,
    output wire         erase_idle,
    input  wire [ 15:0] tick_written,
    input  wire [415:0] tick_tag,
    input  wire [ 15:0] tick_saturated,
    input  wire [ 15:0] tick_coef_error,
    output wire         ct_read,
    output wire         ct_buffer,
    output wire [  7:0] ct_address,
    input  wire [ 31:0] ct_data,
    output wire         next_read,
    output wire [  4:0] next_slot,
    input  wire [134:0] next_data,
    input  wire [ 51:0] next_times,
    input  wire [ 31:0] next_pending,
    output wire         next_clear,
    output wire [  4:0] next_clear_slot,
    output wire         flush_done,
    input  wire         phase_turn,
    output wire         phase_request,
    output wire [  4:0] phase_slot,
    input  wire [ 15:0] phase_word,
    output wire         m_valid,
    output wire         m_marker,
    output wire [  5:0] m_slot,
    output wire [ 25:0] m_tag,
    output wire [  1:0] m_rate,
    output wire         m_on_time,
    output wire [ 31:0] m_data,
    output wire         m_saturated,
    output wire         m_coef_error,
    output wire [ 67:0] m_desc
);

  `include "bmcd_defs.vh"
  `include "bmcd_filter_tables.vh"
  `include "bmcd_post_defs.vh"

  wire [INFO_W-1:0] issue_info;
  wire [15:0] issue_phase;
  wire issue_word;
  wire [BMCD_FREQ_W-1:0] issue_freq;
  wire marker_push;
  wire [MARKER_W-1:0] marker_record;
  wire [INFO_W-1:0] rotator_info;
  wire [POST_SAMPLE_W-1:0] rotator_data;
  wire [INFO_W-1:0] hb1_info;
  wire [POST_SAMPLE_W-1:0] hb1_data;
  wire [INFO_W-1:0] hb2_info;
  wire [POST_SAMPLE_W-1:0] hb2_data;
  wire [INFO_W-1:0] rrc_info;
  wire [POST_SAMPLE_W-1:0] rrc_data;

  // Block schedule
  bmcd_post_issue issue (
      .clk            (clk),
      .rst_n          (rst_n),
      .unit_start     (unit_start),
      .unit_buffer    (unit_buffer),
      .unit_frame     (unit_frame),
      .unit_index     (unit_index),
      .unit_enable    (unit_enable),
      .frame_relock   (frame_relock),
      .tick_written   (tick_written),
      .tick_tag       (tick_tag),
      .tick_saturated (tick_saturated),
      .tick_coef_error(tick_coef_error),
      .ct_read        (ct_read),
      .ct_buffer      (ct_buffer),
      .ct_address     (ct_address),
      .next_read      (next_read),
      .next_slot      (next_slot),
      .next_data      (next_data),
      .next_times     (next_times),
      .next_pending   (next_pending),
      .next_clear     (next_clear),
      .next_clear_slot(next_clear_slot),
      .flush_done     (flush_done),
      .phase_turn     (phase_turn),
      .phase_request  (phase_request),
      .phase_slot     (phase_slot),
      .phase_word     (phase_word),
      .beat_info      (issue_info),
      .beat_phase     (issue_phase),
      .beat_word      (issue_word),
      .beat_freq      (issue_freq),
      .marker_push    (marker_push),
      .marker_record  (marker_record)
  );

  // Rotator
  bmcd_post_rotator rotator (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_info    (issue_info),
      .in_data    (ct_data),
      .block_phase(issue_phase),
      .beat_word  (issue_word),
      .block_freq (issue_freq),
      .out_info   (rotator_info),
      .out_data   (rotator_data)
  );

  // Halfbands
  bmcd_post_fir #(
      .FILTER     (0),
      .MIN_RATE   (1),
      .KEEP_MASK  (1),
      .KEEP_OFFSET(POST_HB1_KEEP_OFFSET)
  ) hb1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_info (rotator_info),
      .in_data (rotator_data),
      .out_info(hb1_info),
      .out_data(hb1_data)
  );

  bmcd_post_fir #(
      .FILTER     (1),
      .MIN_RATE   (2),
      .KEEP_MASK  (3),
      .KEEP_OFFSET(POST_HB2_KEEP_OFFSET)
  ) hb2 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_info (hb1_info),
      .in_data (hb1_data),
      .out_info(hb2_info),
      .out_data(hb2_data)
  );

  // Matched filter
  bmcd_post_fir #(
      .FILTER     (2),
      .MIN_RATE   (0),
      .KEEP_MASK  (0),
      .KEEP_OFFSET(0)
  ) rrc (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_info (hb2_info),
      .in_data (hb2_data),
      .out_info(rrc_info),
      .out_data(rrc_data)
  );

  // Tags and output
  bmcd_post_output #(
      .LANE(LANE)
  ) output_stage (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame_lengths(frame_lengths),
      .in_info      (rrc_info),
      .in_data      (rrc_data),
      .marker_push  (marker_push),
      .marker_record(marker_record),
      .erase_push   (erase_push),
      .erase_record (erase_record),
      .erase_idle   (erase_idle),
      .m_valid      (m_valid),
      .m_marker     (m_marker),
      .m_slot       (m_slot),
      .m_tag        (m_tag),
      .m_rate       (m_rate),
      .m_on_time    (m_on_time),
      .m_data       (m_data),
      .m_saturated  (m_saturated),
      .m_coef_error (m_coef_error),
      .m_desc       (m_desc)
  );

endmodule
