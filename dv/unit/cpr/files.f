rtl/rk_rsat.v
rtl/rk_cmul.v
rtl/rk_delay.v
rtl/rk_delay_ctl.v
rtl/rk_cpr_rotate.v
rtl/rk_cpr_metric.v
rtl/rk_cpr_window.v
rtl/rk_cpr_window_bank.v
rtl/rk_cpr_argmin.v
rtl/rk_cpr_bps.v
rtl/rk_cpr_unwrap.v
rtl/rk_cpr_slip.v
rtl/rk_cpr_slip_start.v
rtl/rk_cpr_line_fix.v
rtl/rk_ram.v
rtl/rk_cpr_line.v
rtl/rk_cpr_derotate.v
rtl/rk_cpr_history.v
rtl/rk_cpr.v
dv/checkers/rk_cpr_chk.sv
dv/checkers/rk_cpr_line_fix_chk.sv
dv/checkers/rk_cpr_cov.sv
