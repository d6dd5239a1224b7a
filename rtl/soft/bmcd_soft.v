// Soft-burst packer

module bmcd_soft #(
    parameter integer LANE_BIT = 5,
    parameter integer DESC_W   = 68
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              s0_valid,
    input  wire [       1:0] s0_kind,
    input  wire [       5:0] s0_slot,
    input  wire [       1:0] s0_modulation,
    input  wire [      31:0] s0_current,
    input  wire [      31:0] s0_previous,
    input  wire [       2:0] s0_decision,
    input  wire              s0_last,
    input  wire [DESC_W-1:0] s0_desc,
    input  wire [       7:0] s0_esn0,
    input  wire [       8:0] s0_marked,
    input  wire              s0_coef_error,
    input  wire              s1_valid,
    input  wire [       1:0] s1_kind,
    input  wire [       5:0] s1_slot,
    input  wire [       1:0] s1_modulation,
    input  wire [      31:0] s1_current,
    input  wire [      31:0] s1_previous,
    input  wire [       2:0] s1_decision,
    input  wire              s1_last,
    input  wire [DESC_W-1:0] s1_desc,
    input  wire [       7:0] s1_esn0,
    input  wire [       8:0] s1_marked,
    input  wire              s1_coef_error,
    input  wire [      11:0] cfg_llr_scale,
    input  wire [       7:0] cfg_esn0_threshold,
    input  wire [       8:0] cfg_sat_threshold,
    input  wire              stat_clear_records,
    input  wire              stat_clear_overflow,
    input  wire              stat_clear_no_signal,
    input  wire              stat_clear_saturation,
    input  wire              stat_clear_plan_error,
    input  wire              stat_clear_relock,
    input  wire              stat_clear_dropped,
    output wire [      31:0] stat_records,
    output wire [      31:0] stat_overflow,
    output wire [      31:0] stat_no_signal,
    output wire [      31:0] stat_saturation,
    output wire [      31:0] stat_plan_error,
    output wire [      31:0] stat_relock,
    output wire [      31:0] stat_dropped,
    output reg               stat_drop_event,
    output wire              m_soft_tvalid,
    input  wire              m_soft_tready,
    output wire [      63:0] m_soft_tdata,
    output wire              m_soft_tlast
);

  `include "bmcd_defs.vh"

  // Descriptor width must match the shared definitions
  generate
    if (DESC_W != BMCD_DESC_W) begin : g_bad_desc_w
      bmcd_desc_width_mismatch mismatch ();
    end
  endgenerate

  localparam integer SIDE_W = 2 + 6 + 1 + DESC_W + 8 + 9 + 1;
  localparam integer RECORD_W = BMCD_SOFT_RECORD_W;
  localparam [8:0] QUEUE_DEPTH = 9'd384;
  localparam [8:0] SHARED_DEPTH = 9'd256;

  // LLRs of both lanes
  wire              llr_valid[0:1];
  wire [      23:0] llr_bytes[0:1];
  wire [SIDE_W-1:0] llr_side [0:1];

  bmcd_soft_llr #(
      .SIDE_W(SIDE_W)
  ) llr0 (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_llr_scale(cfg_llr_scale),
      .s_valid(s0_valid),
      .s_eight(s0_modulation == BMCD_MOD_8PSK),
      .s_current(s0_current),
      .s_previous(s0_previous),
      .s_side({
        s0_coef_error, s0_marked, s0_esn0, s0_desc, s0_modulation == BMCD_MOD_8PSK, s0_slot, s0_kind
      }),
      .m_valid(llr_valid[0]),
      .m_llr(llr_bytes[0]),
      .m_side(llr_side[0])
  );

  bmcd_soft_llr #(
      .SIDE_W(SIDE_W)
  ) llr1 (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_llr_scale(cfg_llr_scale),
      .s_valid(s1_valid),
      .s_eight(s1_modulation == BMCD_MOD_8PSK),
      .s_current(s1_current),
      .s_previous(s1_previous),
      .s_side({
        s1_coef_error, s1_marked, s1_esn0, s1_desc, s1_modulation == BMCD_MOD_8PSK, s1_slot, s1_kind
      }),
      .m_valid(llr_valid[1]),
      .m_llr(llr_bytes[1]),
      .m_side(llr_side[1])
  );

  // Releases from the output, steered to the lane of their slot
  wire                           release_valid;
  wire [                    5:0] release_slot;
  wire [BMCD_SOFT_POINTER_W-1:0] release_pointer;
  wire                           record_done;
  wire                           record_done_plan_error;
  wire                           release_lane = release_slot[LANE_BIT];

  // Record queue places, taken at the close and given back after tlast
  // Only plan-error erasures take the places above SHARED_DEPTH, because they
  // reach the queue a time slot early and must not crowd out burst records.
  reg  [                    8:0] record_count_reg;
  reg  [                    8:0] shared_count_reg;
  wire                           record_request                        [0:1];
  wire                           record_plan_error                     [0:1];
  wire                           record_accept                         [0:1];
  wire                           lane0_taken;
  wire                           lane0_shared;
  wire [                    1:0] records_taken;
  wire [                    1:0] shared_taken;

  assign lane0_taken = record_request[0] & record_accept[0];
  assign lane0_shared = lane0_taken & ~record_plan_error[0];
  assign record_accept[0] = (record_count_reg < QUEUE_DEPTH) &
      (record_plan_error[0] | (shared_count_reg < SHARED_DEPTH));
  assign record_accept[1] = (record_count_reg + {8'd0, lane0_taken} < QUEUE_DEPTH) &
      (record_plan_error[1] | (shared_count_reg + {8'd0, lane0_shared} < SHARED_DEPTH));
  assign records_taken = {1'b0, lane0_taken} + {1'b0, record_request[1] & record_accept[1]};
  assign shared_taken = {1'b0, lane0_shared}
      + {1'b0, record_request[1] & record_accept[1] & ~record_plan_error[1]};

  wire count_clk;

  bmcd_clock_gate count_gate (
      .clk        (clk),
      .enable     (~rst_n | (records_taken != 2'd0) | record_done),
      .test_enable(1'b0),
      .gated_clk  (count_clk)
  );

  always @(posedge count_clk) begin
    if (!rst_n) begin
      record_count_reg <= 9'd0;
      shared_count_reg <= 9'd0;
    end else begin
      record_count_reg <= record_count_reg + {7'd0, records_taken} - {8'd0, record_done};
      shared_count_reg <= shared_count_reg + {7'd0, shared_taken}
          - {8'd0, record_done & ~record_done_plan_error};
    end
  end

  // Pack each lane
  wire                           word_push   [0:1];
  wire [BMCD_SOFT_ADDRESS_W-1:0] word_address[0:1];
  wire [                   63:0] word_data   [0:1];
  wire                           record_push [0:1];
  wire [           RECORD_W-1:0] record_data [0:1];
  wire [                    2:0] record_cause[0:1];
  wire                           dropped     [0:1];

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      bmcd_soft_pack #(
          .LANE_BIT(LANE_BIT),
          .DESC_W  (DESC_W)
      ) pack (
          .clk               (clk),
          .rst_n             (rst_n),
          .cfg_esn0_threshold(cfg_esn0_threshold),
          .cfg_sat_threshold (cfg_sat_threshold),
          .s_valid           (llr_valid[lane]),
          .s_kind            (llr_side[lane][1:0]),
          .s_slot            (llr_side[lane][7:2]),
          .s_eight           (llr_side[lane][8]),
          .s_llr             (llr_bytes[lane]),
          .s_desc            (llr_side[lane][9+:DESC_W]),
          .s_esn0            (llr_side[lane][9+DESC_W+:8]),
          .s_marked          (llr_side[lane][17+DESC_W+:9]),
          .s_coef_error      (llr_side[lane][26+DESC_W]),
          .release_valid     (release_valid & (release_lane == lane)),
          .release_slot      (release_slot),
          .release_pointer   (release_pointer),
          .record_request    (record_request[lane]),
          .record_plan_error (record_plan_error[lane]),
          .record_accept     (record_accept[lane]),
          .word_push         (word_push[lane]),
          .word_address      (word_address[lane]),
          .word_data         (word_data[lane]),
          .record_push       (record_push[lane]),
          .record_data       (record_data[lane]),
          .record_cause      (record_cause[lane]),
          .dropped           (dropped[lane])
      );
    end
  endgenerate

  // Buffer, record queue and output
  bmcd_soft_out out (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .record_push0          (record_push[0]),
      .record_data0          (record_data[0]),
      .record_push1          (record_push[1]),
      .record_data1          (record_data[1]),
      .word_push0            (word_push[0]),
      .word_address0         (word_address[0]),
      .word_data0            (word_data[0]),
      .word_push1            (word_push[1]),
      .word_address1         (word_address[1]),
      .word_data1            (word_data[1]),
      .m_soft_tvalid         (m_soft_tvalid),
      .m_soft_tready         (m_soft_tready),
      .m_soft_tdata          (m_soft_tdata),
      .m_soft_tlast          (m_soft_tlast),
      .release_valid         (release_valid),
      .release_slot          (release_slot),
      .release_pointer       (release_pointer),
      .record_done           (record_done),
      .record_done_plan_error(record_done_plan_error)
  );

  // Counters
  function [1:0] cause_count;
    input push0;
    input [2:0] cause0;
    input push1;
    input [2:0] cause1;
    input [2:0] wanted;
    begin
      cause_count = {1'b0, push0 && cause0 == wanted} + {1'b0, push1 && cause1 == wanted};
    end
  endfunction

  localparam integer COUNTERS = 7;
  wire [COUNTERS-1:0] counter_clear = {
    stat_clear_dropped,
    stat_clear_relock,
    stat_clear_plan_error,
    stat_clear_saturation,
    stat_clear_no_signal,
    stat_clear_overflow,
    stat_clear_records
  };
  wire [2*COUNTERS-1:0] counter_increment = {
    {1'b0, dropped[0]} + {1'b0, dropped[1]},
    cause_count(
        record_push[0], record_cause[0], record_push[1], record_cause[1], BMCD_CAUSE_RELOCK
    ),
    cause_count(
        record_push[0], record_cause[0], record_push[1], record_cause[1], BMCD_CAUSE_PLAN_ERROR
    ),
    cause_count(
        record_push[0], record_cause[0], record_push[1], record_cause[1], BMCD_CAUSE_SATURATION
    ),
    cause_count(
        record_push[0], record_cause[0], record_push[1], record_cause[1], BMCD_CAUSE_NO_SIGNAL
    ),
    cause_count(
        record_push[0], record_cause[0], record_push[1], record_cause[1], BMCD_CAUSE_OVERFLOW
    ),
    {1'b0, record_push[0]} + {1'b0, record_push[1]}
  };
  wire [32*COUNTERS-1:0] counter_value;
  genvar counter;

  // Clock each counter only when it counts or clears
  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter
      wire increment_any = counter_increment[2*counter+:2] != 2'd0;
      wire counter_clk;

      bmcd_clock_gate gate (
          .clk        (clk),
          .enable     (~rst_n | counter_clear[counter] | increment_any),
          .test_enable(1'b0),
          .gated_clk  (counter_clk)
      );

      bmcd_counter event_counter (
          .clk      (counter_clk),
          .rst_n    (rst_n),
          .clear    (counter_clear[counter]),
          .increment(counter_increment[2*counter+:2]),
          .count    (counter_value[32*counter+:32])
      );
    end
  endgenerate

  assign stat_records    = counter_value[0+:32];
  assign stat_overflow   = counter_value[32+:32];
  assign stat_no_signal  = counter_value[64+:32];
  assign stat_saturation = counter_value[96+:32];
  assign stat_plan_error = counter_value[128+:32];
  assign stat_relock     = counter_value[160+:32];
  assign stat_dropped    = counter_value[192+:32];

  always @(posedge clk) begin
    if (!rst_n) begin
      stat_drop_event <= 1'b0;
    end else begin
      stat_drop_event <= dropped[0] | dropped[1];
    end
  end

  // The packer takes LLR signs, not the hard decisions
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{s0_decision, s1_decision, s0_last, s1_last};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
