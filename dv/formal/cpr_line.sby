[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . --top cpr_line rk_cpr_line.v rk_cpr_line_fix.v rk_ram.v cpr_line.sv
hierarchy -check -top cpr_line
prep -top cpr_line

[files]
../../rtl/rk_cpr_line.v
../../rtl/rk_cpr_line_fix.v
../../rtl/rk_ram.v
cpr_line.sv
