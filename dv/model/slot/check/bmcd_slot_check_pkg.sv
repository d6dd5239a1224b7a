// Slot path check classes

package bmcd_slot_check_pkg;

  import bmcd_model_pkg::*;
  import bmcd_top_pkg::*;
  import bmcd_slot_pkg::*;

  `include "bmcd_defs.vh"

  `include "bmcd_plan_model.sv"
  `include "bmcd_path_model.sv"
  `include "bmcd_bit_scoreboard.sv"

endpackage
