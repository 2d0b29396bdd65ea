Unit timing
===========

``make synth`` maps each line of ``syn/units.txt`` alone to ASAP7 RVT cells and times it at the slow corner before layout, with an ideal clock and no buffering of high-fanout nets. The target is no negative setup slack at 1.870 ns. A line with ``model`` is judged on its register-to-register paths, because its ports are timed through its model in the parent. Every Yosys run is capped at 10 GB (``SYN_MEMORY``), and hold slack before clock-tree synthesis is reported only.

The figures come from several runs of ``SYN_JOBS=1 SYN_BOX_JOBS=1 SYN_TIMEOUT=5400 make synth SYN_PICK='...'`` on this RTL, one or two lines at a time on a shared machine. The lines rerun for the current figures ran with an 8 GB cap (``SYN_MEMORY=8000000000``). The lines marked "earlier run" were measured by the earlier flow, and the RTL of those modules has not changed since, unless the note says so.

.. csv-table::
   :header: Line, Build, Worst setup slack, Note
   :widths: 25, 10, 25, 40

   "rk_mul, rk_recip", "any", "+308.1, +213.4 ps", "earlier run"
   "rk_cmul, rk_fft_bfly3, rk_fft_bfly4 (``INVERSE=0``, ``1``), rk_fft_cmul", "any", "+245.3, +408.7, +686.5, +737.7, +230.7 ps", ""
   "rk_sync_cordic, rk_sync_word, rk_sync_count", "any", "+155.0, +747.5, +1229.5 ps", "rk_sync_count earlier run"
   "rk_sync_peak, rk_sync_fine, rk_sync_lock, rk_sync_freq", "reduced", "+703.0, +785.6, +492.2, +73.7 ps", "rk_sync_freq earlier run, on its RTL before the delay line, the second peak and the fine-sum rule"
   "rk_sync_search ``u_corr_x``, ``u_corr_y``, whole", "reduced", "+1190.7, +1190.7, +945.9 ps", ""
   "rk_sync", "reduced", "+842.0 ps", "submodules as black boxes"
   "rk_ingest_pol, rk_ingest_loop, rk_ingest", "reduced", "+354.0, +489.3, +141.9 ps", "the rk_ingest figure was scored with ``syn/sta.tcl`` and ``syn/summary.py`` on the netlist of the run, because ``make synth`` failed the line on four endpoints driven by a constant"
   "rk_tr_farrow, rk_tr_godard, rk_tr_ted, rk_tr_pi, rk_tr_acq, rk_tr", "reduced", "+511.2, +15.0, +131.5, +568.0, +197.6, +86.7 ps", "with the half-symbol step of the timing loop. The submodules register to register, rk_tr with rk_tr_farrow and rk_tr_ted as black boxes. rk_tr_acq is +12.9 ps through its ports with the standard 400 ps input delay, after its CORDIC picks the angle sum by the sign of y1. rk_tr_ted was rerun with the three window sums of the lock check (worst path in a CORDIC stage of rk_tr_acq), rk_tr was not rerun after the CORDIC change"
   "rk_cdiv", "reduced", "+176.6 ps", "earlier run"
   "rk_ctl, rk_ctl_axil, rk_ctl_regs, rk_ctl_mon", "reduced", "+188.8, +788.6, +528.7, +243.6 ps", "rk_ctl_mon with the decision-error lock that rk_ctl_eqlock held before, not rerun with the lock from the output power, the others earlier run"
   "rk_demap, whole and one group (``BLOCK_BEATS=20``)", "reduced", "+185.6, +293.2 ps", "earlier run"
   "rk_cpr_metric (``IN_W`` 12, 13), rk_cpr_rotate (coarse, fine)", "reduced", "+1024.8, +1062.1, +981.2, +714.5 ps", ""
   "rk_cpr_slip X and Y, rk_cpr_argmin (``COUNT`` 30, 62), rk_cpr_window_bank (``COUNT`` 62, 30)", "reduced", "+456.6, +447.1, +1128.0, +857.8, +1073.2, +1048.5 ps", ""
   "rk_cpr_unwrap, rk_cpr_line, rk_cpr_derotate, rk_cpr_history, rk_cpr_slip_start, rk_cpr_line_fix", "reduced", "+256.9, +974.7, +250.0, +1447.5, +926.8, +289.8 ps", "rk_cpr_unwrap with its queue of offsets (worst path in the rotation multiplier), rk_cpr_line_fix earlier run"
   "rk_cpr_bps", "reduced", "+577.7 ps", "leaf models, whose rotators take any coefficient, so the figure is pessimistic"
   "rk_cpr", "reduced", "+5.3 ps", "worst path from ``s_beat`` into ``u_derotate``; timing rerun with ``syn/sta.tcl`` after a fix to its model names"
   "rk_fft (``IN_W=12``, ``IN_W=14`` forward, inverse)", "reduced", "+172.2, +168.2, +169.8 ps", "every multiplier keeps its own twiddle register and every rotating twiddle its own copy of the beat"
   "rk_upd_err, rk_upd_hest_comb, rk_upd_ring, rk_upd_taps", "reduced", "+163.8, +190.4, +1100.2, +1642.1 ps", "rk_upd_ring with rk_upd_turn, its rk_ram a black box timed through the model of a four-word copy (+1565.4 ps), which leaves out a macro's access time. rk_upd_ring and rk_upd_taps register to register"
   "rk_mimo_bank, rk_mimo_bfly, rk_mimo_rebeat", "reduced", "+1302.7, +232.4, +1214.3 ps", "rk_mimo_bfly maps one shared rk_mimo_dot. rk_mimo_rebeat register to register"
   "rk_cdc, rk_cmul (``OUT_W=29 SHIFT=0``), rk_sync_line", "reduced", "+1095.0, +255.9, +780.1 ps", "rk_cdc with its transforms and rk_cmul as black boxes. rk_sync_line with its rk_ram timed through a four-word model (+1594.5 ps)"
   "rk_mimo_trk_grad, rk_mimo_trk_leak, rk_mimo_trk_rate, rk_mimo_trk_turn (two), rk_mimo_trk_preset, rk_mimo_trk", "reduced", "+565.0, +176.0, +216.0, +587.1 and +351.3, +169.3, +41.2 ps", "the second-order loop with the preset at a training-derived swap. The submodules register to register, rk_mimo_trk_preset with its two rk_mimo_trk_turn and its store (rk_ram, four-word model +1594.5 ps) as black boxes, and rk_mimo_trk with its submodules as black boxes"
   "rk_fft_outer (forward, inverse), rk_fft (inverse, forward ``IN_W=12``)", "full width", "+353.4, +382.9, +219.8, +419.8 ps", ""
   "rk_tr_ted, rk_tr, rk_cpr_unwrap (``SY=120``)", "full width", "+75.5, +40.3, +260.0 ps", "rk_tr_ted was not rerun after the lock check changed to three window sums (+67.4 ps on a form with two of them). rk_tr_ted with the half-symbol step was -4.0 ps on a CORDIC stage of rk_tr_acq, whose z add waited for the sign of the y add. The stage now adds both angle sums beside the y add and picks one by that sign, and the worst path moved into the Godard sums. rk_tr with rk_tr_farrow and rk_tr_ted as black boxes, worst path from ``block_reg`` to ``position_reg``"
   "rk_upd_hest_fwd", "reduced", "+225.3 ps", "register to register and with its ports. The store is read through constant slices, and every bin keeps its own add and clear registers"
   "rk_upd_grad, rk_upd_intake, rk_upd_write", "reduced", "+197.1, +959.6, +957.0 ps", "register to register"
   "rk_upd_hest", "reduced", "+215.8 ps", "rk_upd_hest_corr, rk_upd_hest_comb, rk_upd_hest_fwd, rk_upd_ring and rk_sync_cordic as black boxes, rk_upd_hest_fit flattened, 440,124 cells. The worst path is a product inside rk_upd_hest_fit. With the block record of the refusal, the path from ``cd_valid`` to ``hold`` has +616.5 ps and the registered record reads +1079.9 ps or more to ``hold`` (OpenSTA on the netlist of the line with the standard 400 ps input and output delays)"
   "rk_upd_hest_fit", "reduced", "+198.5 ps", "register to register. It is -106.6 ps through its ports with the standard 400 ps input delay, and those paths meet 1.870 ns inside rk_upd_hest (above)"
   "rk_upd_hest_advance", "reduced", "+147.1 ps", "register to register (``SYN_UNITS=rk_upd_hest_advance make synth``), 136,673 cells, with its store of 64 reports as flip-flops. The worst path is a product of the turn. rk_upd_hest_comb, rk_upd_hest and rk_upd were not rerun with the ports of the turn"
   "rk_mimo", "reduced", "+354.3 ps", "rk_mimo_bank, rk_mimo_bfly, rk_mimo_rebeat, rk_mimo_trk and the inverse rk_fft as black boxes through the models of their own lines"
   "rk_upd_hest_corr", "reduced", "+208.4 ps", "register to register, +140.4 ps with its ports"
   "rk_upd_gstore", "reduced", "+359.9 ps", "the gradient store behind rk_ram (four-word model +1594.5 ps), judged through its ports"
   "rk_upd_transform", "reduced", "+948.2 ps", "register to register (+883.3 ps with its ports), with rk_upd_grad, rk_upd_taps, both rk_fft and the store of rk_upd_gstore (rk_ram, four-word model +1594.5 ps) as black boxes"
   "rk_upd whole", "reduced", "+156.8 ps", "rk_upd_intake, rk_upd_transform, rk_upd_write, the correlator, combiner, forward stage, ring and CORDIC of rk_upd_hest, and the transform of the H path as black boxes through the models of their own lines. The worst path is a product inside rk_upd_hest_fit, so every path between the children meets 1.870 ns with more to spare"
   "rk_cpr_window_bank (``COUNT`` 152, 120), rk_sync_corr (``SY=120``), rk_fft after the twiddle change", "full width", "not run", "rk_sync_corr stopped at its 10 GB cap during mapping in an earlier run. The full-width twiddles are constants, so the twiddle change adds no logic there"
   "rk_sync_corr (``SY=120``)", "full width", "no result", "stopped at its 10 GB cap during mapping after 616 s"
   "rk_cpr_window_bank (``COUNT`` 152, 120)", "full width", "not run", "the reduced ``COUNT=62`` line alone took 1,148 s and 2.6 GB"

Layout
------

``make pnr`` takes one design through the OpenROAD flow to the finished layout, and ``syn/pnr_summary.py`` reads the result. The target is every net routed, no routing DRC violation, and no negative setup or hold slack at the WC and BC corners after routing, timed with the extracted parasitics and the propagated clock against the same 1.870 ns and port delays as above. The flow repairs hold to 20 ps beyond the target (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``), because the extracted parasitics of the first rk_recip layout took 1.5 ps more than the repair had left on a BC hold path between two registers of a delay line (-1.5 ps).

Each run below used ``SYN_JOBS=2`` (two cores) and was stopped if the resident memory of the flow passed 8 GB. The cell count is that of the routed design, without fill and tap cells.

.. csv-table::
   :header: Design, Cells, WC setup / hold, BC setup / hold, Run, Note
   :widths: 20, 10, 18, 18, 14, 20

   "rk_recip", "7,206", "+735.5 / +85.6 ps", "+1248.0 / +16.2 ps", "11.7 min, 2.4 GB", "the reciprocal of rk_cdiv_engine"
   "rk_cmul", "13,095", "+489.7 / +89.4 ps", "+1211.4 / +16.5 ps", "16.7 min, 3.6 GB", "the complex multiplier with its default parameters"
   "rk_sync_cordic", "3,790", "+562.5 / +86.7 ps", "+1100.3 / +18.1 ps", "6.2 min, 1.8 GB", ""
   "rk_tr_farrow", "13,496", "+303.8 / +81.6 ps", "+906.4 / +16.5 ps", "22.7 min, 3.8 GB", "worst setup path from the ``taps`` input port"

Every net of these designs is routed, with no routing DRC violation.

The designs below did not finish:

.. csv-table::
   :header: Design, Reason
   :widths: 30, 70

   "rk_ingest (``LANE_SAMPLES=16 BLOCK_BEATS=4``)", "stopped at 8 GB in the synthesis step of the flow, with 409,648 generic gates going into ABC. Its two rk_ingest_pol map to 69,077 cells each in ``make synth``"
   "rk_mimo_trk_preset", "242,113 cells and two ``fakeregfile_64x64`` macros after the synthesis step of the flow. The run was stopped at floorplan, because a design of that size does not fit the time and memory of a layout here"
   "rk_sync_line (``SY=30 BLOCK_BEATS=4``)", "the 16 ``fakeregfile_128x64`` macros take their write data, addresses and enables from the input ports, through the rounding of the entries but no register. After clock-tree synthesis 1,246 macro inputs missed hold, the worst by 328.9 ps, because the 20 ps minimum input delay does not cover the clock latency at the macros. The hold repair stopped at its buffer limit (RSZ-0060) after 2,101 buffers, and the flow stopped"
   "rk_tr_pi", "2,077 cells after synthesis. After clock-tree synthesis 243 endpoints missed hold, the worst by 136.2 ps (``ki_reg`` from the configuration ports through one multiplexer), because the 20 ps minimum input delay does not cover the clock latency. The hold repair stopped at its buffer limit (RSZ-0060) after 457 buffers with -37.6 ps left, and the flow stopped"
   "rk_cdiv (``LANE_SAMPLES=16 BLOCK_BEATS=4``)", "181,765 cells in an earlier run. It holds two rk_cdiv_engine, so each is about 90,000 cells, and only rk_recip was laid out"


Netlist reset
-------------

``make netlist`` runs one netlist of ``make synth`` in Icarus with the ASAP7 RVT cell models, so every flip-flop starts unknown. The testbench from ``syn/netlist_tb.py`` holds ``rst_n`` low for 8 cycles with every other input at zero, runs 24 more cycles, and fails if any control output named in ``NETLIST_CONTROLS`` still holds an unknown bit. You choose the netlist by the folder of its line (``NETLIST_LINE``). A netlist with black boxes is refused.

The whole reduced chain cannot be run this way, because it does not fit the memory of the shared machine as one netlist. rk_cpr_bps alone went over 11 GB flattened in Yosys, and ``make synth`` keeps the larger units as black boxes. The netlists below are the largest that were run.

.. csv-table::
   :header: Line, Cells, Control outputs known after reset, Outputs left unknown, Run
   :widths: 22, 10, 25, 28, 15

   "rk_upd_hest_corr ``BLOCK_BEATS=4``", "592,489", "``ready``, ``done``", "``taps_re``, ``taps_im`` and ``tap_index``, the rotation index of each lag, which has no reset and is written while the correlator prepares its taps. A first run that listed ``tap_index`` with the controls failed on it", "3.8 min, 6.1 GB"
   "rk_upd_hest_comb ``BLOCK_BEATS=4``", "178,050", "``done``, ``rd_index``, ``h_valid``, ``h_id``", "``w_re``, ``w_im`` and ``w_keep``. The keep flags have no reset, and rk_upd_hest reads them only in its write state, which follows the combiner's ``done``", "5.4 min, 1.8 GB"
   "rk_upd_write ``BLOCK_BEATS=4``", "10,728", "``wr_valid``, ``swap_req``, ``busy``, ``rd_entry``, ``rd_beat``, ``wr_entry``, ``wr_beat``, ``step_mu_shift``, ``update_event``", "``write_head``, the head entry of the job queue, which is only read with the queue's not-empty flag. A first run that listed ``write_head`` with the controls failed on it. ``wr_re``, ``wr_im`` and ``update_event`` are known", "under 1 min"
