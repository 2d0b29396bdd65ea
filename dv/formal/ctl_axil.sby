[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . --top ctl_axil rk_ctl_axil.v ctl_axil.sv
prep -top ctl_axil

[files]
../../rtl/rk_defs.vh
../../rtl/rk_ctl_axil.v
ctl_axil.sv
