+incdir+dv/top/env
+incdir+dv/top/tests
+incdir+dv/top
+incdir+dv/model/slot
+incdir+dv/model/mon
-f rtl/bmcd_s.f
dv/model/bmcd_model_pkg.sv
dv/top/bmcd_top_pkg.sv
dv/model/slot/bmcd_slot_pkg.sv
dv/model/mon/bmcd_mon_pkg.sv
dv/top/env/bmcd_top_if.sv
dv/top/env/bmcd_env_pkg.sv
dv/top/tests/bmcd_tests_pkg.sv
dv/checkers/bmcd_in_checker.sv
dv/checkers/bmcd_pfb_checker.sv
dv/checkers/bmcd_fft_checker.sv
dv/checkers/bmcd_post_checker.sv
dv/checkers/bmcd_plan_checker.sv
dv/checkers/bmcd_vv_checker.sv
dv/checkers/bmcd_vv_context_checker.sv
dv/checkers/bmcd_soft_checker.sv
dv/checkers/bmcd_tmon_checker.sv
dv/checkers/bmcd_rpt_checker.sv
dv/checkers/bmcd_csr_checker.sv
dv/checkers/bmcd_top_checker.sv
dv/checkers/bmcd_monitor_checker.sv
dv/top_s/bmcd_top_s_binds.sv
dv/top/tb_bmcd_top.sv
