// Netlist reset from unknown state
`timescale 1ns / 1ps

module tb_bmcd_gate_reset;

  localparam RESET_CYCLES = 8;
  // Icarus evaluates the whole netlist of about a million cells every cycle, so keep the run short
  localparam IDLE_CYCLES = 100;
  localparam [31:0] ID_VALUE = 32'h424D4344;
  localparam APB_WAIT_LIMIT = 16;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg s_beam_tvalid = 1'b0;
  reg [31:0] s_beam_tdata = 32'd0;
  reg frame_strobe = 1'b0;
  reg m_soft_tready = 1'b1;
  reg m_report_tready = 1'b1;
  reg s_apb_psel = 1'b0;
  reg s_apb_penable = 1'b0;
  reg s_apb_pwrite = 1'b0;
  reg [15:0] s_apb_paddr = 16'd0;
  reg [31:0] s_apb_pwdata = 32'd0;
  reg [3:0] s_apb_pstrb = 4'd0;
  wire m_soft_tvalid;
  wire [63:0] m_soft_tdata;
  wire m_soft_tlast;
  wire m_report_tvalid;
  wire [63:0] m_report_tdata;
  wire m_report_tlast;
  wire s_apb_pready;
  wire [31:0] s_apb_prdata;
  wire s_apb_pslverr;
  wire irq;
  integer cycle;
  integer wait_cycles;
  integer errors = 0;

  always #1.5255 clk = ~clk;

  bmcd_top dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_beam_tvalid  (s_beam_tvalid),
      .s_beam_tdata   (s_beam_tdata),
      .frame_strobe   (frame_strobe),
      .m_soft_tvalid  (m_soft_tvalid),
      .m_soft_tready  (m_soft_tready),
      .m_soft_tdata   (m_soft_tdata),
      .m_soft_tlast   (m_soft_tlast),
      .m_report_tvalid(m_report_tvalid),
      .m_report_tready(m_report_tready),
      .m_report_tdata (m_report_tdata),
      .m_report_tlast (m_report_tlast),
      .s_apb_psel     (s_apb_psel),
      .s_apb_penable  (s_apb_penable),
      .s_apb_pwrite   (s_apb_pwrite),
      .s_apb_paddr    (s_apb_paddr),
      .s_apb_pwdata   (s_apb_pwdata),
      .s_apb_pstrb    (s_apb_pstrb),
      .s_apb_pprot    (3'd0),
      .s_apb_pready   (s_apb_pready),
      .s_apb_prdata   (s_apb_prdata),
      .s_apb_pslverr  (s_apb_pslverr),
      .irq            (irq)
  );

  wire [6:0] control = {
    m_soft_tvalid, m_soft_tlast, m_report_tvalid, m_report_tlast, s_apb_pready, s_apb_pslverr, irq
  };

  // Check the control outputs just before a clock edge
  task check_known;
    input [8*24-1:0] phase;
    begin
      @(negedge clk);
      if (^control === 1'bx) begin
        errors = errors + 1;
        if (errors <= 10)
          $display(
              "ERROR %0s cycle %0d: m_soft_tvalid %b m_soft_tlast %b m_report_tvalid %b",
              phase,
              cycle,
              m_soft_tvalid,
              m_soft_tlast,
              m_report_tvalid,
              " m_report_tlast %b pready %b pslverr %b irq %b",
              m_report_tlast,
              s_apb_pready,
              s_apb_pslverr,
              irq
          );
      end
    end
  endtask

  initial begin
    // Hold reset with every flop and macro unknown
    $display("INFO reset for %0d cycles", RESET_CYCLES);
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
    end
    check_known("in reset");
    if (control !== 7'd0) begin
      errors = errors + 1;
      $display("ERROR control outputs %b in reset, expected all low", control);
    end

    // Release reset and run the beam with known samples
    rst_n <= 1'b1;
    s_beam_tvalid <= 1'b1;
    $display("INFO reset released, checking %0d cycles", IDLE_CYCLES);
    for (cycle = 0; cycle < IDLE_CYCLES; cycle = cycle + 1) begin
      check_known("after reset");
      s_beam_tdata <= {6'd0, cycle[9:0], 6'd0, ~cycle[9:0]};
    end

    // Read the block identifier
    @(posedge clk);
    s_apb_psel  <= 1'b1;
    s_apb_paddr <= 16'h0000;
    @(posedge clk);
    s_apb_penable <= 1'b1;
    @(posedge clk);
    wait_cycles = 0;
    while (s_apb_pready !== 1'b1 && wait_cycles < APB_WAIT_LIMIT) begin
      if (s_apb_pready !== 1'b0) begin
        errors = errors + 1;
        $display("ERROR pready is %b", s_apb_pready);
      end
      wait_cycles = wait_cycles + 1;
      @(posedge clk);
    end
    if (s_apb_pready !== 1'b1) begin
      errors = errors + 1;
      $display("ERROR no pready within %0d cycles", APB_WAIT_LIMIT);
    end
    $display("INFO ID reads %h, pslverr %b", s_apb_prdata, s_apb_pslverr);
    if (s_apb_prdata !== ID_VALUE || s_apb_pslverr !== 1'b0) begin
      errors = errors + 1;
      $display("ERROR ID read, expected %h without error", ID_VALUE);
    end
    s_apb_psel <= 1'b0;
    s_apb_penable <= 1'b0;
    check_known("after the read");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
