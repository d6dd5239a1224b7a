// Pass-through stand-in for the clock gate

// The prover takes one clock, so this stand-in leaves every gate open and a
// proof covers the logic without the gating. Simulation covers the gating.
module bmcd_clock_gate (
    input  wire clk,
    input  wire enable,
    input  wire test_enable,
    output wire gated_clk
);

  assign gated_clk = clk;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = enable ^ test_enable;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
