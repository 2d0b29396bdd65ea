# Rockford-DSP

Rockford-DSP is the receive DSP of a pluggable coherent transceiver. The block `rk_rx` sits between the converter macros and a soft-decision FEC. It takes four 8-bit ADC lanes at 4/3 samples per symbol and delivers max-log LLRs for 64 GBd DP-16QAM and DP-QPSK, on one clock of 533.33 MHz (constrained at 1.870 ns) with 160 samples per lane per cycle.

```
 ADC XI XQ YI YQ (LANE_SAMPLES x 8 bit)
        |
   rk_ingest   deskew, DC removal, Gram-Schmidt IQ, gain balance, clip and power
        |
   rk_tr       six-tap cubic Farrow, NCO, elastic stage  <------------------+
        |      blocks of 160 interpolants with a tag                        |
   rk_cdc      overlap-save window, rk_fft forward 256, x Hcd(k)            |
        +-------------------------------------------------------------------+ Godard TED, PI loop
        +------> rk_upd    blind error, constrained gradient (own rk_fft), shadow weights,
        |                  H from the training on the detection report (UPD_CFG.HEST_EN)
   rk_mimo     2x2 butterfly per bin, fold 256 -> 192, rk_fft inverse 192,
        |      discard 36 + 36, 2x2 polarization tracker
        +------> rk_sync   frame search on signs, detection report, frequency word
   rk_cpr      derotation, BPS 16 + 8 phases, unwrap, pilot slip correction
        |      from the slip block through a 28-block delay line
        |
   rk_demap    noise-scaled max-log LLRs
        |
 LLR stream (120/BLOCK_BEATS symbols x 4 x 5 bit per polarization, frame sideband)

 rk_ctl        AXI4-Lite registers, shadow configuration, CD coefficient store,
               tags for swaps and commits, status, interrupt and counters,
               performance monitor and tap readout
 rk_cdiv       two 2x2 inversion engines with the Newton-Raphson reciprocal rk_recip
```

## Features

- One RTL, two builds: full width (`LANE_SAMPLES` = 160, `BLOCK_BEATS` = 1, the product) and reduced width (16 and 4), with the same arithmetic in the same order. Any other parameter pair fails elaboration.
- Every feedback loop takes effect a fixed number of blocks after the block it measured (doc/specification.rst), the same in both builds.
- Swaps of the CD coefficient bank and of the equalizer weights, register commits and mode changes are bound to block tags. Requests made in one cycle share one tag.
- Identity override of the equalizer after either reset, a self-clearing datapath reset, and a CD store that only the hardware reset clears.
- Performance monitor in rk_ctl: Es/N0 and decision error power per polarization over 64-block windows, pilot BER per polarization over 256-block windows, frame, equalizer and CPR lock live and sticky, and saturating counters of frame and equalizer lock losses, pilot bit errors, blind and training-derived weight swaps and LLR blocks. The window's noise estimate drives the demapper scale of each polarization through rk_recip, 48 blocks after the window, unless `MODE.NOISE_OVR` selects `NOISE_SCALE` (its reset value).
- Tap readout through `TAP_ADDR` and `TAP_DATA` of every active equalizer weight, both CD coefficient banks and the tracker matrix, with the swap generation of each weight read and a flag when a readout meets a weight swap.
- Timing recovery with a six-tap cubic Farrow interpolator whose coefficients are fitted over the occupied band (`scripts/gen_tr_farrow.py`), feed-forward acquisition and a PI loop that acts 50 blocks after the block it measured.
- Frame search on the signs of the differential products, so detection does not depend on the signal level, with a detection report on every training found and a drop when the confirming detection does not come.
- Carrier slips corrected from the block where they started: the corrected symbols pass a 28-block delay line, and a step is counted once with at most one damaged block in the unit tests.
- H estimation from the first detected training inside rk_upd (`UPD_CFG.HEST_EN`, off after reset), with the polarization tracker set to identity on the swap of its weights.
- A training found on the crossed outputs counts as the first detection and exchanges the rows of the polarization tracker 32 blocks later (`RK_EP_EXCHANGE`), so a blind equalizer that settled with the polarizations exchanged still reaches frame lock.
- A timing loop that was tracking when a loss of signal began resumes on its held state when the signal returns.
- Hand-written Verilog-2005, about 20,500 lines in `rtl/`, every multiplier registered on both sides, all storage in flip-flops.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, the file list `rk_rx.f`, and generated tables with their generators in `scripts/` |
| `doc/` | Specification (`specification.rst`), ports and registers (`interface.rst`), unit pages, design review |
| `dv/unit/` | Unit testbenches, each with its vector generator |
| `dv/top/`, `dv/common/` | Top-level testbench and its bus-functional models (ADC driver, AXI4-Lite master, LLR sink) |
| `dv/checkers/` | Bound SystemVerilog checkers with concurrent assertions |
| `dv/model/` | Bit-exact model (`rk_model`), channel generator, floating-point model and BER references |
| `syn/` | Yosys and OpenSTA scripts for unit timing, the OpenROAD flow configuration and the timing constraints for ASAP7 |
| `sw/` | C register header `rk_regs.h`, generated by `scripts/gen_regs.py` |

## Build and test

The flow needs Verilator 5.052, slang, Yosys with `read_slang`, eqy, Python 3.11 with NumPy, SciPy and pytest. `.ci/run` installs the Python packages and ccache.

The test command is:

```
make lint test elab
```

| Target | What it runs |
| --- | --- |
| `make lint` | Generated headers and tables against their generators, slang on both builds whole, Verilator `-Wall` on the whole reduced build and on every unit at full width |
| `make test` | The model's own tests, and beside them one queue of the `ci` group of `dv/tests.txt` (unit tests, both builds for the units whose logic or stimulus depends on the build, and the top-level cases) followed by the mutant rows marked for CI |
| `make elab` | Yosys (`read_slang`, `proc`, `check -assert`, no latch cells) on the whole reduced build |
| `make elab-full` | The same Yosys checks on every unit at full width (rk_sync alone, because it needs about 10 GB). Outside CI |
| `make full` | The `full` group of `dv/tests.txt` (full-width builds of the large units, the second build of rk_cdiv and the full-width top-level run), then `make elab-full`. Outside CI |
| `make ber` | The BER points of the `full` group, then `dv/top/ber.py`, which prints the implementation loss against the floating-point model and theory and the tracking penalty. Outside CI |
| `make unit-NAME`, `make top-CASE` | One unit test in both builds, or one top-level case |
| `make mutants` | The deliberate test bugs of `dv/mutants.tsv` whose `ci` column is yes (run on a copy of `rtl/`), eqy (equivalence proof repeated with Yosys) or waived (reason printed) |
| `make synth` | Each line of `syn/units.txt` alone (every unit of the reduced build, and the full-width units listed there), Yosys to ASAP7 RVT cells at the slow corner, then OpenSTA against `syn/constraints.sdc` (1.870 ns, 50 ps uncertainty, 400 ps input and output delay). `SYN_UNITS` or `SYN_PICK` selects lines. Outside CI |
| `make pnr` | The OpenROAD flow on one unit from `syn/config.mk`, slow and fast corners. Outside CI |

`make test` ends with a line `N passed, N failed`. Tests that fail and are listed below as known issues are counted apart and do not fail the run.

`make test` runs one job per core (`JOBS`, from `nproc`, so `taskset` lowers it) and at most one per 2.5 GB of memory. The queue starts every Verilator build with its first case, in the order of `dv/tests.txt` with the longest builds first, then runs the other cases and last the mutant rows, which wait for their unit's build. The top-level build compiles with all but two of the cores. `.ci/run` runs `make lint` and then `make elab` beside `make test`, because they are a few long single-threaded processes. Lint runs two Verilator processes at a time on more than four cores and one on four cores or fewer, so that on a small machine the test queue keeps its cores. Each lint run prints its seconds.

ccache holds the C++ compiles, and the RTL is named by relative paths in the Verilator builds, so a mutant copy of `rtl/` recompiles only the files that its change touches. An rk_demap mutant (`python3 scripts/mutants.py one 2` after `scripts/run_test.sh dv/unit/demap 16 4`) rebuilt in 29 s instead of the 114 s of the cold build on the same loaded machine, with 12 of its 14 compiles from the cache.

Two parts of the old CI moved to `make full`. The full-width Yosys elaboration of every unit took 20 minutes of CI (11 minutes together with the reduced build, and 9 more for rk_sync alone at 10 GB), so `make elab` reads only the whole reduced build and `make elab-full` reads every unit at full width. Verilator `-Wall` of every unit at full width stays in `make lint`. The second build of rk_cdiv runs in `make full`, because rk_cdiv does not use `LANE_SAMPLES` or `BLOCK_BEATS` and its vectors do not depend on them. rk_ctl (build register and beat spacing), rk_demap (start-of-frame position in the beat), rk_ingest (deskew and power over the lane samples) and rk_tr (full-width accounting runs) are still tested in both builds in CI.

`scripts/run_test.sh` compiles the run-once C++ (constructors, reset and initial code) at `-O0` and lets Verilator split every function longer than 2,000 statements, because gcc slows down much faster than a function grows (the split halved the C++ compile of the rk_cdc testbench, from 214 to 112 CPU-seconds). The per-cycle code is compiled at `-O1` for the top level, rk_cpr and rk_sync, whose cases simulate long enough to repay it, and at `-O0` for the other units. A unit build compiles each C++ file on its own, so that ccache can reuse every file that a mutant leaves unchanged. The top-level build puts its files into 12 groups, because loading its precompiled header takes about a second of CPU for each compile. Its Verilator configuration `dv/top/sim.vlt` keeps one copy of each module that both polarizations use (rk_cpr_bps, rk_cpr_unwrap, rk_fft, rk_ingest_pol, rk_sync_corr), which Verilator otherwise inlines into every instance of the whole design. `VL_OPT_FAST` sets the per-cycle level, and `VL_CFLAGS` overrides both levels, for example `VL_CFLAGS=-O0` for a debug build.

The table gives the CPU seconds behind these settings, each pair measured on the same RTL without ccache on the shared machine.

| Build | Compared | Verilator and C++ compile | Simulation |
| --- | --- | --- | --- |
| rk_mimo unit (`mimo`) | per-cycle code at `-O1`, `-O0` | 218, 163 | 18, 22 |
| rk_cpr unit (`cpr.nofalse`) | per-cycle code at `-O1`, `-O0` | 271, 184 | 32, 81 |
| Top level (`awgn_qpsk`) | shared modules inlined, kept out of line | Verilator 317, 286 (320 MB and 242 MB of C++), then C++ 972, 958 | 39, 22 |

The slip line of rk_cpr addressed by a pointer and the constant masks of the rk_sync correlation brought the top-level C++ from 454 MB to 320 MB before `dv/top/sim.vlt`.

`scripts/run_test.sh` writes the wall and CPU seconds of the vectors, the build and the run of every test to `build/times.txt`, and `.ci/run` prints the CPU seconds of lint, test and elab. Each mutant row prints its CPU seconds, and `python3 scripts/mutants.py report` prints their sum.

Top-level cases whose channel and bring-up registers are the same share one run of the bit-exact model. The first of them stores its vectors in `build/model_runs`, under a hash of the channel settings, the registers and the model's sources, and the others copy them (in the `ci` group `awgn_16qam`, `rst_mid`, `dprst_mid`, `cd_swap` and `commit`, and `mimo_swap` with `joint_swap`). A mutant row copies the vectors of its unit's own run of the same case.

## Results

All figures were measured on this RTL with the fixed seeds in the tests, in the reduced build unless the row says otherwise. The targets are the requirements' figures. BER figures count a zero LLR as half an error.

| Measurement | Result | Target | Make target |
| --- | --- | --- | --- |
| Top level, DP-QPSK at Es/N0 9 dB with 80 samples of dispersion | 768 LLR blocks equal to the model bit for bit, frame and equalizer lock reached, 22 timing stuffs and no slip, equal to the model | every LLR equal to the model, exact accounting | `make test` (`top.awgn_qpsk`) |
| Same run, pre-FEC BER (one point, about 800 bit errors) | 3.96e-3 against 2.41e-3 from theory and 3.52e-3 from the floating-point model of the same algorithms: 0.52 dB from theory and 0.13 dB from the floating-point model at this point, with about 800 bit errors. Not yet read at BER 1e-2 | 1.0 dB from theory, 0.3 dB from the floating-point model, read at BER 1e-2 | `make test` (`top.awgn_qpsk`) |
| Top level, DP-16QAM at Es/N0 16 dB | 768 blocks bit-exact, frame and equalizer lock reached, BER 7.2e-3 against 1.8e-3 from theory: 1.62 dB from theory and 0.41 dB from the floating-point model at this point, with about 2,900 bit errors | as above | `make test` (`top.awgn_16qam`) |
| Hardware reset and datapath reset in mid-traffic (also with the wide timing gear), CD swap, weight swap, both in one block, commit, QPSK to 16QAM change, a timing stuff on a training sequence | every LLR equal to the model, frame lock regained after each reset, stuff and slip counters equal to the model, including the QPSK to 16QAM change now that rk_upd takes its mode and step at the commit tag | every LLR equal to the model | `make test` (`top.rst_mid`, `dprst_mid`, `dprst_wide`, `cd_swap`, `mimo_swap`, `joint_swap`, `commit`, `mode_change`, `stuff_train`) |
| Performance monitor and tap readout | In the SNR cases every LLR, every `MON_*` register and both pilot error counters equal the model, and `MON_SNR` reads 9.38 and 9.39 dB on a 9 dB channel and 12.11 dB on a 12 dB channel. In the tap readout case every LLR, every CD coefficient, the tracker matrix and all 1,024 weights equal the model with `TAP_STAT.MET` set, but the SNR estimate reads 5.6 dB on the 9 dB channel, as the model's own estimate does (known issue) | SNR within 1.5 dB (doc/ctl.rst), pilot BER and taps equal to the model | `make test` (`top.mon_snr9`, `mon_snr12`, `tap_read`) |
| H path from the training, QPSK at Es/N0 12 dB, 2 GHz | 1024 LLR blocks equal to the model, frame lock after 241 blocks (311 with 70 blocks of full-width latency), equalizer lock after 17, both held at the end | every LLR equal to the model | `make test` (`top.hest_acq`) |
| Acquisition and impairment cases under the target conditions (80 samples of dispersion, 200 kHz, 2 GHz, 1 Mrad/s, Es/N0 at BER 1e-2) | All 25 cases match the model in every LLR, and every counter but the stuff count of `freq_in_m` (18 against 19). With the settings of the impaired channel in doc/specification.rst (including the CD table without the matched filter), `acq_qpsk_1` to `acq_qpsk_6`, `acq_qpsk_missed` (the training one block too early for the first detection), `false_det`, `rot40`, `pdl_reset`, `pdl_dprst`, `freq_in_p` (+3.88 GHz) and `joint_swap_rot` pass: frame lock after 367.7 blocks (437.7 with the full-width latency of 70 blocks), equalizer lock after 57.8 blocks (127.8) in `acq_qpsk_1`, each output on its own polarization. `clip_los` relocks 167.1 blocks after the signal returns (237.1 with the latency), equalizer lock after 32.2 (102.2). `freq_edge_p`, `freq_edge_m`, `freq_in_m`, `resp_2g`, `resp_4g`, `clip_los`, and the six 16QAM cases fail their checks (known issues) | frame and equalizer lock within 512 blocks, every LLR equal to the model | `make test` (`top.acq_qpsk_1`, `acq_16qam_1`, `freq_edge_p`, `pdl_reset`, `false_det`, `clip_los`, `rot40`, `resp_2g`), `make full` (the other 17) |
| Implementation loss and tracking penalty at BER 1e-2, three points per curve with 5,000 errors each | DP-QPSK at 7.33 dB: BER 2.73e-2 with the 1 Mrad/s rotation and 1.57e-2 without it, so 0.08 dB from the floating-point model, 1.66 dB from theory and a tracking penalty of 0.98 dB. DP-16QAM cannot be read: BER 0.46 with the rotation, and 0.119 (6.9 dB from theory) without it, in the hardware and the floating-point model alike (known issues) | 0.3 dB from the floating-point model, 1.0 dB from theory, 0.5 dB tracking | `make ber` |
| rk_tr at full width, 10^6 symbols at 0 and 400 ppm slow (line at +200 and -200 ppm under the clock contract) | no lost interpolant, exact accounting | zero dropped samples, exact count over 10^6 symbols at ±200 ppm (target set for the reduced top level) | `make test` (`tr.long0`, `tr.long400` at 160) |
| rk_tr pull-in from ±400 ppm | mean step error -157 and 14 in the first frame, 11 and -1 in the last | 450 and 150 (doc/tr.rst) | `make test` (`tr.pull400`, `tr.pullm400`) |
| rk_tr interpolator in-band error, six-tap Farrow kernel | -31.9 dB for the quantized table, -32.0 dB bit-true on a root-raised-cosine line | 10 dB below the noise at Es/N0 16 dB (-26 dB) | `make lint` (`gen_tr_farrow.py --check`), `make test` (model test `test_farrow_inband_error`) |
| rk_tr timing loop at its effect point of 50 blocks | phase margin 63 and 51 degrees (narrow gear), 40 and 37 degrees (wide gear) | stated in doc/tr.rst | `make test` (model test `test_loop_margins`) |
| rk_tr elastic stage beyond the clock contract | one overflow with its flag and restart | flagged error | `make test` (`tr.overflow` at 160) |
| rk_fft against numpy.fft | largest error 0.43 (forward) and 0.41 (inverse) of the bound stated in doc/fft.rst, both builds identical | within the stated bound | `make test` (16), `make full` (160) |
| rk_cdiv, 5,656 matrices | worst max\|WH - I\| per entry 2^-10.47 | 2^-9 | `make test` (`cdiv`) |
| rk_sync, nine cases | every lock change, counter event, detection report, exchange request, peak and word equal to the model, training found between 0.5 and 1.5 of the nominal level, fine words at ±4 GHz within 111 of the true offset, a false first detection dropped and lock taken on the real training, lock dropped 24 blocks after the first held block and taken again after the hold, and a training on the crossed outputs taken as the first detection with a row exchange requested for 32 blocks later | every event equal to the model, offset over ±4 GHz | `make test` (`sync.lock`, `edge0`, `edge119`, `swap`, `level`, `freq_edge`, `false_det`, `hold`, `exchange`) |
| Loss of signal and restart on block tags | rk_ingest group flag equal to the model's status two groups back on every beat in both builds (40 flagged groups in `ingest.clip`). rk_tr flags of 499 blocks (166 flagged) equal to the model, and interpolants and moves bit for bit through a hold in acquisition and one in tracking, after which the loop resumes on its held state, in both builds. rk_cpr ends a slip correction at its block also without frame lock (`cpr.step_unlock`) | the same blocks flagged in both builds, every interpolant equal to the model | `make test` (`ingest.clip`, `deskew`, `loops` at 16 and 160, `tr.hold` at 16 and 160, `cpr.step_unlock`) |
| H estimation path alone, training at frame offsets 119 and 48, 0 and 2 GHz | H within 11 LSB of the NumPy reference (bound 24) and 0.174 rms of the true channel (bound 0.2), W·H within 0.25 x 2^-9 of identity on unfolded bins and folded sums, every H and weight equal to the model, a dropped detection writes nothing | 2^-9 | `make test` (`hest.f119_o0`, `hest.f48_o2`, `hest.drop`) |
| rk_cpr, QPSK at the FEC-threshold SNR, 16 frames without an injected step | 4 search slips on X and 2 on Y, each counted once and corrected from its own block with at most 1 damaged block, and no correction without a search slip | zero slips | `make test` (`cpr.noslip`, `cpr.nofalse`) |
| rk_cpr, injected 90 and 180 degree steps at several symbol positions, inside training blocks, on the block of a QPSK to 16QAM change, around a loss of frame lock and against a commit of the pilot sum length | each counted once with at most 1 damaged block, and every slip decided on the same block as the model | at most 2 damaged blocks, counted once | `make test` (`cpr.step`, `cpr.qam16`, `cpr.step_train`, `cpr.step_mode`, `cpr.step_unlock`, `cpr.step_size`) |
| rk_cpr fine search on noiseless QPSK | mean phase error 0.073 degrees (X) and 0.099 degrees (Y) | 0 within 0.25 degrees | `make test` (`cpr.clean`) |
| rk_sync and rk_cpr at full width, every case of each unit on the vectors of the reduced build | equal to the reduced build in every symbol, phase, decision and counted slip of rk_cpr (nine cases), and, before the crossed search was added to rk_sync, in every detection report, peak, frequency word, lock change and counter event of rk_sync. The full-width build sees rk_sync's reports 4 to 7 input blocks and its peaks 14 to 17 input blocks later than the reduced build, with the same tags. `cpr.step` and `cpr.noslip` fail at full width as in the reduced build (known issue) | both builds bit-identical | `make full` (`sync` and `cpr` lines at 160), compared with `dv/unit/sync/compare_builds.py` and `dv/unit/cpr/compare_builds.py` |
| rk_ctl and rk_demap, both builds | every register, counter, monitor field and tap readout equal to the unit model, including a clear against an increment and a readout against a swap | equal to the model | `make test` (`ctl`, `demap`) |
| Deliberate test bugs, 30 rows | 22 killed in CI (rows 2 to 5, 7 to 10, 12 to 15, 17 to 19, 23 to 25, 27 and 29 to 31), 5 proved equivalent in CI (20 to 22, 26 and 28), 2 waived (6 and 11), 1 without a verdict, row 16 (see known issues) | every one killed or proved equivalent, at most two waived | `make test` (mutants step) |
| CI time | 30 minutes (1,790 s) on the 8 cores of this machine for a clean clone with an empty HOME, 193 CPU-minutes in all (182 user, 11 system), with `make test` at 67 passed and 0 failed and 7 listed known issues failing. The test queue ended after 1,594 s (9,436 CPU-seconds, of which 2,935 for the mutant rows), and lint (967 s) and elab (823 s) ran one after the other beside it. The top-level build took 786 s. Not measured on 2 cores: by its CPU time a 2-core run needs at least 97 minutes | 30 minutes on 8 cores, under 100 minutes on 2 | `.ci/run` |

<!-- unit timing table: begin -->
### Unit timing

`make synth` maps each line of `syn/units.txt` alone to ASAP7 RVT cells and times it at the slow corner before layout, with an ideal clock. The target is no negative setup slack at 1.870 ns. A line with `model` is judged on its register-to-register paths, because its ports are timed through its model in the parent. Hold slack before clock-tree synthesis is reported only. `SYN_JOBS` sets the lines that run side by side, and `SYN_BOX_JOBS` the lines with black boxes, which run one at a time by default.

Every figure below was measured on the current RTL by one `make synth` run over the lines of the reduced build (`SYN_PICK` leaving out rk_mimo_trk, rk_mimo and the full-width lines, `SYN_TIMEOUT=2400`), stopped after 2 h 17 min on the shared machine, and by `make synth SYN_PICK='^rk_tr_ted BLOCK_BEATS=1 '` for the full-width rk_tr_ted. No line that finished misses timing.

| Line | Build | Worst setup slack | Note |
| --- | --- | --- | --- |
| rk_mul, rk_cmul, rk_recip, rk_fft_bfly3 | any | +308.1, +245.3, +213.4, +408.7 ps | |
| rk_sync_cordic, rk_sync_word, rk_sync_count | any | +155.0, +747.5, +1229.5 ps | |
| rk_sync_peak, rk_sync_fine, rk_sync_lock, rk_sync_freq | reduced | +703.0, +785.6, +470.9, +73.7 ps | rk_sync_freq holds its peak, fine and CORDIC stages |
| rk_sync_search `u_corr_x`, `u_corr_y` | reduced | +1188.8, +1190.7 ps | |
| rk_cdiv | reduced | +176.6 ps | |
| rk_ctl, rk_ctl_axil, rk_ctl_regs, rk_ctl_mon | reduced | +188.8, +788.6, +528.7, +259.8 ps | |
| rk_demap, whole and one group (`BLOCK_BEATS=20`) | reduced | +185.6, +293.2 ps | the whole unit took 1,947 s of synthesis |
| rk_ingest_pol, rk_ingest_loop | reduced | +354.0, +494.5 ps | rk_ingest_pol has -134.9 ps through its ports, which only rk_ingest can judge |
| rk_tr_farrow, rk_tr_ted | reduced | +515.1, +162.9 ps | |
| rk_tr_ted | full width | +69.6 ps | worst path in the second eight-to-one stage of the Godard sum, 1,543 s of synthesis |
| rk_cpr_metric, rk_cpr_rotate, rk_cpr_slip_start, rk_cpr_line_fix | reduced | +888.5, +353.8, +928.9, +289.8 ps | |
| rk_cpr_slip (X and Y references), rk_cpr_argmin, rk_cpr_window_bank | reduced | +442.9, +446.5, +538.4, +820.9 ps | |
| rk_cpr_unwrap, rk_cpr_line, rk_cpr_derotate, rk_cpr_history | reduced | +280.0, +986.0, +244.2, +1447.5 ps | rk_cpr_derotate has -1.3 ps through its ports, which only rk_cpr can judge |
| rk_cpr_bps | reduced | no result | killed by the out-of-memory killer at 11.4 GB after 1,068 s in Yosys |
| rk_fft (`IN_W=12`, for rk_cdc) | reduced | no result | killed by the out-of-memory killer at 11.6 GB after 1,207 s in Yosys |
| rk_upd_err, rk_upd_gstore, rk_upd_taps | reduced | +193.5, +740.2, +1643.5 ps | |
| rk_upd_grad | reduced | no result | stopped with the run after 1,369 s, still in Yosys |
| rk_upd_hest_corr, rk_upd_hest_comb | reduced | no result | stopped with the run in Yosys, after 156 s and 113 s |
| rk_upd_hest_fwd, rk_upd_ring, rk_fft (`IN_W=14`, forward and inverse), rk_mimo_bank, rk_mimo_bfly, rk_mimo_rebeat | reduced | not run | not reached in the time of the run |
| rk_ingest, rk_tr, rk_sync_search, rk_sync as whole units | reduced | not run | not reached, because they wait for every other line. The flag lookup in front of `read_los_reg` in rk_tr is therefore untimed |
| rk_cpr, rk_cdc, rk_upd as whole units | reduced | not run | the models of rk_cpr_bps and rk_fft are missing |
| rk_mimo_trk, rk_mimo | reduced | not run | left out while rk_mimo_trk is being changed |
| rk_fft_outer, rk_tr, rk_cpr_unwrap, rk_cpr_window_bank, rk_sync_corr, rk_fft | full width | not run | not reached in the time of the run |
<!-- unit timing table: end -->

Checks that were not run, and why:

- Verilator lint and Yosys elaboration of the whole full-width design do not fit the machine (Verilator needed more than 10 GB). `make lint` reads the full-width build unit by unit, `make elab-full` does the same in Yosys outside CI, and slang reads both builds whole.
- The full-width top-level run (`full_width` in `make full`) has not been run. Of `make full`, the top-level cases of the reduced build and the rk_cpr lines at full width were run with this RTL, the rk_sync lines at full width only before the crossed search was added, and `make elab-full` was not run.
- `make synth` has not finished every line of `syn/units.txt` (see unit timing), and its timing is before layout with an ideal clock. `make pnr` was not run with this RTL, so no routed figure exists.
- Coverage and formal proofs are not set up yet.
- `make ber` ran once on this RTL. The DP-16QAM penalties cannot be read from it (known issues).
- Mutant row 16 has no proof (known issues).
- `.ci/run` has not been measured on 2 cores, because the machine was shared with other work for most of the time and a 2-core run takes over 97 minutes. The 8-core run used 193 CPU-minutes, so a 2-core run needs at least 97 minutes.

## Known issues

| Issue | Reason or best figure |
| --- | --- |
| Acquisition target missed | Frame lock comes at block 536 and equalizer lock at 552 at the full-width status port by the budget in doc/specification.rst, against 512, and the longer timing preset of the impaired channel adds 96 blocks to that budget. The measured cases of the impaired channel lock at 437.7 blocks with the full-width latency, and `freq_edge_m` and `freq_in_m` at 565.7. With `UPD_CFG.HEST_EN` the training-derived swap lands 576 blocks after the training block (`RK_EP_HEST`), against 150, because the H path waits for the peak that rk_sync measures one frame after the first detection and then runs its steps one after another. |
| Exchanged polarizations after blind convergence | A blind equalizer that settles with the polarizations exchanged is now caught by the crossed training search and the tracker row exchange, and `top.rot40`, `top.pdl_reset` and `top.pdl_dprst` pass. A first detection made on the matched outputs is dropped when the outputs exchange before its confirmation, and the crossed training is then taken one frame later. Crossed results count only while the search has no detection pending. |
| 16QAM under noise and rotation | Every 16QAM case of the impaired channel matches the model in every LLR and fails its polarization check (BER 0.46 to 0.49, also in the floating-point model). At the 16QAM reference Es/N0 of 13.9 dB the radius-directed error stops pulling on the gain near a gain of 0.9, and at 0.85 and below its pull toward separated outputs vanishes. Blind adaptation of the target channel reaches about 0.8, so the outputs keep their mixing and turn with the 1 Mrad/s rotation. Without rotation the same low gain leaves BER 0.119 at 13.9 dB. No register setting helps. In the floating-point model a constant-modulus error (radius 865075) with a tracker that keeps only the rotation part of its error correlation, at `TRK_SHIFT` 3, gives 2.07e-2 in `ber_16qam_b` and 1.87e-2 in `acq_16qam_2` (`make tracker-study`). It is not built, and its gain drift under rotation and its lock threshold are open. |
| Carrier offset near 4 GHz | The impaired channel now loads a CD table without the matched filter, so the Godard sum keeps both band edges, and timing and frame lock are reached at ±4 GHz (`freq_in_p` passes). `freq_in_m` gets a coarse word 44.6k units off, beyond the bound of doc/sync.rst, so the fine word resolves the wrong cycle and the carrier recovery runs 534 MHz off. Its stuff counter reads 18 against 19 in the model at the end of the run, which was not traced. `freq_edge_m` locks one frame late (565.7 blocks) and ends before its fine word takes effect, with the coarse word 106 MHz off. `freq_edge_p` stays near BER 0.5 for about 250 blocks after frame lock (also in the floating-point model at 2 GHz on that channel). `resp_2g` and `resp_4g` miss the -25 dB response bound, because the blind equalizer does not fully form the matched filter. Coarse frequency errors of 7k to 45k units were seen in floating-point runs at ±1 to ±3 GHz at the QPSK reference Es/N0, near or beyond the 34,952 bound. |
| DP-QPSK below its reference Es/N0 | `top.ber_qpsk_a` (0.5 dB below the reference) reaches frame lock, but its BER is 0.35 (0.43 in the floating-point model), because without the matched filter in the CD table the timing preset carries more noise. Without rotation the same point reaches 0.136. The penalty is read at the reference Es/N0, so it does not enter the figures. |
| Training-derived weights raise the error at Es/N0 12 dB | In the model of `top.hest_acq` the error power rises from about 750 to 1250 after the training-derived swap and equalizer lock is lost from block 507 to 1400, because the per-bin inverse amplifies noise in the weak roll-off bins. |
| `top.tap_read` fails | Every LLR beat, monitor register and tap read equals the model. The case fails on the SNR bound alone: `MON_SNR` reads 5.6 dB on the 9 dB channel, as the model's own estimate does, because in this realization the chain degrades from block 256 on with dense slips. The model presents fine frequency words of 2152 and 4173 there on a channel without offset, beyond the bound of doc/sync.rst, which was not traced. |
| `top.clip_los` fails | Every LLR equals the model, and frame and equalizer lock return 237.1 and 102.2 blocks after the signal, with the full-width latency. The BER stays near 0.5 for about 400 blocks after the second clipping burst, so the polarization check over the run misses its limit (0.139 and 0.251 against 0.25). |
| Timing after a loss of signal | The timing loop resumes on its held state after a loss of signal, so a line clock that moved by more than the pull-in of the loop (about K/32 units, doc/tr.rst) during the loss needs a datapath reset. |
| Firmware freeze and swap by cycle | `CTRL.UPD_FREEZE` reaches rk_mimo and rk_upd in the cycle after the write, and rk_upd holds its shadow writes cycle by cycle while a firmware weight swap is pending, so the two builds can freeze from different blocks or end an update in flight differently. The H path of rk_upd takes a detection report only while the firmware freeze is low in the report's cycle. |
| Fine frequency through flagged blocks | Frame lock now falls 24 blocks after a flagged block, so up to 24 blocks of loss of signal or of samples after an overflow restart can enter the fine frequency sum of rk_sync_fine, and a corrupted fine word can reach rk_cpr. The model does the same, so both builds match it, but the specification does not say which behaviour is wanted. |
| Flag ring depth | The loss-of-signal and restart flags are kept in a ring of 64 blocks in rk_rx, read 51 blocks after they are written at full width. Nothing checks that margin, so a pipeline stage added to rk_cdc or rk_mimo could alias the flags. |
| `cpr.step`, `cpr.noslip` fail | With the 33-symbol window of the requirements, the phase search slips a quadrant about once every five frames per polarization at the QPSK threshold SNR, also in floating point. Every slip is counted once and corrected from its own block with at most one damaged block (`cpr.step_train`, `cpr.step_mode`, `cpr.nofalse` pass), but the count is not zero. |
| Unit timing incomplete | No line of `make synth` that finished misses 1.870 ns, but rk_cpr_bps and the reduced rk_fft were killed by the out-of-memory killer above 11 GB in Yosys, so rk_cpr, rk_cdc and rk_upd cannot be timed whole, and the other whole units were not reached (see unit timing). The flag lookup in front of `read_los_reg` in rk_tr (three serial levels of compares and adds) has not been timed. |
| Slip delay line area and latency | The 28-block delay line of rk_cpr holds about 270,000 flip-flops in either build, and every rk_cpr output to rk_upd now comes 28 blocks later. The margin of the update effect point (`RK_EP_UPD` = 120) at full width has not been rechecked. The line is written stage by stage, so Yosys infers one memory with 112 write and read ports. Addressed by a pointer (one write and one read port behind a RAM wrapper) the same line took 145 CPU-seconds of elaboration of rk_cpr against 281, measured on a copy and not taken. |
| rk_sync area | rk_sync_peak has about 119,000 cells in either build. The restart and hold of rk_sync act on the result of the flagged block, so the full-width build should follow the reduced one through them, but rk_sync has not been simulated at full width. The term selection of rk_sync_corr is one generate block per term. Written as four constant masks per sequence on a 239-bit window, Verilator lint of rk_sync took 20 CPU-seconds against 96 in the reduced build, with a SAT proof of equality at 12 and 120 symbols, measured on a copy and not taken. |
| Long modules | rk_sync.v (about 990 lines) and rk_ctl.v (869 lines) are past the 600 lines of logic at which a module should be split. |
| Frequency-domain update step | The update acts on weights 15 updates old, so it is stable only for `UPD_CFG.MU_SHIFT` of 8 or more (reset value 10). |
| Mutant rows without a verdict | Row 16 (rk_upd) survives its unit test. It is expected to be equivalent, because `cmd_forward_reg` only matters while `cmd_valid_reg` is set, and rows 6 and 11 hold both waivers. Its proof from reset (`FROM_RESET` in `scripts/mutants.py`) builds the miter in 531 s and `&scorr` merges 19,517 of its 40,390 registers in 384 s, but `pdr` on the rest had not finished after 15 minutes, so the row stays out of CI. Row 30 is killed by the upd test. Row 11 is waived: its reset value only lets `done_count_reg` count once while the writer is idle, and opening a write clears it. Row 6 is waived: its reset value is overwritten in the same cycle as every read is enabled, so no stimulus reaches it. |
| CI time | `.ci/run` took 30 minutes on 8 cores and 193 CPU-minutes, so a 2-core run needs at least 97 minutes against the aim of 100 and the limit of 120, with little margin. No 2-core run has finished. The longest serial steps are the top-level Verilator run (about 8 minutes before its C++ compile starts), the Verilator lint of the whole reduced build (540 s) and of rk_sync at full width (607 s), and the Yosys elaboration (823 s, about 9 GB). ccache reused 27% of the compiles. Sharing the model run between top-level cases and the vectors of mutant rows saved about 5 CPU-minutes. The rk_sync_corr and rk_cpr line rewrites under rk_sync area and slip delay line would cut lint and elab further. |
| Not built yet | Decision-directed and pilot error, and an equalizer lock rule for 16QAM that rejects an output at the wrong gain (the radius-directed error is bounded, so a 16QAM output settled at the wrong gain can pass the lock rule). |
| Implementation loss and tracking penalty | At the reference Es/N0 (`make ber`), DP-QPSK is 0.08 dB from the floating-point model (met), 1.66 dB from theory against 1.0, and its tracking penalty at 1 Mrad/s is 0.98 dB against 0.5. The floating-point model shows the same losses, so they come from the algorithms. DP-QPSK lags the rotation by 0.16 to 0.27 rad at `TRK_SHIFT` 5. The DP-16QAM figures cannot be read (see 16QAM under noise and rotation). |
