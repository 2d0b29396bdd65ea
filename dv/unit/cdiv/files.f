rtl/rk_rsat.v
rtl/rk_delay.v
rtl/rk_delay_ctl.v
rtl/rk_recip.v
rtl/rk_cdiv_engine.v
rtl/rk_cdiv.v
dv/checkers/rk_cdiv_chk.sv
dv/checkers/rk_cdiv_cov.sv
