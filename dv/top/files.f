dv/common/rk_adc_driver.sv
dv/common/rk_axil_master.sv
dv/common/rk_llr_sink.sv
dv/checkers/rk_rx_chk.sv
-f rtl/rk_rx.f
dv/checkers/rk_ingest_chk.sv
dv/checkers/rk_tr_chk.sv
dv/checkers/rk_fft_chk.sv
dv/checkers/rk_cdc_chk.sv
dv/checkers/rk_mimo_chk.sv
dv/checkers/rk_sync_chk.sv
dv/checkers/rk_sync_lock_chk.sv
dv/checkers/rk_sync_line_chk.sv
dv/checkers/rk_cpr_chk.sv
dv/checkers/rk_cpr_line_fix_chk.sv
dv/checkers/rk_demap_chk.sv
dv/checkers/rk_ctl_chk.sv
dv/checkers/rk_cdiv_chk.sv
dv/checkers/rk_upd_chk.sv
dv/checkers/rk_rx_cov.sv
dv/checkers/rk_ctl_cov.sv
dv/checkers/rk_cdiv_cov.sv
dv/checkers/rk_sync_cov.sv
dv/checkers/rk_upd_cov.sv
dv/checkers/rk_cpr_cov.sv
