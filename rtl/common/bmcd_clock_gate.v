// Clock gate

module bmcd_clock_gate (
    input  wire clk,
    input  wire enable,
    input  wire test_enable,
    output wire gated_clk
);

`ifdef BMCD_ASAP7_CELLS

  ICGx1_ASAP7_75t_R gate (
      .CLK (clk),
      .ENA (enable),
      .SE  (test_enable),
      .GCLK(gated_clk)
  );

`else

  reg enable_latch;

  // Hold enable while clk is high
  // This is the only latch in the design. It stands for the integrated
  // clock-gate cell, and elab reads that cell instead of this model.
  /* verilator lint_off LATCH */
  always @(*) begin
    if (!clk) begin
      enable_latch = enable | test_enable;
    end
  end
  /* verilator lint_on LATCH */

  assign gated_clk = clk & enable_latch;

`endif

endmodule
