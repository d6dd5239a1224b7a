// Netlist power bench
`timescale 1ps / 1ps

module tb_bmcd_gate_top;

  import bmcd_env_pkg::*;
  import bmcd_gate_pkg::*;

  // Run at the real period, because OpenSTA scales activity by time
  localparam int CLOCK_HIGH_PS = 1525;
  localparam int CLOCK_LOW_PS = 1526;

  logic clk = 1'b0;
  always begin
    #CLOCK_LOW_PS clk = 1'b1;
    #CLOCK_HIGH_PS clk = 1'b0;
  end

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

  // Dump the netlist while the test holds the window open
  string saif_file;
  bit dumping = 0;

  always @(posedge clk) begin
    if (dump_open && !dumping && saif_file != "") begin
      $dumpfile(saif_file);
      $dumpvars(0, dut);
      dumping <= 1;
      $display("INFO SAIF opened at %0t ps", $time);
    end
  end

  initial begin
    bmcd_env env;
    bmcd_test_power test;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("saif=%s", saif_file)) saif_file = "";
    void'($urandom(seed));
    $display("INFO power bench, seed %0d", seed);

    env = new(top_if, 2000, 16, 1024, 0, 256);
    env.read_prototype("dv/tests/cases/coef/prototype_h0_511.hex");
    test = new(env);
    test.run();
    if (saif_file != "") $dumpflush;
    $display("TEST PASSED");
    $finish;
  end

endmodule
