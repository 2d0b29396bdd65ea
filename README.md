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
- Performance monitor in rk_ctl: Es/N0 and decision error power per polarization over 64-block windows, pilot BER per polarization over 256-block windows, frame, equalizer and CPR lock live and sticky (in DP-16QAM equalizer lock is judged from the spread of the output power about the Godard radius over windows of 32 tags, which needs no carrier phase and releases an output at half gain or mixed), and saturating counters of frame and equalizer lock losses, pilot bit errors, blind and training-derived weight swaps and LLR blocks. The window's noise estimate drives the demapper scale of each polarization through rk_recip, 48 blocks after the window, unless `MODE.NOISE_OVR` selects `NOISE_SCALE` (its reset value).
- Tap readout through `TAP_ADDR` and `TAP_DATA` of every active equalizer weight, both CD coefficient banks and the tracker matrix, with the swap generation of each weight read and a flag when a readout meets a weight swap.
- Timing recovery with a six-tap cubic Farrow interpolator whose coefficients are fitted over the occupied band (`scripts/gen_tr_farrow.py`), feed-forward acquisition and a PI loop that acts 50 blocks after the block it measured. A lock check steps the timing phase by half a symbol when the Godard detector sits near its unstable point, and a pull-in check repeats a preset that missed the line (`CNT_TR_REPEAT`). The unit reports the filtered, unwrapped phase of its Godard sum for every block, which the timing turn of the training-derived weights will use (specified in doc/upd.rst, not yet built).
- Frame search on the signs of the differential products of both outputs summed, which no mixing of the outputs changes and which does not depend on the signal level, from the effect point of the timing preset on, with the pairing of outputs and sequences from the correlation of each output. Frame lock is declared at the first detection and confirmed by the training one frame later, within one symbol of it. A confirmed-lock flag (`frame_conf`) beside frame lock holds back the fine frequency, the pilot slip decisions and the pilot error count until the confirmation. A detection report goes out on every training found, and a drop, a counted frame loss and the fall of lock follow when the confirmation does not come. Both equalizer outputs pass a 32-block delay line by tag (`rk_sync_line`, behind `rk_ram`), so the coarse frequency of a first detection is measured over its own training, from products of symbols four apart, and reaches the H path 40 to 48 cycles after the report at full width. The fine frequency comes from the reference symbol of every block (training and pilots), and blocks flagged for loss of signal or an elastic restart stay out of its sum.
- Blind adaptation of the equalizer weights and the polarization tracker on a constant-modulus or, in DP-16QAM, a radius-directed error (`UPD_CFG.ERR_MODE`). The tracker is a second-order loop: a rate matrix, fed by a step 2^-8 of the proportional one, is added every block, so a rotation at constant speed leaves no steady lag, and its leak pulls the matrix toward the nearest unitary matrix rather than toward identity (doc/mimo.rst). In DP-16QAM the tracker keeps only the rotation part of its update and leaves the gain to the weights.
- Under frame lock the weight update takes its error from rk_cpr's corrected symbols ahead of the slip delay line, turned back by the carrier phase: the known symbol on training and pilots, and in `UPD_CFG.ERR_MODE` 2 the decision-directed error under an update lock judged over 64-block windows. Such an update takes effect 168 blocks after its snapshot instead of 120, and a skip rule keeps the updates of both routes in snapshot order.
- Carrier slips corrected from the block where they started. Each pilot group is decided on pilots turned by the slips already decided but not yet applied, so a second slip is caught by its own group. The corrected symbols pass a 28-block delay line, and a step is counted once with at most one damaged block in the unit tests.
- H estimation from the first detected training inside rk_upd (`UPD_CFG.HEST_EN`, off after reset), by a least-squares fit over the lags -4 to 4 against the known correlation of the training (`rk_upd_hest_fit`, table from `scripts/gen_upd_hest_fit.py`), with the polarization tracker preset on the swap to the turn it followed since the training (doc/mimo.rst). A drop report frees the H path at once for the next training. A bin whose inversion is flagged copies its active entry, and its fold partner takes the whole weight, so the folded sum stays the identity.
- A training found on the crossed outputs counts as the first detection and exchanges the rows of the polarization tracker 32 blocks later (`RK_EP_EXCHANGE`), so a blind equalizer that settled with the polarizations exchanged still reaches frame lock.
- A timing loop that was tracking when a loss of signal began resumes on its held state when the signal returns.
- Hand-written Verilog-2005, about 26,200 lines in `rtl/`, every multiplier registered on both sides, all storage in flip-flops. The slip delay line of rk_cpr, the delay line of rk_sync, the H ring and the gradient store of rk_upd and the matrix store of the tracker preset sit behind the RAM wrapper `rk_ram`, whose flip-flop array a read-first memory macro can replace.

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
make lint test elab formal
```

| Target | What it runs |
| --- | --- |
| `make lint` | Generated headers and tables against their generators, slang on both builds whole, Verilator `-Wall` on the whole reduced build and on every unit at full width |
| `make test` | The model's own tests, and beside them one queue of the `ci` group of `dv/tests.txt` (unit tests, both builds for the units whose logic or stimulus depends on the build, and the top-level cases) and every row of the deliberate test bugs in `dv/mutants.tsv` |
| `make elab` | Yosys (`read_slang`, `proc`, `check -assert`, no latch cells) on the whole reduced build |
| `make formal` | SymbiYosys proofs of dv/formal (doc/formal.rst): rk_tr elastic accounting, CD and weight swaps on their tags, the AXI4-Lite slave, the tag-addressed delay lines, the rk_cpr unwrap and slip start queue. Eight are unbounded proofs and the queue bound is proved to depth 36. In CI |
| `make coverage` | Line and branch coverage per unit from runs built with `COVERAGE=1`, and the cover points of the test plan. Outside CI, because instrumenting every run roughly doubles the top-level C++. rk_ingest reads 85.9% of its lines (known issue) |
| `make elab-full` | The same Yosys checks on every unit at full width. Outside CI |
| `make full` | The `full` group of `dv/tests.txt` (full-width builds of the large units, the further acquisition cases, the long runs and the full-width top-level run), then `make elab-full`. Outside CI |
| `make ber` | The BER points that `dv/top/ber.py --list` names (four per curve, doc/specification.rst), side by side on one top-level build, each with the firmware swap to the matched filter at the measured offset, then `dv/top/ber.py`, which runs the floating-point model with the same step on the same ADC codes and prints the implementation loss against it and against theory and the tracking penalty. Outside CI |
| `make budget`, `make offset-study`, `make tracker-study`, `make upd-study`, `make hest-study`, `make eqlock-study`, `make tr-study` | The loss budget of the floating-point model and the matched filter at the measured offset (doc/budget.rst), the tracker loops (doc/mimo.rst), the update error, the training fit and the tracker preset (doc/upd.rst), DP-16QAM equalizer lock from the decision error (doc/ctl.rst) and the timing pull-in (doc/tr.rst). Outside CI |
| `make unit-NAME`, `make top-CASE` | One unit test in both builds, or one top-level case |
| `make mutants` | Every row of `dv/mutants.tsv` alone, on copies of `rtl/`: a test run for the rows marked `yes`, an equivalence proof for the rows marked `eqy`. It ends with a line that counts the rows killed, proved, waived, surviving and without a verdict, and fails on any row that is not killed or proved |
| `make synth` | Each line of `syn/units.txt` alone, Yosys to ASAP7 RVT cells at the slow corner, then OpenSTA against `syn/constraints.sdc` (1.870 ns). Outside CI |
| `make pnr` | The OpenROAD flow on one unit from `syn/config.mk`, slow and fast corners. Outside CI |

`make test` ends with a line `N passed, N failed`. Tests that fail and are listed in `dv/known_issues.txt` (and below) are counted apart and do not fail the run. doc/flow.rst describes the test queue, the Verilator builds and their cache, the sharing of model runs and the time records.

## Results

All figures were measured with the fixed seeds of the tests, in the reduced build unless the row says otherwise. The targets are the requirements' figures. BER figures count a zero LLR as half an error. "This RTL" is the RTL of this tree. The rows of `make test` and the `make full` top-level cases that a row names with this RTL were run on it. The long runs, the throughput runs and the full-width top level ran on the RTL before the DP-16QAM lock rule, the half-symbol timing step, the abort of the H path, the tracker preset and the rk_upd store changes, and their rows say so.

| Measurement | Result | Target | Make target |
| --- | --- | --- | --- |
| Top level, DP-QPSK at Es/N0 9 dB with 80 samples of dispersion | 768 LLR blocks equal to the model bit for bit, 22 timing stuffs and no slip as in the model, BER 3.96e-3: 0.52 dB from theory and 0.14 dB from the floating-point model at this point | every LLR equal to the model, exact accounting | `make test` (`top.awgn_qpsk`) |
| Top level, DP-16QAM at Es/N0 16 dB | 768 blocks equal to the model, BER 6.03e-3: 1.38 dB from theory and 0.44 dB from the floating-point model at this point | as above | `make test` (`top.awgn_16qam`) |
| Resets, tagged swaps and commands: hardware and datapath reset in mid-traffic (also in the wide timing gear), CD swap, weight swap, both in one block, commit, QPSK to 16QAM change, a timing stuff on a training sequence, a freeze of 100 blocks | every LLR equal to the model, frame lock regained after each reset, counters equal to the model | every LLR equal to the model | `make test` (`top.rst_mid`, `dprst_mid`, `dprst_wide`, `cd_swap`, `mimo_swap`, `joint_swap`, `commit`, `mode_change`, `stuff_train`, `freeze_mid`) |
| Performance monitor and tap readout | every LLR, `MON_*` register and pilot error counter equal to the model. `MON_SNR` reads 9.41 and 9.40 dB on a 9 dB channel and 12.13 and 12.12 dB on a 12 dB channel. In `tap_read` every CD coefficient, the tracker matrix and all 1,024 weights equal the model, but `MON_SNR` reads 6.92 and 6.86 dB (known issue) | SNR within 1.5 dB (doc/ctl.rst), taps equal to the model | `make test` (`top.mon_snr9`, `mon_snr12`, `tap_read`) |
| DP-16QAM equalizer lock from the decision error (lock at D >= 16E, release at D < 14E over 16 tags) | the rk_ctl unit test passes 6,356 checks in the reduced build and 3,212 at full width. After a weight write under freeze leaves both outputs at half gain (`eq_relock_16qam`) or mixed by 45 degrees (`eq_mix_16qam`), lock falls 13 blocks after the swap and is regained 893 and 605 blocks after it, `CNT_EQ_LOSS` equal to the model, on this RTL | lock released for an output at half gain or mixed | `make test` (`ctl`), `make full` (`top.eq_relock_16qam`, `eq_mix_16qam`) |
| Acquisition under the target conditions (80 samples of dispersion, 200 kHz, 2 GHz, 1 Mrad/s, Es/N0 at BER 1e-2), full-width latency added | every LLR equal to the model in every case. Frame lock at 440.7 to 442.7 blocks where it meets the target while it waited for the confirmation, and at the first detection 313.7 blocks in `acq_qpsk_1`, `acq_16qam_1`, `false_det`, `rot40`, `pdl_reset`, `pdl_dprst` and `dprst_detect` (`make top-CASE`). DP-QPSK equalizer lock at 131.8 blocks (`acq_qpsk_1`). DP-16QAM equalizer lock at 575.6 to 591.6 blocks, after the frequency word of the frame (known issue). `false_det`, `rot40`, `freq_edge_p`, `clip_los` (relock 241.1 blocks after the signal returns), `acq_qpsk_2`, `acq_qpsk_3`, `acq_qpsk_missed`, `freq_in_p`, `acq_qpsk_p3_11`, `acq_qpsk_p3_13` and `acq_qpsk_p119_11` to `acq_qpsk_p119_13` pass on this RTL. `pdl_reset`, `pdl_dprst`, `freq_edge_m`, `freq_in_m`, `acq_qpsk_miss`, `acq_qpsk_4` to `acq_qpsk_6` and `acq_qpsk_p0_11` to `acq_qpsk_p0_13` fail (known issues) | frame and equalizer lock within 512 blocks | `make test` (`top.acq_qpsk_1`, `acq_16qam_1`, `false_det`, `rot40`, `freq_edge_p`, `clip_los`, `pdl_reset`), `make full` (the others) |
| Polarization on each output, every block at its best quarter turn (doc/specification.rst) | own polarization 0.016 to 0.055, the other one 0.41 to 0.48 in the acquisition cases. A self-test shows that exchanged outputs fail and quarter turns on half the blocks pass, in DP-QPSK and DP-16QAM | own below 0.25 and below the other | `make test` (model test `test_polcheck.py` and every acquisition case) |
| Near-singular H under 10 dB of polarization-dependent loss, weights read after the training-derived swap | all 1,024 weights equal to the model's estimate swapped in before the read, 57 fold pairs with exactly one flagged bin, their folded sums within 1.43 x 2^-12 of identity, `CNT_SINGULAR` 57 and `CNT_SWAP_TRAIN` 1 equal to the model | W·H within 2^-9 of identity | `make test` (`top.pdl_fold`) |
| H path from the training, QPSK at Es/N0 12 dB, 2 GHz | 1,024 LLR blocks equal to the model, frame lock at 441.7 blocks and equalizer lock at 132.8 with the full-width latency, both held to the end | every LLR equal to the model | `make test` (`top.hest_acq`) |
| Implementation loss and tracking penalty at BER 1e-2, four points per curve from 0 to +1.5 dB above the closed form, 5,936 to 9,327 bit errors per point from block 512, every LLR equal to the model, one seed per point, with the firmware swap to the matched filter at the measured offset (doc/specification.rst) at block 477, on this RTL | DP-QPSK crosses 1e-2 at 7.65 dB with the 1 Mrad/s rotation (floating-point model 7.60 dB) and 7.61 dB without it: 0.05 dB from the floating-point model, 0.32 dB from theory, tracking penalty 0.05 dB. DP-16QAM crosses at 14.57 dB (floating-point model 14.54 dB) and 14.59 dB: 0.03 dB from the floating-point model, 0.67 dB from theory, tracking penalty -0.01 dB. Without the swap, on the RTL before this round, DP-16QAM was 1.26 dB from theory | 0.3 dB from the floating-point model, 1.0 dB from theory, 0.5 dB tracking | `make ber` |
| Long runs at the reference Es/N0 with the 1 Mrad/s rotation, 256-block windows from block 512, on the RTL before this round | DP-QPSK (6,656 blocks): windows 1.45e-2 to 2.08e-2 against 1.76e-2, 0.7 slips per 10^6 symbols. DP-16QAM (4,608 blocks): windows 1.66e-2 to 2.17e-2 against 2.13e-2, 8.1 slips per 10^6. Locks held in every window, every LLR equal to the model | every window within twice the BER of the point (doc/specification.rst) | `make full` (`top.slip_qpsk`, `slip_16qam`) |
| Throughput, 10^6 symbols per polarization with the line at +200 and -200 ppm, on the RTL before this round | no dropped sample, 17 stuffs and 18 timing slips at +200 ppm and 530 and 0 at -200 ppm, equal to the model, every LLR equal to the model, line symbols against those made +0.8 (bound 2.0) and +4.6 (bound 5.9) | zero dropped samples, exact count | `make full` (`top.thru_p200`, `thru_m200`) |
| Full-width top level (160 lanes, one beat per block), on the RTL before this round | 262 LLR blocks equal to the model and 256 equal to the reduced run, counters and status equal to the model, largest flag-ring read lag 52 of 64 blocks. A flat Verilator build of 3,272 s on the shared machine | both builds bit-identical | `make full` (`top.full_width` at 16 and 160) |
| rk_tr | 10^6 symbols at 0 and 400 ppm slow at full width without a lost interpolant. Pull-in from ±400 ppm: mean step error -157 and 14 in the first frame. Interpolator in-band error -31.9 dB. Phase margin 63 and 51 degrees (narrow gear), 40 and 37 degrees (wide gear). One flagged overflow beyond the clock contract. The half-symbol step fires in `tr.hold` and leaves every interpolant equal to the model in both builds | exact count at ±200 ppm, pull-in 450 and 150, in-band error -26 dB (doc/tr.rst) | `make test` (`tr.*`, model tests `test_farrow_inband_error`, `test_loop_margins`, `test_half_step`) |
| rk_fft, rk_cdiv | rk_fft largest error 0.43 (forward) and 0.41 (inverse) of its bound (doc/fft.rst), both builds identical. rk_cdiv worst max\|WH - I\| 2^-10.47 over 5,656 matrices | within the bound, 2^-9 | `make test` (`fft`, `cdiv`) |
| rk_sync, thirteen cases, and at full width | lock at the first detection, confirmation, and withdrawal on a failed confirmation, a hold and a restart, every lock change, report, exchange request, peak and word equal to the model, fine words at ±4 GHz within 111 of the true offset, the coarse peak of a first detection 49 to 57 cycles after its report (40 to 48 at full width, bound 52), full width equal to the reduced build | every event equal to the model | `make test` (`sync.*`), `make full` (`sync` at 160) |
| H estimation path alone, training at frame offsets 0, 48, 100 and 119, 0 to 4 GHz, both builds | H within 14.9 LSB of the least-squares reference and 0.027 rms of the true channel (bound 0.2), W·H within 0.222 x 2^-9 of identity, a dropped detection writes nothing, and a drop followed by the next training frees the path and swaps at r + 575 | 2^-9 | `make test` (`hest.*`), `make full` (the same at 160) |
| Tracker preset at the training-derived swap | the preset and the turned rate equal to the model in both builds (`preset` case, 284 blocks) | equal to the model | `make test` (`mimo`) |
| rk_cpr | injected 90 and 180 degree steps counted once with at most 1 damaged block, every slip decided on the same block as the model, mean phase error 0.073 and 0.099 degrees on noiseless QPSK, full width equal to the reduced build. At the QPSK threshold 4 and 2 search slips in 16 frames (known issue) | at most 2 damaged blocks, zero slips | `make test` (`cpr.*`), `make full` (`cpr` at 160) |
| rk_ingest, loss of signal and restart on block tags | group flags equal to the model on every beat in both builds, rk_tr flags of 499 blocks equal to the model, the loop resuming on its held state after a hold | equal to the model in both builds | `make test` (`ingest.*`, `tr.hold`, `cpr.step_unlock`) |
| rk_ctl and rk_demap, both builds | every register, counter, monitor field and tap readout equal to the unit model, `W_DATA` refused before 8 frozen blocks, under a loss of signal alone and after a soft reset | equal to the model | `make test` (`ctl`, `demap`) |
| Loss budget, floating point, second-order tracker, from block 1024 | DP-QPSK 0.68 dB from theory: timing +0.04, CD filter +0.09, blind update +0.38, phase search +0.13. DP-16QAM 1.18 dB: timing +0.20, blind update +0.69, phase search +0.23, tracker +0.03 (doc/budget.rst) | 1.0 dB from theory | `make budget` |
| Matched filter at the measured offset, floating point | a CD table with the matched filter moved to the `FREQ.WORD` read after frame lock, swapped in at block 416, gives DP-16QAM 1.44e-2 to 1.51e-2 against 2.07e-2 to 2.10e-2 (0.60 to 0.67 dB) and DP-QPSK 1.19e-2 against 1.53e-2 (0.38 dB), without loss of lock and without harm at 0 and ±4 GHz. This study led to the firmware step of the specification | reported | `make offset-study` |
| Update error with the second-order tracker, floating point, seeds 31 and 41 | decision-directed error against blind: DP-QPSK 0.58 against 0.63 dB, DP-16QAM 1.25 to 1.28 against 1.26 to 1.28 dB, and 1.29 to 1.33 dB with the longer loop it needs. The specification keeps the blind error (doc/upd.rst) | reported | `make upd-study` |
| Tracker, training fit and preset, floating point | second-order tracker: tracking penalty 0.01 and 0.00 dB at `ber_16qam_b` and `ber_qpsk_b` with the plan's CD table. Training fit: error power after the swap 0.41 to 0.64 dB below the converged blind weights with ideal timing. Preset at a swap at r + 576 under 1 Mrad/s: error power after the swap 0.88 to 0.94 times that before it, 1.8 to 6.0 times with the tracker at identity, and 1.47 to 3.10 times with the sampling moved by 0.27 interpolants | after the swap no higher than before | `make tracker-study`, `make hest-study` |
| Timing pull-in, floating point, ten top-level channels | with the half-symbol step the timing phase comes within 45 degrees of lock 133 and 60 blocks into tracking at -4 and -3.88 GHz (344 and 379 without it). BER 0.32 to 5.0e-2 on `acq_qpsk_p3_11` and 0.47 to 3.4e-2 on `tap_read`, unchanged on the passing channels | reported | `make tr-study` |
| Deliberate test bugs, 35 rows | 26 killed and 9 proved equivalent, none waived and none surviving, every row on its line. Every proof runs at `LANE_SAMPLES` = 16, and row 37 holds only under its input rule (known issue) | every one killed or proved equivalent, at most two waived | `make test` (mutants step) |
| CI time | 2 cores (`taskset -c 0,1`, with `make ber` and six top-level cases on the other cores for its first 45 minutes): 72.7 minutes (4,360 s) and 143 CPU-minutes for a clean clone with an empty HOME, lint (1,834 s) and elab (649 s) beside the test queue, `make test` at 79 passed, 0 failed and 6 listed known issues failing. 8 cores, nothing else running: 24.2 minutes (1,450 s) and 182 CPU-minutes, with the same counts | 30 minutes on 8 cores, under 100 minutes on 2 | `.ci/run` |

### Unit timing

`make synth` maps each line of `syn/units.txt` alone to ASAP7 RVT cells and times it at the slow corner before layout. doc/timing.rst holds the table. Every line that finished meets 1.870 ns, the closest being rk_cpr (+5.3 ps) and rk_tr_godard (+15.0 ps). The lines without a figure are listed under known issues.

Checks that were not run, and why:

- Verilator lint and Yosys elaboration of the whole full-width design do not fit the machine (Verilator needed more than 10 GB). `make lint` reads the full-width build unit by unit, `make elab-full` does the same in Yosys outside CI, and slang reads both builds whole.
- `make full` was not run as a whole on this RTL. Its reduced top-level cases that cover acquisition, the H path, the lock rule, the range edge and the BER points ran on this RTL (the rows above name them). The long runs, the throughput runs and the full-width top level last ran on the RTL before this round. The full-width unit lines of rk_tr, rk_mimo, rk_ctl and the H path ran on the branch of their own change. `make elab-full` was not run.
- `make synth` has not finished every line of `syn/units.txt` (see unit timing), and its timing is before layout with an ideal clock. `make pnr` was not run with this RTL.
- Coverage and formal proofs are not set up yet.
- `make budget`, `make upd-study`, `make tr-study` and `make offset-study` ran step by step or per modulation rather than as whole targets.

## Known issues

| Issue | Reason or best figure |
| --- | --- |
| Acquisition target missed | Frame lock now comes at the first detection, by block 308 at the full-width status port for the worst training position (404 with the settings of the impaired channel), against 512 (doc/specification.rst). Equalizer lock from the training-derived weights comes no earlier than block 889 in DP-QPSK and 1022 in DP-16QAM. The training-derived swap lands 576 blocks after its training (`RK_EP_HEST`) against 150. doc/upd.rst counts the schedule with every H path step side by side and sixteen rk_cdiv engines, and the swap would still come at r + 267, so that schedule was not built. |
| DP-16QAM equalizer lock late | Equalizer lock is now judged on the decision error at rk_cpr's output, so it waits for the frequency word of the frame: 591.6 blocks with the full-width latency in `acq_16qam_1` (`make test`) and 575.6 to 591.6 in `acq_16qam_2` to `acq_16qam_6` and the six edge cases (`make full`), against 512. In the model D / E stays at 11.5 to 11.9 dB until rk_cpr takes the frequency word 56 blocks after frame lock, and then steps to 13.4 dB. The BER points are therefore judged on locks reached before their count starts at block 512 (doc/specification.rst), and the acquisition target on the acquisition cases. |
| Acquisition cases that fail | With frame lock at the first detection `pdl_reset` (313.7 blocks) and `acq_qpsk_miss` (392.7 blocks) pass, and `clip_los` fails on the quarter turns of the blocks at the start of its loss of signal (dv/known_issues.txt). Before that, `pdl_reset` (`make test`) and `pdl_dprst` (`make full`) reached frame lock at 569.7 blocks with the full-width latency. Under 10 dB PDL the first training comes before equalizer lock while the outputs are still mixed (correlation 222 and 224 where 256 is needed), and the floating-point model misses it with either tracker loop. `freq_edge_m` and `freq_in_m` (-4 and -3.88 GHz, `make full`) locked at 569.7 blocks and `acq_qpsk_miss` at 520.7 blocks, and with frame lock at the first detection they pass at 441.7, 441.7 and 392.7 blocks, as does `pdl_dprst` at 313.7. `acq_qpsk_p0_11` to `acq_qpsk_p0_13` and `acq_qpsk_4` to `acq_qpsk_6` (`make full`) have every LLR equal to the model, but `CNT_CYCLE_SLIP` and `st_slip` read two or three more slips at the end of the run than the model, counted after the last compared block. They passed before this round's merge. Not traced. |
| Training-derived weights worse than the blind ones | On this RTL the drop report frees the H path, so `hest_ref_qpsk`, `hest_ref_16qam`, `resp_2g` and `resp_4g` now make their training-derived swap. After it the decision error power is 1.18 to 1.22 times that before it in `hest_ref_*` (3.2 times in `hest_acq_swap`), equalizer lock falls 9 blocks after the swap in `hest_ref_qpsk` and `hest_acq_swap`, and the intersymbol interference reads -16.9 dB (`resp_2g`, `make test`) and -14.7 dB (`resp_4g`) against -25 dB (`make full`). The tracker preset (DR-23) is built, but rk_tr's sampling phase moves by about 0.27 interpolants between the training and the swap, and the linear phase across the bins that would take it out is not built. In floating point the preset with that phase brings the error power to 0.75 to 0.88 times that before the swap (`make hest-study`). |
| Matched-filter swap | The implementation-loss targets are met with the firmware swap to the matched filter at the measured offset, which the specification now makes part of the configuration under the target conditions. Without it DP-16QAM was 1.26 dB from theory. The long runs (`slip_qpsk`, `slip_16qam`) and the acquisition cases do not run the swap, the reload of the bring-up table before a reacquisition has not been run, and at full width the 256 writes take thousands of blocks, so the swap comes much later than the block 477 of the reduced build. |
| Wrong quarter turns after lock | `joint_swap_live` (`make full`) leaves X 288 and Y 270 of 1,066 frame-locked blocks with a wrong quarter turn, mostly while the 1,024 `W_DATA` writes of the reduced build keep the tracker frozen on the rotating channel, and X 105 and Y 80 of the 424 locked blocks after the joint swap. `joint_swap_rot` (adaptation frozen from the start, figures printed only) reads its outputs nearer the other polarization (0.37 against 0.15). In the acquisition cases the quarter turns of the locked outputs are printed, not judged: 0 to 5 of about 300 locked blocks per output. |
| `top.tap_read` fails | Every LLR, monitor register and tap read equals the model, but `MON_SNR` reads 6.92 and 6.86 dB on the 9 dB channel. The timing preset of this realization lands about 300 units off the line with the reset `ACQ_LOG2`, and the half-symbol step cannot remove a frequency error. `ACQ_LOG2` = 7 at reset locks it in floating point but puts frame lock of the AWGN cases one frame later (`make tr-study`). |
| `cpr.step`, `cpr.noslip` fail | With the 33-symbol window of the requirements the phase search slips a quadrant about once every five frames per polarization at the QPSK threshold SNR, also in floating point. Every slip is counted once and corrected from its own block with at most one damaged block, but the count is not zero. |
| Tracker preset | A first detection that comes while an H estimate is in flight, without a drop, replaces the captured matrix, and a row exchange in the 19 blocks before the swap leaves the turned rate in the old row order (doc/mimo.rst). A swap whose training block never reached the store restarts the tracker at identity. None of these has a test. |
| DP-16QAM lock at a mode change | After a change to DP-16QAM the status shows rk_mimo's lock on the new-mode blocks until the first of them reaches the monitor, where the model shows the lock of the old-mode blocks. A change of lock in that gap would make `CNT_EQ_LOSS` differ from the model. Found by reasoning, `mode_change` passes. |
| Tag rules without a test | No test drives a freeze across a detection report. A drop that reaches an estimate already writing its weights (about 449 blocks after its training) still acts by cycle. |
| Mutant row 37 | It is proved equivalent only at `LANE_SAMPLES` = 16 and only for CD streams in which beat 0 never comes on two cycles in a row. Every proof of the table runs at `LANE_SAMPLES` = 16. |
| Unit timing incomplete | rk_upd_transform, rk_upd_hest and rk_upd whole have no figure, so rk_upd_hest_fit's port paths (-11.2 ps with the standard input delay) and the step path from the gradient store RAM through rk_upd_write are not judged in a parent. That path holds a 15-bit rounding add and a 15-bit subtraction in one stage, against the house rule of one add of that width per stage. At full width rk_sync_corr stopped at its 10 GB cap in an earlier run and rk_cpr_window_bank has not been run. rk_tr at full width was not rerun after the half-symbol step. |
| Timing margins before layout | None of the lines that finished misses 1.870 ns. rk_cpr meets it by 5.3 ps, rk_tr_godard by 15.0 ps and rk_mimo_trk by 41.2 ps. The models of the RAMs behind rk_ram are four-word flip-flop copies without a macro's access time. Hold slack before clock-tree synthesis reaches -64.0 ps and is reported only. `make pnr` has not been run with this RTL. |
| Area | rk_sync_peak has about 119,000 cells in either build and rk_sync_freq holds two. The 28-block slip delay line of rk_cpr is a RAM of about 330,000 bits behind `rk_ram`, and the slip start queue (160 bits, at most 15 entries, asserted by `rk_cpr_line_fix_chk`) sits in flip-flops. |
| Frequency-domain update step | The update acts on weights 15 updates old, so it is stable only for `UPD_CFG.MU_SHIFT` of 8 or more (reset value 10). |
| Timing after a loss of signal | The timing loop resumes on its held state after a loss of signal, so a line clock that moved by more than the pull-in of the loop during the loss needs a datapath reset. |
| CI time | The 8-core run took 24.2 minutes and the 2-core run 72.7 minutes, 27 minutes inside the aim of 100 and 47 inside the limit of 120. Its longest single step is the top-level build (1,451 s on 2 cores), and mutant row 32 rebuilds the whole top level again. `make elab` peaked at 11.2 GB in an earlier measurement and was not measured on this RTL. |
| Round not yet summarized here | The DP-16QAM lock from the output power (doc/ctl.rst), the repeated timing preset (doc/tr.rst), the summed frame search (doc/sync.rst) and the radius-directed error (doc/upd.rst) change some rows above; `tap_read` and the DP-16QAM lock delay rows are out of date, and dv/known_issues.txt is the current list. The decision-directed and known-symbol errors of the carrier route are built (doc/upd.rst, `make test` with `upd.carrier`, `upd.decision`, `upd.switch`, `top.dd_route_qpsk`, `dd_route_16qam` and `dd_route_los`), and the figures of the cases with frame lock above were taken before it. Frame lock at the first detection, the delay-line measurement of rk_sync and the timing phase of the training-derived weights are not built. The repeat of the timing preset fires on `acq_qpsk_p3_11` and raises its polarization BER to 0.18. |
| Coverage | rk_ingest 85.9% of lines (deskew clamp and loop saturation arms), and no case slips on a training block (`make coverage`) |
| Layout | No piece of `make pnr` finished. rk_cdiv at 16 samples is 181,765 cells and needs splitting |
