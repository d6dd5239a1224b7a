// Post unit testbench

module tb_bmcd_post #(
    parameter int MARKER_LEAD_DATA = 8,
    parameter int BUILD_A = 0
);

  import bmcd_post_tb_pkg::*;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  bmcd_post_tb_if post_if (.clk(clk));

  bmcd_post #(
      .MARKER_LEAD_DATA(MARKER_LEAD_DATA),
      .BUILD_A         (BUILD_A)
  ) dut (
      .clk          (clk),
      .rst_n        (post_if.rst_n),
      .s_valid      (post_if.s_valid),
      .s_first      (post_if.s_first),
      .s_bin_a      (post_if.s_bin_a),
      .s_data_a     (post_if.s_data_a),
      .s_bin_b      (post_if.s_bin_b),
      .s_data_b     (post_if.s_data_b),
      .s_tag        (post_if.s_tag),
      .s_saturated  (post_if.s_saturated),
      .s_coef_error (post_if.s_coef_error),
      .s_hold_a     (1'b0),
      .s_hold_b     (1'b0),
      .desc_valid   (post_if.desc_valid),
      .desc         (post_if.desc),
      .frame_relock (1'b0),
      .slot_enable  (post_if.slot_enable),
      .frame_lengths({4{frame_ticks}}),
      .term_req     (post_if.term_req),
      .term_index   (post_if.term_index),
      .term_freq    (post_if.term_freq),
      .term_error   (post_if.term_error),
      .phase_req    (post_if.phase_req),
      .phase_slot   (post_if.phase_slot),
      .phase_word   (post_if.phase_word),
      .m0_valid     (post_if.m_valid[0]),
      .m0_marker    (post_if.m_marker[0]),
      .m0_slot      (post_if.m_slot[0]),
      .m0_tag       (post_if.m_tag[0]),
      .m0_rate      (post_if.m_rate[0]),
      .m0_on_time   (post_if.m_on_time[0]),
      .m0_data      (post_if.m_data[0]),
      .m0_saturated (post_if.m_saturated[0]),
      .m0_coef_error(post_if.m_coef_error[0]),
      .m0_desc      (post_if.m_desc[0]),
      .m1_valid     (post_if.m_valid[1]),
      .m1_marker    (post_if.m_marker[1]),
      .m1_slot      (post_if.m_slot[1]),
      .m1_tag       (post_if.m_tag[1]),
      .m1_rate      (post_if.m_rate[1]),
      .m1_on_time   (post_if.m_on_time[1]),
      .m1_data      (post_if.m_data[1]),
      .m1_saturated (post_if.m_saturated[1]),
      .m1_coef_error(post_if.m_coef_error[1]),
      .m1_desc      (post_if.m_desc[1])
  );

  bind bmcd_post bmcd_post_checker post_checker (.*);

  // Erasure queue occupancy of each lane
  assign post_if.erase_count[0] = dut.lane0.output_stage.erase_fifo.count_reg;
  assign post_if.erase_count[1] = dut.lane1.output_stage.erase_fifo.count_reg;

  logic [17:0] frame_ticks;

  initial begin
    bmcd_post_env env;
    env = new(post_if, MARKER_LEAD_DATA, (BUILD_A != 0) ? 56 : 0);
    frame_ticks = 18'(env.cfg.frame_ticks());
    env.run();
    $display("TEST PASSED");
    $finish;
  end

endmodule
