rtl/common/bmcd_clock_gate.v
rtl/common/bmcd_ram_1r1w.v
rtl/common/bmcd_ram_rf_tile.v
rtl/common/bmcd_ram_sp.v
rtl/common/bmcd_ram_sp_tile.v
rtl/common/bmcd_round_shift.v
rtl/common/bmcd_saturate.v
rtl/common/bmcd_secded_dec.v
rtl/common/bmcd_secded_enc.v
rtl/in/bmcd_in.v
rtl/in/bmcd_in_counter.v
rtl/in/bmcd_in_power.v
dv/model/bmcd_model_pkg.sv
dv/unit/in/tb_bmcd_in.sv
