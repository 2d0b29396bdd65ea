rtl/rk_rsat.v
rtl/rk_delay.v
rtl/rk_delay_ctl.v
rtl/rk_fft.v
rtl/rk_fft_bfly3.v
rtl/rk_fft_bfly4.v
rtl/rk_fft_cmul.v
rtl/rk_fft_core.v
rtl/rk_fft_outer.v
rtl/rk_fft_sat.v
rtl/rk_fft_twiddle.v
rtl/rk_mimo_csa.v
rtl/rk_mimo_dot.v
rtl/rk_mimo_bank.v
rtl/rk_mimo_bfly.v
rtl/rk_mimo_rebeat.v
rtl/rk_mimo_sym.v
rtl/rk_mimo_trk.v
rtl/rk_mimo_trk_grad.v
rtl/rk_mimo_trk_leak.v
rtl/rk_mimo_trk_preset.v
rtl/rk_recip.v
rtl/rk_ram.v
rtl/rk_mimo_trk_rate.v
rtl/rk_mimo_trk_rows.v
rtl/rk_mimo_trk_turn.v
rtl/rk_mimo_trk_frame.v
rtl/rk_mimo.v
dv/checkers/rk_mimo_chk.sv
