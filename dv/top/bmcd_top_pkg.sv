// Top-level testbench classes

package bmcd_top_pkg;

  `include "bmcd_defs.vh"

  // Build under test, from the RTL file list
`ifdef BMCD_BUILD_A
  localparam bit BUILD_A = 1'b1;
`else
  localparam bit BUILD_A = 1'b0;
`endif

  // Build A burst header, late allowance and least gap, in symbols
  localparam int PREAMBLE_HEADER = 56;
  localparam int PREAMBLE_LATE = 4;
  localparam int PREAMBLE_GAP = 8;

  `include "bmcd_pulse.sv"
  `include "bmcd_voice.sv"
  `include "bmcd_terminal.sv"
  `include "bmcd_beam.sv"

endpackage
