rtl/rk_rsat.v
rtl/rk_tr_sum8.v
rtl/rk_ingest_deskew.v
rtl/rk_ingest_pol.v
rtl/rk_ingest_loop.v
rtl/rk_ingest.v
dv/checkers/rk_ingest_chk.sv
