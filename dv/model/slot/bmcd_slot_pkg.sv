// Slot path reference model

package bmcd_slot_pkg;

  import bmcd_model_pkg::*;

  `include "bmcd_defs.vh"
  `include "bmcd_filter_tables.vh"

  `include "bmcd_post_model.sv"
  `include "bmcd_vv_timing.sv"
  `include "bmcd_vv_model.sv"
  `include "bmcd_pre_timing.sv"
  `include "bmcd_pre_model.sv"
  `include "bmcd_soft_model.sv"

endpackage
