rtl/rk_rsat.v
rtl/rk_delay.v
rtl/rk_delay_ctl.v
rtl/rk_sync_count.v
rtl/rk_ram.v
rtl/rk_sync_line.v
rtl/rk_sync_peak.v
rtl/rk_sync_corr_end.v
rtl/rk_sync_corr.v
rtl/rk_sync_cordic.v
rtl/rk_sync_word.v
rtl/rk_sync_fine.v
rtl/rk_sync_search.v
rtl/rk_sync_lock.v
rtl/rk_sync_freq.v
rtl/rk_tag_flags.v
rtl/rk_sync.v
dv/checkers/rk_sync_chk.sv
dv/checkers/rk_sync_lock_chk.sv
dv/checkers/rk_sync_line_chk.sv
dv/checkers/rk_sync_cov.sv
