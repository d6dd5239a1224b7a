rtl/common/bmcd_clock_gate.v
rtl/common/bmcd_ram_sp.v
rtl/common/bmcd_ram_sp_tile.v
rtl/common/bmcd_ram_1r1w.v
rtl/common/bmcd_ram_rf_tile.v
rtl/common/bmcd_secded_enc.v
rtl/common/bmcd_secded_dec.v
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
rtl/csr/bmcd_csr_regs_read.v
rtl/csr/bmcd_csr_ecc_ram.v
rtl/csr/bmcd_csr_coef_ram.v
rtl/csr/bmcd_csr_apb.v
rtl/csr/bmcd_csr_plan_banks.v
rtl/csr/bmcd_csr_phase.v
rtl/csr/bmcd_csr_settings.v
rtl/csr/bmcd_csr_events.v
rtl/csr/bmcd_csr.v
dv/checkers/bmcd_csr_checker.sv
dv/smoke/csr/tb_bmcd_csr.sv
