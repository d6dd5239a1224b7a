+incdir+dv/top
dv/model/bmcd_model_pkg.sv
dv/top/bmcd_top_pkg.sv
dv/top_stim/tb_bmcd_top_stim.sv
