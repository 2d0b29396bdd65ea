Rockford-DSP receiver specification
====================================

Rockford-DSP is the receive DSP of a pluggable coherent transceiver. The block ``rk_rx`` takes four 8-bit ADC lanes at 4/3 samples per symbol, recovers symbol timing, compensates chromatic dispersion, equalizes both polarizations in the frequency domain, removes carrier frequency and phase, and hands max-log LLRs for 64 GBd DP-16QAM or DP-QPSK to a soft-decision FEC. It runs on one clock of 533.33 MHz nominal and carries one block of 160 samples per polarization per cycle.

Builds
------

One RTL serves two builds, selected by the top-level parameters. No other pair elaborates.

.. csv-table::
   :header: Parameter, Full width, Reduced width

   ``LANE_SAMPLES``, 160, 16
   ``BLOCK_BEATS``, 1, 4
   Forward bins per beat, 256, 64
   Inverse points per beat, 192, 48
   Symbols per polarization per beat, 120, 30
   Cycles per block at the nominal rate, 1, 10

The full-width build is the product. The reduced build computes the same bits for the same input and is used for the long tests, the target measurements and the layout. Two rules make the builds agree. The transforms are always split into a first (forward) or last (inverse) radix-4 stage and a 64-point or 48-point core, and at reduced width the outer radix-4 stage accumulates across the four beats of a block. Every feedback loop takes effect at a fixed block count after the block it was measured on (the loop effect point), and the reduced build holds each result until that point.

Clock contract
--------------

The block clock is the converter sample clock divided by 160. The output port carries at most 120 symbols per polarization per cycle, so the converter must run at least 200 ppm above 4/3 of the symbol rate. For a 64 GBd line with ±200 ppm tolerance you must clock the converter at 85.35 GS/s or faster, which gives a block clock of at least 533.44 MHz. Timing recovery then sees a symbol clock between 0 and 400 ppm slow. Its NCO covers ±500 ppm. The timing constraints use a period of 1.870 ns.

Memories
--------

Every store that is read a word at a time sits behind the RAM wrapper ``rk_ram``, which has one write port and one read port, each used at most once per cycle. A read returns its word on the next clock edge, and a read of the word written on the same edge returns the old word, so a memory macro that replaces the flip-flop array of the wrapper must be read-first. The table gives each store at full width, with the reduced build in parentheses.

.. csv-table::
   :header: Store, Module, Width (bits), Depth (words), Ports per cycle, Size (bits)

   CPR delay line, rk_cpr_line, "11,791 (2,971)", 28 (112), "1 write, 1 read", "330,148 (332,752)"
   Frame search delay line, rk_sync_line, "3,848 (968)", 32 (128), "1 write, 1 read", "123,136 (123,904)"
   Tracker matrix store, rk_mimo_trk_preset, 120 (120), 64 (64), "1 write, 1 read", "7,680 (7,680)"
   Gradient store, rk_upd_gstore, "7,168 (1,792)", 32 (64), "1 write, 1 read", "229,376 (114,688)"
   H ring, rk_upd_ring, "14,336 (3,584)", 128 (256), "1 write, 1 read", "1,835,008 (917,504)"

Number formats
--------------

Datapath words are signed two's complement of at most 14 bits per real component. Wherever a unit drops low bits it rounds half up (it adds half an LSB and shifts arithmetically) and saturates to the target width, unless the unit's page says otherwise.

The nominal signal level is fixed so that the units downstream of the equalizer can use fixed decision levels. The RMS per real component is 143 at the rk_ingest output, 572 at the rk_tr output, 572 per bin in the CD spectrum at the default transform scaling, and 572 at the equalizer output. At the equalizer output the 16QAM levels are ±256 and ±768 (``A`` = 256), and QPSK points sit at ±572 per dimension, the same average power.

.. csv-table::
   :header: Word, Width, Format

   ADC sample, 8, Signed code, −128 to +127
   rk_ingest sample, 10, Signed, nominal RMS 143
   Interpolant, 12, Signed, nominal RMS 572
   Spectrum bin, 14, Signed
   CD coefficient and equalizer weight, 14, Signed, 12 fraction bits
   Equalized symbol, 12, Signed, 16QAM levels ±256 and ±768
   LLR, 5, Signed, saturated to ±15
   Frequency word, 21, Signed, 2^-23 cycles per symbol
   Carrier phase, 16, Signed, 2^-16 cycles

Frame
-----

A frame is 128 blocks of 120 symbols per polarization. Its first 240 symbols are the training sequence, and each of the frame blocks 2 to 127 opens with one pilot symbol. Training and pilot symbols are QPSK with the same average power as the payload, so their levels are ±572 per dimension at the equalizer output in both modes.

The training and pilot bits come from a 15-bit Fibonacci LFSR with the polynomial x^15 + x^14 + 1. The new bit is the XOR of state bits 14 and 13 and enters at bit 0, and it is also the output bit. Polarization X starts from the seed 0x5A3C and Y from 0x2B71. Symbol ``n`` of the training takes output bits ``2n`` (I) and ``2n+1`` (Q), and a 0 bit maps to a positive level. The pilots continue the same sequence, so the pilot of frame block ``j`` takes bits ``480 + 2(j-2)`` and ``481 + 2(j-2)``. The tables are generated by ``scripts/gen_frame.py`` into ``rtl/rk_frame_tab.vh``.

.. include:: framing.inc

Overlap budget
--------------

Each forward transform sees 96 old and 160 new interpolants. The circular wrap of the overlap-save method corrupts the ends of the window, so the four items of the overlap budget must fit in the 96 old samples:

.. csv-table::
   :header: Item, Samples

   Dispersion memory at the test conditions, 80
   Equalizer span (13 taps at 3/4 symbol), 12
   Fold kernel reach at the front, 2
   Fold kernel reach at the back, 2
   Total, 96

The CD filter and the equalizer are centred, so the corruption splits evenly between the ends. Of the 192 symbols of the inverse transform, rk_mimo discards 36 at the front and 36 at the back and keeps symbols 36 to 155. These correspond to interpolants 48 to 207 of the window, so the kept regions of consecutive blocks tile the interpolant stream with a constant delay of 48 interpolants. The combined response is tapered to zero over the excess band at bins ±128, and this taper is part of the CD coefficient table that you load.

Loop effect points
------------------

Every loop result measured on the block with tag ``t`` takes effect at the block with tag ``t + P``, where ``P`` is the loop's effect point below. The value is the same in both builds and is never earlier than the result can arrive in the full-width build.

.. csv-table::
   :header: Loop, Effect point P (blocks), Define

   Timing recovery NCO, 50, ``RK_EP_TR``
   Polarization tracker, 16, ``RK_EP_TRK``
   Frequency word into rk_cpr, 64, ``RK_EP_FREQ``
   Frequency word of a first detection into rk_cpr, 96, ``RK_EP_FREQ`` + 32
   Pilot slip correction, 32, ``RK_EP_SLIP``
   Frequency-domain weight update (swap tag after the snapshot), 120, ``RK_EP_UPD``
   Training-derived weights (swap tag after the training block), 576, ``RK_EP_HEST``
   Tracker row exchange after a crossed first detection, 32, ``RK_EP_EXCHANGE``

With the decision-directed error of ``doc/upd.rst`` the frequency-domain update moves to 168 blocks, because its error then waits for rk_cpr's block ahead of the slip delay line.

The polarization tracker and the frequency-domain weights share one degree of freedom, a common matrix that either stage can hold. To keep it from drifting, the tracker matrix leaks by a small factor every block (doc/mimo.rst gives it), so the slow frequency-domain update absorbs the static part and the tracker keeps the fast part. Under the 1 Mrad/s rotation of the targets the frequency-domain update cannot follow, and the tracker holds the turn of the channel. A weight swap does not reset the tracker, because at full width a swap comes every eight blocks, which is shorter than the tracker loop.

The tracker is specified as a second-order loop. A rate term is added to every update, so a rotation at constant speed leaves no steady lag. The leak of that loop pulls the tracker toward the nearest unitary matrix instead of identity, because a leak toward identity also pulls down the gain of a tracker that holds a turn, and over a long run under rotation the output gain then falls until the BER is lost. The turn is left to the tracker, and the rate must not cancel the leak, or any split of the matrix between the two stages would be at rest and would walk. In QPSK the rate therefore takes the leak together with the gradient, and in 16QAM it can only turn the matrix, so no fold of the tracker into the weights is needed. doc/mimo.rst gives both steps per mode, the phase margin at the 16-block delay, the steady error at 1 Mrad/s and what the rate does at a freeze, a loss of signal, a row exchange, a training-derived swap and a reset. The RTL, the transaction-level model and the floating-point model run the second-order loop, and the models keep the first-order loop as a study option.

Weights derived from the training must not inherit the tracker's rotation, because the blind error has a minimum at every multiple of 90 degrees and the sum of an old tracker rotation and new training weights can settle with X and Y exchanged. On the tag of a training-derived swap the tracker is therefore not folded into the weights, and the tracker updates measured on earlier blocks are discarded, including those still in the tracker pipeline. The weights of a training undo the channel as it stood at the training block, and the tracker has followed the polarization since then, so the tracker is preset to the turn it followed: its matrix four tags before the swap times the inverse of its matrix at the training block. The DP-QPSK rate is turned by the same inverse and the DP-16QAM rate is kept. The preset must be taken in the frame of the new weights, with the pairing and the phase difference of the blind outputs at the training, and the new weights must be turned by the timing phase that rk_tr reports between the training and the swap (doc/mimo.rst and doc/upd.rst give both, which the RTL does not build yet). Without a usable capture of the training matrix the tracker is set to identity. doc/mimo.rst gives the preset to the bit. rk_sync declares frame lock only when each output matches its own training sequence, so an exchange of polarizations can never reach frame lock. Note that outputs that exchange after lock keep it until ``SYNC_CFG.MISS_LIMIT`` trainings in a row are missed, three frames at the reset value.

Blind adaptation can still settle with X on the Y output and Y on the X output, because the blind error is the same for both solutions. rk_sync detects the training on the product of both outputs summed, which no mixing of the outputs changes, and at each detection it pairs the outputs with the sequences by correlating each output with both trainings. While it searches, a first detection whose crossed pairing is the larger (the training of Y on output X and of X on output Y) is taken as a crossed first detection, and rk_mimo exchanges the two rows of the tracker matrix at block ``t + 32``, where ``t`` is the tag of that block. The confirming training one frame later then arrives on the right outputs, and lock follows by the normal rules. The exchange acts on block tags like every loop above:

* The tracker accumulator and every stored tracker update trade rows (``xx`` with ``yx`` and ``xy`` with ``yy``) before the update due at that block is added, and the rate of the second-order loop follows the same exchange of outputs (doc/mimo.rst). Updates of earlier blocks that are still in the tracker pipeline take the new row order as well, so the 16 blocks after the exchange see exactly the outputs of the old matrix, exchanged.
* A frozen block is exchanged too, and the matrix is held in its new order.
* A training-derived swap on the same block presets the tracker or sets it to identity, and cancels the exchange, because weights from the training already put each polarization on its own output.
* The frequency-domain weights are not changed.

rk_sync reports the crossed first detection on its detection port like any first detection, so the H path can start on it, and it is confirmed, replaced or dropped one frame later as usual. A crossed result replaces an unconfirmed first detection as a matched one does, with its own exchange request. The crossed result of a later block is not taken until the result of block ``t + 32`` arrives, so a second request cannot overtake an exchange that has not been applied. No counter counts the exchange.

Adaptation error
----------------

``UPD_CFG.ERR_MODE`` selects the update error: constant-modulus (0, the reset value), radius-directed (1) or decision-directed (2), with the codes 3 to 7 acting as 0. A snapshot whose block holds confirmed frame lock (``frame_conf``, which rk_cpr carries on its output stream beside ``frame_lock``), as rk_sync presents it with beat 0 of the block, waits for rk_cpr's block of the same tag ahead of the slip delay line and takes effect 168 blocks after the snapshot. Its training and pilot symbols take the error from the known symbol in every mode, and its other symbols take the decision-directed error in mode 2 under the update lock ``U(s)`` below and the blind error of the mode otherwise. A snapshot without confirmed frame lock takes the blind error at the tracker output and takes effect 120 blocks after the snapshot. A snapshot without confirmed frame lock that comes within 48 blocks after a snapshot with confirmed frame lock is not taken, so no update of one route lands before the last update of the other. ``doc/upd.rst`` gives the errors, both effect points and the outcome for updates in flight.

The reset value is the constant-modulus error, because no mode does better in the loss budget at the register default step. With the second-order tracker the decision-directed error gains 0.05 dB in DP-QPSK and nothing in DP-16QAM, and with the longer loop of the carrier route (168 blocks) it loses 0.02 to 0.05 dB in DP-16QAM (``make upd-study``). All rules act on block tags, so both builds switch on the same snapshot. The RTL, the bit-exact model and the floating-point model (``"route"``) build this rule (``doc/upd.rst``).

rk_upd judges its update lock on rk_cpr's stream ahead of the slip delay line, over windows of 64 tags (tags ``64 w`` to ``64 w + 63``). A window is locked when all three conditions hold:

* every block of the window holds confirmed frame lock
* each polarization has at most 8 pilot bit errors in the window, counted as for ``LIVE.CPR_LOCK`` (``doc/ctl.rst``)
* the decision error power ``sum |c - r|^2`` over both polarizations and every symbol of the window is below ``N E / G``, with ``N`` the number of symbols, ``E`` the symbol energy (654368 for QPSK and 655360 for 16QAM) and ``G`` = 2 for QPSK and 8 for 16QAM

The first two conditions are the CPR lock, taken 28 blocks earlier than rk_ctl's. The third is the equalizer lock judged against rk_cpr's decisions. It does not release mixed DP-16QAM outputs, whose decision error stays small (``doc/upd.rst``), and the pilot count is then what releases the lock. The update lock ``U(s)`` of snapshot ``s`` is the result of the window that holds tag ``s - 80``, which is the last window that ended 17 or more blocks before block ``s``, and 0 after a reset. The 17 blocks cover the latency of the sum over a window at full width, where a block arrives every cycle. In mode 2 the update therefore switches to the decision-directed error at the first snapshot 17 or more blocks after a locked window and back at the first snapshot 17 or more blocks after a window that is not. The window results are formed in every mode, because the H path also reads them (see the acquisition budget).

Events on block tags
--------------------

Loss of signal and the restart after an elastic overflow reach the units on block tags, so both builds apply them to the same blocks and the model can follow them.

rk_ingest decides loss of signal once per input group (``doc/ingest.rst``). Output group ``h`` carries on ``m_los`` the status decided on group ``h - 2``, which is the newest decision that has been made in both builds when the group leaves. rk_tr stores that flag with every beat it writes and flags block ``m`` when the group that holds the block's first base sample (input sample ``160*m + S[m]``) is flagged. The restart flag marks block ``r``, the first block after an overflow. rk_rx keeps both flags of the last 64 blocks by tag, and each unit reads the flags of the block it is working on. The fixed constant between the flagged block and the block that a unit acts on is 0 for every unit.

The ring must be deeper than the distance in blocks between its write and its latest read, which is 51 blocks at full width. The bound checker ``rk_rx_chk`` asserts that every read made while the reading stream is valid (``cdc_valid``, ``trk_in_valid`` or ``eq_valid``) finds the entry written by its own block, and at the end of a run it prints the largest distance that it saw.

.. csv-table::
   :header: Unit, Block it acts on, On a block with the loss-of-signal flag, On a block with the restart flag

   rk_tr loop, CD spectrum of block ``t`` (``hold``), "No update, and ``delta`` keeps its value. On the first block after a run a tracking loop resumes, and any other state restarts acquisition from the held integrator (``doc/tr.rst``).", "None, the restart is taken at the overflow (``doc/tr.rst``)"
   rk_mimo tracker, Tracker input of block ``t``, Matrix held, None
   rk_upd, Beat 0 of block ``t`` on ``cd_*``, "No snapshot, the update whose write opens here is dropped, no ``swap_req`` (``doc/upd.rst``)", None
   rk_sync, Search result and reference symbol of block ``t``, "Search ends, an unconfirmed lock is withdrawn with ``det_drop``, and any lock falls at block ``t + 24`` and is counted in ``CNT_FRAME_LOSS``. The block adds nothing to the fine frequency sum, so the frame that holds it gives no fine word (``doc/sync.rst``)", The same as loss of signal

When the signal returns the flag clears with the first group decided after it, and every unit resumes on the first block without the flag. A timing loop that was tracking resumes on that block with its held integrator, adaptation resumes at once and the frame search runs on every block from then on. Because the timing phase stays under control, the training keeps its place in the block and the equalizer does not have to follow a drift. A timing loop that had not reached Track starts its acquisition 50 blocks later, with ``delta`` at the held integrator.

``STATUS.LOS``, ``LIVE.LOS``, ``CNT_LOS``, ``st_los`` and ``LIVE.FREEZE`` follow the group decision itself.

Firmware freeze and weight swap
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A ``CTRL`` write that changes ``CTRL.UPD_FREEZE`` is a freeze request. rk_ctl gives it a tag by the rule for ``COMMIT`` (the next ``tr`` tag, shared with any other request in the same cycle) and reports the tag in ``CMD_TAG.FREEZE``. The written value applies to the block with that tag and to every later block, until a later freeze request takes effect. rk_rx stores this firmware freeze with the loss-of-signal flag of each block, and rk_mimo and rk_upd treat a block as frozen when either flag is set. Both builds therefore stop and resume adaptation on the same blocks, and a freeze written during the datapath reset applies from block 0. The exception is a freeze request performed in the cycle of a swap request of rk_upd. The swap then takes the ``tr`` tag of the freeze (``doc/ctl.rst``, "Tag allocation"), which lies further ahead than its own block by a number of blocks that depends on the build. While that swap is pending the writes of the next update wait, so that update can be dropped, as it is at full width.

A firmware weight swap (``CMD.MIMO_SWAP``) is performed only while ``CTRL.UPD_FREEZE`` is 1 and the firmware freeze applies to the block on ``cdc_*`` and to the 7 blocks before it (``LIVE.UPD_FROZEN``). Otherwise the ``CMD`` write returns SLVERR and none of its bits take effect. An update of rk_upd whose write window opened before the first frozen block has by then finished its writes and made its swap request, or has been dropped, and no window opens on a frozen block. A firmware swap therefore never meets an update in flight, and the swap acts on its tag alone in both builds. Swap requests of rk_upd are not affected by this rule.

A ``W_DATA`` write is performed by the same rule. It needs ``LIVE.UPD_FROZEN`` = 1 and no pending weight swap, so you must wait for ``LIVE.UPD_FROZEN`` after setting the freeze. By then every update of rk_upd that could write the shadow bank has finished or been dropped, and the permission follows the count of frozen blocks on ``cdc_*``, which is the same in both builds. A loss of signal alone does not permit ``W_DATA`` writes.

Detection reports on tags
^^^^^^^^^^^^^^^^^^^^^^^^^

The H path of rk_upd takes or refuses a detection report by the firmware freeze of the reported training block, the block with tag ``r`` = ``det_tag``. A training whose block ``r`` is frozen is refused in both builds, whatever the freeze of the blocks in flight at the report. rk_rx keeps the firmware freeze of the last 128 blocks by tag for this lookup (``u_report_flags``), because at full width a report comes about 72 blocks after block ``r`` passed ``tr_*``, beyond the 64 blocks of the flag ring. The bound checker ``rk_rx_chk`` asserts that every report finds the entry of its own block and prints the largest distance that it saw. The loss-of-signal flag does not refuse a report, because the detected block itself is never flagged.

A drop report (``det_drop``) frees the H path in its own cycle (``doc/upd.rst``). The drop and the next report come from rk_sync's results in block order, so the next report is taken in both builds.

Acquisition budget
------------------

Acquisition is counted from the write that sets ``CTRL.DP_EN`` with the CD coefficients loaded and committed, for the worst training position, at the status port of the full-width build. The target is four frames (512 blocks). The loop steps are bound to block tags, so they take the same block counts in both builds. A block reaches the rk_sync input 74 blocks after it leaves the ADC at full width (rk_ingest 9, rk_tr 12, rk_cdc 22 and rk_mimo 31 cycles), where the reduced build adds about 10, so a reduced-build test must add the full-width figure back before it compares with the target. The table counts the block at the ADC whose effect a step waits for, and the last rows add the pipeline to the status port.

Frame lock is declared at the first detection (``doc/sync.rst``), and the frame search runs from the effect point of the timing preset. The worst training position has its last block one block before that point, so the search first finds the next training, one frame later.

.. csv-table::
   :header: Step, "Blocks, reset settings", "Ends by block, reset settings", "Ends by block, ``ACQ_LOG2`` = 7"

   "Feed-forward timing estimate (2^ACQ_LOG2 blocks) and its effect point, where the search starts", 32 + 50, 82, 178
   "Worst training position, training block ``r``, whose training ends in the block after one that ended just before the search started", 125, 207, 303
   "Last training block ``r + 2`` searched, first detection", 2, 209, 305
   "Lock applied to the frame outputs (block ``t + 24``), which covers rk_sync's report latency of 15 cycles", 24, 233, 329
   Pipeline from the ADC to the rk_sync input, 74, 307, 403
   "Status register of rk_ctl (``st_frame_lock``, one cycle)", 1, 308, 404

Frame lock therefore comes by block 308 at the status port with the reset settings and by block 404 with the settings of the impaired channel, 204 and 108 blocks inside the target, in both modes. The search finds the training at any mixing of the two outputs, so the first training after the preset is detected even when the blind equalizer has not yet separated the polarizations. The confirmation follows one frame later, and ``frame_conf`` reaches the frame outputs by block 361 + 74 = 435 (531 with ``ACQ_LOG2`` = 7). Only the functions that need a trusted frame position wait for it (``doc/sync.rst``). A first training that the search misses puts frame lock one frame later, at block 436, and at block 532 with ``ACQ_LOG2`` = 7, which misses the target by 20 blocks. A false detection sets frame lock at its own position until the real training replaces it, and a training that moves by more than one symbol before its confirmation drops the lock after a frame. A repeated timing preset restarts the search, so a case whose preset misses locks only after the repeat (``doc/tr.rst``).

In DP-QPSK equalizer lock is declared by rk_mimo from the tracker output error over the last 16 blocks (``doc/mimo.rst``), so it does not wait for rk_cpr. In DP-16QAM it is judged by rk_ctl's monitor on rk_cpr's output, from the spread of the output power about the Godard radius over windows of 32 tags (``doc/ctl.rst``), because the ring distance of rk_mimo does not see an output at the wrong gain or mixed. The power needs no carrier phase, so the lock does not wait for rk_cpr's frequency word or for frame lock. The status port, ``LIVE.EQ_LOCK``, ``STATUS.EQ_LOCK`` and ``CNT_EQ_LOSS`` take the lock of the mode of the last block that has passed the monitor, and no unit of the datapath takes the lock of the status. The H path of rk_upd reads rk_mimo's own lock of every block in both modes (see below). rk_mimo's lock is taken from DP-QPSK blocks only, so after a change to DP-16QAM the status holds rk_mimo's lock of the last DP-QPSK block until the first DP-16QAM block has passed the monitor, in both builds (``doc/ctl.rst``). At full width the DP-16QAM lock of a window reaches the status port 86 blocks after the last block of the window leaves rk_mimo (68 through rk_cpr and 18 cycles in the monitor), and a window starts only at a tag that is a multiple of 32.

Without ``UPD_CFG.HEST_EN`` the weights converge by blind adaptation while the frames pass, and the budget holds no bound for it. In ``acq_16qam_1`` (``make top-acq_16qam_1``) DP-16QAM equalizer lock comes at 235.6 blocks in the reduced build and 367.6 with the full-width latency, after frame lock (239.7 and 313.7 blocks), and in ``acq_qpsk_1`` DP-QPSK equalizer lock comes at 131.8 blocks and frame lock at 313.7 blocks with the full-width latency. Both cases run the settings of the impaired channel and place the training at block 204. With ``HEST_EN`` set, the steps after the first detection run as follows at the reset settings. The two window rows give the DP-16QAM lock, and DP-QPSK takes a window of 16 blocks without the wait and without rk_cpr, so it ends by block 889.

.. csv-table::
   :header: Step, Blocks, Ends by block

   "First detection of training block ``r`` (above)", , 209
   "Detection report and coarse peak at rk_upd, at most ``r + 102`` (``doc/upd.rst``)", 100, 309
   "Estimate, inversion and combination, shadow writes and swap at ``r + 576`` (``RK_EP_HEST``)", 474, 783
   "First tracker correction after the swap (``RK_EP_TRK``), with the tracker preset", 16, 799
   "Wait for the next window of 32 tags, at most", 31, 830
   Equalizer lock window, 32, 862
   "rk_cpr and the monitor at full width (68 + 18)", 86, 948
   Pipeline from the ADC to the rk_mimo output, 74, 1022

DP-16QAM equalizer lock from the training-derived weights therefore comes no earlier than block 1022 at the status port, 510 blocks after the target, and later if the tracker needs more than one correction to settle after the swap. The training-derived weights are therefore not part of the acquisition budget. Equalizer lock comes from blind convergence, by 131.8 blocks in DP-QPSK and 367.6 blocks in DP-16QAM with the full-width latency in the acquisition cases, and a later training-derived swap can replace only blind weights that have not shown lock by block ``r + 520``.

A swap that replaces converged blind weights must not leave the link worse than it was and must never lose a lock on a clean line. The training-derived weights are worse than converged blind weights in every measured case. An estimate is therefore refused at the first block up to its write block ``r + 568`` at which an update lock window has locked since the reset of rk_upd, read at every block ``t`` from the window that holds tag ``t - 160``, or at which rk_mimo's equalizer lock read 48 tags back held after a block from ``r + 16`` on. The estimate then ends without a swap, the blind weights stay in use and no further training is taken until frame lock falls (``doc/upd.rst``). A training-derived swap also needs the link as it was at its training, so an estimate is dropped when the confirmed frame lock of a block from ``r + 176`` to ``r + 520`` is clear, and the search then starts again at block ``r + 575``. A training-derived swap is taken only on a link that has held confirmed frame lock from block ``r + 176`` to ``r + 520`` and whose blind equalizer has locked neither in an update lock window since the reset nor by rk_mimo's lock in blocks ``r + 16`` to ``r + 520``. An equalizer lock or a fall of the confirmed lock in blocks ``r + 521`` to ``r + 575`` is not seen, so a swap can still replace weights that converge there (``doc/upd.rst``, "Limits of the rule").

The top-level acquisition cases print the blocks to frame lock and to equalizer lock of their own training position. A reduced-build case adds the full-width pipeline of 74 blocks, and in DP-16QAM 58 more for rk_cpr's pipeline of 39 cycles and one beat and the 18 cycles of the monitor. The reduced build already holds the delay line of rk_cpr (28 blocks), and its own share of the pipelines stays in the count as margin.

The H path derives its taps from the training derotated by the word of the detection peak, and multiplies them by exp(+jωt), with ω that word and t the tap's lag, before it transforms them to H(k), because rk_mimo applies its weights ahead of rk_cpr's derotation. rk_sync measures the word over the detected training itself, from a delay line of 32 blocks addressed by tag, which covers its report latency plus the three training blocks at full width (``doc/sync.rst``). The H ring in rk_upd holds every consecutive block from the CD output for the worst full-width latency of rk_sync's detection report plus three blocks, addressed by tag (``doc/upd.rst`` gives the storage budget). If rk_sync finds no confirming detection within one symbol of the same position one frame after the first, or a loss of signal, an elastic restart or a repeated timing preset comes first, the estimate is dropped before its weights are written (``det_drop``), frame lock falls and the search starts again.

Settings for the impaired channel
---------------------------------

The reset values suit a clean channel. Under the conditions of the targets (80 samples of dispersion, 200 kHz combined linewidth, a 2 GHz carrier offset, 1 Mrad/s polarization rotation and the Es/N0 at which the pre-FEC BER is 1e-2), and whenever the carrier offset can reach ±4 GHz, you must load a CD table without the matched filter and write three fields before you set ``CTRL.DP_EN``.

.. csv-table::
   :header: Field, Reset value, Value under the targets, Modulation

   ``TR_CFG.ACQ_LOG2``, 5, 7, both
   ``UPD_CFG.TRK_SHIFT``, 6, 5, DP-QPSK
   ``UPD_CFG.TRK_SHIFT``, 6, 3, DP-16QAM
   ``UPD_CFG.EQ_LOCK_THRESH``, 0x1800, 0x2000, DP-QPSK

The CD table then holds the dispersion and the excess-band taper only, and the equalizer forms the matched filter by adaptation. The Godard sum pairs each bin near the lower band edge with the bin one symbol rate higher, so it needs both band edges of the signal. A carrier offset moves the spectrum against the bins, and a matched filter placed at the bins removes the band edge that has moved outward. Near 4 GHz the Godard sum is then mostly noise, the timing preset lands well away from the line, and the loop holds the wrong rate, so frame lock is never reached. Without the matched filter the Godard sum keeps both band edges at every offset within ±4 GHz. The equalizer then takes longer to converge, and you should keep the matched filter in the table for a clean channel, because with the reset ``ACQ_LOG2`` the wider noise band into the Godard sum puts the timing preset of DP-QPSK at an Es/N0 of 9 dB outside the pull-in range of the loop.

The timing preset needs the longer average because the Godard sum carries more noise under these conditions than on a clean channel. At the QPSK reference Es/N0 a preset averaged over 32 blocks can land further from the line than the narrow-gear PI loop pulls in. The timing phase then drifts by about a symbol every few hundred blocks, the training moves within the block from one frame to the next, and no confirming detection ever matches. With 128 blocks the first row of the acquisition budget becomes 128 + 50 = 178 blocks, and every later row moves 96 blocks later.

The tracker gain of DP-QPSK at the default shift is too low to follow 1 Mrad/s at the reference Es/N0. The error power then grows with the rotation until frame lock is lost. Shift 5 doubles the gain and stays within the stability limit in ``doc/mimo.rst``. The 16QAM tracker turns the matrix without changing its gain, so it can take the larger step of shift 3 (``doc/mimo.rst``, choosing the step).

The second-order loop keeps these shifts. Its rate step is 2^-8 of the proportional step in both modes, which leaves a phase margin of 60 to 61 degrees in DP-QPSK and 27 to 42 degrees in DP-16QAM at the 16-block delay (doc/mimo.rst).

At the QPSK reference Es/N0 the blind error power of a converged equalizer lies above the reset threshold of 0x1800, so equalizer lock would not be declared. With 0x2000 the lock is declared below a block power of 8192 and released at 16384.

The same settings hold for the BER points of ``make ber``, and the top-level acquisition cases write them.

Matched filter at the measured offset
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Once frame lock holds, the carrier offset is known, and you can move the matched filter into the CD table without stopping traffic. The equalizer then no longer has to form the matched filter by blind adaptation, which is the largest term of the loss budget (``doc/budget.rst``). The procedure is:

1. Poll ``LIVE.FRAME_LOCK`` until it is set, wait 75 cycles, then read ``FREQ.WORD`` once. Frame lock is declared at the first detection, and at full width the coarse word of that detection can reach ``FREQ`` that long after the frame decision (52 cycles to its peak and 23 to the word, ``doc/sync.rst``), so a read at once can return 0.
2. Compute the new table as the table that you loaded at bring-up times the root-raised-cosine amplitude of the line (roll-off 0.1, unity in the passband) centred on the offset ``FREQ.WORD`` x 2^-23 cycles per symbol. Bin ``k`` of the 256-point table lies at ``k`` x 4/3 / 256 cycles per symbol, with ``k`` taken from -128 to 127. Round every component half up to 14 bits and saturate it.
3. Write the 256 coefficients through ``CD_ADDR`` and ``CD_DATA`` into the inactive bank.
4. Write ``CMD.CD_SWAP``. The table applies from the block of the tag that ``CMD_TAG`` returns.

The weights, the tracker and the timing loop run on through the swap, and no reset is needed. The first word after frame lock is the coarse word of the first detection, which is close enough, so you do not need to wait for the fine word of a later frame. At reduced width the 256 writes and the lead of the tag over the LLR output take about 147 blocks from the read, so the swap of the BER points lands at block 477, 35 blocks before their count starts. At full width a block lasts one cycle, and the swap comes thousands of blocks after the read.

If the carrier offset can move later, for example after a loss of signal and a relock to another laser, you must load the table of the bring-up again before the reacquisition, because the moved filter removes a band edge of a spectrum at another offset and the timing preset can then fail. That case has not been run.

Target measurements
-------------------

The targets are measured on the reduced build with fixed seeds and with the settings of the impaired channel above. Every case below compares every LLR with the bit-exact model.

Polarization on each output
^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every top-level case that measures acquisition also checks that each output carries its own polarization. The decided bits of each output (the LLR signs) are compared with the payload bits of both sent polarizations, block by block, from the first frame start of the output to the end of the run. Only blocks with at least 30 payload symbols in that span are judged. In a case that freezes adaptation for a weight read, the blocks from the freeze on are left out, because the channel keeps turning while the weights are held.

Each block is read at the quarter turn that fits the sent polarization best. Its decided symbols are turned by 0, 1, 2 and 3 quarter turns and mapped back to bits with the mapping of the channel generator (the whole 16QAM symbol turns in DP-16QAM), and the turn with the fewest bit errors is counted. A carrier that returns a quarter or half turn off therefore does not count, while an output that carries the other polarization still reads about 0.46 in DP-QPSK and 0.48 in DP-16QAM, because the best of four turns of an unrelated block lies only a little below one half. The frame alignment is the frame of the channel that gives the lowest sum, over both outputs, of the smaller of the two figures, so the alignment favours neither polarization.

An output passes when its BER against its own polarization is below 0.25 and below its BER against the other polarization. The check prints both figures for each output. A case whose locks are only printed prints this check without judging it.

Quarter turns under frame lock
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Because each block above is read at its best quarter turn, an output that leaves with a wrong quarter turn passes that check. The pilots correct the quarter turn only under confirmed frame lock (doc/cpr.rst), so every top-level case also judges the quarter turn of the blocks under confirmed frame lock against the sent symbols:

* A stretch of frame lock is judged from 28 blocks (the slip delay line of rk_cpr) after the later of its first block and the block where the first confirming detection that belongs to it reaches the frame outputs (32 blocks after the detection, 24 and margin), up to the block where frame lock falls. Blocks flagged for loss of signal, blocks demapped in another mode than the one sent, blocks with fewer than 30 payload symbols and blocks after the freeze of a weight read are left out.
* The quarter turn of a block is the one of 0 to 3 that brings the signs of its decided symbols closest to the sent symbols.
* Each output may leave at most two blocks with a wrong quarter turn for every slip that the model counts on that output, from the slip decisions inside a judged stretch and up to 16 blocks after its end. This is the damage bound of doc/cpr.rst: a step damages at most two blocks and is counted once.

Blocks before confirmed frame lock and between a loss of frame lock and the relock can leave at any quarter turn. The cases that ask for it also print every frame-locked block with a wrong quarter turn (``quadrant`` in ``dv/top/gen.py``).

BER points and penalties
^^^^^^^^^^^^^^^^^^^^^^^^

``make ber`` measures four curves, DP-QPSK and DP-16QAM with and without the 1 Mrad/s rotation, each at four points above the Es/N0 where the closed form gives a pre-FEC BER of 1e-2 (7.33 dB for DP-QPSK and 13.90 dB for DP-16QAM). Dispersion, linewidth and carrier offset are those of the targets on every curve, and every point runs on seed 31. A receiver never beats the closed form, so a point below that Es/N0 cannot bracket the crossing, and the points reach 1.5 dB above it.

.. csv-table::
   :header: Point, Es/N0 above the closed form, Blocks (DP-QPSK), Blocks (DP-16QAM)

   ``b``, 0.0 dB, "1,664", "1,152"
   ``c``, 0.5 dB, "2,048", "1,280"
   ``d``, 1.0 dB, "2,816", "1,664"
   ``e``, 1.5 dB, "4,224", "2,176"

The cases are named ``ber_MOD_POINT`` with the rotation and ``ber_MOD_static_POINT`` without it. Every point runs the matched-filter swap above as firmware would. The plan takes the read block and ``FREQ.WORD`` from the bit-exact model, the testbench reads ``FREQ`` over AXI after frame lock and fails when the word differs from the plan, then writes the moved table and requests the swap, and the model is run with the swap on the tag that the hardware gave. The swap must land before block 512, or the case fails. The floating-point model reads its own frequency word at its first block with frame lock and swaps on the same tag. Bit errors are counted on the payload of the output blocks from block 512 (four frames after the datapath starts) to the end of the run, aligned on the first frame start, which must come before block 512. A zero LLR counts as half an error, and slips count. The run of each point is long enough for about 5,000 errors at the closed form. A point is used only when its run passed, which takes every LLR equal to the model, both locks reached before block 512, where the count starts (the acquisition target is judged by the acquisition cases), and each polarization on its own output, and a point with fewer than 5,000 errors, in the hardware or in the floating-point model, fails the measurement. The floating-point model runs on the same ADC codes and is counted over the same blocks.

The Es/N0 of each curve at BER 1e-2 is read between the two adjacent points that bracket 1e-2, with log10 BER linear in dB. On the closed form this reading is within 0.01 dB of the true crossing, and 5,000 errors hold a point to about ±0.03 dB. The figures are then:

* the loss against theory, the crossing of the rotating hardware curve minus the Es/N0 of the closed form
* the loss against the floating-point model, the crossing of the rotating hardware curve minus that of the floating-point model
* the tracking penalty, the crossing of the rotating hardware curve minus that of the static one

A curve that stays above 1e-2 at its last point is more than 1.5 dB from theory. Its crossing is not measured, and every figure that needs it fails. The points run for different lengths, so a curve means little for a design that does not hold its BER over a long run (below).

The cases of ``make ber`` run side by side, ``JOBS`` at a time, on one top-level build, and ``dv/top/ber.py`` then runs the floating-point model of every point. With ``JOBS=2`` the target took 27 minutes and 35 CPU-minutes after the build.

Long runs
^^^^^^^^^

``slip_qpsk`` and ``slip_16qam`` run the point ``b`` of the rotating curve on seed 32, four times as long (6,656 and 4,608 blocks). Their reference BER is counted over the span of the BER point, from block 512 to block 1,663 (DP-QPSK) or 1,151 (DP-16QAM). Every window of 256 blocks from block 512 on must keep its BER within twice the reference, or the case fails. For every window the check prints the BER, the blocks with frame lock and equalizer lock (from the unit streams of the testbench), the blocks with CPR lock (from the model's monitor, because these cases do not read rk_ctl), the slips flagged by rk_cpr and the tracker matrix of the last block as its two singular values and its turn. The slip rate is counted from the first CPR lock of the model to the end of the run.

Equalizer response
^^^^^^^^^^^^^^^^^^

The response of the equalizer is judged end to end, from the transmitted symbols to the corrected symbols at rk_cpr's output, because the weights adapt to the timing phase that rk_tr holds and only the sum of the two reaches the demapper. A symbol-spaced 2 x 2 response over the lags -16 to +16 is fitted by least squares over 512 blocks. Its intersymbol interference is the power of every lag but the strongest one, summed over the four entries, against the power of the strongest lag, and it must be below -25 dB. The power that the noise leaves on the fitted taps is estimated from the residual of the fit and removed, so the figure does not grow with the number of lags. The common delay and the 2 x 2 matrix of the strongest lag are free, and each block and output is turned by the quarter turn that brings it to the first block of the fit, so a carrier slip does not count.

``resp_2g`` and ``resp_4g`` freeze adaptation at block 768 to read the weights through ``W_DATA``, and the fit starts 192 blocks later, after the last update measured before the freeze has swapped in. The check also prints the response of the weights against the channel at the time origin of the channel generator. That figure is not judged, because it leaves out the timing phase of rk_tr, which turns the two bins of a fold pair against each other.
