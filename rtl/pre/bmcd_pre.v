// Preamble burst demodulator

module bmcd_pre #(
    parameter integer LANE_BIT = 5,
    parameter integer DESC_W   = 68
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              s0_valid,
    input  wire              s0_marker,
    input  wire [       5:0] s0_slot,
    input  wire [      25:0] s0_tag,
    input  wire [       1:0] s0_rate,
    input  wire              s0_on_time,
    input  wire [      31:0] s0_data,
    input  wire              s0_saturated,
    input  wire              s0_coef_error,
    input  wire [DESC_W-1:0] s0_desc,
    input  wire              s1_valid,
    input  wire              s1_marker,
    input  wire [       5:0] s1_slot,
    input  wire [      25:0] s1_tag,
    input  wire [       1:0] s1_rate,
    input  wire              s1_on_time,
    input  wire [      31:0] s1_data,
    input  wire              s1_saturated,
    input  wire              s1_coef_error,
    input  wire [DESC_W-1:0] s1_desc,
    input  wire [       4:0] cfg_half_window,
    input  wire              unit_start,
    input  wire              stat_clear_bursts,
    input  wire              stat_clear_erased,
    input  wire              stat_clear_missed,
    output wire [      31:0] stat_bursts,
    output wire [      31:0] stat_erased,
    output wire [      31:0] stat_missed,
    output wire              m0_valid,
    output wire [       1:0] m0_kind,
    output wire [       5:0] m0_slot,
    output wire [       1:0] m0_modulation,
    output wire [      31:0] m0_current,
    output wire [      31:0] m0_previous,
    output wire [       2:0] m0_decision,
    output wire              m0_last,
    output wire [DESC_W-1:0] m0_desc,
    output wire [       7:0] m0_esn0,
    output wire [       8:0] m0_marked,
    output wire              m0_coef_error,
    output wire              m1_valid,
    output wire [       1:0] m1_kind,
    output wire [       5:0] m1_slot,
    output wire [       1:0] m1_modulation,
    output wire [      31:0] m1_current,
    output wire [      31:0] m1_previous,
    output wire [       2:0] m1_decision,
    output wire              m1_last,
    output wire [DESC_W-1:0] m1_desc,
    output wire [       7:0] m1_esn0,
    output wire [       8:0] m1_marked,
    output wire              m1_coef_error
);

  `include "bmcd_defs.vh"

  // Descriptor width must match the shared definitions
  generate
    if (DESC_W != BMCD_DESC_W) begin : g_bad_desc_w
      bmcd_desc_width_mismatch mismatch ();
    end
  endgenerate

  wire started0;
  wire started1;
  wire missed0;
  wire missed1;
  wire erased0;
  wire erased1;

  bmcd_pre_lane #(
      .LANE_BIT(LANE_BIT),
      .LANE    (0)
  ) lane0 (
      .clk         (clk),
      .rst_n       (rst_n),
      .unit_start  (unit_start),
      .s_valid     (s0_valid),
      .s_marker    (s0_marker),
      .s_slot      (s0_slot),
      .s_tag       (s0_tag),
      .s_on_time   (s0_on_time),
      .s_data      (s0_data),
      .s_saturated (s0_saturated),
      .s_coef_error(s0_coef_error),
      .s_desc      (s0_desc),
      .m_valid     (m0_valid),
      .m_kind      (m0_kind),
      .m_slot      (m0_slot),
      .m_modulation(m0_modulation),
      .m_current   (m0_current),
      .m_previous  (m0_previous),
      .m_decision  (m0_decision),
      .m_last      (m0_last),
      .m_desc      (m0_desc),
      .m_esn0      (m0_esn0),
      .m_marked    (m0_marked),
      .m_coef_error(m0_coef_error),
      .started     (started0),
      .missed      (missed0),
      .erased      (erased0)
  );

  bmcd_pre_lane #(
      .LANE_BIT(LANE_BIT),
      .LANE    (1)
  ) lane1 (
      .clk         (clk),
      .rst_n       (rst_n),
      .unit_start  (unit_start),
      .s_valid     (s1_valid),
      .s_marker    (s1_marker),
      .s_slot      (s1_slot),
      .s_tag       (s1_tag),
      .s_on_time   (s1_on_time),
      .s_data      (s1_data),
      .s_saturated (s1_saturated),
      .s_coef_error(s1_coef_error),
      .s_desc      (s1_desc),
      .m_valid     (m1_valid),
      .m_kind      (m1_kind),
      .m_slot      (m1_slot),
      .m_modulation(m1_modulation),
      .m_current   (m1_current),
      .m_previous  (m1_previous),
      .m_decision  (m1_decision),
      .m_last      (m1_last),
      .m_desc      (m1_desc),
      .m_esn0      (m1_esn0),
      .m_marked    (m1_marked),
      .m_coef_error(m1_coef_error),
      .started     (started1),
      .missed      (missed1),
      .erased      (erased1)
  );

  // Clock the counters only for an event or a clear
  wire counter_clk;
  wire counter_enable = ~rst_n | stat_clear_bursts | stat_clear_erased | stat_clear_missed | started0
      | started1 | erased0 | erased1 | missed0 | missed1;

  bmcd_clock_gate counter_gate (
      .clk        (clk),
      .enable     (counter_enable),
      .test_enable(1'b0),
      .gated_clk  (counter_clk)
  );

  // Counters
  bmcd_counter bursts_counter (
      .clk      (counter_clk),
      .rst_n    (rst_n),
      .clear    (stat_clear_bursts),
      .increment({1'b0, started0} + {1'b0, started1}),
      .count    (stat_bursts)
  );

  bmcd_counter erased_counter (
      .clk      (counter_clk),
      .rst_n    (rst_n),
      .clear    (stat_clear_erased),
      .increment({1'b0, erased0} + {1'b0, erased1}),
      .count    (stat_erased)
  );

  bmcd_counter missed_counter (
      .clk      (counter_clk),
      .rst_n    (rst_n),
      .clear    (stat_clear_missed),
      .increment({1'b0, missed0} + {1'b0, missed1}),
      .count    (stat_missed)
  );

  // Fixed loop gains and pairing need neither input
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{s0_rate, s1_rate, cfg_half_window};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
