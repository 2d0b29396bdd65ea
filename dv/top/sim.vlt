// Top-level simulation settings

`verilator_config

// Keep one copy of the code of each module used by both polarizations
no_inline -module "rk_cpr_bps"
no_inline -module "rk_cpr_unwrap"
no_inline -module "rk_fft"
no_inline -module "rk_ingest_pol"
no_inline -module "rk_sync_corr"
