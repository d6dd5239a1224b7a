// bmcd_in stream checker

module bmcd_in_checker #(
    parameter int Latency = 5
) (
    input logic        clk,
    input logic        rst_n,
    input logic        s_beam_tvalid,
    input logic        tick_last,
    input logic        stat_clear_in_saturated,
    input logic        stat_clear_out_saturated,
    input logic        stat_clear_beam_gaps,
    input logic [31:0] stat_in_saturated,
    input logic [31:0] stat_out_saturated,
    input logic [31:0] stat_beam_gaps,
    input logic [22:0] stat_power,
    input logic [22:0] stat_peak,
    input logic        stat_power_update,
    input logic        m_valid,
    input logic [23:0] m_data,
    input logic        m_tick_last,
    input logic [25:0] m_tick_tag,
    input logic        m_tick_saturated
);

  // Control outputs known after reset
  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_valid, stat_power_update, stat_in_saturated, stat_out_saturated, stat_beam_gaps}
  ));

  // Valid samples carry known data
  a_known_data :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> !$isunknown(
      {m_data, m_tick_last, m_tick_saturated}
  ));

  a_known_tag :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && m_tick_last |-> !$isunknown(
      m_tick_tag
  ));

  // Stream stays valid once the beam has started
  a_valid_holds :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |=> m_valid);

  // Samples stay inside the symmetric clamp
  a_output_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> $signed(
      m_data[11:0]
  ) >= -2047 && $signed(
      m_data[23:12]
  ) >= -2047);

  // Tick marks follow the beam port at a fixed latency
  a_tick_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_beam_tvalid && tick_last |-> ##Latency (m_valid && m_tick_last));

  a_mark_on_tick :
  assert property (@(posedge clk) disable iff (!rst_n) m_tick_saturated |-> m_tick_last);

  a_tick_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_tick_last |-> m_valid);

  // Power updates are single pulses with mean below peak
  a_update_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) stat_power_update |=> !stat_power_update);

  a_mean_below_peak :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_power_update |-> stat_power <= stat_peak);

  // Counters only move up unless cleared
  a_in_saturated_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n)
      !stat_clear_in_saturated |=> stat_in_saturated >= $past(
      stat_in_saturated
  ));

  a_out_saturated_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n)
      !stat_clear_out_saturated |=> stat_out_saturated >= $past(
      stat_out_saturated
  ));

  a_beam_gaps_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n)
      !stat_clear_beam_gaps |=> stat_beam_gaps >= $past(
      stat_beam_gaps
  ));

  a_clear_leaves_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_clear_in_saturated |=> stat_in_saturated <= 32'd1);

endmodule

bind bmcd_in bmcd_in_checker in_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .s_beam_tvalid           (s_beam_tvalid),
    .tick_last               (tick_last),
    .stat_clear_in_saturated (stat_clear_in_saturated),
    .stat_clear_out_saturated(stat_clear_out_saturated),
    .stat_clear_beam_gaps    (stat_clear_beam_gaps),
    .stat_in_saturated       (stat_in_saturated),
    .stat_out_saturated      (stat_out_saturated),
    .stat_beam_gaps          (stat_beam_gaps),
    .stat_power              (stat_power),
    .stat_peak               (stat_peak),
    .stat_power_update       (stat_power_update),
    .m_valid                 (m_valid),
    .m_data                  (m_data),
    .m_tick_last             (m_tick_last),
    .m_tick_tag              (m_tick_tag),
    .m_tick_saturated        (m_tick_saturated)
);
