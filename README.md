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
        +------> rk_upd    constant-modulus error, constrained gradient (own rk_fft), shadow weights,
        |                  H from a least-squares fit to the training on the detection report (UPD_CFG.HEST_EN)
   rk_mimo     2x2 butterfly per bin, fold 256 -> 192, rk_fft inverse 192,
        |      discard 36 + 36, second-order 2x2 polarization tracker
        +------> rk_sync   frame search on signs, detection report, 32-block delay line,
        |                  coarse frequency over lag 4, fine frequency from training and pilots
   rk_cpr      derotation, BPS 16 + 8 phases, unwrap, pilot slip correction
        |      from the slip block through a 28-block delay line (RAM behind rk_ram)
        |
   rk_demap    noise-scaled max-log LLRs
        |
 LLR stream (120/BLOCK_BEATS symbols x 4 x 5 bit per polarization, frame sideband)

 rk_ctl        AXI4-Lite registers, shadow configuration, CD coefficient store,
               tags for swaps, commits and the firmware freeze, status, interrupt and counters,
               performance monitor and tap readout
 rk_cdiv       two 2x2 inversion engines with the Newton-Raphson reciprocal rk_recip
```

## Features

- One RTL, two builds: full width (`LANE_SAMPLES` = 160, `BLOCK_BEATS` = 1, the product) and reduced width (16 and 4), with the same arithmetic in the same order. Any other parameter pair fails elaboration.
- Every feedback loop takes effect a fixed number of blocks after the block it measured (doc/specification.rst), the same in both builds.
- Swaps of the CD coefficient bank and of the equalizer weights, register commits, mode changes and the firmware freeze (`CTRL.UPD_FREEZE`, tag in `CMD_TAG.FREEZE`) are bound to block tags. Requests made in one cycle share one tag. A firmware weight swap and a `W_DATA` write are taken only after the freeze has covered the last 8 blocks into the equalizer (`LIVE.UPD_FROZEN`), so they never meet an update in flight. A detection report is taken or refused by the firmware freeze of its own training block, looked up by tag.
- Identity override of the equalizer after either reset, a self-clearing datapath reset, and a CD store that only the hardware reset clears.
- Performance monitor in rk_ctl: Es/N0 and decision error power per polarization over 64-block windows, pilot BER per polarization over 256-block windows, frame, equalizer and CPR lock live and sticky (in DP-16QAM equalizer lock is judged on the decision error against the decision energy at rk_cpr's output, so an output at half gain or mixed releases it), and saturating counters of frame and equalizer lock losses, pilot bit errors, blind and training-derived weight swaps and LLR blocks. The window's noise estimate drives the demapper scale of each polarization through rk_recip, 48 blocks after the window, unless `MODE.NOISE_OVR` selects `NOISE_SCALE` (its reset value).
- Tap readout through `TAP_ADDR` and `TAP_DATA` of every active equalizer weight, both CD coefficient banks and the tracker matrix, with the swap generation of each weight read and a flag when a readout meets a weight swap.
- Timing recovery with a six-tap cubic Farrow interpolator whose coefficients are fitted over the occupied band (`scripts/gen_tr_farrow.py`), feed-forward acquisition and a PI loop that acts 50 blocks after the block it measured. A lock check steps the timing phase by half a symbol when the Godard detector sits near its unstable point.
- Frame search on the signs of the differential products, so detection does not depend on the signal level, with a detection report on every training found and a drop when the confirming detection does not come. Both equalizer outputs pass a 32-block delay line by tag (`rk_sync_line`, behind `rk_ram`), so the coarse frequency of a first detection is measured over its own training, from products of symbols four apart, and reaches the H path 40 to 48 cycles after the report at full width. The fine frequency comes from the reference symbol of every block (training and pilots), and blocks flagged for loss of signal or an elastic restart stay out of its sum.
- Blind adaptation of the equalizer weights and the polarization tracker on a constant-modulus error in both modes. The tracker is a second-order loop: a rate matrix, fed by a step 2^-8 of the proportional one, is added every block, so a rotation at constant speed leaves no steady lag, and its leak pulls the matrix toward the nearest unitary matrix rather than toward identity (doc/mimo.rst). In DP-16QAM the tracker keeps only the rotation part of its update and leaves the gain to the weights.
- Carrier slips corrected from the block where they started. Each pilot group is decided on pilots turned by the slips already decided but not yet applied, so a second slip is caught by its own group. The corrected symbols pass a 28-block delay line, and a step is counted once with at most one damaged block in the unit tests.
- H estimation from the first detected training inside rk_upd (`UPD_CFG.HEST_EN`, off after reset), by a least-squares fit over the lags -4 to 4 against the known correlation of the training (`rk_upd_hest_fit`, table from `scripts/gen_upd_hest_fit.py`), with the polarization tracker preset on the swap to the turn it followed since the training (doc/mimo.rst). A drop report frees the H path at once for the next training. A bin whose inversion is flagged copies its active entry, and its fold partner takes the whole weight, so the folded sum stays the identity.
- A training found on the crossed outputs counts as the first detection and exchanges the rows of the polarization tracker 32 blocks later (`RK_EP_EXCHANGE`), so a blind equalizer that settled with the polarizations exchanged still reaches frame lock.
- A timing loop that was tracking when a loss of signal began resumes on its held state when the signal returns.
- Hand-written Verilog-2005, about 25,800 lines in `rtl/`, every multiplier registered on both sides, all storage in flip-flops. The slip delay line of rk_cpr, the delay line of rk_sync, the H ring and the gradient store of rk_upd and the matrix store of the tracker preset sit behind the RAM wrapper `rk_ram`, whose flip-flop array a read-first memory macro can replace.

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

doc/units.rst lists the modules inside each unit.

## Build and test

The flow needs Verilator 5.052, slang, Yosys with `read_slang`, eqy, Python 3.11 with NumPy, SciPy and pytest. `.ci/run` installs the Python packages and ccache. The test command is:

```
make lint test elab
```

| Target | What it runs |
| --- | --- |
| `make lint` | Generated headers and tables against their generators, slang on both builds whole, Verilator `-Wall` on the whole reduced build and on every unit at full width |
| `make test` | The model's own tests, and beside them one queue of the `ci` group of `dv/tests.txt` (unit tests, both builds for the units whose logic or stimulus depends on the build, and the top-level cases) and every row of the deliberate test bugs in `dv/mutants.tsv` |
| `make elab` | Yosys (`read_slang`, `proc`, `check -assert`, no latch cells) on the whole reduced build |
| `make elab-full` | The same Yosys checks on every unit at full width. Outside CI |
| `make full` | The `full` group of `dv/tests.txt` (full-width builds of the large units, the further acquisition cases, the long runs and the full-width top-level run), then `make elab-full`. Outside CI |
| `make ber` | The BER points that `dv/top/ber.py --list` names (four per curve, doc/specification.rst), side by side on one top-level build, then `dv/top/ber.py`, which runs the floating-point model on the same ADC codes and prints the implementation loss against it and against theory and the tracking penalty. Outside CI |
| `make budget`, `make tracker-study`, `make upd-study`, `make hest-study`, `make eqlock-study` | The loss budget of the floating-point model (doc/budget.rst), the studies of the tracker loops (doc/mimo.rst), the update error and the training fit (doc/upd.rst), and of DP-16QAM equalizer lock from the decision error (doc/ctl.rst). Outside CI |
| `make unit-NAME`, `make top-CASE` | One unit test in both builds, or one top-level case |
| `make mutants` | Every row of `dv/mutants.tsv` alone, on copies of `rtl/`: a test run for the rows marked `yes`, an equivalence proof for the rows marked `eqy`. It ends with a line that counts the rows killed, proved, waived, surviving and without a verdict, and fails on any row that is not killed or proved |
| `make synth` | Each line of `syn/units.txt` alone, Yosys to ASAP7 RVT cells at the slow corner, then OpenSTA against `syn/constraints.sdc` (1.870 ns). Outside CI |
| `make pnr` | The OpenROAD flow on one unit from `syn/config.mk`, slow and fast corners. Outside CI |

`make test` ends with a line `N passed, N failed`. Tests that fail and are listed in `dv/known_issues.txt` (and below) are counted apart and do not fail the run. doc/flow.rst describes the test queue, the Verilator builds and their cache, the sharing of model runs and the time records.

## Results

All figures were measured with the fixed seeds in the tests, in the reduced build unless the row says otherwise. The targets are the requirements' figures. BER figures count a zero LLR as half an error. The rows of `make test` were measured on this RTL. `make ber` and the long runs ran on this RTL before the twiddle registers of rk_fft and the split of rk_upd, which leave every output bit unchanged in every CI case. The other top-level cases of `make full` in the reduced build ran on the branch of each change before the merge, and a row says so where it quotes them. The throughput rows were measured on the RTL before the rk_sync delay line and say so.

| Measurement | Result | Target | Make target |
| --- | --- | --- | --- |
| Top level, DP-QPSK at Es/N0 9 dB with 80 samples of dispersion | 768 LLR blocks equal to the model bit for bit, frame and equalizer lock reached, 22 timing stuffs and no slip, equal to the model | every LLR equal to the model, exact accounting | `make test` (`top.awgn_qpsk`) |
| Same run, pre-FEC BER (one point, about 790 bit errors) | 3.96e-3 against 2.41e-3 from theory and 3.48e-3 from the floating-point model of the same algorithms: 0.52 dB from theory and 0.14 dB from the floating-point model at this point. The targets are read at BER 1e-2 by `make ber` (below) | 1.0 dB from theory, 0.3 dB from the floating-point model, read at BER 1e-2 | `make test` (`top.awgn_qpsk`) |
| Top level, DP-16QAM at Es/N0 16 dB | 768 blocks bit-exact, frame and equalizer lock reached, BER 6.03e-3 against 1.79e-3 from theory: 1.38 dB from theory and 0.44 dB from the floating-point model at this point, with about 2,400 bit errors | as above | `make test` (`top.awgn_16qam`) |
| Hardware reset and datapath reset in mid-traffic (also with the wide timing gear), CD swap, weight swap, both in one block, commit, QPSK to 16QAM change, a timing stuff on a training sequence | every LLR equal to the model, frame lock regained after each reset, stuff and slip counters equal to the model, including the QPSK to 16QAM change now that rk_upd takes its mode and step at the commit tag | every LLR equal to the model | `make test` (`top.rst_mid`, `dprst_mid`, `dprst_wide`, `cd_swap`, `mimo_swap`, `joint_swap`, `commit`, `mode_change`, `stuff_train`) |
| Performance monitor and tap readout | In the SNR cases every LLR, every `MON_*` register and both pilot error counters equal the model, and `MON_SNR` reads 9.41 and 9.40 dB on a 9 dB channel and 12.13 and 12.12 dB on a 12 dB channel. In the tap readout case every LLR, every CD coefficient, the tracker matrix and all 1,024 weights equal the model with `TAP_STAT.MET` set, but the SNR estimate reads 5.7 and 5.6 dB on the 9 dB channel, as the model's own estimate does (known issue) | SNR within 1.5 dB (doc/ctl.rst), pilot BER and taps equal to the model | `make test` (`top.mon_snr9`, `mon_snr12`, `tap_read`) |
| H path from the training, QPSK at Es/N0 12 dB, 2 GHz | 1024 LLR blocks equal to the model, frame lock after 241 blocks (315 with 74 blocks of full-width latency), equalizer lock after 17, both held at the end | every LLR equal to the model | `make test` (`top.hest_acq`) |
| Acquisition and impairment cases under the target conditions (80 samples of dispersion, 200 kHz, 2 GHz, 1 Mrad/s, Es/N0 at BER 1e-2) | Every LLR equal to the model in all 25 cases. With the settings of the impaired channel in doc/specification.rst (including the CD table without the matched filter), `acq_qpsk_1`, `acq_16qam_1`, `false_det`, `rot40` and `freq_edge_p` (+4 GHz) pass on this RTL: frame lock after 367.7 blocks (441.7 with the full-width latency of 74 blocks), equalizer lock after 57.8 blocks (131.8) in `acq_qpsk_1` and 25.8 blocks (99.8) in `acq_16qam_1`, each output on its own polarization. `clip_los` relocks 167.1 blocks after the signal returns (241.1 with the latency), equalizer lock after 24.2 (98.2), but fails its polarization check, and `pdl_reset` and `resp_2g` fail (known issues). Of the `make full` cases, `acq_qpsk_2` to `acq_qpsk_6`, `acq_16qam_2` to `acq_16qam_6`, `acq_qpsk_missed`, `pdl_dprst`, `freq_in_p` (+3.88 GHz) and `resp_4g` passed on the branches of the training fit, the slip decision or the response measure, before the second-order tracker was merged, and `freq_edge_m` and `freq_in_m` failed (known issue) | frame and equalizer lock within 512 blocks, every LLR equal to the model | `make test` (`top.acq_qpsk_1`, `acq_16qam_1`, `freq_edge_p`, `pdl_reset`, `false_det`, `clip_los`, `rot40`, `resp_2g`), `make full` (the other 17) |
| Implementation loss and tracking penalty at BER 1e-2, four points per curve from 0 to +1.5 dB above the closed form, 7,995 to 13,179 bit errors per point counted from block 512, every LLR equal to the model | DP-QPSK crosses 1e-2 at 8.11 dB with the 1 Mrad/s rotation (floating-point model 8.04 dB) and 8.03 dB without it: 0.07 dB from the floating-point model, 0.78 dB from theory, tracking penalty 0.08 dB. DP-16QAM crosses at 15.16 dB with the rotation (floating-point model 15.13 dB) and 15.13 dB without it: 0.02 dB from the floating-point model, 1.26 dB from theory (missed, known issue), tracking penalty 0.02 dB. One seed per point | 0.3 dB from the floating-point model, 1.0 dB from theory, 0.5 dB tracking | `make ber` |
| Throughput at the top level, 10^6 symbols per polarization with the line at +200 and -200 ppm under the clock contract | no dropped sample (`CNT_OVF` and `STATUS.ELASTIC_OVF` 0), 17 stuffs and 18 timing slips at +200 ppm and 530 and 0 at -200 ppm, equal to the model, every LLR equal to the model, and the line symbols carried against those made +0.8 (bound 2.0) and +4.6 (bound 5.9) | zero dropped samples, exact output symbol count | `make full` (`top.thru_p200`, `thru_m200`), before the rk_sync delay line |
| Long runs at the reference Es/N0 with the 1 Mrad/s rotation, four times the length of a BER point, 256-block windows from block 512 | DP-QPSK (6,656 blocks): windows 1.45e-2 to 2.08e-2 against a reference of 1.76e-2, 0.7 slips per 10^6 symbols of both polarizations after the first CPR lock, tracker gains 0.90 to 1.06. DP-16QAM (4,608 blocks): windows 1.66e-2 to 2.17e-2 against a reference of 2.13e-2, 8.1 slips per 10^6, tracker gains near 1.02. Frame and equalizer lock held in every window, every LLR equal to the model | every window within twice the BER of the point's span (doc/specification.rst) | `make full` (`top.slip_qpsk`, `slip_16qam`) |
| rk_tr at full width, 10^6 symbols at 0 and 400 ppm slow (line at +200 and -200 ppm under the clock contract) | no lost interpolant, exact accounting | zero dropped samples, exact count over 10^6 symbols at ±200 ppm (target set for the reduced top level) | `make test` (`tr.long0`, `tr.long400` at 160) |
| rk_tr pull-in from ±400 ppm | mean step error -157 and 14 in the first frame, 11 and -1 in the last | 450 and 150 (doc/tr.rst) | `make test` (`tr.pull400`, `tr.pullm400`) |
| rk_tr interpolator in-band error, six-tap Farrow kernel | -31.9 dB for the quantized table, -32.0 dB bit-true on a root-raised-cosine line | 10 dB below the noise at Es/N0 16 dB (-26 dB) | `make lint` (`gen_tr_farrow.py --check`), `make test` (model test `test_farrow_inband_error`) |
| rk_tr timing loop at its effect point of 50 blocks | phase margin 63 and 51 degrees (narrow gear), 40 and 37 degrees (wide gear) | stated in doc/tr.rst | `make test` (model test `test_loop_margins`) |
| rk_tr elastic stage beyond the clock contract | one overflow with its flag and restart | flagged error | `make test` (`tr.overflow` at 160) |
| rk_fft against numpy.fft | largest error 0.43 (forward) and 0.41 (inverse) of the bound stated in doc/fft.rst, both builds identical | within the stated bound | `make test` (16), `make full` (160) |
| rk_cdiv, 5,656 matrices | worst max\|WH - I\| per entry 2^-10.47 | 2^-9 | `make test` (`cdiv`) |
| rk_sync, ten cases | every lock change, counter event, detection report, exchange request, peak and word equal to the model, training found between 0.5 and 1.5 of the nominal level, fine words at ±4 GHz within 111 of the true offset, a false first detection dropped and lock taken on the real training, lock dropped 24 blocks after the first held block and taken again after the hold, a training on the crossed outputs taken as the first detection with a row exchange requested for 32 blocks later, a held block kept out of the fine frequency sum of its frame, and the coarse peak of a first detection measured over its own training from the delay line, 49 to 57 cycles after the report | every event equal to the model, offset over ±4 GHz | `make test` (`sync.lock`, `edge0`, `edge119`, `swap`, `level`, `freq_edge`, `false_det`, `hold`, `exchange`, `hold_fine`) |
| Loss of signal and restart on block tags | rk_ingest group flag equal to the model's status two groups back on every beat in both builds (40 flagged groups in `ingest.clip`). rk_tr flags of 499 blocks (166 flagged) equal to the model, and interpolants and moves bit for bit through a hold in acquisition and one in tracking, after which the loop resumes on its held state, in both builds. rk_cpr ends a slip correction at its block also without frame lock (`cpr.step_unlock`) | the same blocks flagged in both builds, every interpolant equal to the model | `make test` (`ingest.clip`, `deskew`, `loops` at 16 and 160, `tr.hold` at 16 and 160, `cpr.step_unlock`) |
| H estimation path alone, training at frame offsets 0, 48, 100 and 119, 0 to 4 GHz, both builds | H within 14.9 LSB of the NumPy least-squares reference (bound 24) and 0.027 rms of the true channel (bound 0.2), W·H within 0.222 x 2^-9 of identity on unfolded bins and folded sums, every H and weight equal to the model, a dropped detection writes nothing | 2^-9 | `make test` (`hest.f119_o0`, `f48_o2`, `f100_o4`, `drop`), `make full` (the same at 160) |
| rk_cpr, QPSK at the FEC-threshold SNR, 16 frames without an injected step | 4 search slips on X and 2 on Y, each counted once and corrected from its own block with at most 1 damaged block, and no correction without a search slip | zero slips | `make test` (`cpr.noslip`, `cpr.nofalse`) |
| rk_cpr, injected 90 and 180 degree steps at several symbol positions, inside training blocks, on the block of a QPSK to 16QAM change, around a loss of frame lock and against a commit of the pilot sum length | each counted once with at most 1 damaged block, and every slip decided on the same block as the model | at most 2 damaged blocks, counted once | `make test` (`cpr.step`, `cpr.qam16`, `cpr.step_train`, `cpr.step_mode`, `cpr.step_unlock`, `cpr.step_size`) |
| rk_cpr fine search on noiseless QPSK | mean phase error 0.073 degrees (X) and 0.099 degrees (Y) | 0 within 0.25 degrees | `make test` (`cpr.clean`) |
| rk_sync and rk_cpr at full width, on the vectors of the reduced build | rk_sync: `lock`, `edge0`, `edge119`, `swap`, `false_det` and `hold_fine` on this RTL equal to the reduced build in every detection report, peak, frequency word, exchange request, lock change and counter event, with the coarse peak 40 to 48 cycles after its report (bound 52). `exchange`, `level`, `freq_edge` and `hold` equal to it before the rk_sync delay line. rk_cpr: equal to the reduced build in every symbol, phase, decision and counted slip of its nine cases. `cpr.step` and `cpr.noslip` fail at full width as in the reduced build (known issue) | both builds bit-identical | `make full` (`sync` and `cpr` lines at 160), compared with `dv/unit/sync/compare_builds.py` and `dv/unit/cpr/compare_builds.py` |
| rk_ctl and rk_demap, both builds | every register, counter, monitor field and tap readout equal to the unit model, including a clear against an increment and a readout against a swap | equal to the model | `make test` (`ctl`, `demap`) |
| Near-singular H under 10 dB of polarization-dependent loss, weights read right after the training-derived swap | With the training fit alone, all 1,024 weights equal to the model, 61 fold pairs with exactly one flagged bin, their folded sums within 1.55 x 2^-12 of identity, `CNT_SINGULAR` 61 and `CNT_SWAP_TRAIN` 1 equal to the model. On this RTL every compared LLR equals the model, but the case fails: 800 weights read differ from the model's training-derived bank and `CNT_SINGULAR` reads 57 against 56 (known issue) | W·H within 2^-9 of identity | `make test` (`top.pdl_fold`) |
| Acquisition from reset with the H path on, under the target conditions, training at symbol 0 or 119 of its block, seeds 11 to 13, DP-QPSK and DP-16QAM | every LLR equal to the model in all 12 cases, on the branch of the slip decision before the second-order tracker was merged. Frame lock after 366.7 and 367.7 blocks (440.7 and 441.7 with the full-width latency). With pilot groups decided on turned pilots, `acq_qpsk_p0_11`, `acq_qpsk_p119_11` and `acq_qpsk_p3_13` pass (polarization BER 0.131 and 0.127, 0.164 and 0.133, 0.079 and 0.074), and `acq_qpsk_p3_11` fails (known issue). `acq_qpsk_miss` misses its first training and locks at 520.7 blocks with the latency (known issue) | frame and equalizer lock within 512 blocks | `make full` (`top.acq_qpsk_p0_11` to `acq_16qam_p119_13`, `acq_qpsk_miss`) |
| BER at the range edge, DP-QPSK at Es/N0 7.33 dB (theory 1.00e-2), printed because the specification gives no bound | +4 GHz 2.44e-2 on this RTL (floating-point model 2.17e-2). Before the second-order tracker was merged: -4 GHz 0.22 and -3.88 GHz 0.30 (floating-point model 0.15 and 0.41, known issue) | reported | `make test` (`top.freq_edge_p`), `make full` (`freq_in_p`, `freq_in_m`, `freq_edge_m`) |
| Loss budget of the floating-point model at BER 1e-2, counted from block 1024, one seed per point, at least 4,944 errors per point | DP-QPSK: all stages by genie 0.07 dB, then timing +0.04, CD filter +0.09, blind update +0.38, tracker under rotation +0.80, frequency words 0.00, phase search +0.16, with slip correction 1.54 dB. DP-16QAM: 0.07, +0.20, -0.04, +0.69, +1.36, 0.00, +1.27, and with slip correction the outputs mix from about block 900 (BER 0.21). Fine phases around the centre winner gain 0.08 dB in both (doc/budget.rst) | 1.0 dB from theory, 0.5 dB tracking | `make budget` |
| Second-order tracker loop, floating point, reference Es/N0, one seed | tracking penalty 0.03 dB (DP-QPSK) and -0.09 dB (DP-16QAM), against 1.71 and 0.41 dB for the first-order loop of the RTL in the same model, `slip_16qam` 1.53e-2 against 0.300, phase margin 60 to 61 degrees (DP-QPSK) and 27 to 42 degrees (DP-16QAM) at the 16-block delay. The RTL runs this loop, bit-exact to the model in both builds and both modes (`make unit-mimo`, and `scripts/run_test.sh dv/unit/mimo 160 1` at full width) | 0.5 dB tracking | `make tracker-study` |
| Training fit of the H path, floating point, seeds 1 to 3, ideal timing | decision error power after the swap -11.28 and -6.73 dB (DP-QPSK at 12 and 7.33 dB) and -11.27 and -13.04 dB (DP-16QAM at 12 and 13.90 dB), against -10.80, -6.14, -10.66 and -12.59 dB for the converged blind weights and -8.18, -5.10, -8.19 and -9.09 dB for the correlation alone | after the swap no higher than before | `make hest-study` |
| DP-16QAM equalizer lock from the decision error, floating point, seed 31 (seed 41 as a check) | decision to error power 13.37 to 14.05 dB for the right output at 13.9 dB and 12.08 to 12.86 dB at 11.9 dB, 5.78 to 6.61 dB at half gain, 8.56 to 10.47 dB with a 45 degree mix, 9.26 to 10.90 dB with -7 dB crosstalk (10.93 on seed 41). Not built (known issue) | lock released for an output at half gain or mixed | `make eqlock-study` |
| Full-width top level (`full_width`, 160 lanes, one beat per block), on the RTL before the second-order tracker, the training fit and the slip decision on turned pilots | 262 LLR blocks equal to the model, every counter and status bit equal to the model or within its range, 256 blocks equal to the reduced run. A flat Verilator build of about 7 GB, 86 minutes and 5,865 CPU-seconds | both builds bit-identical | `make full` (`top.full_width` at 16 and 160) |
| Decision-directed and pilot update error, floating point, one seed | penalty against theory 0.59 and 1.54 dB (DP-QPSK without and with rotation) against 0.63 and 1.68 dB blind, 1.98 and 2.21 dB (DP-16QAM) against 1.98 and 1.77 dB blind. Not built in the RTL (known issue) | 1.0 dB from theory | `make upd-study` |
| Deliberate test bugs, 35 rows | 26 killed (rows 2 to 5, 7 to 10, 12 to 15, 17 to 19, 23, 27 and 29 to 36 and 38) and 9 proved equivalent (6, 11, 16, 20 to 22, 26, 28 and 37), none waived and none surviving, with every row on its line, in 2,692 CPU-seconds (8-core run of `.ci/run`). Every proof runs at `LANE_SAMPLES` = 16, and row 37 holds only for CD streams in which beat 0 never comes on two cycles in a row (known issue). No row was redrawn. Rows 24 and 25 left when their rk_mimo_sym lines were removed, and rows 33 and 34 carry their faults on the lines that do those jobs now (row 34 inverts the mode term of the lock distance, because the `||` of row 25 no longer exists). Row 1 was dropped as if its line had left rk_demap, although the line had only been realigned, and row 35 brings it back (row 31 had been drawn in its place). Rows 11 and 27 once followed the nearest copy of their text to another line (the reset of `wr_valid_reg`, and `u_e_re_sat`), and rows 37 and 38 carry their drawn faults. Row 19 puts its sign fault on the `d_ri_ext` term since the adders of rk_tr_ted were split, and row 36 carries the drawn fault on the `d_ir_ext` term. Row 18 follows its line through a new shift constant and a move into rk_tr_pi with the same fault | every one killed or proved equivalent, at most two waived | `make test` (mutants step) |
| CI time | 8 cores (no other work on the machine): 20.7 minutes (1,242 s) and 144 CPU-minutes (test 7,351 s, lint 843 s, elab 441 s) for a clean clone with an empty HOME, with lint (764 s) and elab (477 s) beside the test queue. 2 cores (`taskset -c 0,1`, with Yosys runs and two top-level cases on other cores): 64.9 minutes (3,896 s) and 128 CPU-minutes (test 6,559 s, lint 758 s, elab 383 s), lint (1,574 s) and elab (564 s) beside the queue. Both runs on the same tree: `make test` at 75 passed, 0 failed and 7 listed known issues failing, the mutants step at 35 rows with 26 killed and 9 proved | 30 minutes on 8 cores, under 100 minutes on 2 | `.ci/run` |

### Unit timing

`make synth` maps each line of `syn/units.txt` alone to ASAP7 RVT cells and times it at the slow corner before layout. doc/timing.rst holds the table. Every line that finished meets 1.870 ns, the closest being rk_cpr (+5.3 ps) and rk_mimo_trk (+24.2 ps). The lines without a figure are listed under known issues.

Checks that were not run, and why:

- Verilator lint and Yosys elaboration of the whole full-width design do not fit the machine (Verilator needed more than 10 GB). `make lint` reads the full-width build unit by unit, `make elab-full` does the same in Yosys outside CI, and slang reads both builds whole.
- `make full` was not run as a whole on this RTL. The full-width top-level run (`full_width`, a flat Verilator build of about 7 GB, 86 minutes and 5,865 CPU-seconds on the shared machine) passed once on the RTL before the second-order tracker, the training fit, the slip decision on turned pilots, the twiddle registers and the split of rk_upd: 262 LLR blocks equal to the model and 256 equal to the reduced run. The full-width unit lines of rk_mimo (both modes), rk_fft, rk_cdc, rk_upd (both modes), the H path estimate (`f119_o0`, `f48_o2`, `f100_o4`, `drop`, `ring`) and rk_cpr (all nine, `step` and `noslip` failing as in the reduced build) ran on the RTL of their own unit's latest change and equal the reduced build. The reduced top-level cases of the `full` group ran on the branches of their changes, not on this merged RTL, apart from the BER points and the long runs (results). `make elab-full` was not run.
- `make synth` has not finished every line of `syn/units.txt` (see unit timing), and its timing is before layout with an ideal clock. `make pnr` was not run with this RTL, so no routed figure exists.
- Coverage and formal proofs are not set up yet.
- `make ber` ran with one seed per point (results). `make budget`, `make tracker-study` and `make upd-study` ran step by step rather than as whole targets, and before the second-order tracker became the default of the models.

## Known issues

| Issue | Reason or best figure |
| --- | --- |
| Acquisition target missed | Counted block by block at the full-width status port for the worst training position (doc/specification.rst), frame lock comes at block 564 (660 with the settings of the impaired channel) against 512, and equalizer lock from the training-derived weights no earlier than block 1018. The training-derived swap lands 576 blocks after its training (`RK_EP_HEST`) against 150. The coarse peak of the first detection reaches rk_upd by block r + 102, and doc/upd.rst counts the schedule with every H path step side by side and sixteen rk_cdiv engines: the swap would still come at r + 267, so that schedule was not built. With `RK_EP_HEST` at 464, `top.freq_edge_p` lost its polarizations after the swap, because the channel turns by about 1 rad between the training and the swap while the tracker restarts at identity (DR-23, not built). The measured cases lock earlier than the worst position: 441.7 blocks with the full-width latency in `acq_qpsk_1`. |
| Acquisition cases that fail | `acq_qpsk_p3_11` (seed 11, DP-QPSK under the target conditions with the H path on) locks within the target, but after frame lock the phase search slips every few blocks, faster than the pilot groups of eight blocks follow, so 147 and 132 of 301 locked blocks leave with a wrong quarter turn (polarization BER 0.35 and 0.32 against 0.25). In the floating-point model the timing detector settles about 130 degrees from lock there. `acq_qpsk_miss` misses its first training as planned and locks one frame later, at 520.7 blocks with the full-width latency against 512. `pdl_reset` (10 dB of polarization-dependent loss from reset, `make test`) now misses the training that the first-order loop detected at block 335 and reaches frame lock at 569.7 blocks with the full-width latency. In the bit-exact model the rate term and the new leak together cause it, and either one alone does not. `clip_los` (`make test`) relocks within the target, but its polarization check reads 0.253 for X against 0.25, counted on one alignment from the first frame start through the loss of signal; it read 0.18 before the tracker and the slip decision were combined, and it was not traced. Every LLR equals the model in all of them. The figures of `acq_qpsk_p3_11` and `acq_qpsk_miss` come from runs before the second-order tracker was merged (`make full`). |
| Training-derived weights | In `hest_acq_swap` (Es/N0 12 dB) equalizer lock now holds through the swap at block 662, but the decision error power of the next window is 3.1 times that before it. The least-squares fit beats the blind weights by 0.41 to 0.64 dB of error power in floating point with ideal timing (`make hest-study`), and the rest comes from rk_tr's sampling phase, which moves by about 0.27 interpolants between the training at block 86 and the swap: with that delay the study puts the fit 3.9 to 4.0 dB above the blind weights. In `hest_ref_qpsk` and `hest_ref_16qam` (the reference Es/N0) no training-derived swap happens in 1,024 blocks, because a dropped first detection keeps the H path busy until r + 575. Freeing the H path at once on a drop needs an abort of every H path step. Every LLR equals the model (`make full`). |
| DP-16QAM equalizer lock | Equalizer lock is still judged on the distance to the nearest 16QAM ring, which does not see an output at half gain: in `eq_relock_16qam` (`make full`) both outputs at half gain keep lock, with a BER of 0.19 and 0.17 over the last 64 blocks. doc/ctl.rst gives a rule on the decision error against the signal power (lock at D >= 16E, release at D < 14E), which separates the right outputs (13.37 to 14.05 dB at 13.9 dB) from outputs at half gain (5.78 to 6.61 dB) and a 45 degree mix (8.56 to 10.47 dB) in floating point (`make eqlock-study`), but a -7 dB crosstalk reads 9.26 to 10.90 dB. It is not built in the model or the RTL, and it would delay DP-16QAM equalizer lock by about 84 blocks at full width. |
| Exchanged polarizations after blind convergence | A blind equalizer that settles with the polarizations exchanged is now caught by the crossed training search and the tracker row exchange, and `top.rot40`, `top.pdl_reset` and `top.pdl_dprst` pass. A first detection made on the matched outputs is dropped when the outputs exchange before its confirmation, and the crossed training is then taken one frame later. Crossed results count only while the search has no detection pending. |
| Second-order tracker | The RTL runs the second-order loop of doc/mimo.rst, bit-exact to the model in both builds, but its DP-16QAM BER sits above the floating-point study (`ber_16qam_b` 2.19e-2 against 1.60e-2 in the study's own chain), which was not traced. Saturation of the rate matrix and the most negative rate at a row exchange are not reached by any test. |
| Decision-directed and pilot error not built | doc/upd.rst specifies the error and its switch rule, and the floating-point model runs them as an option (`make upd-study`). They gain 0.04 to 0.14 dB in DP-QPSK and lose 0.44 dB in DP-16QAM under rotation on one seed each, which does not pay for the longer loop (`RK_EP_UPD` 168 instead of 120), so the RTL keeps the blind error. The study ran with the first-order tracker and has not been repeated with the second-order one. The error power against the CPR decisions does not release lock for mixed DP-16QAM outputs in `slip_16qam` (decision SNR 8.5 to 13.2 dB). |
| Implementation loss and tracking penalty | At the reference conditions (`make ber`, four points per curve, one seed per point) DP-QPSK meets every target: 0.07 dB from the floating-point model, 0.78 dB from theory and a tracking penalty of 0.08 dB at 1 Mrad/s. DP-16QAM meets 0.3 dB against the floating-point model (0.02 dB) and the tracking penalty (0.02 dB), but misses 1.0 dB from theory at 1.26 dB, after a first attempt at 1.81 dB with the first-order tracker. The floating-point model of the same algorithms is 1.23 dB from theory, so the loss is in the algorithms. The loss budget (`make budget`, doc/budget.rst, measured with the first-order tracker) names the blind update error (+0.69 dB in DP-16QAM) and the phase search (+1.27 dB, of which fine phases around the centre winner would take back 0.08 dB) as the largest terms after the tracker. The decision-directed error that would form the matched filter lost 0.44 dB in DP-16QAM in floating point (`make upd-study`), so neither was changed. |
| Carrier offset near -4 GHz | At -4 GHz (`freq_edge_m`) and -3.88 GHz (`freq_in_m`) the first training is missed and frame lock comes one frame late (569.7 blocks with the full-width latency). The frequency words are within their bounds in the model. The cause lies in timing recovery: on this channel the timing phase at the start of tracking lies about 150 degrees from lock on the Godard detector, and the PI loop takes about 400 blocks to pull in, while the phase search slips. The dispersion of the CD table at the offset sets that phase, so +4 GHz starts near lock on the same seed, and moving the channel's timing phase by a quarter symbol makes -4 GHz work in floating point. A timing-phase preset at the start of tracking helped both cases in floating point but hurt `freq_edge_p` and `acq_qpsk_p3_11`, so it was not built. On the branch of the slip decision, before the second-order tracker was merged, the BER at Es/N0 7.33 dB was 0.22 at -4 GHz (polarizations 0.26 and 0.18) and 0.30 at -3.88 GHz (0.30 and 0.31), with the floating-point model at 0.15 and 0.41 (`make full`). `freq_in_m` counts 18 stuffs, which equals the model once the stop falls inside the last counted block (the check accepts either span). |
| Equalizer response at 2 GHz | The response is now judged end to end at rk_cpr's output (doc/specification.rst, target measurements). `resp_2g` reads -24.4 dB of intersymbol interference against -25 dB with the weights frozen at block 768, and depends on the lag window of the fit (-25.6 dB over ±6 lags, -24.4 dB over ±16). In floating point it falls from -23.6 dB over blocks 500 to 1011 to -26.2 dB over blocks 1698 to 2209, so the weights have not converged at the freeze. `resp_4g` meets it (-25.5 dB, `make full`, measured before the tracker and slip decision were merged). |
| `acq_qpsk_missed` no longer misses | The case places the training one block too early for the first detection, but with the level-free detection it is detected at block 155 and locks at 392.7 blocks with the full-width latency. `acq_qpsk_miss` now covers a missed first detection. |
| Wrong quarter turns around swaps on the rotating channel | In `joint_swap_rot` (adaptation frozen from the start) the outputs print a polarization BER of 0.50 (printed only). `joint_swap_live` (adaptation running, then frozen for the joint swap) fails: X 242 and Y 231 of 1,066 frame-locked blocks have a wrong quarter turn, most while the 1,024 `W_DATA` writes of the reduced build keep the tracker frozen on a 1 Mrad/s channel (about 556 blocks), and X 13 and Y 6 of the 424 locked blocks after the swap (`make full`, before the second-order tracker was merged). |
| DP-QPSK below its reference Es/N0 | `top.ber_qpsk_a` (6.83 dB, `make full`) read 0.142 with the new slip decision and the first-order tracker, and passes its check. It has not been run with the second-order tracker. |
| Detection reports during a freeze | The H path of rk_upd takes a detection report only while the freeze of the block on `tr_*` is low in the cycle of the report, which is not bound to the reported block, and the permission of a `W_DATA` write is still decided by cycle. A read of rk_rx's flag ring at the report's tag would come about 72 blocks after the write at full width, beyond the ring's 64. |
| Mutant row 37 | It is proved equivalent only at `LANE_SAMPLES` = 16 and only for CD streams in which beat 0 never comes on two cycles in a row. At full width every beat is beat 0, and there the row rests on the argument that the next request block belongs to a job at least 8 tags later, which no tool has checked. Every proof of the table runs at `LANE_SAMPLES` = 16. |
| `top.tap_read` fails | Every LLR beat, monitor register and tap read equals the model. The case fails on the SNR bound alone: `MON_SNR` reads 5.7 and 5.6 dB on the 9 dB channel, as the model's own estimate does. With the reset `ACQ_LOG2` the timing preset of this realization lands about 300 units off and the PI loop never pulls in, so the timing phase turns by one symbol about every 640 blocks. Near block 560 the stream moves by one symbol, frame lock keeps the old position for three missed trainings, and the fine frequency words (2152 and 4173) and slip decisions are taken on data symbols. In floating point `ACQ_LOG2` = 7 locks the timing and the BER falls from 0.48 to 3.0e-3. |
| Timing after a loss of signal | The timing loop resumes on its held state after a loss of signal, so a line clock that moved by more than the pull-in of the loop (about K/32 units, doc/tr.rst) during the loss needs a datapath reset. |
| Flag ring depth | The loss-of-signal and restart flags are kept in a ring of 64 blocks in rk_rx. `rk_rx_chk` asserts that every read finds the entry of its own block and prints the largest distance between a write and a read, but it runs only in the reduced-build top-level cases, and the full-width top level, where the reads come about 51 blocks after the writes, has not been simulated. |
| `cpr.step`, `cpr.noslip` fail | With the 33-symbol window of the requirements, the phase search slips a quadrant about once every five frames per polarization at the QPSK threshold SNR, also in floating point. Every slip is counted once and corrected from its own block with at most one damaged block (`cpr.step_train`, `cpr.step_mode`, `cpr.nofalse` pass), but the count is not zero. |
| Slip start queue | rk_cpr_line_fix keeps up to 16 located slip starts, and doc/cpr.rst argues that at most 15 can wait at once. No checker asserts it, and the queue sits in flip-flops (160 bits) rather than behind rk_ram. The slip-correction row of `make budget` was measured with the earlier slip decision. |
| Timing misses before layout | None of the lines that finished misses 1.870 ns. rk_mimo_trk meets it by only 24.2 ps (applied matrix into the Gram products of the leak) and rk_cpr by 5.3 ps. The keep of the transform's twiddle registers is passed to the flip-flops by `syn/synth.tcl` only, and `make pnr` has not been run to show that the OpenROAD flow keeps it. The models of the RAMs behind rk_ram are four-word flip-flop copies, which leave out a macro's access time. Hold slack before clock-tree synthesis reaches -64.0 ps and is reported only (`make synth`). |
| Unit timing incomplete | rk_upd_hest_fwd stops at its 9 GB cap while mapping the variable part-selects of its store as shifters (a select written as a sum of products, as in rk_fft_outer, would likely fit), and rk_upd_gstore runs past 1,500 s in the autoname pass of Yosys, each after two attempts. So rk_upd_transform, rk_upd_hest and rk_upd whole have no figure, and rk_upd_hest_fit's port paths (-11.2 ps with the standard input delay) are not judged in their parent. rk_upd_gstore holds its gradient words in a flip-flop array outside rk_ram. At full width rk_sync_corr stopped at its 10 GB cap in an earlier run and rk_cpr_window_bank has not been run (`make synth`). |
| rk_sync area | rk_sync_peak has about 119,000 cells in either build, and rk_sync_freq now holds two of them and the 32-block delay line, whose area has not been synthesized. The correlation terms are selected by constant masks. |
| Slip delay line area and latency | The 28-block delay line of rk_cpr is a RAM of about 330,000 bits behind the wrapper `rk_ram`, built of flip-flops in the RTL, and every rk_cpr output to rk_upd comes 28 blocks later. The slip delay line is not in the update loop. Counted at full width in doc/upd.rst, the gradient reaches the store 4 cycles before its write window, and the last weight write falls in the request cycle of the swap, so `RK_EP_UPD` = 120 holds with no spare cycle in the write window. |
| Frequency-domain update step | The update acts on weights 15 updates old, so it is stable only for `UPD_CFG.MU_SHIFT` of 8 or more (reset value 10). |
| CI time | The 2-core run took 64.9 minutes, so it has 35 minutes to the aim of 100 and 55 to the limit of 120. Its longest single step is the top-level build (1,157 s on 2 cores). Mutant row 32 still rebuilds the whole top level, because its parameter changes the headers that every C++ file includes, so ccache cannot reuse the top-level compile. `make elab` now peaks at 11.2 GB, so a machine with less memory than the 23 GB of these runs may not hold it beside the test queue. |
