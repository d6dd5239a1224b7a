// Top-level testbench environment

package bmcd_env_pkg;

  import bmcd_model_pkg::*;
  import bmcd_top_pkg::*;
  import bmcd_slot_pkg::*;
  import bmcd_mon_pkg::*;

  `include "bmcd_defs.vh"

  `include "bmcd_apb.sv"
  `include "bmcd_plan_rules.sv"
  `include "bmcd_schedule.sv"
  `include "bmcd_soft_port.sv"
  `include "bmcd_plan_upsets.sv"
  `include "bmcd_monitor_path.sv"
  `include "bmcd_chain.sv"
  `include "bmcd_record_scoreboard.sv"
  `include "bmcd_report_port.sv"
  `include "bmcd_report_scoreboard.sv"
  `include "bmcd_monitor_plans.sv"
  `include "bmcd_env.sv"

endpackage
