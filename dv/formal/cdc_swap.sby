[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . --blackboxed-module rk_fft --blackboxed-module rk_cmul --top cdc_swap rk_cdc.v rk_fft.v rk_cmul.v rk_delay.v rk_delay_ctl.v rk_rebeat.v rk_fft_sat.v rk_fft_bfly4.v rk_fft_bfly3.v rk_fft_cmul.v rk_fft_twiddle.v rk_fft_core.v rk_fft_outer.v rk_rsat.v cdc_swap.sv
hierarchy -check -top cdc_swap
cutpoint -blackbox
prep -top cdc_swap

[files]
../../rtl/rk_defs.vh
../../rtl/rk_cdc.v
../../rtl/rk_fft.v
../../rtl/rk_cmul.v
../../rtl/rk_delay.v
../../rtl/rk_delay_ctl.v
../../rtl/rk_rebeat.v
../../rtl/rk_fft_sat.v
../../rtl/rk_fft_bfly4.v
../../rtl/rk_fft_bfly3.v
../../rtl/rk_fft_cmul.v
../../rtl/rk_fft_twiddle.v
../../rtl/rk_fft_core.v
../../rtl/rk_fft_outer.v
../../rtl/rk_rsat.v
../../rtl/rk_twiddle_tab.vh
cdc_swap.sv
