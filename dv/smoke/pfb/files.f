rtl/common/bmcd_clock_gate.v
rtl/common/bmcd_saturate.v
rtl/common/bmcd_round_shift.v
rtl/common/bmcd_regfile_2r1w.v
rtl/pfb/bmcd_pfb_buffer.v
rtl/pfb/bmcd_pfb_branch.v
rtl/pfb/bmcd_pfb_reorder.v
rtl/pfb/bmcd_pfb.v
dv/checkers/bmcd_pfb_checker.sv
dv/smoke/pfb/bmcd_pfb_smoke_tb.sv
