+incdir+dv/top/env
+incdir+dv/top/tests
+incdir+dv/top
+incdir+dv/model/slot
+incdir+dv/model/mon
--timescale 1ps/1ps
dv/model/bmcd_model_pkg.sv
dv/top/bmcd_top_pkg.sv
dv/model/slot/bmcd_slot_pkg.sv
dv/model/mon/bmcd_mon_pkg.sv
dv/top/env/bmcd_top_if.sv
dv/top/env/bmcd_env_pkg.sv
dv/top/tests/bmcd_tests_pkg.sv
dv/gate/bmcd_gate_pkg.sv
dv/gate/tb_bmcd_gate_top.sv
