// Monitor unit testbench

module tb_bmcd_tmon;

  import bmcd_tmon_tb_pkg::*;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  bmcd_tmon_tb_if tmon_if (.clk(clk));

  bmcd_tmon dut (
      .clk                  (clk),
      .rst_n                (tmon_if.rst_n),
      .s0_valid             (tmon_if.s_valid[0]),
      .s0_marker            (tmon_if.s_marker[0]),
      .s0_slot              (tmon_if.s_slot[0]),
      .s0_tag               (tmon_if.s_tag[0]),
      .s0_rate              (tmon_if.s_rate[0]),
      .s0_on_time           (tmon_if.s_on_time[0]),
      .s0_data              (tmon_if.s_data[0]),
      .s0_saturated         (tmon_if.s_saturated[0]),
      .s0_coef_error        (tmon_if.s_coef_error[0]),
      .s0_desc              (tmon_if.s_desc[0]),
      .s1_valid             (tmon_if.s_valid[1]),
      .s1_marker            (tmon_if.s_marker[1]),
      .s1_slot              (tmon_if.s_slot[1]),
      .s1_tag               (tmon_if.s_tag[1]),
      .s1_rate              (tmon_if.s_rate[1]),
      .s1_on_time           (tmon_if.s_on_time[1]),
      .s1_data              (tmon_if.s_data[1]),
      .s1_saturated         (tmon_if.s_saturated[1]),
      .s1_coef_error        (tmon_if.s_coef_error[1]),
      .s1_desc              (tmon_if.s_desc[1]),
      .frame_relock         (tmon_if.frame_relock),
      .frame_lengths        ({4{tmon_if.cfg_frame_ticks}}),
      .cfg_signal_level     (tmon_if.cfg_signal_level),
      .cfg_uw_threshold     (tmon_if.cfg_uw_threshold),
      .m_meas_valid         (tmon_if.m_meas_valid),
      .m_meas_type          (tmon_if.m_meas_type),
      .m_meas_cause         (tmon_if.m_meas_cause),
      .m_meas_outside       (tmon_if.m_meas_outside),
      .m_meas_terminal      (tmon_if.m_meas_terminal),
      .m_meas_frame         (tmon_if.m_meas_frame),
      .m_meas_slot          (tmon_if.m_meas_slot),
      .m_meas_time_slot     (tmon_if.m_meas_time_slot),
      .m_meas_offset        (tmon_if.m_meas_offset),
      .m_meas_fraction      (tmon_if.m_meas_fraction),
      .m_meas_frequency     (tmon_if.m_meas_frequency),
      .stat_clear_measured  (tmon_if.stat_clear[0]),
      .stat_clear_no_monitor(tmon_if.stat_clear[1]),
      .stat_clear_no_signal (tmon_if.stat_clear[2]),
      .stat_clear_outside   (tmon_if.stat_clear[3]),
      .stat_clear_lost      (tmon_if.stat_clear[4]),
      .stat_measured        (tmon_if.stat_measured),
      .stat_no_monitor      (tmon_if.stat_no_monitor),
      .stat_no_signal       (tmon_if.stat_no_signal),
      .stat_outside         (tmon_if.stat_outside),
      .stat_lost            (tmon_if.stat_lost)
  );

  assign tmon_if.miss_depth = dut.miss_count;

  // Cycle watchdog
  longint cycles = 0;
  longint max_cycles = 4_000_000;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > max_cycles) $fatal(1, "watchdog: no end after %0d cycles", max_cycles);
  end

  initial begin
    bmcd_tmon_env env;
    string test;
    int seed;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if (!$value$plusargs("test=%s", test)) $fatal(1, "no +test given");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    env = new(tmon_if);
    env.run(test);
    $display("TEST PASSED");
    $finish;
  end

endmodule
