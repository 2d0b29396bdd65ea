# Rockford-DSP RTL, both builds (parameters set at the top)
rtl/rk_cdc.v
rtl/rk_cdiv.v
rtl/rk_cdiv_engine.v
rtl/rk_cmul.v
rtl/rk_cpr.v
rtl/rk_cpr_argmin.v
rtl/rk_cpr_bps.v
rtl/rk_cpr_derotate.v
rtl/rk_cpr_history.v
rtl/rk_cpr_metric.v
rtl/rk_cpr_rotate.v
rtl/rk_cpr_slip.v
rtl/rk_cpr_slip_start.v
rtl/rk_cpr_line_fix.v
rtl/rk_cpr_line.v
rtl/rk_cpr_unwrap.v
rtl/rk_cpr_window.v
rtl/rk_cpr_window_bank.v
rtl/rk_ctl.v
rtl/rk_ctl_axil.v
rtl/rk_ctl_regs.v
rtl/rk_ctl_cfg.v
rtl/rk_ctl_cd_store.v
rtl/rk_ctl_counter.v
rtl/rk_ctl_mon.v
rtl/rk_ctl_eqlock.v
rtl/rk_ctl_mon_err.v
rtl/rk_ctl_mon_norm.v
rtl/rk_ctl_mon_scale.v
rtl/rk_ctl_status.v
rtl/rk_ctl_tags.v
rtl/rk_ctl_tap.v
rtl/rk_delay.v
rtl/rk_delay_ctl.v
rtl/rk_demap.v
rtl/rk_fft.v
rtl/rk_fft_bfly3.v
rtl/rk_fft_bfly4.v
rtl/rk_fft_cmul.v
rtl/rk_fft_core.v
rtl/rk_fft_outer.v
rtl/rk_fft_sat.v
rtl/rk_fft_twiddle.v
rtl/rk_ingest.v
rtl/rk_ingest_deskew.v
rtl/rk_ingest_loop.v
rtl/rk_ingest_pol.v
rtl/rk_mimo.v
rtl/rk_mimo_bank.v
rtl/rk_mimo_bfly.v
rtl/rk_mimo_csa.v
rtl/rk_mimo_dot.v
rtl/rk_mimo_rebeat.v
rtl/rk_mimo_sym.v
rtl/rk_mimo_trk.v
rtl/rk_mimo_trk_grad.v
rtl/rk_mimo_trk_leak.v
rtl/rk_mimo_trk_preset.v
rtl/rk_mimo_trk_rate.v
rtl/rk_mimo_trk_rows.v
rtl/rk_mimo_trk_turn.v
rtl/rk_mimo_trk_frame.v
rtl/rk_mul.v
rtl/rk_rebeat.v
rtl/rk_recip.v
rtl/rk_rsat.v
rtl/rk_rx.v
rtl/rk_sync.v
rtl/rk_sync_cordic.v
rtl/rk_sync_corr_end.v
rtl/rk_sync_corr.v
rtl/rk_sync_count.v
rtl/rk_sync_fine.v
rtl/rk_sync_freq.v
rtl/rk_sync_line.v
rtl/rk_sync_lock.v
rtl/rk_sync_peak.v
rtl/rk_sync_search.v
rtl/rk_sync_word.v
rtl/rk_tag_flags.v
rtl/rk_tr.v
rtl/rk_tr_acq.v
rtl/rk_tr_farrow.v
rtl/rk_tr_godard.v
rtl/rk_tr_norm.v
rtl/rk_tr_pi.v
rtl/rk_tr_report.v
rtl/rk_tr_sum8.v
rtl/rk_tr_ted.v
rtl/rk_upd.v
rtl/rk_upd_carrier.v
rtl/rk_upd_err.v
rtl/rk_upd_espec.v
rtl/rk_upd_grad.v
rtl/rk_upd_gstore.v
rtl/rk_upd_hest.v
rtl/rk_upd_hest_comb.v
rtl/rk_upd_hest_advance.v
rtl/rk_upd_hest_corr.v
rtl/rk_upd_hest_fit.v
rtl/rk_upd_hest_fwd.v
rtl/rk_upd_intake.v
rtl/rk_upd_queue.v
rtl/rk_ram.v
rtl/rk_upd_ring.v
rtl/rk_upd_taps.v
rtl/rk_upd_transform.v
rtl/rk_upd_turn.v
rtl/rk_upd_write.v
