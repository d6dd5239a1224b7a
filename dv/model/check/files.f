dv/model/bmcd_model_pkg.sv
dv/model/check/tb_bmcd_model_check.sv
