+incdir+dv/top
+incdir+dv/top/env
+incdir+dv/top_a
-f rtl/bmcd_a.f
dv/top/bmcd_top_pkg.sv
dv/top/env/bmcd_top_if.sv
dv/top_a/bmcd_top_a_pkg.sv
dv/checkers/bmcd_in_checker.sv
dv/checkers/bmcd_pfb_checker.sv
dv/checkers/bmcd_fft_checker.sv
dv/checkers/bmcd_post_checker.sv
dv/checkers/bmcd_plan_checker.sv
dv/checkers/bmcd_pre_checker.sv
dv/checkers/bmcd_soft_checker.sv
dv/checkers/bmcd_tmon_checker.sv
dv/checkers/bmcd_rpt_checker.sv
dv/checkers/bmcd_csr_checker.sv
dv/top_a/tb_bmcd_top_a.sv
