rtl/common/bmcd_clock_gate.v
rtl/common/bmcd_ram_sp.v
rtl/common/bmcd_ram_sp_tile.v
rtl/macros/bmcd_fakeram_model.v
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
rtl/common/bmcd_fifo.v
rtl/common/bmcd_counter.v
rtl/rpt/bmcd_rpt_drain.v
rtl/rpt/bmcd_rpt.v
dv/checkers/bmcd_rpt_checker.sv
dv/smoke/rpt/tb_rpt.sv
