// Slot processing

module bmcd_post #(
    parameter integer MARKER_LEAD_DATA = 8,
    parameter integer BUILD_A          = 0
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        s_valid,
    input  wire        s_first,
    input  wire [ 5:0] s_bin_a,
    input  wire [35:0] s_data_a,
    input  wire [ 5:0] s_bin_b,
    input  wire [35:0] s_data_b,
    input  wire [25:0] s_tag,
    input  wire        s_saturated,
    input  wire        s_coef_error,
    input  wire        s_hold_a,
    input  wire        s_hold_b,
    input  wire        desc_valid,
    input  wire [67:0] desc,
    input  wire        frame_relock,
    input  wire [63:0] slot_enable,
    input  wire [71:0] frame_lengths,
    output wire        term_req,
    output wire [11:0] term_index,
    input  wire [15:0] term_freq,
    input  wire        term_error,
    output wire        phase_req,
    output wire [ 5:0] phase_slot,
    input  wire [15:0] phase_word,
    output wire        m0_valid,
    output wire        m0_marker,
    output wire [ 5:0] m0_slot,
    output wire [25:0] m0_tag,
    output wire [ 1:0] m0_rate,
    output wire        m0_on_time,
    output wire [31:0] m0_data,
    output wire        m0_saturated,
    output wire        m0_coef_error,
    output wire [67:0] m0_desc,
    output wire        m1_valid,
    output wire        m1_marker,
    output wire [ 5:0] m1_slot,
    output wire [25:0] m1_tag,
    output wire [ 1:0] m1_rate,
    output wire        m1_on_time,
    output wire [31:0] m1_data,
    output wire        m1_saturated,
    output wire        m1_coef_error,
    output wire [67:0] m1_desc
);

  `include "bmcd_defs.vh"
  `include "bmcd_filter_tables.vh"
  `include "bmcd_post_defs.vh"

  wire unit_start;
  wire unit_buffer;
  wire [BMCD_FRAME_W-1:0] unit_frame;
  wire [POST_UNIT_W-1:0] unit_index;
  wire [15:0] tick_written;
  wire [16*BMCD_TAG_W-1:0] tick_tag;
  wire [15:0] tick_saturated;
  wire [15:0] tick_coef_error;
  wire [1:0] ct_read;
  wire [1:0] ct_buffer;
  wire [15:0] ct_address;
  wire [63:0] ct_data;
  wire [1:0] next_read;
  wire [9:0] next_slot;
  wire [2*NEXT_W-1:0] next_data;
  wire [2*TIMES_W-1:0] next_times;
  wire [63:0] next_pending;
  wire [1:0] next_clear;
  wire [9:0] next_clear_slot;
  wire [1:0] flush_done;
  wire [1:0] phase_request;
  wire [9:0] lane_phase_slot;
  reg phase_turn_reg;
  wire [1:0] erase_push;
  wire [69:0] erase_record;
  wire [1:0] erase_idle;

  // Corner turn
  bmcd_post_corner_turn corner_turn (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_valid        (s_valid),
      .s_first        (s_first),
      .s_bin_a        (s_bin_a),
      .s_data_a       (s_data_a),
      .s_bin_b        (s_bin_b),
      .s_data_b       (s_data_b),
      .s_tag          (s_tag),
      .s_saturated    (s_saturated),
      .s_coef_error   (s_coef_error),
      .s_hold_a       (s_hold_a),
      .s_hold_b       (s_hold_b),
      .unit_start     (unit_start),
      .unit_buffer    (unit_buffer),
      .unit_frame     (unit_frame),
      .unit_index     (unit_index),
      .tick_written   (tick_written),
      .tick_tag       (tick_tag),
      .tick_saturated (tick_saturated),
      .tick_coef_error(tick_coef_error),
      .lane0_read     (ct_read[0]),
      .lane0_buffer   (ct_buffer[0]),
      .lane0_address  (ct_address[7:0]),
      .lane0_data     (ct_data[31:0]),
      .lane1_read     (ct_read[1]),
      .lane1_buffer   (ct_buffer[1]),
      .lane1_address  (ct_address[15:8]),
      .lane1_data     (ct_data[63:32])
  );

  // Descriptors and frequency words
  bmcd_post_intake #(
      .MARKER_LEAD_DATA(MARKER_LEAD_DATA),
      .BUILD_A         (BUILD_A)
  ) intake (
      .clk              (clk),
      .rst_n            (rst_n),
      .frame_lengths    (frame_lengths),
      .desc_valid       (desc_valid),
      .desc             (desc),
      .frame_relock     (frame_relock),
      .unit_start       (unit_start),
      .unit_frame       (unit_frame),
      .unit_index       (unit_index),
      .slot_enable      (slot_enable),
      .term_req         (term_req),
      .term_index       (term_index),
      .term_freq        (term_freq),
      .term_error       (term_error),
      .lane0_read       (next_read[0]),
      .lane0_slot       (next_slot[4:0]),
      .lane0_data       (next_data[0+:NEXT_W]),
      .lane0_times      (next_times[0+:TIMES_W]),
      .lane0_pending    (next_pending[31:0]),
      .lane0_clear      (next_clear[0]),
      .lane0_clear_slot (next_clear_slot[4:0]),
      .lane0_flush_done (flush_done[0]),
      .lane1_read       (next_read[1]),
      .lane1_slot       (next_slot[9:5]),
      .lane1_data       (next_data[NEXT_W+:NEXT_W]),
      .lane1_times      (next_times[TIMES_W+:TIMES_W]),
      .lane1_pending    (next_pending[63:32]),
      .lane1_clear      (next_clear[1]),
      .lane1_clear_slot (next_clear_slot[9:5]),
      .lane1_flush_done (flush_done[1]),
      .lane0_queue_empty(erase_idle[0]),
      .lane1_queue_empty(erase_idle[1]),
      .lane0_erase      (erase_push[0]),
      .lane1_erase      (erase_push[1]),
      .erase_record     (erase_record)
  );

  // Phase lookups alternate between the lanes
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_turn_reg <= 1'b0;
    end else begin
      phase_turn_reg <= ~phase_turn_reg;
    end
  end

  assign phase_req = |phase_request;
  assign phase_slot = phase_request[1] ? {1'b1, lane_phase_slot[9:5]} : {1'b0, lane_phase_slot[4:0]};

  // Lanes
  bmcd_post_lane #(
      .LANE(0)
  ) lane0 (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_lengths  (frame_lengths),
      .unit_start     (unit_start),
      .unit_buffer    (unit_buffer),
      .unit_frame     (unit_frame),
      .unit_index     (unit_index),
      .unit_enable    (slot_enable[31:0]),
      .frame_relock   (frame_relock),
      .erase_push     (erase_push[0]),
      .erase_record   (erase_record),
      .erase_idle     (erase_idle[0]),
      .tick_written   (tick_written),
      .tick_tag       (tick_tag),
      .tick_saturated (tick_saturated),
      .tick_coef_error(tick_coef_error),
      .ct_read        (ct_read[0]),
      .ct_buffer      (ct_buffer[0]),
      .ct_address     (ct_address[7:0]),
      .ct_data        (ct_data[31:0]),
      .next_read      (next_read[0]),
      .next_slot      (next_slot[4:0]),
      .next_data      (next_data[0+:NEXT_W]),
      .next_times     (next_times[0+:TIMES_W]),
      .next_pending   (next_pending[31:0]),
      .next_clear     (next_clear[0]),
      .next_clear_slot(next_clear_slot[4:0]),
      .flush_done     (flush_done[0]),
      .phase_turn     (~phase_turn_reg),
      .phase_request  (phase_request[0]),
      .phase_slot     (lane_phase_slot[4:0]),
      .phase_word     (phase_word),
      .m_valid        (m0_valid),
      .m_marker       (m0_marker),
      .m_slot         (m0_slot),
      .m_tag          (m0_tag),
      .m_rate         (m0_rate),
      .m_on_time      (m0_on_time),
      .m_data         (m0_data),
      .m_saturated    (m0_saturated),
      .m_coef_error   (m0_coef_error),
      .m_desc         (m0_desc)
  );

  bmcd_post_lane #(
      .LANE(1)
  ) lane1 (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_lengths  (frame_lengths),
      .unit_start     (unit_start),
      .unit_buffer    (unit_buffer),
      .unit_frame     (unit_frame),
      .unit_index     (unit_index),
      .unit_enable    (slot_enable[63:32]),
      .frame_relock   (frame_relock),
      .erase_push     (erase_push[1]),
      .erase_record   (erase_record),
      .erase_idle     (erase_idle[1]),
      .tick_written   (tick_written),
      .tick_tag       (tick_tag),
      .tick_saturated (tick_saturated),
      .tick_coef_error(tick_coef_error),
      .ct_read        (ct_read[1]),
      .ct_buffer      (ct_buffer[1]),
      .ct_address     (ct_address[15:8]),
      .ct_data        (ct_data[63:32]),
      .next_read      (next_read[1]),
      .next_slot      (next_slot[9:5]),
      .next_data      (next_data[NEXT_W+:NEXT_W]),
      .next_times     (next_times[TIMES_W+:TIMES_W]),
      .next_pending   (next_pending[63:32]),
      .next_clear     (next_clear[1]),
      .next_clear_slot(next_clear_slot[9:5]),
      .flush_done     (flush_done[1]),
      .phase_turn     (phase_turn_reg),
      .phase_request  (phase_request[1]),
      .phase_slot     (lane_phase_slot[9:5]),
      .phase_word     (phase_word),
      .m_valid        (m1_valid),
      .m_marker       (m1_marker),
      .m_slot         (m1_slot),
      .m_tag          (m1_tag),
      .m_rate         (m1_rate),
      .m_on_time      (m1_on_time),
      .m_data         (m1_data),
      .m_saturated    (m1_saturated),
      .m_coef_error   (m1_coef_error),
      .m_desc         (m1_desc)
  );

endmodule
