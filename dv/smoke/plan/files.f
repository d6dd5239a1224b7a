rtl/common/bmcd_clock_gate.v
rtl/common/bmcd_ram_1r1w.v
rtl/common/bmcd_ram_rf_tile.v
rtl/macros/bmcd_fakeregfile_model.v
rtl/macros/fakeregfile_128x64.v
rtl/macros/fakeregfile_32x46.v
rtl/macros/fakeregfile_64x64.v
rtl/plan/bmcd_plan_timebase.v
rtl/plan/bmcd_plan_issue.v
rtl/plan/bmcd_plan_enable.v
rtl/plan/bmcd_plan_check.v
rtl/plan/bmcd_plan.v
dv/checkers/bmcd_plan_checker.sv
dv/smoke/plan/tb_bmcd_plan.sv
