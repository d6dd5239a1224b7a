rtl/common/bmcd_clock_gate.v
rtl/common/bmcd_ram_1r1w.v
rtl/fft/bmcd_fft_twiddle.v
rtl/fft/bmcd_fft_delay.v
rtl/fft/bmcd_fft_stage.v
rtl/fft/bmcd_fft_rotator.v
rtl/fft/bmcd_fft.v
