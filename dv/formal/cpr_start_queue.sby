[options]
mode bmc
depth 36

[engines]
abc bmc3

[script]
read_slang -I . --top cpr_start_queue rk_cpr_line_fix.v cpr_start_queue.sv
hierarchy -check -top cpr_start_queue
prep -top cpr_start_queue

[files]
../../rtl/rk_cpr_line_fix.v
cpr_start_queue.sv
