Design review
=============

The architecture was reviewed before design work by working concrete cases through it: operations that meet on the same state, full queues, errors and resets in mid-operation, and a recomputation of every budget. Each fault below was shown by a failing case, and the architecture was changed to remove it. Nothing in the requirements was eased. The last column names the test or run that covers the fix, and says plainly where that test is planned rather than written.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - With an identity channel and a roll-off of 0.1, inverting every bin alone doubles the signal after the 4/3 fold in about 19 of 192 bins (a signal-to-error ratio near 10 dB), and noise-only bins get huge weights.
     - Serious
     - Unfolded bins take H^-1. A fold pair takes c H^-1 and (1 - c) H^-1 with c = P/(P + P'), so the folded sum is exactly I. A flagged bin with an unflagged partner gets zero weight.
     - The combination is built in rk_upd_hest_comb, and ``dv/unit/hest`` checks W·H within 2^-9 of identity on unfolded bins and folded sums (cases ``f119_o0`` and ``f48_o2`` in ``make test``). rk_upd runs the H path when ``UPD_CFG.HEST_EN`` is set. The per-bin bound of rk_cdiv is covered by ``make unit-cdiv``. The top-level ``pdl_fold`` (DP-16QAM under 10 dB of polarization-dependent loss, ``make test``) reads the weights after the training-derived swap. In the reduced build all 1,024 equal the bank of the model's estimate swapped in at block 780, 56 fold pairs have exactly one flagged bin, their folded sums with the model's H lie within 1.83 x 2^-12 of the identity, and ``CNT_SINGULAR`` (56) and ``CNT_SWAP_TRAIN`` (1) equal the model. The model runs on past the read with adaptation on and forms a second estimate at block 1796, so the check takes the estimates swapped in up to the last compared block.
   * - DR-2
     - At a 2 GHz offset the training is shifted six bins, a block window holds the whole training only for some frame offsets and then gives rank 1 per bin, and the first 96 samples of a window are circular wrap.
     - Serious
     - H is estimated in the time domain from a ring of CD snapshots, after an inverse transform to the valid samples, derotation and correlation with both training sequences over the equalizer span.
     - ``dv/unit/hest`` checks H against the true channel at frame offsets 0, 48 and 119 and at 0, 2 and 4 GHz (two of the nine cases in ``make test``). The top-level cases ``acq_qpsk_1`` to ``acq_qpsk_6`` and ``acq_16qam_1`` to ``acq_16qam_6`` (training near frame symbol 3 and 116 of a block, three seeds each), ``freq_edge_p``, ``freq_edge_m``, ``freq_in_p`` and ``freq_in_m`` run with the H path on, ``acq_qpsk_1``, ``acq_16qam_1`` and ``freq_edge_p`` in ``make test`` and the others in ``make full``, all on this RTL. Every LLR equals the model in each. All pass except ``freq_edge_m`` and ``freq_in_m``, which fail on the README's known issue (carrier offset near -4 GHz). The cases ``acq_qpsk_p0_11`` to ``acq_16qam_p119_13`` in ``make full`` place the first training at frame symbol 0 or 119 of its block (checked on the LLR stream) on three more seeds per modulation. Every LLR equals the model and both locks are within the target in all twelve, and the quarter turns of their locked outputs are printed, not judged: ``acq_qpsk_p0_11`` leaves 3 (X) and 7 (Y) locked blocks with a wrong quarter turn and ``acq_qpsk_p119_11`` 4 and 4 (README known issues).
   * - DR-3
     - A serial acquisition (detect, confirm, estimate from the next training, invert 128 bins, lock over a frame) takes at least 572 blocks at full width, and a PI timing loop with a 35-block delay pulls in only about 16 ppm.
     - Serious
     - Feed-forward timing acquisition, H from the first detected training, inversion during the confirming frame with bins streamed into rk_cdiv, equalizer lock over at most 16 blocks, and the four frames counted from the datapath enable with the table loaded.
     - Feed-forward pull-in in ``make unit-tr``. The top-level ``acq_*`` cases (from reset) and ``clip_los`` (after loss of signal) print the blocks to frame and equalizer lock with 74 blocks of full-width latency added and judge them against 512. With the settings of the impaired channel in the specification, ``acq_qpsk_1`` to ``acq_qpsk_6``, ``acq_16qam_1`` to ``acq_16qam_6``, and ``acq_qpsk_missed`` lock within the target (frame lock 441.7 blocks, equalizer lock 131.8 in ``acq_qpsk_1``), and ``clip_los`` relocks 241.1 blocks after the signal returns. DP-16QAM equalizer lock is judged on the spread of the output power at rk_cpr's output, which needs no carrier phase, and ``acq_16qam_1`` reaches it at 367.6 blocks with 132 blocks of full-width latency added. ``freq_edge_m`` and ``freq_in_m`` lock at 569.7 blocks (known issue). ``thru_p200`` and ``thru_m200`` in ``make full`` run 10^6 symbols at ±200 ppm at the top level without a dropped sample. ``acq_qpsk_miss`` places the training where the model misses the first detection (seed 2, block 155), and frame lock follows one frame later at 520.7 blocks, over the target (known issue). Under the target conditions ``hest_ref_qpsk`` and ``hest_ref_16qam`` make no training-derived swap, and on the channel of ``hest_acq`` equalizer lock holds through the swap, but the decision error power after it is 3.1 times that before it (``hest_acq_swap``). Both stand as known issues.
   * - DR-4
     - A CD swap and a weight swap requested in one cycle were given tags t and t - L, so L blocks ran new weights with old CD coefficients.
     - Serious
     - All requests of one cycle get one tag at the earliest stage that any of them affects, one command can request both, and rk_upd never writes the shadow bank while a swap is pending.
     - Tag allocation in ``make unit-ctl``, the bank switch in ``make unit-cdc`` and ``make unit-mimo``, and the top-level ``cd_swap``, ``mimo_swap`` and ``joint_swap`` cases, checked block by block against the model. ``joint_swap_live`` in ``make full`` makes the joint swap with adaptation running before and after on the rotating channel. Every LLR equals the model, but frame-locked outputs take wrong quarter turns (known issue).
   * - DR-5
     - With per-build loop effect points the NCO paths of the two builds diverge from the first correction, one model cannot match both, and the reduced build measures loops ten times faster than the product's.
     - Serious
     - One effect point per loop in blocks, the same in both builds and no earlier than the full-width arrival. The reduced build holds each result until then.
     - Both builds of the unit tests, and ``make full`` (the top-level vectors at full width). rk_cpr and rk_sync are compared between the builds on the vectors of the reduced build (doc/cpr.rst, doc/sync.rst). The full-width top level ran its ``full_width`` case once, on the RTL before the second-order tracker, the training fit and the slip decision on turned pilots, with every LLR equal to the model and to the reduced run (doc/flow.rst).
   * - DR-6
     - Two 32-bit adds in one stage take 2.2 ns at the slow corner against a 1.870 ns period (PI output then NCO accumulate, the Godard sum, the BPS window sums).
     - Serious
     - At most about 1.65 ns of logic per stage: one carry-propagate add wider than 16 bits or two levels of adds of 14 bits or less, and carry-save multi-operand sums.
     - ``make synth`` on single units and submodules before layout (README, unit timing). Every line that finished meets 1.870 ns. rk_mimo_trk had missed by 104.0 ps before the second-order loop gave its variable shift and its 40-bit turn add a stage each, and its new submodules meet it on their own register-to-register paths (``make synth``, reduced build): rk_mimo_trk_grad at +565.0 ps, rk_mimo_trk_leak at +176.0 ps and rk_mimo_trk_rate at +299.1 ps. With them as timed black boxes, rk_mimo_trk meets it at +24.2 ps, on the path from the applied matrix into the Gram products of the leak. The reduced rk_fft had missed by 154.0 ps because Yosys merged the twiddle registers of every element into one register with about 250 loads. Every multiplier now keeps its own twiddle register and every rotating twiddle its own copy of the beat, and the forward and inverse lines meet it at +168.2 to +172.2 ps. rk_ingest, rk_tr, rk_cdc, rk_cpr and rk_sync meet it as whole units with their submodules as timed black boxes. rk_upd_hest_fwd stopped at its memory cap, and rk_upd and rk_mimo as whole units, several rk_upd submodules and most full-width lines have not been timed (README, unit timing).
   * - DR-7
     - With all 72 discards at the front, the last kept symbol draws sinc weights from wrapped samples, an error of -8 dB on that symbol and about 1.2 dB at a 1e-3 reference, which the floating-point model shares.
     - Serious
     - A smooth roll-off to zero at bins ±128, the discard split 36 and 36, and the overlap budget 80 + 12 + 2 + 2 ≤ 96.
     - ``test_float.py`` in ``make test`` runs the CD filter and equalizer of the floating-point model (the same algorithms as the RTL) against a direct linear-convolution-and-resample reference: the worst kept symbol position is at -28.1 dB and the mean at -48.1 dB of the signal RMS (bounds -24 and -42 dB). ``test_ideal.py`` does the same for the idealized receiver. ``make ber`` measures the loss against theory at the reference Es/N0: 1.65 dB for DP-QPSK and 1.81 dB for DP-16QAM, within 0.03 dB of the floating-point model, so the fixed-point loss meets 0.3 dB and the algorithms miss 1.0 dB (README known issues).
   * - DR-8
     - The decision-directed update loop is about 90 blocks at full width, so a gradient loop lags a 1 Mrad/s rotation by 0.11 to 0.22 rad, a penalty of 1.1 to 3.3 dB against 0.5 dB.
     - Serious
     - A per-block 2x2 polarization tracker after the discard, adapted from the blind error with a loop of at most 16 blocks.
     - Tracker convergence in ``make unit-mimo``. ``make ber`` measures the tracking penalty at 1 Mrad/s: 0.98 dB for DP-QPSK and 0.56 dB for DP-16QAM against 0.5, with the same losses in the floating-point model (README known issues). The specification therefore makes the tracker a second-order loop with a leak toward the nearest unitary matrix (``doc/mimo.rst``). In the floating-point model of ``make tracker-study`` it takes the tracking penalty from 1.71 to 0.03 dB in DP-QPSK and from 0.41 to -0.09 dB in DP-16QAM, one seed per point. The RTL runs it bit-exact to the transaction-level model, whose default it is (``make unit-mimo``), and the ``make ber`` figures above were measured before, with the first-order loop.
   * - DR-9
     - QPSK at its FEC-threshold BER puts about 4% of pilots in the wrong quadrant, and single-pilot decisions double the BER and count about 8.5e7 false slips per second.
     - Serious
     - Slip decisions from pilots summed over a stated number of blocks, with one correction and one count per decision.
     - ``make unit-cpr``: ``cpr.step``, ``cpr.step_train``, ``cpr.step_mode``, ``cpr.step_unlock`` and ``cpr.step_size`` count each injected step once with at most one damaged block, and ``cpr.nofalse`` finds no correction without a search slip. ``cpr.noslip`` (zero slips at the threshold SNR) and ``cpr.step`` (one count for one step) still fail, because the phase search itself slips about once per five frames per polarization with the 33-symbol window (a known issue in the README).
   * - DR-10
     - After a datapath reset the bank selects returned to an unwritten bank, rk_mimo resumed on stale weights, and a coefficient write during the reset was accepted into logic held in reset.
     - Serious
     - The CD store and its bank select reset only with ``rst_n``, either reset sets an identity override in rk_mimo until the first tagged swap, and no weight write is accepted during the datapath reset.
     - ``make unit-ctl`` (a weight write waiting across the soft reset, an access in the first cycle after each reset), ``make unit-mimo`` (identity override), and the top-level ``dprst_mid`` case (reacquisition after the datapath reset, every LLR against the model).
   * - DR-11
     - At +200 ppm the line needs 120.024 symbols per cycle through a 120-symbol port, which no internal design can carry.
     - Serious
     - The clock contract: the converter runs at least 200 ppm above 4/3 of 64 GBd, timing recovery sees 0 to 400 ppm slow, the NCO covers ±500 ppm, and a sustained rate beyond the contract overflows the elastic stage as a flagged error.
     - ``make unit-tr``: 10^6 symbols at 0 and -400 ppm at full width with exact accounting, and an overflow beyond the contract with the flag and the restart.
   * - DR-12
     - The tracker holds -81 degrees when training-derived weights of -67 degrees swap in, the blind error settles at the next multiple of 90 degrees, X leaves on Y, and rk_sync still locks because it accepts either sequence on either output.
     - Serious
     - On the tag of a training-derived swap the tracker is set to identity without folding it in, and earlier tracker errors are discarded. Frame lock needs each output to match its own training sequence.
     - The own-sequence rule in ``make unit-sync`` (no lock with exchanged polarizations). The tracker reset is built in rk_mimo_trk, and the model test ``test_training_swap_resets_tracker`` checks the identity matrix on the swap tag. The top-level ``hest_acq`` case in ``make test`` compares every LLR after the training-derived swap with the model and passes, with each output on its own polarization. The top-level ``rot40`` case (rotation starting at 40 degrees, 1 Mrad/s) passes in ``make test`` with each output on its own polarization, after the crossed training search exchanges the tracker rows.
   * - DR-13
     - Firmware sets the soft-reset bit and then issues a weight write, which waits for the reset to end, while the write that would clear the bit is queued behind it, so the control bus hangs until ``rst_n``.
     - Serious
     - The soft-reset bit clears itself after 64 cycles, so a waiting weight write always completes.
     - ``make unit-ctl``: a weight write issued during the soft reset completes after it.
   * - DR-14
     - H estimated from derotated training is centred on bin 0, but rk_mimo applies its weights before rk_cpr derotates, so at 2 GHz six folded bins lose their signal and intersymbol interference near -15 dB remains.
     - Serious
     - Before the estimated taps are transformed to H(k), each is multiplied by exp(+jωt) with ω the refined offset and t the tap's lag.
     - The derotation is built in rk_upd_hest, and ``dv/unit/hest`` checks H against the channel's true response at 0, 2 and 4 GHz. The top-level ``resp_2g`` and ``resp_4g`` freeze adaptation, read the active weights through ``W_ADDR`` and ``W_DATA`` and fit the end-to-end response from the sent symbols to rk_cpr's output (doc/specification.rst, equalizer response), whose intersymbol interference must be below -25 dB. ``resp_2g`` runs in ``make test`` and ``resp_4g`` in ``make full``. Every LLR equals the model. ``resp_2g`` misses it at -24.4 dB. ``resp_4g`` read -25.5 dB before the training fit, and now reads -14.7 dB, because its training-derived swap lands near block 780, after the freeze for the weight read at block 768, so the fit measures the training-derived weights (both known issues). The response of the weights against the channel at the generator's time origin (-18.7 and -10.8 dB) is printed only, because it counts the timing phase of rk_tr as error.
   * - DR-15
     - At full width rk_sync reports the training tens of blocks after it left rk_cdc, so a ring of the last three snapshots (or of three one-in-eight snapshots) holds payload when H is estimated.
     - Serious
     - The snapshot ring keeps every consecutive block for the worst full-width report latency plus three, addressed by tag, and its storage is budgeted in doc/upd.rst.
     - rk_upd_ring holds the blocks by tag, sized in doc/upd.rst from the measured report latency of rk_sync. The ``ring`` case of ``dv/unit/hest`` checks its contents in both builds outside CI.
   * - DR-16
     - After either reset a flagged bin of the first training-derived swap kept its previous weights, which were shadow entries never written. One full-scale bin puts a tone on every symbol, and the frame search never sees the training.
     - Serious
     - A flagged bin copies its active entry, which reads as the identity under the override, and every update is formed from the active weights read back.
     - ``dv/unit/hest`` (``f119_o0``, ``f48_o2`` and the default case) checks every written weight against the combination applied to the active bank read back, with 55 flagged bins in the default case, and compares the flagged-bin count of ``CNT_SINGULAR`` with the model. In ``make test`` the top-level ``pdl_reset`` case (high polarization-dependent loss from reset) matches the model in every LLR, but its frame lock comes one frame late, because the first training falls before equalizer lock (README known issues). ``pdl_dprst`` (after the datapath reset, ``make full``) matches the model in every LLR, and its frame lock comes one frame late too, at 569.7 blocks with the full-width latency (known issue).
   * - DR-17
     - The acquisition budget left out about 65 blocks of full-width pipeline from the ADC to the lock outputs, which the reduced build compresses to a few blocks, so a reduced-build test passed a design that misses four frames.
     - Serious
     - The budget is counted at the full-width status port, the training-derived swap must land within 150 blocks of the training block, and reduced-build tests add the full-width latency back.
     - The budget in doc/specification.rst is counted block by block at the status port, with 74 blocks of full-width pipeline and the 24 blocks in which rk_sync applies a lock. With frame lock at the first detection and the search from the effect point of the timing preset (DR-26, DR-29) frame lock comes by block 308 for the worst training position (404 with the settings of the impaired channel). The training-derived weights left the budget, because their swap comes 576 blocks after the training block (``RK_EP_HEST``), and equalizer lock comes from blind convergence. The top-level acquisition cases print the blocks to frame lock and to equalizer lock with the full-width latency added, and ``acq_qpsk_worst`` and ``acq_16qam_worst`` (``make test``) run the worst training position with the settings of the impaired channel: frame lock at 412.7 blocks in both modes, equalizer lock at 132.8 and 239.6 blocks.
   * - DR-18
     - A noise peak passes the threshold, the H path correlates payload against the training, and near-random weights swap in with the tracker at identity. No confirming detection can pass that equalizer, and only loss of signal restarts acquisition.
     - Serious
     - Without a confirming detection at the same position one frame after the first, the training-derived weights are withdrawn and the search restarts.
     - rk_sync reports ``det_drop``, and the H path drops its estimate before the write (``P_H`` is longer than the confirmation). ``dv/unit/hest`` case ``drop`` checks that no weight is written and no swap requested, and the model test ``test_detection_reports`` checks the report for a lone training. The top-level ``false_det`` case, with one copy of the training at a wrong position before the real ones, passes in ``make test`` with the settings of the impaired channel: every LLR equals the model and frame lock comes on the real training.
   * - DR-19
     - A request, loss of signal or freeze raised in one cycle reaches rk_cdc about 15 blocks later at full width and 2 blocks later at reduced width, so 13 blocks get different coefficients in the two builds.
     - Serious
     - Internal events take effect at the triggering block's tag plus a fixed constant. Firmware commands take a tag from rk_ctl, and the model runs on that tag.
     - Loss of signal and the overflow restart reach rk_tr, rk_mimo, rk_upd and rk_sync as flags of the block they were raised on (the specification, events on block tags). ``dv/unit/tr`` checks the block flag of every block and the ``hold`` case (run at reduced width), ``dv/unit/sync`` the ``hold`` and ``freq_edge`` cases at reduced width, and ``dv/unit/ingest`` the group flag in both builds. ``tr.hold`` also runs at full width in ``make test``. The top-level ``clip_los`` case matches the model in every LLR through the loss of signal and the relock, and passes in ``make test``. Between the loss of signal and the frame relock its outputs carry their own polarizations turned by a quarter or half turn, which the polarization check does not count. ``CTRL.UPD_FREEZE`` takes effect at its tag (``CMD_TAG.FREEZE``) through the same flag ring, and a firmware weight swap is taken only after 8 frozen blocks (``LIVE.UPD_FROZEN``), both checked in ``make unit-ctl``. The top-level ``freeze_mid`` case (a freeze of 100 blocks in mid-traffic) and the ``mimo_swap`` and ``joint_swap`` cases (a firmware swap under the freeze) match the model in every LLR and pass in ``make test``. The H path takes or refuses a detection report by the firmware freeze of the reported training block, which rk_rx looks up by tag in a ring of 128 blocks (``u_report_flags``), and ``rk_rx_chk`` asserts in every top-level run that each report finds the entry of its own block. No test drives a freeze across a report. A ``W_DATA`` write needs ``LIVE.UPD_FROZEN`` and no pending weight swap, checked in ``make unit-ctl`` (refused before 8 frozen blocks, under a loss of signal alone and after a soft reset). A drop report frees the H path in its own cycle, checked in ``make unit-hest`` (``retrain`` and ``retrain_mid`` in both builds). No full-width run against the reduced-build vectors covers the events.
   * - DR-20
     - At a BER of 1e-2, 200 bit errors resolve a point to ±0.11 dB and a penalty to ±0.15 dB, so a true loss of 0.15 dB fails the 0.3 dB target one time in six, and a single slip leaves more errors than the whole count.
     - Serious
     - Each curve is measured at three Es/N0 points around the one where the closed form gives 1e-2, with at least 5,000 bit errors per point, slips included, and the penalty is interpolated between the points.
     - ``make ber`` runs the points ``b`` to ``e`` (0 to +1.5 dB above the Es/N0 where the closed form gives 1e-2) of DP-QPSK and DP-16QAM with and without the 1 Mrad/s rotation, counts the bit errors from block 512, and reads each curve at BER 1e-2 between the two points that bracket it (doc/specification.rst, target measurements). A point needs 5,000 errors in the hardware and in the floating-point model, and a run that passed. Every point now runs the firmware swap to the matched filter at the measured carrier offset (doc/specification.rst), and both models run it on the same tag. On this RTL, with 5,936 to 9,327 errors per point and every LLR equal to the model, DP-QPSK crosses 1e-2 0.05 dB from the floating-point model, 0.32 dB from theory and with a tracking penalty of 0.05 dB, and DP-16QAM 0.03 dB, 0.67 dB and -0.01 dB, all within their targets. The slip rate and the BER over a long run come from ``slip_qpsk`` and ``slip_16qam`` in ``make full``, which judge every window of 256 blocks against twice the BER of their point and passed on the RTL before this round, without the swap.
   * - DR-21
     - With a static channel and the rate matrix of a second-order tracker at rest, the tracker is at rest whenever the rate equals the pull of its leak, so a tracker at 1.5 with weights at 1/1.5 is as still as one at 1 with weights at 1. The error is zero in every split, the frequency-domain update never takes the shared part back, and gradient noise walks the split until the 14-bit matrix saturates.
     - Serious
     - The leak of the second-order loop pulls the tracker toward the nearest unitary matrix, and the rate cannot cancel it: in DP-QPSK the rate takes the leak together with the gradient, and in DP-16QAM the rate is skew-Hermitian. The frequency-domain update therefore takes back the gain and the unequal singular values, and the tracker holds only the turn, which the update cannot follow at 1 Mrad/s (doc/mimo.rst, second-order loop).
     - The floating-point model runs the loop over the 4,608 blocks of ``slip_16qam`` under rotation with the tracker matrix printed (``make tracker-study``): its gain stays between 1.011 and 1.019 and the ratio of its singular values below 1.001. The RTL and both models now run this loop. ``top.slip_16qam`` and ``top.slip_qpsk`` ran on it one case at a time, with every LLR equal to the model and a BER of 1.94e-2 to 1.98e-2 (DP-16QAM) and 1.59e-2 (DP-QPSK) per output against its own polarization over the whole run (doc/mimo.rst). The tracker gain was not printed in these runs.
   * - DR-22
     - A training that starts at symbol 1 of block n ends in block n + 2, and at full width rk_sync reports it 4 to 7 blocks later, when the last three blocks hold only payload. A coarse frequency measured there is random, the H path derotates by it, and the reduced build, whose latency fits in one block, still works.
     - Serious
     - rk_sync keeps both outputs in a delay line addressed by tag (``rk_sync_line`` behind ``rk_ram``, 32 blocks), and on a first detection it replays the three training blocks into a second peak correlator, so the H path gets the coarse frequency of the training it was told about about 50 cycles after the report. The delay line's latency counts in the H path budget of ``doc/upd.rst``.
     - ``dv/unit/sync`` compares every detection peak, with its tag and both parts, with ``rk_model.sync`` and checks its latency after the report, and ``rk_sync_line_chk`` asserts that every replayed beat carries its own tag. All ten cases pass at reduced width. ``edge0`` and ``edge119`` (training at frame offsets 0 and 119), ``lock``, ``swap``, ``false_det`` and ``hold_fine`` pass at full width with every event equal to the reduced build. The top-level cases ``hest_acq``, ``false_det``, ``acq_qpsk_1``, ``acq_16qam_1`` and ``freq_edge_p`` pass on this RTL with every LLR equal to the model (``acq_qpsk_1`` frame lock 441.7 and equalizer lock 131.8 blocks with the full-width latency added). ``clip_los`` matches the model in every LLR and passes.
   * - DR-23
     - DP-16QAM at 1 Mrad/s with the training-derived swap 150 blocks after the training: the channel has turned by 0.28 rad since the training, so crosstalk is -11 dB against noise at -13.9 dB, the tracker set to identity makes its first correction 16 blocks later and settles about 37 blocks after that, and equalizer lock comes near block 540.
     - Serious
     - On the swap tag the tracker is preset to the turn it followed since the training, A(swap)·M(training)^-1 with M^-1 taken as M^H over half the power of M, the stored updates are discarded and the QPSK rate is turned by the same inverse. The new weights are moved by the sampling advance of rk_tr between the two tags, a linear phase across the bins. The budget counts the settling and the CPR latency.
     - Built. The tracker keeps the applied matrix of the last 64 tags (``rk_mimo_trk_preset`` behind ``rk_ram``), captures the inverse ``M^H / (P/2)`` of the training block's matrix on a first detection, and on the swap tag takes the matrix of the block four tags back times that inverse, with the QPSK rate of the block 20 tags back turned by the same inverse (``doc/mimo.rst``). The blind writes are not held, because the study found that holding them gains at most 0.03 dB and keeping the QPSK rate lets the output drift away in the next window. ``dv/unit/mimo`` case ``preset`` passes in both builds with every block equal to the model. In floating point the built form puts the error power of the first 64 blocks after a swap at ``r + 576`` under 1 Mrad/s at 0.88 to 0.95 times that before it, against 1.8 to 6.0 times with the identity, on the channel of the top-level H path cases in DP-QPSK at 12 and 7.33 dB and DP-16QAM at 13.90 dB (``make hest-study``, variant ``preset_built``). With the sampling moving by 0.27 interpolants the preset alone leaves 1.47 to 3.10 times the error power, and the preset with the advance known 0.75 to 0.88 times. In the reduced build every LLR equals the model in all 25 top-level cases of the ``ci`` group (``make test``), including ``hest_acq``, whose training-derived swap is now preset, and the four that failed before (``clip_los``, ``pdl_reset``, ``resp_2g``, ``tap_read``) still fail as listed. ``hest_acq_swap`` and ``joint_swap_live`` (``make full``) stay listed as known issues, and both got worse with the preset. In ``hest_acq_swap`` the decision error power of the first window after the swap is 3.2 times that before it (3.1 with the identity) and equalizer lock falls 9 blocks after the swap, where it held before, which fits the study's 1.47 to 3.10 times for the preset without the timing advance. With the timing turn of DR-28 the ratio is 1.29 and equalizer lock holds through the swap. In ``joint_swap_live`` the outputs with a wrong quarter turn rose from X 242 and Y 231 to X 288 and Y 270 of 1066 locked blocks, and after the joint swap from X 13 and Y 6 to X 105 and Y 80 of 424. The cause has not been traced.
   * - DR-24
     - A weight of P/(P + s) per bin does not cure the lock loss after the training-derived swap. For a near-unitary channel the pair weights are already the matched-filter weights of the root-raised-cosine pulse, so the change is a uniform scale of about 0.94 at Es/N0 12 dB. The estimation noise of the training fit, about 2L/240 of the signal (-10.8 dB for 10 lags), lies above the -12 dB noise and fits the measurement.
     - Serious
     - No Wiener weight is used. The fit is to use only the lags that the residual channel needs, solve least squares against the known correlation of the training (a constant table), and average in the confirming training where the budget allows, once the floating-point model confirms the cause. After the swap the error power must be no higher than before it.
     - The fit is built in ``rk_upd_hest_fit`` and ``rk_model.hest``, with the table written by ``scripts/gen_upd_hest_fit.py``, and the confirming training is not averaged in (``doc/upd.rst``). ``make hest-study`` confirms the cause in floating point, where the correlation alone leaves -11.5 dB of error power at Es/N0 40 dB, and puts the fit 0.41 to 0.64 dB below the blind weights at Es/N0 12 dB and the reference Es/N0 in DP-QPSK and DP-16QAM. ``dv/unit/hest`` now finds ``H`` within 0.023 to 0.027 rms of the channel in both builds. In ``hest_acq_swap`` equalizer lock holds through the swap, but the decision error power of the first window after it is still 3.1 times that of the window before it. The training there lies four blocks after the timing preset, and the bit-exact model shows rk_tr's sampling phase moving by about 0.27 interpolants between the training and the swap, and the fit study raises the error power of the fit 3.9 to 4.0 dB above the blind weights with that shift alone (``make hest-study``, ``--delay 0.27``). ``hest_ref_qpsk`` and ``hest_ref_16qam`` still make no swap in 1,024 blocks (``make full``, known issues).
   * - DR-25
     - Under high polarization-dependent loss the weaker bin of a fold pair is flagged first. If its partner keeps its own share P'/(P + P'), the folded sum is about 0.66 I, far outside the 2^-9 bound.
     - Moderate
     - A flagged bin takes zero weight and its unflagged partner takes the whole weight (c = 1 on the partner), so the folded sum stays the identity.
     - rk_upd_hest_comb and ``rk_model.hest`` apply the rule, and ``dv/unit/hest`` checks the folded sum of every pair with one flagged bin within 2^-9 of the identity, and fails when a case has no such pair. In ``f119_o0`` and ``f48_o2`` (both builds) 56 and 55 pairs have one bin flagged, because the roll-off leaves the outer bin of the pair without signal, and their folded sums lie within 0.20 x 2^-9. At the top level ``pdl_fold`` (DP-16QAM under 10 dB of polarization-dependent loss, ``make test``) reads the weights after the training-derived swap. Its blind equalizer does not converge, while the QPSK training holds confirmed frame lock from the training to past the write block, so no update lock window locks, no fall is seen and the swap is taken (``doc/upd.rst``). 56 fold pairs have one flagged bin, and their folded sums lie within 1.83 x 2^-12 of the identity.
   * - DR-26
     - With the search opened at the preset's effect point, the weights still at the identity and the polarization at 45 degrees, the best of the four per-output correlations of 239 sign-reduced products reaches only 0.50 to 0.55 N on average (1st percentile 0.41 to 0.45 N). A threshold of 0.41 N passes random data about 1.2e-4 times per frame and 0.35 N 2.7e-2 times, and a higher one misses the training until the equalizer has converged.
     - Serious
     - The search correlates the sign-reduced sum x*(n-1)x(n) + y*(n-1)y(n), which a unitary mixing leaves unchanged, against the same sum of the two training sequences. The pairing of outputs and sequences is taken from the per-output correlations at the detection. The search goes on while lock is unconfirmed, and a new detection replaces an unconfirmed one.
     - Built. rk_sync searches on the summed product against the summed training, takes the pairing from the four per-output correlations at the detection, and a new detection replaces an unconfirmed one (``doc/sync.rst``). ``python3 dv/unit/sync/probability.py`` gives a false detection at most 1.6e-15 times per frame of random data at the reset threshold and the training above 12 deviations over the threshold in both modes at any mixing (500 trials per row). ``dv/unit/sync`` case ``mixed`` (outputs turned by 45 degrees until frame 1) passes in both builds with every event equal to the model. At the top level ``pol45_identity`` (``make full``) detects its first training at the identity with the outputs mixed, but equalizer lock comes at 753.9 blocks and the mixed outputs leave wrong quarter turns (known issue). At the top level ``acq_qpsk_worst`` and ``acq_16qam_worst`` (``make test``) place the training at block 303, the worst position of the budget with the settings of the impaired channel, and find it as the first detection, with frame lock at 412.7 blocks with the full-width latency in both modes, and ``false_det`` (``make test``) prints the false-detection rate at the threshold.
   * - DR-27
     - The blind equalizer settles at a response G at the training (a permutation with a phase per output), while the training-derived weights give a response near I. The turn M(swap)·M(training)^-1 that the tracker followed in the frame of G is then applied in the wrong frame. On crossed outputs the preset turns the wrong way and leaves about 0.49 rad of mixing at 1 Mrad/s, and with different phases on the two outputs the cross terms take the wrong phase.
     - Serious
     - The preset is G^-1·M(swap)·M(training)^-1·G, with G from rk_sync's measurement at the detection. It belongs to the training-derived swap and is dropped whenever that swap is.
     - Built. rk_sync measures G with the peak of every first detection (``rk_sync_peak`` and a third ``rk_sync_cordic``), and rk_mimo_trk_preset folds it into one inverse per row (``rk_mimo_trk_frame``), equal to ``rk_model.mimo`` in the rk_sync and rk_mimo unit tests in both builds (case ``phase`` of ``dv/unit/sync``, case ``preset`` of ``dv/unit/mimo``). In floating point the preset with the frame and the timing turn puts the error power after the swap at 0.81 to 0.95 times that before it for matched, crossed and phase-shifted starts in both modes, and 2.3 to 18 times with only one of the two fixes (``make hest-study``). With the frame built, ``hest_cross`` read 1.36 times the error power before the swap, in a run that took every swap. Under the refusal of DR-31 the frame is exercised at the top level only in a case whose swap is taken.
   * - DR-28
     - With the line clock 400 ppm slow the NCO advances 0.064 interpolant per block, 8.3 interpolants between a training and a swap 130 blocks later, almost all of it the clock offset that the interpolant stream already follows. A linear phase from the NCO would move the output by about six symbols, and taken modulo one it is still wrong by up to half an interpolant.
     - Serious
     - rk_tr reports its filtered, unwrapped Godard timing phase by tag, and the H path applies the difference of that phase between the training tag and the swap tag as a linear phase across the bins.
     - rk_tr reports the filtered, unwrapped phase of its Godard sum for every block (``rk_tr_report``), equal to ``rk_model.tr`` in every report of ``dv/unit/tr`` in both builds (1,200 reports in ``long400`` at full width), with the order of the reports asserted in ``rk_tr_chk``. ``rk_upd_hest_advance`` keeps the reports of the last 64 blocks and turns the training-derived weights by the difference of two reports (``doc/upd.rst``), and rk_rx passes the report to rk_upd. The cases ``turn`` and ``report_miss`` of ``dv/unit/hest`` check the turn and the drop on a missing report in both builds, with every weight equal to the model. In ``hest_acq_swap`` (``make full``) every LLR equals the model with the turn, equalizer lock holds through the swap, and the error power ratio after the swap falls from 3.20 to 1.29, which leaves a further loss that has not been traced. ``hest_ppm_p``, ``hest_ppm_m`` and ``hest_pull`` (``make full``) have not been run with the turn.
   * - DR-29
     - A false detection at block D takes frame lock until its confirmation fails at D + 134 or later. Meanwhile about 17 updates take the known-symbol error at false positions with the carrier phase of a random frequency word, so the mean gradient leaks the weights toward zero, and the withdrawal leaves these weights and the word in place. Mode-dependent effect points can also land a decision-directed update after a later blind one.
     - Moderate
     - Everything that needs a trusted frame position (known-symbol error, fine frequency, pilot slip decisions, the decision-directed switch, the pilot error count) waits for the confirmation, and before it the update takes the blind error. A failed confirmation, a loss of signal or a datapath reset closes the detection and drops its H estimate. At a switch of error mode no update of the new mode lands before the last one of the old, by the rule of doc/upd.rst.
     - Built. Frame lock is taken at the first detection and ``frame_conf`` at the confirmation, within one symbol of the first position. The fine frequency, rk_cpr's pilot slip decisions and CPR lock, the pilot error count and the carrier route of rk_upd (known-symbol and decision-directed errors) key on ``frame_conf``, and before it rk_cpr derotates by the coarse word of the detection's own peak. A failed confirmation, a loss of signal, an elastic restart or a repeated timing preset drops the lock 24 blocks later by tag, counts it in ``CNT_FRAME_LOSS`` and sends ``det_drop``. A datapath reset clears the lock without a count, because it is not bound to a tag (``doc/sync.rst``). The route change of rk_upd keeps every update in snapshot order by the skip rule of ``doc/upd.rst``. ``dv/unit/sync`` cases ``conf_hold`` and ``conf_restart`` and ``dv/unit/upd`` case ``switch`` pass in both builds. At the top level ``false_det`` (``make test``) withdraws the lock of a decoy after 128 blocks with one counted loss, no fine word, pilot slip decision or pilot error from its position, the equalizer streams, the frame position and the frequency words equal to the model across the withdrawal, and the next training locked at 441.7 blocks. ``dprst_detect`` (a datapath reset between a detection and its confirmation) and ``dd_route_los`` pass in ``make test``, and ``los_detect`` (a loss of signal between a detection and its confirmation) passes with every LLR and event equal to the model and no wrong quarter turn.
   * - DR-30
     - At full width rk_sync's delay line is written with both outputs of a block every cycle. A measurement that reads the 240 training symbols eight at a time takes 30 blocks, more than the line holds, and a report latency of 24 becomes 37 or more.
     - Moderate
     - Stores are classified by their port bits per cycle at full width. Flip-flops serve stores read across all entries each beat, and wide banks behind the RAM wrapper serve stores of a block per cycle, with width, depth and ports in the specification. The measurement at the detection reads the training's blocks at one block per cycle, and its read time counts in the report latency and the acquisition budget.
     - The specification gives the width, depth and ports per cycle of every store behind ``rk_ram`` at full width (Memories). The measurement at the peak read from the delay line a block per cycle is not built, so rk_sync_freq still holds two ``rk_sync_peak`` flip-flop copies of the training window (known issue).
   * - DR-31
     - A static DP-QPSK line at 12 dB with its clock 248 ppm slow and a polarization turn of 0.718 rad locks the blind equalizer by block 313. The training-derived swap at block 662 replaces the converged blind weights with weights and a tracker preset that are worse, and the BER rises from 4e-4 to 0.24 to 0.51 with equalizer lock lost. With 10 dB of PDL the same happens.
     - Serious
     - An estimate is refused at the first block up to its write block at which any update lock window has locked since the reset of rk_upd, read at every block ``t`` from the window that holds tag ``t - 160``, or at which rk_mimo's equalizer lock held after a block from ``r + 16`` on, read 48 tags back. The search then waits for frame lock to fall, so blind weights that have shown lock are not replaced, also after the lock of one window is lost. An estimate is dropped, and the search starts again at block ``r + 575``, when the confirmed frame lock of a block from ``r + 176`` to ``r + 520`` is clear, because the weights and tracker preset of its training no longer fit the link.
     - Built in ``rk_upd_hest``, ``rk_mimo`` and ``rk_model.upd``, and run as ``doc/upd.rst`` "Status of the H path" gives. The cause in the estimate and the preset is not mended (README, known issues).
   * - DR-32
     - At full width a slip decision reaches rk_cpr_unwrap several blocks after its own block. A decision that replaces a pending offset less than that many blocks before its effect block arrives after the pending offset was applied, so the slip stage and the unwrap disagree on the offset, a slip is decided that the rule does not give and the output leaves a quarter turn off.
     - Serious
     - No decision replaces another. Every decision takes effect at its own block ``t + 32`` in order, from a queue of 16 offsets per polarization, and the slip stage reads the offset that travels with the block.
     - Case ``step_pair`` of ``dv/unit/cpr`` (two decisions 26 blocks apart in groups of two, beats back to back) equals the model and the reduced build at full width (``make full``) and runs in the reduced build in ``make test``. ``rk_cpr_chk`` asserts that the queue never overflows.
   * - DR-33
     - The first lock-check window of Track ends negative at block ``t`` and steps the timing phase at entry ``t + 50``, but the 50 results queued before the step go on turning the phase the old way, so a phase just past 90 degrees ends past 90 degrees on the other side and the pull-in check repeats a preset that was within range.
     - Serious
     - The results of blocks ``t + 1`` to ``t + 50`` take ``-Im(Gn)``, the next window starts with block ``t + 101``, and a hold starts a new window.
     - Cases ``unstable`` and ``holdstep`` of ``dv/unit/tr`` in both builds (``make test``) and the model tests. The top-level case ``tr_step_clean`` runs a clean line with the Godard phase at 90.1 degrees at the first block of Track.
   * - DR-34
     - With the turned error in place, a clean DP-QPSK line at 9 dB and 136 ppm slow starts Track with the Godard phase at 90 degrees and the preset 116 units off toward lock. The first window sums Re(Gn) to -1481 and steps, but by the time the step acts 50 blocks later the phase has turned to 63 degrees, so it lands near -118 degrees. The next window falls after the pull-in time and repeats a preset that was within range, and frame lock falls.
     - Serious
     - In the pull-in time a window steps only when its sum of Gn lies more than 116.6 degrees from lock (the sums of 2 Re(Gn) + Im(Gn) and 2 Re(Gn) - Im(Gn) both negative), once per Track, and a second such window repeats the preset. The pull-in time is ``GEAR_BLOCKS`` + 192 tracked blocks, the loop delay plus the time the proportional path needs to bring a phase from that bound under 90 degrees, and after it a window more than 90 degrees from lock repeats the preset.
     - Cases ``ninety`` and ``stalled`` of ``dv/unit/tr`` in both builds and the model tests of ``test_tr.py`` (``make test``). The top-level cases ``tr_step_clean`` and ``tr_step_fast`` (the same line 136 ppm fast, seed 7) require no repeat and no frame loss.
