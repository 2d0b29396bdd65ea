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
rtl/rk_upd_queue.v
rtl/rk_upd_err.v
rtl/rk_upd_carrier.v
rtl/rk_upd_espec.v
rtl/rk_upd_grad.v
rtl/rk_upd_taps.v
rtl/rk_upd_gstore.v
rtl/rk_mul.v
rtl/rk_cmul.v
rtl/rk_recip.v
rtl/rk_sync_cordic.v
rtl/rk_ram.v
rtl/rk_upd_turn.v
rtl/rk_upd_ring.v
rtl/rk_upd_hest_corr.v
rtl/rk_upd_hest_fit.v
rtl/rk_upd_hest_fwd.v
rtl/rk_upd_hest_comb.v
rtl/rk_upd_hest_advance.v
rtl/rk_upd_hest.v
rtl/rk_upd_intake.v
rtl/rk_upd_transform.v
rtl/rk_upd_write.v
rtl/rk_upd.v
dv/checkers/rk_upd_chk.sv
dv/checkers/rk_fft_chk.sv
dv/checkers/rk_upd_cov.sv
