rtl/rk_rsat.v
rtl/rk_delay_ctl.v
rtl/rk_tr_farrow.v
rtl/rk_tr_sum8.v
rtl/rk_tr_norm.v
rtl/rk_tr_godard.v
rtl/rk_tr_acq.v
rtl/rk_tr_pi.v
rtl/rk_tr_report.v
rtl/rk_tr_ted.v
rtl/rk_tr.v
dv/checkers/rk_tr_chk.sv
-f dv/unit/fft/files.f
rtl/rk_cmul.v
rtl/rk_cdc.v
