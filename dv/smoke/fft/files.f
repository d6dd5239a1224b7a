rtl/common/bmcd_clock_gate.v
rtl/fft/bmcd_fft_twiddle.v
rtl/common/bmcd_ram_1r1w.v
rtl/fft/bmcd_fft_delay.v
rtl/fft/bmcd_fft_stage.v
rtl/fft/bmcd_fft_rotator.v
rtl/fft/bmcd_fft.v
dv/checkers/bmcd_fft_checker.sv
dv/smoke/fft/bmcd_fft_smoke_tb.sv
