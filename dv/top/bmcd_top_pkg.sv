// Top-level testbench classes

package bmcd_top_pkg;

  `include "bmcd_defs.vh"

  `include "bmcd_pulse.sv"
  `include "bmcd_terminal.sv"
  `include "bmcd_beam.sv"

endpackage
