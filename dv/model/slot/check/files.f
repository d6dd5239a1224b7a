+incdir+dv/top
+incdir+dv/model/slot
+incdir+dv/model/slot/check
dv/model/bmcd_model_pkg.sv
dv/top/bmcd_top_pkg.sv
dv/model/slot/bmcd_slot_pkg.sv
dv/model/slot/check/bmcd_slot_check_pkg.sv
dv/model/slot/check/tb_bmcd_slot_check.sv
