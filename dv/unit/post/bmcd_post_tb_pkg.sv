// Post unit bench classes

package bmcd_post_tb_pkg;

  import bmcd_slot_pkg::*;

  `include "bmcd_defs.vh"
  `include "bmcd_filter_tables.vh"

  `include "bmcd_post_tb_config.sv"
  `include "bmcd_post_tb_generator.sv"
  `include "bmcd_post_tb_drivers.sv"
  `include "bmcd_post_tb_scoreboard.sv"
  `include "bmcd_post_tb_monitor.sv"
  `include "bmcd_post_tb_env.sv"

endpackage
