// Monitor bench classes

package bmcd_tmon_tb_pkg;

  import bmcd_mon_pkg::*;

  `include "bmcd_defs.vh"
  `include "bmcd_filter_tables.vh"

  `include "bmcd_pulse.sv"
  `include "bmcd_tmon_tb_stimulus.sv"
  `include "bmcd_tmon_tb_env.sv"

endpackage
