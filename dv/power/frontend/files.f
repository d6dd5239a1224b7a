--trace
--trace-underscore
+define+BMCD_ASAP7_CELLS
rtl/common/bmcd_clock_gate.v
rtl/common/bmcd_ram_1r1w.v
rtl/common/bmcd_ram_rf_tile.v
rtl/common/bmcd_ram_sp.v
rtl/common/bmcd_ram_sp_tile.v
rtl/common/bmcd_round_shift.v
rtl/common/bmcd_saturate.v
rtl/in/bmcd_in_counter.v
rtl/in/bmcd_in_power.v
rtl/in/bmcd_in.v
rtl/common/bmcd_regfile_2r1w.v
rtl/pfb/bmcd_pfb_buffer.v
rtl/pfb/bmcd_pfb_branch.v
rtl/pfb/bmcd_pfb_reorder.v
rtl/pfb/bmcd_pfb.v
rtl/fft/bmcd_fft_twiddle.v
rtl/fft/bmcd_fft_delay.v
rtl/fft/bmcd_fft_stage.v
rtl/fft/bmcd_fft_rotator.v
rtl/fft/bmcd_fft.v
dv/power/frontend/ICGx1_ASAP7_75t_R.v
dv/power/frontend/tb_bmcd_power_frontend.sv
