// Top-level bench, build S

module tb_bmcd_top;

  import bmcd_env_pkg::*;
  import bmcd_tests_pkg::*;

  `include "bmcd_defs.vh"

  logic clk = 1'b0;
  always #1 clk = ~clk;

  bmcd_top_if top_if (.clk(clk));

  bmcd_top dut (
      .clk            (clk),
      .rst_n          (top_if.rst_n),
      .s_beam_tvalid  (top_if.s_beam_tvalid),
      .s_beam_tdata   (top_if.s_beam_tdata),
      .frame_strobe   (top_if.frame_strobe),
      .m_soft_tvalid  (top_if.m_soft_tvalid),
      .m_soft_tready  (top_if.m_soft_tready),
      .m_soft_tdata   (top_if.m_soft_tdata),
      .m_soft_tlast   (top_if.m_soft_tlast),
      .m_report_tvalid(top_if.m_report_tvalid),
      .m_report_tready(top_if.m_report_tready),
      .m_report_tdata (top_if.m_report_tdata),
      .m_report_tlast (top_if.m_report_tlast),
      .s_apb_psel     (top_if.s_apb_psel),
      .s_apb_penable  (top_if.s_apb_penable),
      .s_apb_pwrite   (top_if.s_apb_pwrite),
      .s_apb_paddr    (top_if.s_apb_paddr),
      .s_apb_pwdata   (top_if.s_apb_pwdata),
      .s_apb_pstrb    (top_if.s_apb_pstrb),
      .s_apb_pprot    (top_if.s_apb_pprot),
      .s_apb_pready   (top_if.s_apb_pready),
      .s_apb_prdata   (top_if.s_apb_prdata),
      .s_apb_pslverr  (top_if.s_apb_pslverr),
      .irq            (top_if.irq)
  );

  bind bmcd_top bmcd_top_checker top_checker (.*);
  bind bmcd_post bmcd_post_checker post_checker (.*);

  initial begin
    bmcd_env env;
    bmcd_test test;
    string name;
    string coef_file;
    int seed;
    int lag;
    int half_window;
    int llr_scale;
    int esn0_threshold;
    int sat_threshold;
    longint watchdog;
    int reset_edges;
    if (!$value$plusargs("test=%s", name)) name = "full_load";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("coef_file=%s", coef_file))
      coef_file = "dv/tests/cases/coef/prototype_h0_511.hex";
    if (!$value$plusargs("lag=%d", lag)) lag = 2000;
    // Demodulator and soft settings, written over APB at bring-up
    if (!$value$plusargs("half_window=%d", half_window)) half_window = 16;
    if (!$value$plusargs("llr_scale=%d", llr_scale)) llr_scale = 1024;
    if (!$value$plusargs("esn0_threshold=%d", esn0_threshold)) esn0_threshold = 0;
    if (!$value$plusargs("sat_threshold=%d", sat_threshold)) sat_threshold = 256;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 1500000;
    if (!$value$plusargs("reset_edges=%d", reset_edges)) reset_edges = 20;
    if (reset_edges < 1) $fatal(1, "top bench: reset_edges must be at least 1");
    void'($urandom(seed));
    $display("INFO top bench, test %s, seed %0d", name, seed);

    env = new(top_if, lag, half_window, llr_scale, esn0_threshold, sat_threshold);
    env.watchdog = watchdog;
    env.read_prototype(coef_file);
    test = create(name, env);
    test.reset_edges = reset_edges;
    test.run();
    $display("TEST PASSED");
    $finish;
  end

endmodule
