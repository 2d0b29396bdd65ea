[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . --top upd_ring rk_upd_ring.v rk_upd_turn.v rk_ram.v upd_ring.sv
hierarchy -check -top upd_ring
prep -top upd_ring

[files]
../../rtl/rk_defs.vh
../../rtl/rk_upd_ring.v
../../rtl/rk_upd_turn.v
../../rtl/rk_ram.v
upd_ring.sv
