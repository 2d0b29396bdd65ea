-f dv/unit/fft/files.f
rtl/rk_delay_ctl.v
rtl/rk_rsat.v
rtl/rk_cmul.v
rtl/rk_cdc.v
dv/checkers/rk_cdc_chk.sv
