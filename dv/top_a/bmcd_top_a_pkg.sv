// Build A bench classes

package bmcd_top_a_pkg;

  import bmcd_top_pkg::*;

  `include "bmcd_defs.vh"

  `include "bmcd_apb.sv"
  `include "bmcd_soft_port.sv"
  `include "bmcd_pre_traffic.sv"

endpackage
