rtl/in/bmcd_in_counter.v
rtl/in/bmcd_in_power.v
rtl/in/bmcd_in.v
dv/checkers/bmcd_in_checker.sv
dv/smoke/in/bmcd_in_smoke_tb.sv
