[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . --blackboxed-module rk_tr_ted --blackboxed-module rk_tr_farrow --top tr_accounting rk_tr.v rk_tr_ted.v rk_tr_farrow.v rk_delay.v rk_delay_ctl.v rk_tr_godard.v rk_tr_norm.v rk_tr_acq.v rk_tr_pi.v rk_tr_report.v rk_tr_sum8.v rk_rsat.v tr_accounting.sv
hierarchy -check -top tr_accounting
cutpoint -blackbox
cutpoint tr_accounting/w:u_tr.carry
prep -top tr_accounting

[files]
../../rtl/rk_defs.vh
../../rtl/rk_tr_farrow_tab.vh
../../rtl/rk_tr.v
../../rtl/rk_tr_ted.v
../../rtl/rk_tr_farrow.v
../../rtl/rk_delay.v
../../rtl/rk_delay_ctl.v
../../rtl/rk_tr_godard.v
../../rtl/rk_tr_norm.v
../../rtl/rk_tr_acq.v
../../rtl/rk_tr_pi.v
../../rtl/rk_tr_report.v
../../rtl/rk_tr_sum8.v
../../rtl/rk_rsat.v
tr_accounting.sv
