rtl/common/bmcd_clock_gate.v
rtl/common/bmcd_ram_1r1w.v
rtl/common/bmcd_ram_rf_tile.v
rtl/common/bmcd_ram_sp.v
rtl/common/bmcd_ram_sp_tile.v
rtl/common/bmcd_round_shift.v
rtl/common/bmcd_saturate.v
rtl/common/bmcd_secded_dec.v
rtl/common/bmcd_secded_enc.v
rtl/pfb/bmcd_pfb.v
rtl/common/bmcd_regfile_2r1w.v
rtl/pfb/bmcd_pfb_branch.v
rtl/pfb/bmcd_pfb_buffer.v
rtl/pfb/bmcd_pfb_reorder.v
dv/model/bmcd_model_pkg.sv
dv/model/bmcd_coef_rom_pkg.sv
dv/unit/pfb/tb_bmcd_pfb.sv
