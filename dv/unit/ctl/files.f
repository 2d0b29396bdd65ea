rtl/rk_ctl_counter.v
rtl/rk_ctl_cd_store.v
rtl/rk_ctl_status.v
rtl/rk_ctl_cfg.v
rtl/rk_ctl_tags.v
rtl/rk_ctl.v
rtl/rk_ctl_axil.v
rtl/rk_ctl_regs.v
dv/checkers/rk_ctl_chk.sv
dv/checkers/rk_ctl_cov.sv
