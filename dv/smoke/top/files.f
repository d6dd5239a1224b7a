-f rtl/bmcd_s.f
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
dv/smoke/top/tb_bmcd_top.sv
