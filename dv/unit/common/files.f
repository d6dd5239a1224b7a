--timescale 1ns/100ps
rtl/common/bmcd_clock_gate.v
rtl/common/bmcd_ram_sp_tile.v
rtl/common/bmcd_ram_rf_tile.v
rtl/common/bmcd_ram_sp.v
rtl/common/bmcd_ram_1r1w.v
rtl/common/bmcd_secded_enc.v
rtl/common/bmcd_secded_dec.v
rtl/common/bmcd_saturate.v
rtl/common/bmcd_round_shift.v
rtl/macros/bmcd_fakeram_model.v
rtl/macros/bmcd_fakeregfile_model.v
rtl/macros/fakeram7_2048x39.v
rtl/macros/fakeram7_256x256.v
rtl/macros/fakeram7_256x34.v
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeram7_128x64.v
rtl/macros/fakeram7_64x256.v
rtl/macros/fakeram7_64x28.v
rtl/macros/fakeram7_64x25.v
rtl/macros/fakeram7_64x21.v
rtl/macros/fakeram_256x128.v
rtl/macros/fakeram_256x64.v
rtl/macros/fakeram_512x8.v
rtl/macros/fakeram_64x22.v
rtl/macros/fakeram_64x20.v
rtl/macros/fakeram_32x46.v
rtl/macros/fakeregfile_128x64.v
rtl/macros/fakeregfile_64x64.v
rtl/macros/fakeregfile_32x46.v
dv/unit/common/tb_secded_lane.sv
dv/unit/common/tb_round_lane.sv
dv/unit/common/tb_clock_gate_lane.sv
dv/unit/common/tb_ram_sp_lane.sv
dv/unit/common/tb_ram_1r1w_lane.sv
dv/unit/common/tb_common.sv
