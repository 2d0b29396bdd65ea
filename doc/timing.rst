Unit timing
===========

``make synth`` maps each line of ``syn/units.txt`` alone to ASAP7 RVT cells and times it at the slow corner before layout, with an ideal clock and no buffering of high-fanout nets. The target is no negative setup slack at 1.870 ns. A line with ``model`` is judged on its register-to-register paths, because its ports are timed through its model in the parent. Every Yosys and OpenSTA run is capped at the memory figure of its line, never above 10 GB (``SYN_MEMORY``), and hold slack before clock-tree synthesis is reported only.

The figures below come from runs of this RTL on a shared machine, one line per row in the order of ``syn/units.txt``. The diagnostic run was ``SYN_JOBS=3 SYN_BOX_JOBS=1 make synth`` on the RTL before rk_sync_corr_end, whose other modules are those of this tree. The own runs were ``make synth SYN_PICK='...'`` of this tree with two lines at a time, and they read the models of the diagnostic run where they needed them. The time is that of Yosys and OpenSTA together, and the memory is the larger peak of the two. Every line with a figure meets 1.870 ns. A last run (``SYN_JOBS=3 SYN_PICK=...`` of this tree, beside other work) took the 17 lines that neither had reached, with the models of both runs, and was stopped after five of them to free the machine. The 14 lines marked "no result" have no figure on this RTL, among them rk_cpr and its delay line with ``LABEL_W=28``. The derotation, the history and the delay line of rk_cpr take a 28-bit label from rk_cpr, and their model lines had the default of 27, which the rk_cpr line found when it was run.

.. csv-table::
   :header: Line, Worst setup slack, Cells, Note
   :widths: 40, 14, 12, 34

   "rk_mul", "+308.1 ps", "804", "diagnostic run, 7 s, 0.2 GB"
   "rk_cmul", "+245.3 ps", "3,486", "register to register, diagnostic run, 8 s, 0.2 GB"
   "rk_recip", "+213.4 ps", "2,672", "diagnostic run, 8 s, 0.2 GB"
   "rk_fft_bfly3", "+408.7 ps", "2,456", "register to register, diagnostic run, 6 s, 0.2 GB"
   "rk_fft_bfly4", "+686.5 ps", "2,022", "register to register, diagnostic run, 6 s, 0.2 GB"
   "rk_fft_bfly4 INVERSE=1", "+737.7 ps", "2,052", "register to register, diagnostic run, 6 s, 0.2 GB"
   "rk_fft_cmul", "+230.7 ps", "3,538", "diagnostic run, 6 s, 0.2 GB"
   "rk_sync_cordic", "+155.0 ps", "1,694", "register to register, own run, 10 s, 0.2 GB"
   "rk_sync_cordic IN_W=13", "+139.7 ps", "1,604", "register to register, own run, 11 s, 0.2 GB"
   "rk_sync_word", "+747.5 ps", "909", "register to register, own run, 9 s, 0.2 GB"
   "rk_sync_count", "+1229.5 ps", "1,429", "diagnostic run, 8 s, 0.2 GB"
   "rk_sync_peak SY=30 BLOCK_BEATS=4", "+698.6 ps", "129,352", "register to register, diagnostic run, 456 s, 0.6 GB"
   "rk_sync_peak SY=30 BLOCK_BEATS=4 FRAME=1", "+697.3 ps", "158,917", "register to register, own run, 588 s, 1.3 GB"
   "rk_sync_fine SY=30 BLOCK_BEATS=4", "+780.3 ps", "6,857", "register to register, diagnostic run, 19 s, 0.2 GB"
   "rk_sync_lock", "+496.7 ps", "2,033", "diagnostic run, 9 s, 0.2 GB"
   "rk_mimo_trk_grad SY=30", "+565.0 ps", "64,804", "register to register, diagnostic run, 927 s, 0.5 GB"
   "rk_mimo_trk_leak", "+176.0 ps", "33,743", "register to register, diagnostic run, 49 s, 0.3 GB"
   "rk_mimo_trk_rate", "+230.1 ps", "105,588", "register to register, diagnostic run, 1,128 s, 0.7 GB"
   "rk_mimo_trk_frame", "+249.7 ps", "16,838", "register to register, own run, 45 s, 0.2 GB"
   "rk_mimo_trk_turn X_W=14 SHIFT=6 OUT_W=20", "+577.6 ps", "47,369", "register to register, diagnostic run, 407 s, 0.4 GB"
   "rk_mimo_trk_turn X_W=24 SHIFT=12 OUT_W=24", "+346.3 ps", "73,607", "register to register, diagnostic run, 699 s, 0.5 GB"
   "rk_ram WIDTH=120 ADDR_W=6 DEPTH=4", "+1594.5 ps", "2,623", "register to register, diagnostic run, 34 s, 0.2 GB"
   "rk_mimo_trk_preset", "+102.8 ps", "45,707", "register to register, diagnostic run, 81 s, 0.3 GB"
   "rk_mimo_trk BLOCK_BEATS=4", "+37.9 ps", "975,844", "register to register, last run, 82 s synthesis, 2.8 GB"
   "rk_cdiv LANE_SAMPLES=16 BLOCK_BEATS=4", "+188.7 ps", "64,903", "diagnostic run, 259 s, 0.4 GB"
   "rk_ctl LANE_SAMPLES=16 BLOCK_BEATS=4", "+202.8 ps", "259,752", "diagnostic run, 812 s, 1.4 GB"
   "rk_ctl_axil", "+788.6 ps", "511", "diagnostic run, 8 s, 0.2 GB"
   "rk_ctl_regs LANE_SAMPLES=16 BLOCK_BEATS=4 COUNTERS=24", "+538.2 ps", "1,605", "own run, 15 s, 0.2 GB"
   "rk_demap LANE_SAMPLES=16 BLOCK_BEATS=4", "+155.3 ps", "312,087", "diagnostic run, 927 s, 2.1 GB"
   "rk_demap LANE_SAMPLES=16 BLOCK_BEATS=20", "+329.5 ps", "63,904", "diagnostic run, 160 s, 0.5 GB"
   "rk_ctl_mon LANE_SAMPLES=16 BLOCK_BEATS=4", "+215.2 ps", "177,080", "diagnostic run, 596 s, 1.2 GB"
   "rk_ingest_pol LANE_SAMPLES=16", "+354.0 ps", "69,077", "register to register, own run, 138 s, 0.5 GB"
   "rk_ingest_loop", "+489.3 ps", "50,815", "register to register, own run, 72 s, 0.3 GB"
   "rk_ingest LANE_SAMPLES=16 BLOCK_BEATS=4", "+123.6 ps", "56,414", "own run, 178 s, 2.3 GB"
   "rk_tr_farrow", "+511.2 ps", "6,837", "register to register, own run, 23 s, 0.2 GB"
   "rk_tr_godard BLOCK_BEATS=4", "+15.0 ps", "115,528", "register to register, diagnostic run, 302 s, 0.6 GB"
   "rk_tr_acq", "+197.6 ps", "7,592", "register to register, diagnostic run, 39 s, 0.2 GB"
   "rk_tr_pi", "+568.0 ps", "1,196", "register to register, diagnostic run, 16 s, 0.2 GB"
   "rk_tr_ted BLOCK_BEATS=4", "+131.5 ps", "131,090", "register to register, own run, 342 s, 0.8 GB"
   "rk_tr LANE_SAMPLES=16 BLOCK_BEATS=4", "+100.4 ps", "148,039", "own run, 357 s, 0.7 GB"
   "rk_cpr_metric", "+1024.8 ps", "361", "register to register, diagnostic run, 15 s, 0.2 GB"
   "rk_cpr_metric IN_W=13", "+1062.1 ps", "387", "register to register, diagnostic run, 16 s, 0.2 GB"
   "rk_cpr_rotate", "+981.2 ps", "1,737", "register to register, diagnostic run, 14 s, 0.2 GB"
   "rk_cpr_rotate IN_W=12 COEF_W=12 SHIFT=10 OUT_W=13", "+714.5 ps", "2,618", "register to register, diagnostic run, 22 s, 0.2 GB"
   "rk_cpr_slip_start", "+926.8 ps", "2,353", "diagnostic run, 17 s, 0.2 GB"
   "rk_cpr_line_fix SY=30", "+289.2 ps", "5,575", "diagnostic run, 38 s, 0.2 GB"
   "rk_cpr_slip SY=30 BLOCK_BEATS=4 REFERENCE=44cf0e...", "+213.3 ps", "13,797", "register to register, diagnostic run, 49 s, 0.2 GB"
   "rk_cpr_slip SY=30 BLOCK_BEATS=4 REFERENCE=39e3a2...", "+216.5 ps", "13,917", "register to register, diagnostic run, 38 s, 0.2 GB"
   "rk_cpr_argmin COUNT=30 CANDIDATES=8 INDEX_W=3 CENTRE=1", "+1128.0 ps", "17,685", "register to register, diagnostic run, 80 s, 0.2 GB"
   "rk_cpr_argmin COUNT=62", "+857.8 ps", "62,650", "register to register, diagnostic run, 503 s, 0.5 GB"
   "rk_cpr_window_bank COUNT=62 BANKS=16", "+1073.2 ps", "309,525", "register to register, diagnostic run, 1,205 s, 2.6 GB"
   "rk_cpr_window_bank COUNT=30 BANKS=8", "+1048.5 ps", "89,035", "register to register, diagnostic run, 276 s, 0.9 GB"
   "rk_cpr_unwrap SY=30", "+256.9 ps", "125,997", "register to register, diagnostic run, 336 s, 0.7 GB"
   "rk_cpr_line SY=30 BLOCK_BEATS=4 DELAY_BLOCKS=2 LABEL_W=28", "no result", "", "not run with the label width of rk_cpr. With the default ``LABEL_W=27`` the diagnostic run read +782.4 ps register to register, 117,910 cells, 648 s, 0.6 GB"
   "rk_cpr_bps SY=30", "+577.7 ps", "78,173", "register to register, diagnostic run, 191 s, 0.8 GB"
   "rk_cpr_derotate SY=30 LABEL_W=28", "+232.1 ps", "239,603", "register to register, last run, 695 s synthesis, 1.2 GB"
   "rk_cpr_history SY=30 LABEL_W=28", "+1455.0 ps", "28,461", "register to register, last run, 20 s synthesis, 0.2 GB"
   "rk_cpr LANE_SAMPLES=16 BLOCK_BEATS=4", "no result", "", "failed in the last run because its rk_cpr_derotate takes ``LABEL_W=28`` from rk_cpr and the model line had the default of 27. The model line now names 28, and neither line was run again"
   "rk_fft BLOCK_BEATS=4 INVERSE=0 IN_W=12 OUT_W=14", "+172.2 ps", "494,834", "register to register, diagnostic run, 781 s, 2.4 GB"
   "rk_cdc LANE_SAMPLES=16 BLOCK_BEATS=4", "no result", "", "not run on this RTL"
   "rk_sync_search SY=30 BLOCK_BEATS=4 instance=u_corr_x", "+1190.7 ps", "158,827", "register to register, own run, 498 s, 2.8 GB"
   "rk_sync_search SY=30 BLOCK_BEATS=4 instance=u_corr_y", "+1190.7 ps", "158,513", "register to register, own run, 522 s, 2.8 GB"
   "rk_sync_search SY=30 BLOCK_BEATS=4", "+960.6 ps", "218,822", "diagnostic run on rk_sync_corr before rk_sync_corr_end, 423 s, 3.6 GB"
   "rk_sync LANE_SAMPLES=16 BLOCK_BEATS=4", "+558.5 ps", "226,133", "last run, 406 s synthesis, 3.6 GB"
   "rk_upd_err SYMBOLS=30", "+138.0 ps", "598,895", "register to register, diagnostic run, 1,944 s, 2.9 GB"
   "rk_upd_grad BLOCK_BEATS=4 SLOTS=8", "+197.1 ps", "814,390", "register to register, diagnostic run, 2,456 s, 2.8 GB"
   "rk_upd_taps BLOCK_BEATS=4", "+1642.1 ps", "118,143", "register to register, diagnostic run, 427 s, 0.5 GB"
   "rk_upd_hest_corr BLOCK_BEATS=4", "+208.4 ps", "592,489", "register to register, diagnostic run, 2,138 s, 2.8 GB"
   "rk_upd_hest_comb BLOCK_BEATS=4", "+205.5 ps", "275,489", "register to register, diagnostic run, 1,069 s, 1.1 GB"
   "rk_upd_hest_fit", "+198.5 ps", "430,346", "register to register, diagnostic run, 1,705 s, 3.6 GB"
   "rk_cmul OUT_W=29 SHIFT=0", "+255.9 ps", "3,406", "register to register, diagnostic run, 18 s, 0.2 GB"
   "rk_upd_hest_fwd BLOCK_BEATS=4", "+225.3 ps", "334,316", "register to register, last run, 282 s synthesis, 1.7 GB"
   "rk_ram WIDTH=3584 ADDR_W=8 DEPTH=4", "+1565.4 ps", "74,482", "register to register, diagnostic run, 308 s, 0.4 GB"
   "rk_upd_ring BLOCK_BEATS=4", "no result", "", "not run on this RTL"
   "rk_ram WIDTH=968 ADDR_W=7 DEPTH=4", "+1594.5 ps", "21,305", "register to register, own run, 41 s, 0.2 GB"
   "rk_sync_line SY=30 BLOCK_BEATS=4", "+780.1 ps", "3,538", "own run, 18 s, 0.2 GB"
   "rk_sync_freq SY=30 BLOCK_BEATS=4", "+597.8 ps", "4,891", "own run, 19 s, 0.2 GB"
   "rk_ram WIDTH=1792 ADDR_W=7 DEPTH=4", "+1594.5 ps", "39,434", "register to register, diagnostic run, 137 s, 0.3 GB"
   "rk_upd_gstore BLOCK_BEATS=4 SLOTS=8", "no result", "", "not run on this RTL"
   "rk_fft BLOCK_BEATS=4 INVERSE=0 IN_W=14 OUT_W=14", "no result", "", "not run on this RTL"
   "rk_mimo_bank BLOCK_BEATS=4", "+1302.7 ps", "394,863", "register to register, diagnostic run, 1,817 s, 1.4 GB"
   "rk_mimo_bfly COUNT=64", "+232.4 ps", "914,048", "register to register, diagnostic run, 654 s, 2.6 GB"
   "rk_mimo_rebeat BLOCK_BEATS=4", "+1214.3 ps", "31,697", "register to register, diagnostic run, 67 s, 0.3 GB"
   "rk_fft BLOCK_BEATS=4 INVERSE=1 IN_W=14 OUT_W=14", "no result", "", "not run on this RTL"
   "rk_mimo LANE_SAMPLES=16 BLOCK_BEATS=4", "no result", "", "not run on this RTL"
   "rk_upd_hest_advance BLOCK_BEATS=4", "+147.1 ps", "136,673", "register to register, diagnostic run, 418 s, 0.7 GB"
   "rk_upd_hest BLOCK_BEATS=4", "no result", "", "not run on this RTL"
   "rk_upd_carrier BLOCK_BEATS=4", "+189.5 ps", "559,570", "register to register, diagnostic run, 1,541 s, 2.8 GB"
   "rk_upd_intake BLOCK_BEATS=4", "+969.3 ps", "6,966", "register to register (+683.9 ps with its ports), last run, 12 s synthesis, 0.2 GB"
   "rk_upd_transform BLOCK_BEATS=4", "no result", "", "not run on this RTL"
   "rk_upd_write BLOCK_BEATS=4", "+600.0 ps", "10,288", "register to register, diagnostic run, 74 s, 0.3 GB"
   "rk_upd LANE_SAMPLES=16 BLOCK_BEATS=4", "no result", "", "not run on this RTL"
   "rk_fft_outer BLOCK_BEATS=1 INVERSE=0", "+353.4 ps", "131,492", "diagnostic run, 282 s, 0.9 GB"
   "rk_fft_outer BLOCK_BEATS=1 INVERSE=1 SET_ELEMS=48", "+382.9 ps", "98,852", "diagnostic run, 194 s, 0.7 GB"
   "rk_tr_godard BLOCK_BEATS=1", "+107.5 ps", "463,890", "register to register, diagnostic run, 1,064 s, 2.0 GB"
   "rk_tr_ted BLOCK_BEATS=1", "+85.4 ps", "477,748", "register to register, diagnostic run, 1,619 s, 2.3 GB"
   "rk_tr LANE_SAMPLES=160 BLOCK_BEATS=1", "no result", "", "not run on this RTL"
   "rk_cpr_unwrap SY=120", "+251.0 ps", "495,896", "diagnostic run, 1,297 s, 2.5 GB"
   "rk_cpr_window_bank COUNT=152 BANKS=16", "+825.8 ps", "685,648", "own run, 358 s, 2.1 GB"
   "rk_cpr_window_bank COUNT=120 BANKS=8", "+824.7 ps", "275,040", "own run, 100 s, 0.9 GB"
   "rk_sync_corr SY=120 SEQUENCE_A=41de0f... SEQUENCE_B=82e7a7...", "+1194.9 ps", "707,280", "own run, 280 s, 2.1 GB"
   "rk_fft BLOCK_BEATS=1 INVERSE=1", "no result", "", "not run on this RTL"
   "rk_fft BLOCK_BEATS=1 INVERSE=0 IN_W=12", "no result", "", "not run on this RTL"

The full-width rk_sync_corr did not fit its 10 GB cap flattened (the diagnostic run stopped at 8.1 GB resident after 449 s). It now maps one ``rk_sync_corr_end`` per sequence with ``share=``, and OpenSTA times all 240 copies. A first run that shared only rk_sync_count read -1022.1 ps, because an inverter of the parent drove 337 copies unbuffered. The two sequence copies were proved equal to the RTL before the split at ``SY=8`` (Yosys ``sat -tempinduct`` on a miter), and the 14 ``ci`` cases of the rk_sync unit test pass in the reduced build. The full-width rk_cpr_window_bank lines map one rk_cpr_window with ``share=``. Flattened, the ``COUNT=152`` line read +820.7 ps in 1,736 s and 5.8 GB in the diagnostic run.

The rk_ctl_regs line failed elaboration on its default of 23 counters, so the line gives the 24 of rk_ctl. rk_sync_freq timed out after 3,600 s in the diagnostic run with its delay line and both peaks flattened, and it now keeps them as black boxes. Its second peak (``FRAME=1``) and its frame CORDIC (``IN_W=13``) have lines of their own, because the earlier rk_sync line timed them through the models of the other copies. rk_ingest passes, and the four black-box inputs that no path reaches are tied low in the rk_ingest_loop netlist. The check that skips them is right, because a constant has no path to time.

Layout
------

``make pnr`` takes every design of ``syn/layout.txt`` through the OpenROAD flow to the finished layout, and ``syn/pnr_summary.py`` reads the result. The target is every net routed, no routing DRC violation, and no negative setup or hold slack at the WC and BC corners after routing, timed with the extracted parasitics and the propagated clock against the same 1.870 ns and port delays as above. The flow repairs hold to 20 ps beyond the target (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``), because the extracted parasitics of the first rk_recip layout took 1.5 ps more than the repair had left on a BC hold path between two registers of a delay line (-1.5 ps).

The units of the chain are laid out unit by unit, because each is far past 40,000 cells in the flow's own synthesis, whose counts run 1.5 to 3.5 times those of ``make synth`` (rk_fft_cmul maps to 12,229 cells there against 3,538). A piece whose own logic is still past 40,000 cells is laid out at a reduced size, with the parameter given in the table below its product value:

.. csv-table::
   :header: Design, Parameter laid out, Product value
   :widths: 30, 30, 40

   "rk_ingest_pol", "``LANE_SAMPLES=2``", "16, two copies in rk_ingest"
   "rk_ingest_loop", "``EP=8``", "32 blocks in the gain and offset window"
   "rk_tr_godard", "``PAIRS=1``", "16 bin pairs a beat"
   "rk_fft_outer", "``SET_ELEMS=2``", "64 (forward) and 48 (inverse) elements"
   "rk_sync_corr", "``SY=2``", "30 end positions"
   "rk_cpr_unwrap", "``SY=2``", "30 symbols a beat"
   "rk_cpr_derotate", "``SY=1``", "30 symbols a beat"
   "rk_ctl_mon_err, rk_ctl_eqlock", "``SYMBOLS=4``", "30 symbols a beat"

Each run below went through ``make pnr`` with ``PNR_PICK`` on the RTL of this tree, with two cores, up to four flows at once beside other work on the machine, so the run times are long. The cell count is that of the routed design, without fill and tap cells, and it includes the hold buffers.

.. csv-table::
   :header: Design, Cells, WC setup / hold, BC setup / hold, Run, Result
   :widths: 24, 8, 16, 16, 12, 24

   "rk_cpr_derotate (``SY=1 LABEL_W=28``)", "24,305", "-18.8 / +80.6 ps", "+754.7 / +14.9 ps", "59.9 min, 6.1 GB", "FAIL: setup violated at WC (-18.8 ps)"
   "rk_cpr_line_fix (``SY=30``)", "11,201", "+63.5 / +44.1 ps", "+540.2 / +16.9 ps", "59.5 min, 5.1 GB", "PASS"
   "rk_cpr_slip (``SY=30 BLOCK_BEATS=4 REFERENCE=256'h...``)", "", "", "", "50.8 min, 5.9 GB", "FAIL: flow exited with status 2, 3865 routing DRC violations"
   "rk_ctl_axil", "2,522", "+630.2 / +91.7 ps", "+843.0 / +22.5 ps", "8.5 min, 1.6 GB", "PASS"
   "rk_ctl_cfg", "4,316", "+553.9 / +81.5 ps", "+812.9 / +16.1 ps", "24.2 min, 1.9 GB", "PASS"
   "rk_ctl_mon_err (``SYMBOLS=4``)", "16,664", "+400.9 / +87.9 ps", "+970.8 / +16.9 ps", "34.8 min, 4.5 GB", "PASS"
   "rk_ctl_mon_norm", "801", "+897.6 / +91.3 ps", "+1188.4 / +18.2 ps", "5.0 min, 1.2 GB", "PASS"
   "rk_ctl_mon_scale", "1,592", "+827.8 / +84.9 ps", "+1151.9 / +16.4 ps", "7.1 min, 1.3 GB", "PASS"
   "rk_ctl_regs (``LANE_SAMPLES=16 BLOCK_BEATS=4 COUNTERS=24``)", "6,451", "+226.3 / +55.8 ps", "+645.6 / +18.8 ps", "29.0 min, 5.3 GB", "PASS"
   "rk_ctl_status (``BLOCK_BEATS=4``)", "8,117", "+471.1 / +89.7 ps", "+991.1 / +18.2 ps", "33.1 min, 2.6 GB", "PASS"
   "rk_ctl_tags", "996", "+526.2 / +56.7 ps", "+791.2 / +17.2 ps", "8.5 min, 1.2 GB", "PASS"
   "rk_ctl_tap", "3,185", "+778.2 / +93.5 ps", "+1116.1 / +18.8 ps", "18.8 min, 1.4 GB", "PASS"
   "rk_fft_bfly3", "6,918", "+511.7 / +87.3 ps", "+1010.5 / +17.3 ps", "30.8 min, 2.3 GB", "PASS"
   "rk_fft_bfly4", "4,973", "+644.8 / +94.1 ps", "+1070.3 / +21.3 ps", "27.1 min, 2.0 GB", "PASS"
   "rk_fft_bfly4 (``INVERSE=1``)", "4,851", "+663.5 / +90.7 ps", "+1085.3 / +17.7 ps", "25.6 min, 1.9 GB", "PASS"
   "rk_fft_outer (``BLOCK_BEATS=4 INVERSE=0 SET_ELEMS=2 OUT_W=14``)", "9,680", "+300.3 / +91.1 ps", "+933.4 / +17.8 ps", "32.6 min, 2.9 GB", "PASS"
   "rk_fft_outer (``BLOCK_BEATS=4 INVERSE=1 SET_ELEMS=2 OUT_W=14``)", "9,529", "+437.3 / +92.6 ps", "+992.8 / +18.0 ps", "30.1 min, 2.8 GB", "PASS"
   "rk_fft_twiddle (``BLOCK_BEATS=1 TABLE=0 EXP0=22``)", "6,056", "+791.1 / +90.0 ps", "+1292.6 / +15.8 ps", "20.3 min, 2.1 GB", "PASS"
   "rk_fft_twiddle (``BLOCK_BEATS=4 TABLE=0 EXP0=0 EXP1=15 EXP2=30 EXP3=45``)", "10,949", "+478.9 / +95.1 ps", "+1193.6 / +19.5 ps", "31.1 min, 3.4 GB", "PASS"
   "rk_ingest_deskew (``LANE_SAMPLES=16 HISTORY=32``)", "15,843", "+126.6 / +89.7 ps", "+840.7 / +17.2 ps", "55.2 min, 4.2 GB", "PASS"
   "rk_ingest_loop (``EP=8``)", "34,342", "-14.5 / +81.6 ps", "+781.1 / +16.8 ps", "93.2 min, 8.2 GB", "FAIL: setup violated at WC (-14.5 ps)"
   "rk_ingest_pol (``LANE_SAMPLES=2``)", "23,269", "+106.3 / +81.5 ps", "+829.9 / +14.2 ps", "56.2 min, 6.0 GB", "PASS"
   "rk_mimo_dot", "24,898", "+174.7 / +95.9 ps", "+883.4 / +21.8 ps", "53.4 min, 6.2 GB", "PASS"
   "rk_sync_fine (``SY=30 BLOCK_BEATS=4``)", "", "", "", "65.2 min, 4.3 GB", "FAIL: flow exited with status 2, 107 routing DRC violations"
   "rk_sync_line (``SY=30 BLOCK_BEATS=4``)", "", "", "", "5.1 min, 0.6 GB", "FAIL: flow exited with status 2"
   "rk_sync_lock", "3,024", "+168.1 / +89.3 ps", "+643.9 / +16.5 ps", "23.4 min, 1.7 GB", "PASS"
   "rk_tr_acq", "14,853", "+199.9 / +87.8 ps", "+884.4 / +15.4 ps", "44.9 min, 4.0 GB", "PASS"
   "rk_tr_godard (``BLOCK_BEATS=4 PAIRS=1``)", "", "", "", "2.2 min, 0.4 GB", "FAIL: flow exited with status 2"
   "rk_tr_pi (``GN_W=15 RES=8``)", "2,887", "+660.3 / +87.2 ps", "+1086.6 / +17.0 ps", "18.7 min, 1.7 GB", "PASS"
   "rk_tr_report", "7,151", "+701.1 / +86.7 ps", "+1099.2 / +16.6 ps", "26.8 min, 2.3 GB", "PASS"

The lines of ``syn/layout.txt`` that have no row here have not been run: the twelve rk_tr_sum8 and the rk_delay and rk_delay_ctl of rk_ingest, rk_tr and rk_cdiv, rk_sync_word, rk_sync_cordic (``IN_W=13``), rk_sync_corr, rk_cpr_slip with the Y reference, rk_cpr_unwrap, rk_cpr_window, rk_ctl_eqlock, the second rk_cmul, the three rk_ram stores and rk_upd_gstore. Four designs come from an earlier flow without ``syn/repair.tcl`` and were not run again:

.. csv-table::
   :header: Design, Cells, WC setup / hold, BC setup / hold, Run
   :widths: 20, 10, 18, 18, 14

   "rk_recip", "7,206", "+735.5 / +85.6 ps", "+1248.0 / +16.2 ps", "11.7 min, 2.4 GB"
   "rk_cmul", "13,095", "+489.7 / +89.4 ps", "+1211.4 / +16.5 ps", "16.7 min, 3.6 GB"
   "rk_sync_cordic", "3,790", "+562.5 / +86.7 ps", "+1100.3 / +18.1 ps", "6.2 min, 1.8 GB"
   "rk_tr_farrow", "13,496", "+303.8 / +81.6 ps", "+906.4 / +16.5 ps", "22.7 min, 3.8 GB"

The failures have these causes, and none has been mended yet:

- rk_ingest_loop (``EP=8``) and rk_cpr_derotate (``SY=1``) miss setup at WC by 14.5 ps and 18.8 ps after routing, although both meet 1.870 ns in ``make synth``. Their paths have not been read.
- rk_cpr_slip (the X reference) ends routing with 3,865 violations and rk_sync_fine with 107, both at the default utilization.
- rk_sync_line stops in detailed placement (DPL-0036) after the hold buffers of its 16 ``fakeregfile_128x64`` macros, whose write data, addresses and enables come from the input ports through the rounding of the entries but no register. The 20 ps minimum input delay and the hold time of the macros need a chain of buffers on every one of those inputs. In the earlier flow, without ``syn/repair.tcl``, 1,246 macro inputs missed hold after clock-tree synthesis, the worst by 328.9 ps.
- rk_tr_godard (``PAIRS=1``) has 3,680 pins, which did not fit the edge of its die at 45 percent utilization (PPL-0024). ``syn/config.mk`` now gives it 30 percent, which has not been run.
- rk_upd_write was stopped in detailed routing after 70 minutes with 1,138 violations left and 11.1 GB of memory, at the 7 percent utilization that its 5,625 pins need at two tracks apart.

These modules of the chain are not laid out, in any design of the list:

.. csv-table::
   :header: Unit, Modules and cells in the flow's synthesis
   :widths: 15, 85

   "rk_ingest", "the own logic of rk_ingest"
   "rk_tr", "the own logic of rk_tr, rk_tr_ted (131,090 cells in ``make synth``) and rk_tr_farrow in the form of this tree"
   "rk_cdc", "its own logic (83,736 cells, no size parameter)"
   "rk_fft", "the own logic of rk_fft (2,326 cells reduced) and rk_fft_core (about 95 cells), and every twiddle constant but two of the forward table. rk_fft_cmul is laid out only inside the twiddles and butterflies"
   "rk_mimo", "its own logic (16,126), rk_mimo_bank (428,198, no size parameter), the own logic of rk_mimo_bfly (10,752 at ``COUNT=64``), rk_mimo_rebeat (44,069), rk_mimo_trk (32,710 of its own), rk_mimo_sym (40,051 of its own, 30 copies), rk_mimo_trk_grad (90,196), rk_mimo_trk_leak (113,936), rk_mimo_trk_rate (182,684), rk_mimo_trk_preset (39,927 of its own), rk_mimo_trk_frame (46,877) and rk_mimo_trk_turn (82,080 and 126,327)"
   "rk_sync", "its own logic, rk_sync_search, rk_sync_peak and rk_sync_freq"
   "rk_cpr", "its own logic, rk_cpr_bps with its rotators, distances, window banks and minimum searches, rk_cpr_history and rk_cpr_line"
   "rk_demap", "the whole unit (one group of six symbols, ``BLOCK_BEATS=20``, is 63,904 cells in ``make synth``)"
   "rk_upd", "every module but rk_upd_write and the two rk_cmul: rk_upd_intake (its flow synthesis stopped at 8 GB), rk_upd_err, rk_upd_carrier, rk_upd_transform, rk_upd_grad, rk_upd_taps and rk_upd_espec (each with two inferred stores of 1,024 x 14 bits, which the flow refuses past 4,096 bits), rk_upd_hest and its corr (592,489 cells in ``make synth``), comb (178,050), fit, fwd and advance (57,677 even at one turn bin, against 8), rk_upd_ring and the inverse rk_fft"
   "rk_cdiv", "the own logic of rk_cdiv and rk_cdiv_engine (about 90,000 cells each in ``make synth``, no size parameter)"
   "rk_ctl", "its own logic (96 cells), the own logic of rk_ctl_mon (6,778) and rk_ctl_cd_store (82,365, no size parameter)"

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
