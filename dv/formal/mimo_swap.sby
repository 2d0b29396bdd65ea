[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . --blackboxed-module rk_mimo_bfly --blackboxed-module rk_fft --blackboxed-module rk_mimo_rebeat --blackboxed-module rk_mimo_trk --top mimo_swap rk_mimo.v rk_mimo_bank.v rk_delay_ctl.v rk_delay.v rk_mimo_bfly.v rk_fft.v rk_mimo_rebeat.v rk_mimo_trk.v rk_fft_sat.v rk_fft_bfly4.v rk_fft_bfly3.v rk_fft_cmul.v rk_fft_twiddle.v rk_fft_core.v rk_fft_outer.v rk_rsat.v rk_mimo_csa.v rk_mimo_dot.v rk_mimo_sym.v rk_mimo_trk_grad.v rk_mimo_trk_leak.v rk_mimo_trk_preset.v rk_recip.v rk_ram.v rk_mimo_trk_rate.v rk_mimo_trk_rows.v rk_mimo_trk_turn.v rk_mimo_trk_frame.v mimo_swap.sv
hierarchy -check -top mimo_swap
cutpoint -blackbox
prep -top mimo_swap

[files]
../../rtl/rk_defs.vh
../../rtl/rk_twiddle_tab.vh
../../rtl/rk_recip_seed.vh
../../rtl/rk_cpr_tab.vh
../../rtl/rk_mimo.v
../../rtl/rk_mimo_bank.v
../../rtl/rk_delay_ctl.v
../../rtl/rk_delay.v
../../rtl/rk_mimo_bfly.v
../../rtl/rk_fft.v
../../rtl/rk_mimo_rebeat.v
../../rtl/rk_mimo_trk.v
../../rtl/rk_fft_sat.v
../../rtl/rk_fft_bfly4.v
../../rtl/rk_fft_bfly3.v
../../rtl/rk_fft_cmul.v
../../rtl/rk_fft_twiddle.v
../../rtl/rk_fft_core.v
../../rtl/rk_fft_outer.v
../../rtl/rk_rsat.v
../../rtl/rk_mimo_csa.v
../../rtl/rk_mimo_dot.v
../../rtl/rk_mimo_sym.v
../../rtl/rk_mimo_trk_grad.v
../../rtl/rk_mimo_trk_leak.v
../../rtl/rk_mimo_trk_preset.v
../../rtl/rk_recip.v
../../rtl/rk_ram.v
../../rtl/rk_mimo_trk_rate.v
../../rtl/rk_mimo_trk_rows.v
../../rtl/rk_mimo_trk_turn.v
../../rtl/rk_mimo_trk_frame.v
mimo_swap.sv
