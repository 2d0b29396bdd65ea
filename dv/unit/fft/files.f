rtl/rk_delay.v
rtl/rk_fft_sat.v
rtl/rk_fft_bfly4.v
rtl/rk_fft_bfly3.v
rtl/rk_fft_cmul.v
rtl/rk_fft_twiddle.v
rtl/rk_fft_core.v
rtl/rk_fft_outer.v
rtl/rk_fft.v
dv/checkers/rk_fft_chk.sv
