[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . --top sync_line rk_sync_line.v rk_ram.v rk_rsat.v sync_line.sv
hierarchy -check -top sync_line
prep -top sync_line

[files]
../../rtl/rk_defs.vh
../../rtl/rk_sync_line.v
../../rtl/rk_ram.v
../../rtl/rk_rsat.v
sync_line.sv
