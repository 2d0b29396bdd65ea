rtl/rk_rsat.v
rtl/rk_delay.v
rtl/rk_delay_ctl.v
rtl/rk_mul.v
rtl/rk_cmul.v
rtl/rk_fft_sat.v
rtl/rk_fft_bfly4.v
rtl/rk_fft_bfly3.v
rtl/rk_fft_cmul.v
rtl/rk_fft_twiddle.v
rtl/rk_fft_core.v
rtl/rk_fft_outer.v
rtl/rk_fft.v
rtl/rk_recip.v
rtl/rk_cdiv_engine.v
rtl/rk_cdiv.v
rtl/rk_ram.v
rtl/rk_upd_turn.v
rtl/rk_upd_ring.v
rtl/rk_upd_hest_corr.v
rtl/rk_upd_hest_fit.v
rtl/rk_upd_hest_fwd.v
rtl/rk_upd_hest_comb.v
rtl/rk_upd_hest_advance.v
rtl/rk_upd_hest.v
dv/checkers/rk_cdiv_cov.sv
