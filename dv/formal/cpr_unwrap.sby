[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . --top cpr_unwrap rk_cpr_unwrap.v rk_delay_ctl.v rk_delay.v rk_cmul.v rk_rsat.v cpr_unwrap.sv
hierarchy -check -top cpr_unwrap
prep -top cpr_unwrap

[files]
../../rtl/rk_cpr_tab.vh
../../rtl/rk_cpr_unwrap.v
../../rtl/rk_delay_ctl.v
../../rtl/rk_delay.v
../../rtl/rk_cmul.v
../../rtl/rk_rsat.v
cpr_unwrap.sv
