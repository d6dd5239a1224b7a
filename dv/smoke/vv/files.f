rtl/common/bmcd_clock_gate.v
rtl/common/bmcd_ram_sp.v
rtl/common/bmcd_ram_sp_tile.v
rtl/common/bmcd_ram_1r1w.v
rtl/common/bmcd_ram_rf_tile.v
rtl/macros/bmcd_fakeram_model.v
rtl/macros/bmcd_fakeregfile_model.v
rtl/macros/fakeram7_128x64.v
rtl/macros/fakeram7_2048x39.v
rtl/macros/fakeram7_256x256.v
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeram7_256x34.v
rtl/macros/fakeram7_64x21.v
rtl/macros/fakeram7_64x25.v
rtl/macros/fakeram7_64x256.v
rtl/macros/fakeram7_64x28.v
rtl/macros/fakeram_256x128.v
rtl/macros/fakeram_256x64.v
rtl/macros/fakeram_32x46.v
rtl/macros/fakeram_512x8.v
rtl/macros/fakeram_64x20.v
rtl/macros/fakeram_64x22.v
rtl/macros/fakeregfile_128x64.v
rtl/macros/fakeregfile_32x46.v
rtl/macros/fakeregfile_64x64.v
rtl/common/bmcd_counter.v
rtl/common/bmcd_fifo.v
rtl/common/bmcd_give_up_timers.v
rtl/common/bmcd_cordic.v
rtl/common/bmcd_quarter_table.v
rtl/common/bmcd_polar_rebuild.v
rtl/common/bmcd_decision_rotate.v
rtl/common/bmcd_esn0_code.v
rtl/vv/bmcd_vv.v
rtl/vv/bmcd_vv_back.v
rtl/vv/bmcd_vv_intake.v
rtl/vv/bmcd_vv_context.v
rtl/vv/bmcd_vv_front.v
rtl/vv/bmcd_vv_lane.v
rtl/vv/bmcd_vv_power_table.v
dv/checkers/bmcd_vv_checker.sv
dv/checkers/bmcd_vv_context_checker.sv
dv/smoke/vv/tb_vv.sv
