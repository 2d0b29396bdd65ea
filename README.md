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
- Identity override of the equalizer after either reset, a self-clearing datapath reset, and a CD store that neither reset clears (its coefficients are undefined after the hardware reset until loaded).
- Performance monitor in rk_ctl: Es/N0 and decision error power per polarization over 64-block windows, pilot BER per polarization over 256-block windows, frame, equalizer and CPR lock live and sticky (in DP-16QAM equalizer lock is judged from the spread of the output power about the Godard radius over windows of 32 tags, which needs no carrier phase and releases an output at half gain or mixed), and saturating counters of frame and equalizer lock losses, pilot bit errors, blind and training-derived weight swaps and LLR blocks. The window's noise estimate drives the demapper scale of each polarization through rk_recip, 48 blocks after the window, unless `MODE.NOISE_OVR` selects `NOISE_SCALE` (its reset value).
- Tap readout through `TAP_ADDR` and `TAP_DATA` of every active equalizer weight, both CD coefficient banks and the tracker matrix, with the swap generation of each weight read and a flag when a readout meets a weight swap.
- Timing recovery with a six-tap cubic Farrow interpolator whose coefficients are fitted over the occupied band (`scripts/gen_tr_farrow.py`), feed-forward acquisition and a PI loop that acts 50 blocks after the block it measured. A lock check steps the timing phase by half a symbol when the Godard sum of a 16-block window lies more than 116.6 degrees from lock, the results already queued from blocks measured before the step take the turned error, and a pull-in check repeats a preset that missed the line (`CNT_TR_REPEAT`): a second such window, or a window more than 90 degrees from lock once the loop has had `GEAR_BLOCKS` + 192 tracked blocks to pull in. The unit reports the filtered, unwrapped phase of its Godard sum for every block, and the H path turns the training-derived weights by the advance between the reports of blocks r + 32 and r + 512 (doc/upd.rst).
- Frame search on the signs of the differential products of both outputs summed, which no mixing of the outputs changes and which does not depend on the signal level, from the effect point of the timing preset on, with the pairing of outputs and sequences from the correlation of each output. Frame lock is declared at the first detection and confirmed by the training one frame later, within one symbol of it. A confirmed-lock flag (`frame_conf`) beside frame lock holds back the fine frequency, the pilot slip decisions and the pilot error count until the confirmation. A detection report goes out on every training found, and a drop, a counted frame loss and the fall of lock follow when the confirmation does not come. Both equalizer outputs pass a 32-block delay line by tag (`rk_sync_line`, behind `rk_ram`), so the coarse frequency of a first detection is measured over its own training, from products of symbols four apart, and reaches the H path 40 to 48 cycles after the report at full width. The fine frequency comes from the reference symbol of every block (training and pilots), and blocks flagged for loss of signal or an elastic restart stay out of its sum.
- Blind adaptation of the equalizer weights and the polarization tracker on a constant-modulus or, in DP-16QAM, a radius-directed error (`UPD_CFG.ERR_MODE`). The tracker is a second-order loop: a rate matrix, fed by a step 2^-8 of the proportional one, is added every block, so a rotation at constant speed leaves no steady lag, and its leak pulls the matrix toward the nearest unitary matrix rather than toward identity (doc/mimo.rst). In DP-16QAM the tracker keeps only the rotation part of its update and leaves the gain to the weights.
- Under the confirmed frame lock the weight update takes its error from rk_cpr's corrected symbols ahead of the slip delay line, turned back by the carrier phase: the known symbol on training and pilots, and in `UPD_CFG.ERR_MODE` 2 the decision-directed error under an update lock judged over 64-block windows. Such an update takes effect 168 blocks after its snapshot instead of 120, and a skip rule keeps the updates of both routes in snapshot order.
- Carrier slips corrected from the block where they started. Each pilot group is decided on pilots turned by the slips already decided but not yet applied, so a second slip is caught by its own group. Every decision takes effect at its own block 32 blocks after the one it was decided on, in order, so the slip stage, the unwrap and the line fix use the same offset for every block in both builds. The corrected symbols pass a 28-block delay line, and a step is counted once with at most one damaged block in the unit tests.
- H estimation from the first detected training inside rk_upd (`UPD_CFG.HEST_EN`, off after reset), by a least-squares fit over the lags -4 to 4 against the known correlation of the training (`rk_upd_hest_fit`, table from `scripts/gen_upd_hest_fit.py`), with the polarization tracker preset on the swap to the turn it followed since the training, in the frame of the blind response that rk_sync measures with the peak of every first detection (doc/mimo.rst). A drop report frees the H path at once for the next training. A bin whose inversion is flagged copies its active entry, and its fold partner takes the whole weight, so the folded sum stays the identity. An estimate is refused once any update lock window has locked since reset or rk_mimo's equalizer lock has held after a block from `r + 16` on (`r` the training block), and it is dropped when the confirmed frame lock of a block from `r + 176` to `r + 520` is clear. rk_upd keeps the equalizer lock and the confirmed frame lock of the last 64 blocks by tag and reads them 48 blocks late. After a refusal the search waits for frame lock to fall.
- A training found on the crossed outputs counts as the first detection and exchanges the rows of the polarization tracker 32 blocks later (`RK_EP_EXCHANGE`), so a blind equalizer that settled with the polarizations exchanged still reaches frame lock.
- A timing loop that was tracking when a loss of signal began resumes on its held state when the signal returns.
- Hand-written Verilog-2005, about 28,900 lines in `rtl/`, every multiplier registered on both sides, all storage in flip-flops. The slip delay line of rk_cpr, the delay line of rk_sync, the H ring and the gradient store of rk_upd and the matrix store of the tracker preset sit behind the RAM wrapper `rk_ram`, whose flip-flop array a read-first memory macro can replace.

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
| `make test coverage` | The same queue built with `COVERAGE=1`, then line and branch coverage per unit and the cover points of the test plan (`scripts/coverage.py`, exclusions with their reasons in `dv/coverage_exclusions.txt`). It fails under 90% of the lines or branches of a unit, on a cover point that no run hits and on a missing data file. Outside CI, because of its cost on 2 cores (doc/flow.rst) |
| `make elab-full` | The same Yosys checks on every unit at full width. Outside CI |
| `make full` | The `full` group of `dv/tests.txt` (full-width builds of the large units, the further acquisition cases, the long runs and the full-width top-level run), then `make elab-full`. Outside CI |
| `make ber` | The BER points that `dv/top/ber.py --list` names (four per curve, doc/specification.rst), side by side on one top-level build, each with the firmware swap to the matched filter at the measured offset, then `dv/top/ber.py`, which runs the floating-point model with the same step on the same ADC codes and prints the implementation loss against it and against theory and the tracking penalty. Outside CI |
| `make budget`, `make offset-study`, `make tracker-study`, `make upd-study`, `make hest-study`, `make eqlock-study`, `make tr-study` | The loss budget of the floating-point model and the matched filter at the measured offset (doc/budget.rst), the tracker loops (doc/mimo.rst), the update error, the training fit and the tracker preset (doc/upd.rst), DP-16QAM equalizer lock from the decision error (doc/ctl.rst) and the timing pull-in (doc/tr.rst). Outside CI |
| `make unit-NAME`, `make top-CASE` | One unit test in both builds, or one top-level case |
| `make mutants` | Every row of `dv/mutants.tsv` alone, on copies of `rtl/`: a test run for the rows marked `yes`, an equivalence proof for the rows marked `eqy`. It ends with a line that counts the rows killed, proved, waived, surviving and without a verdict, and fails on any row that is not killed or proved |
| `make synth` | Each line of `syn/units.txt` alone, Yosys to ASAP7 RVT cells at the slow corner, then OpenSTA against `syn/constraints.sdc` (1.870 ns), as many at once as the cores and the free memory allow (doc/flow.rst). Outside CI |
| `make pnr` | The OpenROAD flow on every design of `syn/layout.txt`, the units of the reduced chain and the full-width transform pieces unit by unit, from `syn/config.mk` and `syn/constraints.sdc`, slow and fast corners (doc/flow.rst). Outside CI |
| `make netlist` | One netlist of `make synth` in Icarus with the ASAP7 cell models from unknown values, checking that every control output is known after reset (doc/timing.rst). Outside CI |

`make test` ends with a line `N passed, N failed`. Tests that fail and are listed in `dv/known_issues.txt` (and below) are counted apart and do not fail the run. doc/flow.rst describes the test queue, the Verilator builds and their cache, the sharing of model runs and the time records.

## Results

All figures were measured with the fixed seeds of the tests, in the reduced build unless the row says otherwise. The targets are the requirements' figures. BER figures count a zero LLR as half an error. "This RTL" is the RTL of this tree. Rows that ran on an earlier RTL say which.

| Measurement | Result | Target | Make target |
| --- | --- | --- | --- |
| Top level, DP-QPSK at Es/N0 9 dB with 80 samples of dispersion | 768 LLR blocks equal to the model bit for bit, exact symbol accounting. BER 3.96e-3 counted from block 370 (the confirming frame start and the slip delay line after it): 0.52 dB from theory and 0.14 dB from the floating-point model, on this RTL | every LLR equal to the model, exact accounting | `make test` (`top.awgn_qpsk`) |
| Top level, DP-16QAM at Es/N0 16 dB | 768 blocks equal to the model. BER 6.02e-3 from block 370: 1.38 dB from theory and 0.47 dB from the floating-point model, on this RTL | as above | `make test` (`top.awgn_16qam`) |
| Resets, tagged swaps and commands: hardware and datapath reset in mid-traffic (also in the wide timing gear and between a first detection and its confirmation), CD swap, weight swap, both in one block, QPSK to 16QAM change, a timing stuff and a timing slip on a training sequence, freezes taken and refused | every LLR equal to the model, frame lock regained after each reset, counters equal to the model. The register commit case `commit` fails on its quarter turns (known issue) | every LLR equal to the model | `make test` (`top.rst_mid`, `dprst_mid`, `dprst_wide`, `dprst_detect`, `cd_swap`, `mimo_swap`, `joint_swap`, `mode_change`, `stuff_train`, `slip_train`, `freeze_mid`, `freeze_take`, `freeze_refuse`) |
| Acquisition budget, worst training position, at the full-width status port | frame lock at the first detection by block 308 with the reset settings and by block 404 with the settings of the impaired channel, in both modes. The confirmation reaches the frame outputs by block 435 (531) and gates only what needs a trusted frame position (doc/specification.rst) | frame and equalizer lock within 512 blocks | doc/specification.rst |
| Acquisition under the target conditions (80 samples of dispersion, 200 kHz, 2 GHz, 1 Mrad/s, Es/N0 at BER 1e-2), full-width latency added, on this RTL | every LLR equal to the model. `acq_qpsk_1` frame lock 313.7 and equalizer lock 131.8 blocks, `acq_16qam_1` 313.7 and 367.6. At the worst training position of the budget (training block 303, the first one after the search starts) frame lock comes at 412.7 blocks in both modes and equalizer lock at 132.8 (DP-QPSK) and 239.6 (DP-16QAM). `false_det`: a decoy training takes frame lock at its detection, the missing confirmation withdraws it 128 blocks later with one counted loss, no fine word, pilot slip decision or pilot error from the withdrawn position, the equalizer streams and frame position equal to the model, and the next training locks at 441.7 blocks. `clip_los` relocks 113.1 blocks after the signal returns | frame and equalizer lock within 512 blocks | `make test` (`top.acq_qpsk_1`, `acq_16qam_1`, `acq_qpsk_worst`, `acq_16qam_worst`, `false_det`, `clip_los`, `pdl_reset`, `rot40`, `freq_edge_p`) |
| Further acquisition cases, on the RTL before frame lock at the first detection | every LLR equal to the model. Frame lock at 440.7 to 442.7 blocks in `acq_qpsk_2` to `_6`, `acq_16qam_2` to `_6`, the `p0`, `p3` and `p119` sets of both modes, `pdl_dprst`, `freq_edge_p`, `freq_in_p` and `rot40`. DP-16QAM equalizer lock at 367.6 blocks in every DP-16QAM case. `acq_qpsk_p3_11` fails on its quarter turns (known issue) | frame and equalizer lock within 512 blocks | `make full` |
| DP-16QAM equalizer lock from the spread of the output power about the Godard radius over 32 tags, on the RTL before frame lock at the first detection | the rk_ctl unit test passes in both builds. After a weight write under freeze leaves both outputs at half gain (`eq_relock_16qam`) or mixed by 45 degrees (`eq_mix_16qam`), lock falls at block 1119 and 1151 (swap at 1106) and is regained at 2047 and 1663, `CNT_EQ_LOSS` equal to the model | lock released for an output at half gain or mixed | `make test` (`ctl`), `make full` (`top.eq_relock_16qam`, `eq_mix_16qam`) |
| Update error modes (`UPD_CFG.ERR_MODE`), on this RTL | constant-modulus and radius-directed errors on the tracker route. Under the confirmed frame lock the carrier route takes the known-symbol error on training and pilots and, in code 2 under the update lock, the decision-directed error, from rk_cpr's corrected symbols turned back by the carrier phase (doc/upd.rst). The unit cases `carrier`, `decision`, `decision_qam16` and `switch` pass in both builds with every update and swap equal to the model. `dd_qpsk`, `dd_route_16qam`, `dd_route_los` (a loss of signal that ends the update lock and brings back the blind error on its tag) and `err_commit` pass with every LLR equal to the model | every update equal to the model | `make test` (`upd.*`, `top.dd_qpsk`, `dd_route_16qam`, `dd_route_los`, `err_commit`) |
| Performance monitor and tap readout | every LLR, `MON_*` register and pilot error counter equal to the model, `MON_SNR` within 1.5 dB of the channel on 9 and 12 dB channels. In `tap_read` every CD coefficient, the tracker matrix and all 1,024 weights equal the model (it fails on its quarter turns, known issue) | SNR within 1.5 dB (doc/ctl.rst), taps equal to the model | `make test` (`top.mon_snr9`, `mon_snr12`, `tap_read`) |
| Polarization on each output, every block at its best quarter turn, and the quarter turn of every block under confirmed frame lock (doc/specification.rst) | own polarization 0.016 to 0.022, the other one 0.46 to 0.48 in the acquisition cases of this RTL. A self-test shows that exchanged outputs fail and quarter turns on half the blocks pass | own below 0.25 and below the other, at most two wrong blocks per counted slip | `make test` (model test `test_polcheck.py` and every top-level case) |
| Training-derived swap on converged blind weights: static line 248 ppm slow, clean (Es/N0 12 dB) and with 10 dB of PDL (14 dB), a line with 10 dB of PDL whose second training is sent as random symbols under `SYNC_CFG.MISS_LIMIT` 1 (`hest_swap_miss`: DP-QPSK 14 dB, 76 ppm slow), a clean line whose blind equalizer locks 173 blocks before the write block (`hest_swap_late`: DP-QPSK 12 dB, 114 ppm slow) and a line with a planned frame loss after the last update lock window that the estimate reads (`hest_swap_fall`: DP-QPSK 14 dB, 10 dB of PDL) | every LLR equal to the model. The estimates are refused on rk_mimo's equalizer lock at blocks 359 (clean), 238 (PDL), 395 and 793 (`hest_swap_miss`), 630 (`hest_swap_late`) and 637 (`hest_swap_fall`), and `CNT_SWAP_TRAIN` is 0. In the static lines every 64-block window from the write block (654) reads a BER of 0 to 4.6e-4 (clean, reference 2.7e-4 and 2.3e-4) and 0 to 6.6e-5 (PDL), the decision error power of every later window is 0.77 to 0.90 and 0.78 to 0.88 times that before, and no lock falls. In `hest_swap_miss` frame lock falls once at the missing training, returns at block 500 and holds to the end, and every window from the write block (657) reads a BER of 0 to 6.8e-5. `hest_swap_late` and `hest_swap_fall`, judged against the same samples with `UPD_CFG.HEST_EN` = 0, hold every lock that run holds with no more lock losses, and every 32-block window from the write block reads a BER of 0 to 4.6e-4 and 0 within its limit. On the previous rule they took the swap and failed (BER 0.29 to 0.69 in 16 and 8 windows). The full-width builds of `hest_swap_late`, `hest_swap_fall` and `hest_swap_miss` give 1,285, 1,285 and 1,157 LLR blocks equal to the model with the same refusals, counters and windows. `hest_swap_miss` fails on its quarter turns before the missing training in both builds (known issue) | every window within 3 Poisson deviations of the reference BER, error power within 1.03 times, no fall of frame or equalizer lock beyond the planned one; against `HEST_EN` = 0, every lock it holds and a BER within twice its own plus 1e-3 | `make test` (`top.hest_swap_clean`, `top.hest_swap_pdl`, `top.hest_swap_miss`, `top.hest_swap_late`, `top.hest_swap_fall`), `make full` (the last three at 160) |
| Near-singular H under 10 dB of polarization-dependent loss, weights read after the training-derived swap. The line is DP-16QAM at its reference Es/N0 (13.9 dB), on which the blind equalizer does not converge, while its QPSK training holds confirmed frame lock from block 359 past the write block (772). No update lock window locks and rk_mimo's equalizer lock holds after no block from the training on, so the estimate of training block 204 is swapped in at block 780. Equalizer lock, the polarization BER and the quarter turns are printed only | all 1,024 weights equal to the model's estimate, 56 fold pairs with one flagged bin within 1.83 x 2^-12 of identity, `CNT_SINGULAR` 56 and `CNT_SWAP_TRAIN` 1 equal to the model, every LLR equal to the model, on this RTL | W·H within 2^-9 of identity | `make test` (`top.pdl_fold`) |
| Implementation loss and tracking penalty at BER 1e-2 with the firmware swap to the matched filter at the measured offset, four points per curve, 5,936 to 9,327 bit errors per point from block 512, on the RTL before frame lock at the first detection and the carrier route | DP-QPSK 0.05 dB from the floating-point model, 0.32 dB from theory, tracking penalty 0.05 dB. DP-16QAM 0.03 dB, 0.67 dB and -0.01 dB | 0.3 dB from the floating-point model, 1.0 dB from theory, 0.5 dB tracking | `make ber` |
| Long runs at the reference Es/N0 with the 1 Mrad/s rotation, on an earlier RTL | DP-QPSK (6,656 blocks) windows 1.45e-2 to 2.08e-2 against 1.76e-2, 0.7 slips per 10^6 symbols. DP-16QAM (4,608 blocks) 1.66e-2 to 2.17e-2 against 2.13e-2, 8.1 slips per 10^6. Locks held, every LLR equal to the model | every 256-block window within twice the BER of the point | `make full` (`top.slip_qpsk`, `slip_16qam`) |
| Throughput, 10^6 symbols per polarization at +200 and -200 ppm, on an earlier RTL | no dropped sample, stuffs and slips equal to the model, every LLR equal to the model | zero dropped samples, exact count | `make full` (`top.thru_p200`, `thru_m200`) |
| Full-width top level (160 lanes, one beat per block), on an earlier RTL | 262 LLR blocks equal to the model and 256 equal to the reduced run, counters and status equal | both builds bit-identical | `make full` (`top.full_width` at 16 and 160) |
| rk_tr | 10^6 symbols at 0 and 400 ppm slow at full width without a lost interpolant, pull-in from ±400 ppm, interpolator in-band error -31.9 dB, phase margins 63 and 51 degrees (narrow gear), 40 and 37 (wide gear). The half-symbol step, the repeated preset and the Godard phase report equal to the model in both builds, also with Track starting at 140 degrees (`unstable`), at 93 degrees with the preset off toward lock and no step (`ninety`), and with a hold over the end of the wait after a step (`holdstep`) | exact count at ±200 ppm, in-band error -26 dB (doc/tr.rst) | `make test` (`tr.*`) |
| Timing lock check on clean DP-QPSK at 9 dB, 136 ppm slow (`tr_step_clean`, Godard phase 90 degrees at the first block of Track) and the same line 136 ppm fast on another seed (`tr_step_fast`, -117 degrees), on this RTL | every LLR and counter equal to the model, no step and no repeated preset, frame lock at 282.7 blocks with the full-width latency and held to the end, no wrong quarter turn under confirmed lock | no repeated preset and no frame loss on a preset within the pull-in range, frame lock within 512 blocks | `make test` (`top.tr_step_clean`, `tr_step_fast`) |
| rk_sync, thirteen cases, both builds | lock at the first detection, confirmation, withdrawal on a failed confirmation, a hold and a restart, every lock change, report, exchange request, peak and word equal to the model, full width equal to the reduced build. False detection at most 1.6e-15 per frame of random data at the reset threshold | every event equal to the model | `make test` (`sync.*`), `make full` (`sync` at 160), `python3 dv/unit/sync/probability.py` |
| rk_fft, rk_cdiv, H path, tracker preset, rk_cpr, rk_ingest, rk_ctl, rk_demap | each unit equal to its model in both builds: rk_fft within 0.43 of its bound, rk_cdiv worst max\|WH - I\| 2^-10.47, H within 0.027 rms of the channel, injected carrier steps counted once with at most one damaged block, rk_ingest clamp and loop bounds reached (`ingest.clamp`, `ingest.saturate`). The phase search slips at the QPSK threshold (known issue) | as in each unit page | `make test` |
| Formal proofs | 9 properties: 8 unbounded proofs, the rk_cpr slip start queue bounded to depth 36, none failed | every property proved | `make formal` |
| Coverage, on the RTL before the final merge of the acquisition and carrier-route changes | 68 runs (every unit row of the `ci` group in both builds and four top-level cases): every unit at 97.0% of its lines or more and 93.9% of its branches or more, rk_ingest at 100%. 20 of the 21 cover points hit, `access_after_dp_reset` only in top-level runs outside that subset | 90% of the lines and branches of every unit | `make test coverage` |
| Layout, unit by unit | 24 of the 72 designs of `syn/layout.txt` pass on this RTL (the listed rk_ctl pieces but rk_ctl_eqlock, the transform butterflies, twiddles and outer stages of rk_fft, rk_mimo_dot, rk_ingest_deskew, rk_ingest_pol at 2 lanes, rk_tr_acq, rk_tr_pi, rk_tr_report, rk_sync_lock, rk_cpr_line_fix), with every net routed, no routing DRC violation and setup and hold met at WC and BC (worst BC hold +14.2 ps). Six fail and one was stopped (below), four pass from an earlier flow, and 37 were not run. Most of rk_mimo, rk_upd, rk_cpr, rk_sync, rk_cdc and all of rk_demap are in no design yet (doc/timing.rst) | every unit laid out, all routed and met at 1.870 ns | `make pnr` |
| Deliberate test bugs, 39 rows | 30 killed and 9 proved equivalent, none waived and none surviving, every row on its line. Every proof runs at `LANE_SAMPLES` = 16, and row 37 holds only under its input rule (known issue) | every one killed or proved equivalent, at most two waived | `make test` (mutants step) |
| CI time | clean clones with an empty HOME, run side by side with synthesis runs beside them. 6 cores (`taskset -c 0-5`, tree e4a6d7a, whose later commits change only documents, `syn/config.mk` and `syn/units.txt`): `162 passed, 0 failed` with 7 listed known issues failing, lint, elab and 9 proofs clean, 39 mutant rows killed or proved, 60.2 minutes (3,611 s) and 276 CPU-minutes. 2 cores (`taskset -c 6,7`, tree fa6d95b, started 22 minutes later): the same results, 103.2 minutes (6,189 s) and 204 CPU-minutes. No run on 8 cores alone | 30 minutes on 8 cores, under 100 minutes on 2 | `.ci/run` |
| Floating-point studies | loss budget DP-QPSK 0.68 dB and DP-16QAM 1.18 dB from theory (doc/budget.rst). Matched filter moved to the measured offset: 0.60 to 0.67 dB gain in DP-16QAM. Tracker preset with the blind response G and the timing turn of the weights: error power after the training-derived swap 0.81 to 0.95 times that before it, 2.3 to 18 times with only one of the two (doc/upd.rst). Timing lock check: on the -4 GHz channels the half-symbol step brings timing lock from blocks 523 and 558 to 239 | reported | `make budget`, `make offset-study`, `make hest-study`, `make tr-study`, `make tracker-study`, `make upd-study` |

### Unit timing

`make synth` maps each line of `syn/units.txt` alone to ASAP7 RVT cells and times it at the slow corner before layout. doc/timing.rst holds the table. 89 of the 103 lines have a figure from this RTL, and every one of them meets 1.870 ns, rk_mimo_trk by +37.9 ps. At full width rk_sync_corr reads +1194.9 ps (707,280 cells) and rk_cpr_window_bank +825.8 ps (`COUNT=152`) and +824.7 ps (`COUNT=120`), each mapping one shared copy. The closest lines are rk_tr_godard (+15.0 ps) and rk_tr_ted at full width (+85.4 ps).

### Place and route

Every unit of the chain is past the 40,000 cells up to which a block is laid out whole, so `make pnr` lays the reduced build out unit by unit, with the full-width transform pieces alone. Each line of `syn/layout.txt` is one submodule with the parameters its parent gives it. A piece whose own logic is still past 40,000 cells is laid out at a reduced size, with one of its own size parameters set smaller (doc/timing.rst names each). Every design takes the same `syn/config.mk` and `syn/constraints.sdc`. The list does not cover the chain yet, and the table in doc/timing.rst gives the modules that are in no design.

Checks that were not run, and why:

- Verilator lint and Yosys elaboration of the whole full-width design do not fit the machine. `make lint` reads the full-width build unit by unit, `make elab-full` does the same in Yosys outside CI, and slang reads both builds whole.
- `make full` was not run as a whole on this RTL. Its rows above say which RTL they ran on.
- The plain `make synth` was not run as a whole on this RTL, so its run time is not known. 14 lines have no figure (doc/timing.rst), among them rk_cpr, rk_cdc, rk_mimo, rk_upd, rk_upd_hest, rk_upd_transform and full-width rk_tr and rk_fft. The plain `make pnr` was not run as a whole. Its designs ran one by one with `PNR_PICK`, and 37 of them not at all.
- `make test coverage` and `make ber` were not run on this RTL.

## Known issues

| Issue | Reason or best figure |
| --- | --- |
| A missed first training with the impaired settings | With the settings of the impaired channel a first training that the search misses puts frame lock at block 532 of the budget, 20 blocks after the target. With the reset settings `acq_qpsk_miss` (`make full`) locked at 392.7 blocks on the frame search branch before the final merge. |
| Polarization at 45 degrees with the equalizer at identity | `pol45_identity` (`make full`) takes frame lock at 209.7 blocks, but its outputs stay mixed and equalizer lock comes at 753.9 blocks, against 512, and most locked blocks leave with a wrong quarter turn because the pilot slip decisions run on mixed outputs. |
| First frame under an unconfirmed lock | Between the first detection and its confirmation the pilots do not correct rk_cpr's quarter turn, so the LLRs of that frame carry the phase search's quarter turn (BER 1.56e-2 in `awgn_qpsk` counted from the first frame start, 3.96e-3 from block 370). rk_demap's frame start follows the unconfirmed lock, so a FEC sees the frame starts of a false detection until it is withdrawn. A datapath reset clears frame lock without a count in `CNT_FRAME_LOSS`, because it is not bound to a tag. A confirmation moved by one symbol runs in the model tests only. |
| Wrong quarter turns under confirmed lock | `tap_read` (after its repeated timing preset), `commit` (the FFT_SCALE commit doubles the DP-16QAM level), `acq_qpsk_p3_11` (output BER 0.18), `det_in_flight`, `joint_swap_live` and `hest_swap_miss` (X under 10 dB of PDL, 25 blocks against 7 counted slips before its missing training) leave more wrong quarter turns than two per counted slip, every LLR equal to the model (dv/known_issues.txt gives the figures). |
| Timing phase between 90 and 117 degrees | The lock check steps only on a window more than 116.6 degrees from lock, because a step is decided 50 blocks before it acts. A line whose Godard phase starts Track between 90 and 116.6 degrees therefore pulls in on the PI loop alone, which at the reset gains can take several hundred blocks, and if the phase is still past 90 degrees after the pull-in time the preset is repeated and frame lock falls. `make tr-study` gives the figures of the study cases (doc/tr.rst). The integral path at the reset gains is too slow to remove a preset error near the edge of the pull-in range within a few frames. |
| Half-symbol step after the confirmation | A step decided late in the pull-in time can act after frame lock is confirmed. The training then moves by one symbol, the checks in LOCK miss it until frame lock falls after `SYNC_CFG.MISS_LIMIT` trainings, and rk_cpr decides its pilot slips on the wrong symbols in between. This was shown only with a step forced in the bit-exact model, and no case in CI runs it. |
| BER alignment after a moved confirmation | The payload BER of the specification is aligned on the first frame start. When the confirming training lies one symbol from the first detection, as doc/sync.rst allows after a half-symbol step, that frame start is one symbol off and the count reads about 0.5, although the confirmed lock and every later frame start are right. The BER counts of the top-level check and of `make ber` align this way, while the polarization check aligns on the settled frame starts. |
| Line at -200 ppm with the H path | `hest_ppm_m` (`make full`) slips a cycle every 8 blocks from block 371 with a payload BER of 0.39 to 0.50, misses three trainings and loses frame lock at block 846, also with `UPD_CFG.HEST_EN` off. The model's coarse word at lock reads 135 MHz low. Not traced. |
| Training-derived weights worse than the blind ones | Before the refusal rule the training-derived swap left the decision error power 1.18 to 3.20 times that before it, and equalizer lock fell a few blocks after the swap, in `hest_ref_qpsk`, `hest_ref_16qam`, `hest_acq_swap`, `hest_phase`, `hest_ppm_p`, `hest_pull`, `preset_in_flight` and `preset_exchange` (`make full`), and on converged static links it broke the link (BER 0.24 to 0.51 after the swap, the channels of `hest_swap_clean` and `hest_swap_pdl`). In the bit-exact model the tracker preset assumes separated blind outputs and a tracker that is a multiple of a unitary matrix at the training, which does not hold before the blind equalizer has converged, and under PDL its inverse is wrong. The timing turn can also take the wrong Godard cycle over a run with many stuffs (a report difference of -0.89 interpolants against a true advance of +0.48 in `hest_swap_clean`). A preset formed from the response of the active weights, tried in the model only, kept lock but still read 1.69 to 1.80 times the error power. The H path therefore refuses an estimate once an update lock window has locked since reset or rk_mimo's equalizer lock has held after a block from `r + 16` on, and drops one whose confirmed frame lock is clear in a block from `r + 176` to `r + 520`, so a training-derived swap is taken only on a frame-locked link whose blind equalizer has not locked. doc/upd.rst gives the limits of the rule. An equalizer lock or a fall of the confirmed lock in blocks `r + 521` to `r + 575` is not seen. On the line of `hest_swap_late` with seed 1 at Es/N0 7.33 dB the bit-exact model gives rk_mimo's lock from block 738 (`r + 551`), the swap is taken at block 763 and equalizer lock is lost for blocks 774 to 807 while frame lock holds, where the same line with `HEST_EN` = 0 holds equalizer lock from block 738 (a model run outside the tests). At the reset `UPD_CFG.EQ_LOCK_THRESH` converged DP-QPSK weights near the reference Es/N0 do not show equalizer lock, so only the update lock windows can refuse their estimate. In DP-16QAM the ring distance of rk_mimo can read locked on mixed outputs, which refuses the estimate. The update lock shows a locked link, not converged weights: it held with the weights fixed at the identity under 10 dB of PDL. On the DP-16QAM line of `pdl_fold`, in a run that took the swap under the update lock windows alone, the swap did not rescue the link: in the model it left the outputs exchanged at a BER near 0.3, the next three trainings were missed and frame lock fell at block 1127. `hest_cross` takes no swap, so the crossed preset is exercised only in the rk_mimo unit test, and the case fails on its missing swap. Once a window has locked, no training-derived swap is taken until rk_upd is reset (a hardware or datapath reset), also after a long loss of signal on a changed channel. The `make full` swap cases and `resp_4g` were not run again on this RTL. No register counts a refusal. |
| `cpr.step`, `cpr.noslip` fail | With the 33-symbol window of the requirements the phase search slips a quadrant about once every five frames per polarization at the QPSK threshold, also in floating point. Every slip is counted once and corrected from its own block with at most one damaged block. |
| Matched-filter swap | The implementation-loss targets are met with the firmware swap to the matched filter at the measured offset. Without it DP-16QAM was 1.26 dB from theory. The long runs and the acquisition cases do not run the swap, and at full width its 256 writes take thousands of blocks. |
| CI time on 2 cores | The 2-core run of this tree took 103.2 minutes and 204 CPU-minutes, over the 100 it must stay under, and the 6-core run beside it 60.2 minutes and 276 CPU-minutes. The machine had Yosys runs and, for part of the time, layouts beside them, and the test content differs from the tree that took 65.3 minutes and 129 CPU-minutes on 2 cores only by the split of rk_sync_corr. The CPU time of a run depends on the load beside it, so the margin on a busy 2-core machine is not known, and neither run was repeated on a quiet machine. |
| Coverage outside CI | Instrumenting the queue adds an estimated 2,900 to 5,400 CPU seconds (doc/flow.rst), which would bring the 2-core run to about 93 to 114 minutes against the 100 it must stay under, so the test command leaves coverage out. The coverage figures above come from an earlier tree. |
| Layout | `make pnr` fails. After routing rk_ingest_loop (`EP=8`) misses WC setup by 14.5 ps and rk_cpr_derotate (`SY=1`) by 18.8 ps, rk_cpr_slip ends with 3,865 routing DRC violations and rk_sync_fine with 107, rk_sync_line's macros fed from the ports stop detailed placement after their hold buffers, rk_tr_godard (`PAIRS=1`) failed pin placement before its die was enlarged, and rk_upd_write was stopped in detailed routing at 11.1 GB. 37 designs of the list were not run. Much of the chain is in no design yet, among it rk_demap, rk_mimo_bank, the tracker of rk_mimo, rk_cpr_bps, rk_sync_search and rk_sync_peak, and nearly all of rk_upd, where rk_upd_taps and rk_upd_espec infer stores that the flow refuses (doc/timing.rst gives every module and its cells). Registers fed from the block ports need hold buffers worth up to twice the cells of a small design against the 20 ps minimum input delay. The netlist of the whole reduced chain does not fit the machine (rk_cpr_bps alone passed 11 GB flattened), so `make netlist` ran on three parts of rk_upd only. |
| Unit timing | The rk_cpr line failed its last runs because the models of its derotation, its history and its delay line had the default label width, not the 28 bits rk_cpr gives them. `syn/units.txt` now names 28 for all three. The first two model lines then read +232.1 ps and +1455.0 ps, and the delay line and rk_cpr were not run again. 14 lines have no figure on this RTL, rk_cpr among them. The plain command was not timed (doc/timing.rst). rk_upd_carrier puts several adds in its frame-position stage and a 38-bit add and compare in its window sum, within its +216.7 ps of slack but against the house rule of one wide add per stage. Hold slack before clock-tree synthesis is reported only. The RAM models behind rk_ram are flip-flop copies without a macro's access time. A black box is checked against its model on its ports only, so a copy with other parameters and the same ports needs its own model line. The blind snapshot hold of rk_upd_hest falls in the cycle of a drop, so it reaches rk_upd_intake's snapshot start without a register between them, and that path was timed only within the rk_upd_hest line (+616.5 ps from `cd_valid` to `hold`), not through rk_upd_intake. |
| Carrier route margin at full width | The rk_upd unit test at full width stops on `gradient_in_time` when rk_cpr's `c_*` beats trail `y_*` by 40 cycles or more. rk_rx has 38, so a change that adds a cycle to rk_cpr's pipeline leaves one spare cycle. The blind write window of rk_upd_write has no spare cycle at full width (doc/upd.rst). |
| Area | rk_sync_freq holds two `rk_sync_peak` flip-flop copies of the training window (about 119,000 cells each), because the measurement read from the delay line a block per cycle (DR-30) is not built. The timing turn of the H path (`rk_upd_hest_advance`) maps to 136,673 cells in the reduced build with 32 complex multipliers (128 at full width), although the reduced build has about 20 times the cycles that the pass needs. |
| Mutant row 37 | It is proved equivalent only at `LANE_SAMPLES` = 16 and only for CD streams in which beat 0 never comes on two cycles in a row. |
| Frequency-domain update step | The update acts on weights 15 updates old, so it is stable only for `UPD_CFG.MU_SHIFT` of 8 or more (reset value 10). |
| Timing after a loss of signal | The timing loop resumes on its held state, so a line clock that moved by more than the pull-in of the loop during the loss needs a datapath reset. |
