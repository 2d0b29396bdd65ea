rtl/rk_rsat.v
rtl/rk_delay.v
rtl/rk_delay_ctl.v
rtl/rk_demap.v
dv/checkers/rk_demap_chk.sv
