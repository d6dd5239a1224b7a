// Monitor model package

package bmcd_mon_pkg;

  `include "bmcd_defs.vh"

  `include "bmcd_mon_cordic.sv"
  `include "bmcd_mon_meas.sv"
  `include "bmcd_mon_context.sv"
  `include "bmcd_mon_model.sv"
  `include "bmcd_rpt_model.sv"

endpackage
