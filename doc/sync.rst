Frame search and frequency estimation (rk_sync)
===============================================

rk_sync watches the tracker output of rk_mimo, finds the training sequence of every frame by differential correlation, keeps frame lock and measures the carrier frequency offset. It drives the frame position used by rk_cpr, rk_upd and rk_demap, the detection report used by rk_upd and the frequency word used by rk_cpr and rk_upd. It never changes the symbol stream.

Frame lock is declared at the first detection, and the training one frame later confirms it. Two flags carry the result. ``frame_lock`` is set from the block of the first detection on, and it is what rk_cpr's derotation, the known-symbol mask and rk_demap's frame sideband use. ``frame_conf`` is set from the block of the confirmation on, and everything that must trust the frame position waits for it: the fine frequency of rk_sync, the pilot slip decisions of rk_cpr, the pilot error count and the CPR lock of rk_ctl's monitor, and the known-symbol error of rk_upd's carrier route (``doc/upd.rst``), whose route choice keys on ``frame_conf`` as rk_cpr passes it on its output stream.

The search works on the signs of differential products only, so a detection does not depend on the level of the equalizer output. The phase that the signs discard is measured again at full precision over the training of a first detection, for the H path and for the coarse word that rk_cpr uses until the confirmation, and at the position where the confirming detection is expected, for the coarse word of the confirmation.

Symbols are numbered in stream order. Symbol ``i`` of the block with tag ``t`` sits at position ``120 t + i`` of the stream, and beat ``b`` of the block carries ``i = b*SY`` to ``(b+1)*SY - 1``. Every rule below is stated on this numbering, so the results do not depend on the build. All rounding is round half up (add half an LSB, shift arithmetically), and ``sat(v, W)`` clamps to a signed ``W``-bit word.

Differential signs
------------------

Each input symbol ``s`` of both outputs (X and Y) is reduced to a 5-bit signed value per dimension, which covers the whole 12-bit input range without clipping:

``a = sat(round(s / 2^7), 5)`` (range −16 to 15)

The differential product of position ``m`` multiplies by the conjugate of the previous position:

``p_re = a_re[m] a_re[m-1] + a_im[m] a_im[m-1]``, ``p_im = a_im[m] a_re[m-1] - a_re[m] a_im[m-1]``

The search takes the sum of the products of both outputs, ``p_X + p_Y``, which is ``o(m-1)^H o(m)`` of the output pair ``o = (X, Y)`` and therefore does not change under any unitary mixing of the two outputs. The pairing of the outputs takes the product of each output alone. Only the signs of the parts are kept:

``q[m] = sgn(v_re) + j sgn(v_im)``, where ``v`` is ``p_X + p_Y``, ``p_X`` or ``p_Y`` and ``sgn(v)`` is −1 for ``v < 0`` and +1 otherwise

The previous position of the first symbol of a beat is the last symbol of the previous beat. After reset the reduced symbol before the first one is taken as 0, and every ``q`` before the first symbol is taken as ``1 + j``.

Correlation
-----------

Let ``T_X[n]`` and ``T_Y[n]`` (``n`` = 0 to 239) be the training symbols of ``rtl/rk_frame_tab.vh`` as ±1 per dimension. The differential training symbol ``D[n] = T[n] conj(T[n-1]) / 2`` for ``n`` = 1 to 239 is one of 1, j, −1, −j. For every stream position ``e`` the correlation of a sign stream ``q`` against sequence ``k`` (X or Y) is

``C_k(e) = sum over n = 1..239 of q[e - 239 + n] conj(D_k[n])``

so ``e`` is the position of the last training symbol when the training starts at ``e - 239``. Every term is ±1 per dimension, so each part of ``C`` is ``239 - 2N``, with ``N`` the number of negative terms. The RTL counts ``N`` for the real and the imaginary part in a pipelined bit-count tree, and the multiplication by ``conj(D)`` becomes a choice between the two sign flags and an inversion.

The detection metric correlates the summed signs against both sequences, which is the correlation against ``D_X + D_Y``:

``S = C_X(e) + C_Y(e)`` on the signs of ``p_X + p_Y``, and ``M = max(|S_re|, |S_im|)`` (0 to 478)

Without noise the training gives ``M`` near 1.5 times 239 at every offset and every mixing. The quarter of the terms where ``D_X = -D_Y`` adds nothing, the half where they differ by a quarter turn adds 2 to one part, and the quarter where they are equal adds 2 to one part and ±2 to the other. The larger part rather than the sum of both is used, because it does not depend on the frequency offset.

The pairing metrics correlate each output's own signs against each sequence, ``M_ok = max(|C_ok_re|, |C_ok_im|)`` (0 to 239) for output ``o`` and sequence ``k``. The four correlations are XX, YY (matched) and XY, YX (crossed).

Detection
---------

Position ``e`` is a detection when ``4 M >= cfg_thresh``, with ``cfg_thresh`` unsigned. The reset value 0x300 puts the threshold at ``M`` = 192, about 0.8 of the 239 terms. A detection is crossed when ``M_XY + M_YX > M_XX + M_YY``, otherwise it is matched. When output X carries the Y training, the crossed sum is the large one. With the outputs mixed by 45 degrees both sums are about equal, and either pairing is right.

A false detection needs random data to reach ``M`` = 192. For independent random signs each part of ``S`` has a standard deviation of 21.6, and the joint distribution of both parts is computed exactly over the 239 terms of ``D_X + D_Y``. A miss needs the training to fall below 192. The training figures come from 500 trials per row with the model on the training alone, at the reference Es/N0 of each mode, the nominal level, a random offset within ±4 GHz and the outputs mixed as stated. No trial missed, and the detection probability given is that of a Gaussian tail at the stated distance. You get the figures with ``python3 dv/unit/sync/probability.py``.

.. csv-table::
   :header: Case, Figure

   False detection per position of random data, 1.0e-19
   False detection per frame of random data (15360 positions), at most 1.6e-15
   "DP-QPSK, Es/N0 = 7.33 dB, unmixed", "mean 321, 1st percentile 298, threshold 13.1 deviations below the mean"
   "DP-QPSK, Es/N0 = 7.33 dB, mixed by 45 degrees", "mean 321, 1st percentile 296, threshold 11.7 deviations below the mean"
   "DP-QPSK, Es/N0 = 7.33 dB, random mixing", "mean 321, 1st percentile 294, threshold 11.3 deviations below the mean"
   "DP-16QAM, Es/N0 = 13.90 dB, mixed by 45 degrees", "mean 352, 1st percentile 344, threshold 57 deviations below the mean"

The detection probability of a training is therefore above 1 − 1e-27 in both modes at any mixing. Equalizer error is not included, and it lowers ``M`` while the weights converge. A false detection in SEARCH or CONFIRM is reported as a first detection and sets frame lock at its own position. The next real training replaces it and moves the frame position, so confirmed lock is not delayed, but the H path drops the estimate that the false detection started and the blocks in between carry a wrong frame position without ``frame_conf``. A false detection that reads crossed also requests a row exchange. The real training then reads crossed as well and requests the exchange back, and it is confirmed one frame later as usual. Only a real training that comes within 32 blocks after a crossed false detection, before its exchange block, or within 23 blocks after two frame decisions (see Frame lock), is not taken, and lock then comes one frame later. In LOCK a false detection is ignored.

Every block gives one search result. When several positions of one block are detections, the one with the lowest symbol index ``i`` wins, and the result is crossed or matched as that position is. The block with tag ``t`` and winning index ``i`` places the training start at

* ``sym = i + 1`` and ``ref_tag = t - 2`` for ``i`` from 0 to 118
* ``sym = 0`` and ``ref_tag = t - 1`` for ``i`` = 119

Frame lock
----------

The lock state machine takes one search result per block in tag order. It keeps the expected tag ``x_tag`` and the expected index ``x_idx``. In CONFIRM frame lock is held but not confirmed, and in LOCK it is confirmed. Every lock change is a frame decision that is applied 24 blocks later (see Frame position outputs).

A result is near the expected position when it is a matched detection at most one symbol from index ``x_idx`` of block ``x_tag`` in stream order: index ``x_idx - 1``, ``x_idx`` or ``x_idx + 1`` of block ``x_tag``, index 119 of block ``x_tag - 1`` when ``x_idx`` is 0, or index 0 of block ``x_tag + 1`` when ``x_idx`` is 119. The last block that can hold a near result, ``x_end``, is ``x_tag + 1`` when ``x_idx`` is 119 and ``x_tag`` otherwise. A result matches in LOCK when it is a matched detection at index ``x_idx`` in block ``x_tag``.

.. csv-table::
   :header: State, Result, Action, Next state

   SEARCH, "first detection at index ``i`` in block ``t``", "first detection reported, frame lock decided at this position and ``x_tag = t + 128`` and ``x_idx = i``", CONFIRM
   CONFIRM, near result at index ``i`` in block ``t``, "confirming detection reported, confirmed lock decided at this position (``frame_event``), ``x_tag = t + 128`` and ``x_idx = i``, and the coarse estimate starts when the result is at ``x_idx`` in block ``x_tag``", LOCK
   CONFIRM, "any other first detection at index ``i`` in block ``t``", "``det_drop`` with a new first detection, frame lock decided at the new position and ``x_tag = t + 128`` and ``x_idx = i``", CONFIRM
   CONFIRM, "no near result and no first detection in block ``x_end``", "``det_drop`` and ``frame_loss_event``, and frame lock falls", SEARCH
   LOCK, match, confirming detection reported and ``frame_event`` and miss count cleared and ``x_tag = x_tag + 128``, LOCK
   LOCK, no match in block ``x_tag``, ``frame_miss_event`` and the miss count is incremented and ``x_tag = x_tag + 128``, LOCK
   LOCK, miss count reaches ``cfg_miss_limit``, "``frame_loss_event``, and frame lock falls", SEARCH

A first detection is a matched result, or a crossed result while no exchange is pending, in SEARCH or CONFIRM, that is not near and that comes when at most one frame decision was made on the 23 blocks before it. The last rule bounds the queue of decisions at three. A result that fails it counts as a block without a detection, which can only happen within 23 blocks after a lock that fell and a new detection, and then costs one frame. In LOCK, results other than the match are ignored and not reported. A limit of 0 behaves like 1.

The confirming training may lie one symbol away from the first, because the timing loop is still pulling in over that frame. The search starts at the effect point of the timing preset (see below). A preset within the pull-in range of the PI loop leaves a frequency error below about ``K/32`` = 256 units of ``delta`` in the wide gear as in the narrow one, because both share the proportional gain that sets that range (``doc/tr.rst``), which moves the interpolants by at most 256 × 20480 / 2^24 = 0.31 interpolants, or 0.23 symbols, over the 128 blocks of a frame. The lock check of the timing loop adds at most one half-symbol step in a Track, and any later action of the check repeats the preset, which drops the lock. The training therefore moves by at most 0.73 symbols, which the decision of the equalizer output can round to one symbol. A confirmation at a moved position confirms the lock at the confirming position, so ``frame_sym`` and ``frame_ref_tag`` move by one symbol with ``frame_conf``. The coarse word of the confirmation is measured at the expected position only, so a moved confirmation gives none, and the word of the first detection stays in use until the fine word. In LOCK the position is exact.

Crossed results are used in SEARCH and CONFIRM. In LOCK, and while an exchange is pending, a crossed result counts as a block without a detection. An exchange is pending from its request until the result of block ``t + 32`` (the exchange block) has arrived, and that result may already request the next one. Because rk_mimo applies the exchange ahead of the confirming training, a crossed first detection is confirmed on the matched outputs one frame later. A crossed result in the block ``x_tag`` replaces the pending first detection like any other, because while the outputs are still mixed the pairing can change from one training to the next. When the confirmation does not come, ``det_drop`` follows as for any first detection and the outputs stay in their new order.

``s_restart`` and ``s_hold`` are flags of the block on ``s_*``, taken with its beat 0 and kept by tag until the block's result. The result of a flagged block is not used for the search. Instead the state machine goes to SEARCH. When this ends CONFIRM or LOCK, ``frame_loss_event`` pulses, ``det_drop`` pulses as well for CONFIRM, and frame lock falls at the block 24 blocks later. A run of held blocks keeps the state machine in SEARCH, and the search starts again with the result of the first block after the run.

In rk_rx ``s_hold`` is the loss-of-signal flag of the block or the absence of rk_tr's search flag. rk_tr sets the search flag from the first block that takes a preset of its timing loop (the block ``t1 + 50`` of ``doc/tr.rst``), keeps it through Track and clears it from the first block that takes the held integrator of a restarted acquisition (the end of a hold outside Track and a repeated preset) or follows an overflow. Results before the effect point of the first preset are therefore ignored, and a repeated preset drops the lock, confirmed or not, and restarts the search at the effect point of the new preset. The flag travels by tag in its own ring of rk_rx (``u_search_flags``) beside the loss-of-signal flags.

A datapath reset clears frame lock, confirmed or not, together with the rest of rk_sync, and the H path drops its estimate with the reset of rk_upd. It is not counted as a loss, because the reset is not bound to a block tag. The block at rk_sync when the reset comes differs between the builds, so whether a lock was held then, and with it the count, would differ too.

Detection report
----------------

rk_sync reports each detection that the state machine acts on, directly from the search result, so rk_upd can start its H estimate on the first detection without waiting for frame lock. The outputs are registered and change together.

.. csv-table::
   :header: Port, Width, Meaning

   ``det_valid``, 1, One-cycle pulse for a detection
   ``det_sym``, 7, ``sym`` of the detection (symbol of training symbol 0 within its block)
   ``det_tag``, TAG, ``ref_tag`` of the detection (block that holds training symbol 0)
   ``det_confirm``, 1, "With ``det_valid``: the detection lies within one symbol of the position one frame after an earlier one (exactly at it in LOCK) and confirms or holds frame lock"
   ``det_drop``, 1, "One-cycle pulse: the pending first detection is withdrawn, with its unconfirmed lock unless a new first detection replaces it, and the search restarts"

Every report with ``det_confirm`` low is a first detection, and it is followed by exactly one of a report with ``det_confirm`` high one frame later, at the same position or one symbol from it, or ``det_drop``. When a new first detection replaces a pending one, ``det_drop`` and the new ``det_valid`` are asserted in the same cycle, and the drop refers to the earlier detection. Note that a drop is decided by the result of block ``x_tag``, so it follows the first detection by 128 blocks plus the same latency as a report. Every decision acts on block tags, so the reports and drops carry the same contents in both builds and only their cycle differs.

The report latency is 15 clock edges from the edge that takes the last beat of the block holding the last training symbol to the edge that sets ``det_valid``, in both builds. At full width the report therefore comes at most 15 blocks after that block, and rk_upd's ring must hold the three training blocks and 15 blocks more.

Row exchange
------------

.. csv-table::
   :header: Port, Width, Meaning

   ``exchange_valid``, 1, "One-cycle pulse, asserted with the ``det_valid`` of a crossed first detection"
   ``exchange_tag``, TAG, ``t + 32`` for the crossed result of block ``t`` (``RK_EP_EXCHANGE``)

rk_mimo holds one request and exchanges its tracker rows when the block with ``exchange_tag`` reaches the tracker (``doc/mimo.rst``). The request comes with the report, 15 clock edges after the last beat of block ``t``. At full width the tracker output runs 5 cycles behind its input (``doc/mimo.rst``), so the block at the tracker input is then about 21 blocks past ``t`` and the effect point of 32 blocks leaves about 11 blocks of margin.

Detection peak
--------------

The H path in rk_upd needs a frequency estimate with the first detection, before frame lock. rk_sync gives it the peak ``P`` of the coarse estimate (see below), measured over the training that the first detection has just found. Both outputs are kept in a delay line addressed by tag, so the three blocks that hold that training are still in hand when the search result arrives, in both builds. The peak has its own strobe and tag, and rk_upd waits for it.

.. csv-table::
   :header: Port, Width, Meaning

   ``det_peak_valid``, 1, One-cycle pulse when the peak of a first detection is presented
   ``det_peak_tag``, TAG, ``det_tag`` of the first detection that the peak belongs to
   ``det_peak``, 26, "Normalized peak, real part in bits 25 to 13 and imaginary part in bits 12 to 0, both signed"

A first detection in block ``t`` at index ``i`` gives ``P`` by the formula of the coarse estimate with ``x_tag = t`` and ``x_idx = i``, over blocks ``t - 2`` to ``t``. For a crossed first detection each output is correlated with the other polarization's sequence (``E_Y`` on output X and ``E_X`` on output Y), because that is the training it carries. Both parts of ``P`` are then shifted right (arithmetic shift) by the same number of bits, the smallest that brings each into the range −4096 to 4095. The angle is kept to within the rounding of the shifted parts, and the shift takes one cycle per bit.

A first detection is measured when no first detection was measured in the 63 blocks before it. The rule is kept by tag, so both builds measure the same detections, and it keeps the replay and its correlator free for every measurement. A first detection that is not measured (a newer first detection that replaces a pending one within 64 blocks, or one that follows a held block closely) gets no peak, and the H path drops its estimate for want of a word. Confirming reports never get a peak.

The delay line holds the reduced symbols ``r`` of both outputs (32 bits per symbol) of the last 32 blocks, one RAM word per beat, addressed by tag bits 4 to 0 and the beat, with the tag stored beside each word. It sits behind the RAM wrapper ``rk_ram``. When the lock state machine reports a measured first detection, the line reads the ``3 * BLOCK_BEATS`` beats of blocks ``t - 2`` to ``t`` in order, one per cycle, into a second peak correlator. The reads take the clock edges 17 to 19 after the last beat of block ``t`` at full width, when at most 19 newer blocks have been written, so the 32 blocks of the line hold blocks ``t - 2`` to ``t`` with about 10 blocks of margin. The checker ``rk_sync_line_chk`` asserts that every beat read back carries its own tag and that no request meets a replay in progress.

The peak follows ``det_valid`` by at most 52 cycles at full width and 61 at reduced width (the latency table below). At full width it therefore arrives at most 67 blocks after the block that holds the last training symbol. ``check.py`` checks the bound of the build it runs.

Blind response
--------------

Every measured first detection also gives the blind response ``G`` that the tracker preset of rk_mimo takes, the pairing bit and the angle ``a`` between the two outputs over the training (``doc/mimo.rst``, "Preset at a training-derived swap", gives the sum ``c`` and the rounding). The second peak correlator forms ``c`` in the same pass as the peak, 16 training symbols per cycle, with output Y turned by the quarter turn ``T_X conj(T_Y) / 2`` (its conjugate when the detection is crossed), whose codes ``rtl/rk_sync_tab.vh`` holds beside those of ``D``. ``c`` is shifted like the peak, and a third ``rk_sync_cordic`` takes its angle.

.. csv-table::
   :header: Port, Width, Meaning

   ``det_frame_valid``, 1, One-cycle pulse when the blind response of a first detection is presented
   ``det_frame_tag``, TAG, ``det_tag`` of the first detection that the response belongs to
   ``det_frame``, 11, "Pairing in bit 10 (1 when crossed) and ``a`` in bits 9 to 0, in 2^-10 cycles"

The response has its own strobe, so the peak keeps its timing for rk_upd. It follows the peak by 7 to 32 cycles in both builds, because the shift of ``c`` takes up to 12 cycles and the angle 20.

Frame position outputs
----------------------

A frame decision made on the block with tag ``t`` is applied at the block with tag ``t + 24``. ``frame_lock``, ``frame_conf``, ``frame_sym`` and ``frame_ref_tag`` change in the clock edge at which rk_sync accepts beat 0 of that block. A unit that samples them with beat 0 of each block on the same stream therefore sees the new values from block ``t + 25`` on, in both builds.

.. csv-table::
   :header: Decision, ``frame_lock``, ``frame_conf``, ``frame_sym`` and ``frame_ref_tag``

   First detection, 1, 0, Position of the detection
   Confirmation, 1, 1, Position of the confirming detection
   "Loss, failed confirmation, flagged block", 0, 0, Kept

Up to three decisions wait for their block, because a flagged block can end a lock whose own decision has not been applied yet, and a new first detection can follow. Each is applied at its own block.

``frame_event``, ``frame_miss_event`` and ``frame_loss_event`` pulse for one cycle when the decision is made. Their cycle depends on the build, only their count and order are fixed.

Coarse frequency
----------------

The word of a first detection is the coarse word of its own peak, ``W_c = 8 A_c`` with ``A_c`` the angle of the unnormalized ``P`` of the detection peak (below), presented with ``freq_tag = t + 96``, where ``t`` is the tag of the detection block. It follows the report by as much as the peak and the angle together, up to about 90 cycles at full width, so it cannot use the effect point of 64 blocks. The word is given only to a measured first detection and only when no earlier word of rk_sync still waits for its block. This holds while a word of a first detection waits (its block ``t + 96``) and for 88 blocks after a lock that falls from LOCK (24 blocks to the frame outputs and 64 for the last fine word), because rk_cpr holds one pending word and a newer word would replace it in one build and not in the other. A first detection without a word leaves rk_cpr on the word it had.

While the state machine is in CONFIRM, rk_sync captures the three blocks with tags ``x_tag - 2`` to ``x_tag``, which hold the expected training, with each symbol reduced to ``r = sat(round(s / 2^4), 8)`` per dimension. After the last beat of block ``x_tag`` it correlates pairs of symbols four positions apart with the training, sixteen pairs per output per cycle:

``P = sum over o = X, Y and n = 4..239 of r_o[m] conj(r_o[m-4]) conj(E_o[n])``, with ``m = 120 (x_tag - 2) + x_idx + 1 + n``

``E[n] = T[n] conj(T[n-4]) / 2`` is one of 1, j, −1, −j, like ``D[n]``, and its codes are generated into ``rtl/rk_sync_tab.vh`` beside those of ``D``. ``P`` is kept in 26 bits signed per dimension. If the result of block ``x_tag`` matches, the angle of ``P`` gives the phase advance over four symbols ``A_c`` in 2^-18 cycles, and the coarse word is

``W_c = 8 A_c``

which always fits 21 bits. The pairs span four symbols rather than one, because the angle of products of neighbouring symbols carries the noise and the residual intersymbol interference of an equalizer that is still converging almost unreduced, and the four-symbol angle divides that error by about four. At ±4 GHz the four-symbol angle is ±1/4 cycle, which leaves a quarter cycle of margin to the wrap.

It is presented with ``freq_tag = t + 64``, where ``t`` is the tag of the confirming block. ``P`` is computed whether or not the match comes, and it is used only with a confirmation at exactly ``x_idx`` in block ``x_tag``.

Fine frequency
--------------

Once confirmed lock is applied (``frame_conf``), the reference symbol of each block is the symbol at ``frame_sym`` of frame block ``j = (t - frame_ref_tag) mod 128``. Its known value ``K[j]`` is training symbol 0 for ``j`` = 0, training symbol 120 for ``j`` = 1 and the pilot of frame block ``j`` otherwise, so the reference symbols of a frame are exactly 120 symbols apart. rk_sync uses the values of ``frame_conf``, ``frame_sym`` and ``frame_ref_tag`` that it drives when beat 0 of the block is accepted.

For both outputs, the reference symbol is stripped of its modulation and reduced:

``z = sat(round(s conj(K) / 2^4), 8)``, with ``K`` as ±1 per dimension

A block whose ``s_restart`` or ``s_hold`` flag is set is treated as a block without confirmed lock, so its reference symbol is not taken. For ``j`` = 1 to 127, when the reference symbol of frame block ``j - 1`` was taken in the previous block, the product ``z[j] conj(z[j-1])`` of X and that of Y are added to the sum ``F`` (26 bits signed per dimension). Every other block, frame block 0 included, clears ``F`` and its count of products. When frame block 127 ends with all 127 products in ``F``, the fine estimate starts. A flagged block therefore costs its frame the fine word, even when the lock that it drops is still held at frame block 127. Its angle ``D`` (2^-18 cycles) is the phase advance over 120 symbols, modulo one cycle. With the word ``W`` presented last (a coarse word in the first frame), the number of whole cycles is taken from ``W``:

``k = floor((120 W - 32 D + 2^22) / 2^23)``

``T = 2^23 k + 32 D``

``W_f = sat(floor((T R + 2^27) / 2^28), 21)`` with ``R`` = 2236962, the rounded value of 2^28/120

``W_f`` is presented with ``freq_tag = t + 64``, where ``t`` is the tag of frame block 127. The fine estimate is unambiguous while ``W`` is within 1/240 cycle per symbol (267 MHz at 64 GBd) of the true offset, which the coarse estimate must meet.

Frequency range
---------------

``freq_word`` is the offset in 2^-23 cycles per symbol, 21 bits signed, so it spans −2^20 to 2^20 − 1 (±1/8 cycle per symbol, ±8 GHz at 64 GBd). The specified range of ±4 GHz is ±2^19 = ±524288, half of the word's span, so neither estimate saturates inside it. The coarse angle is unambiguous to ±1/8 cycle per symbol, the span of the word.

Exactly at ±4 GHz the phase advance over 120 symbols is 7.5 cycles, so the fine angle ``D`` lies at the ±1/2 cycle cut and its sign is decided by noise. Both signs give the same total ``T``, because ``k`` is taken from the word presented last: ``D = +2^17`` gives ``k = 7`` and ``D = −2^17`` gives ``k = 8`` at +4 GHz. The word at the edge is therefore as accurate as inside the range, which the ``freq_edge`` case checks.

Angle function
--------------

The angle of a vector ``(x, y)`` is computed by an 18-step vectoring CORDIC on 28-bit signed words. The inputs are sign-extended to 28 bits. When ``x < 0`` the vector is negated and the angle starts at −2^17 (half a cycle), otherwise at 0. Step ``i`` (0 to 17) then does:

* when ``y >= 0``: ``x' = x + (y >>> i)``, ``y' = y - (x >>> i)``, ``z' = z + ATAN[i]``
* otherwise: ``x' = x - (y >>> i)``, ``y' = y + (x >>> i)``, ``z' = z - ATAN[i]``

with ``ATAN[i] = round(2^18 atan(2^-i) / (2 pi))``. The angle is ``z`` wrapped to 18 bits signed. The table is generated by ``scripts/gen_sync_tab.py`` into ``rtl/rk_sync_tab.vh``, together with the differential training codes.

Structure
---------

rk_sync registers its inputs once and passes them to three submodules. The search and the frequency path read the same input registers, so both see a beat in the same cycle.

.. csv-table::
   :header: Module, Contents

   ``rk_sync``, Input registers and the connections between the submodules
   ``rk_sync_search``, "Reduction to five bits, differential signs, the summed correlation and the matched and crossed correlations (one ``rk_sync_corr`` for the summed signs and one per output, each against both sequences, with an ``rk_sync_corr_end`` per sequence and end position that holds an ``rk_sync_count`` tree per part), the detection rule, the first detection of each beat and the merge into one result per block"
   ``rk_sync_lock``, "Restart and hold flags by tag (``rk_tag_flags``), the lock state machine with the near test of the confirmation, the queue of three frame decisions with the tags of the last two, the guard of the first-detection word, the detection report and the row exchange request"
   ``rk_sync_freq``, "The delay line (``rk_sync_line`` with ``rk_ram``), the peak at the expected position and the peak of a first detection with its blind response (two ``rk_sync_peak``), the normalization of the latter two, the pilot sum (``rk_sync_fine``), the three CORDIC angles (three ``rk_sync_cordic``) and the frequency word (``rk_sync_word``)"

The peak of a measured first detection goes to the coarse CORDIC when rk_sync_lock marked it for a word, and its word tag is the detection tag plus 96. The coarse estimate of a confirmation starts when the peak and the confirming result of the same tag have both arrived, in either order. rk_sync_freq raises ``coarse_start`` for this, and rk_sync_lock ends its wait on the same edge. The assertions on the ports are bound to rk_sync (``dv/checkers/rk_sync_chk.sv``), and the assertion on the depth of the decision queue is bound to rk_sync_lock (``dv/checkers/rk_sync_lock_chk.sv``).

Ports
-----

The ports are listed in ``doc/units.rst``. The configuration inputs are not tagged and take effect at the next block.

Latency
-------

.. csv-table::
   :header: Path, Cycles in both builds

   Last beat of a block to its search result, 14
   "Search result to lock decision, counter events, detection report and exchange request", 1
   Last beat of block ``x_tag`` to ``P``, 25 + ``floor((x_idx + 1) / 16)`` (at most 32)
   ``P`` to coarse ``freq_upd`` (the match comes earlier), 23
   "``det_valid`` of a measured first detection to its ``det_peak_valid``", "at most 52 (full width) or 61 (reduced width)"
   "``det_valid`` of a first detection with a word to its ``freq_upd``", "at most the peak latency above plus 23"
   "``det_peak_valid`` to ``det_frame_valid`` of the same detection", at most 32
   Last beat of frame block 127 to fine ``freq_upd``, 60

The lock decision is applied to the frame outputs at block ``t + 24`` by tag. At full width the coarse word of a confirmation is presented at most 55 blocks after its block and the fine word 60 blocks after frame block 127, both before their effect point of 64 blocks, and the word of a first detection at most 90 blocks after its block (15 + 52 + 23), before its effect point of 96 blocks. ``check.py`` checks in both builds that every word is presented before its block.

Verification
------------

The unit test in ``dv/unit/sync`` drives symbol streams with 16QAM data (QPSK in ``level``), QPSK training and pilots, 200 kHz combined linewidth and AWGN at Es/N0 = 16 dB unless stated, with random gaps between beats. ``check.py`` derives the expected changes of ``frame_lock`` and ``frame_conf``, counter events, detection reports, exchange tags and word tags from the frame layout of the stimulus by the rules of this page, checks every word against the true offset, that it comes before its block, and the report latency against 15 edges, and compares all of them with ``rk_model.sync``. The detection peaks, with their tags and both parts, and the blind responses are compared with the model as well. Every response must follow its peak within 32 cycles, carry the pairing of its training in the frame layout and, outside ``mixed``, lie within 8 units of 2^-10 cycles of the phase between the two streams of the stimulus. You run a case with ``scripts/run_test.sh dv/unit/sync 16 4 [CASE]``.

.. csv-table::
   :header: Case, Frame start, Offset, What it covers

   ``lock`` (default), symbol 37, 1.5 GHz, "lock at the first detection and confirmed one frame later, loss after three missed trainings, relock"
   ``edge0``, symbol 0, −3.9 GHz, detection at index 119
   ``edge119``, symbol 119, +3.9 GHz, detection at index 118
   ``swap``, symbol 64, 0.8 GHz, "X and Y trainings exchanged throughout: a crossed first detection with its exchange request in every frame, each replaced by the next or dropped, and no lock"
   ``exchange``, symbol 70, 1.2 GHz, "outputs exchanged up to the requested exchange block, as the tracker would, then lock on the second training"
   ``level``, symbol 81, −2.2 GHz, level 0.5 in the first two frames then 0.75 to 1.5 at Es/N0 = 9 dB with every training detected
   ``freq_edge``, symbol 23, see text, four segments at +4 and −4 GHz exactly and at ±3.99 GHz with a restart flag on block 64 of frames 3, 7 and 11
   ``hold``, symbol 90, 1.0 GHz, lock after two frames, 40 held blocks from block 40 of frame 3 (loss 24 blocks after the first) and relock on the trainings after the hold
   ``false_det``, symbol 50, 0.6 GHz, one training copy 18,360 symbols before the first frame dropped and lock on the real trainings
   ``hold_fine``, symbol 12, −1.7 GHz, "one held block at block 110 of frame 3, so the lock is still held at frame block 127 but that frame gives no fine word, then relock"
   ``mixed``, symbol 55, 2.5 GHz, "both outputs turned by 45 degrees up to the start of frame 1, so each carries both trainings, first detection on the mixed training and lock on the second"
   ``conf_hold``, symbol 33, −0.9 GHz, "5 held blocks from block 60 of frame 0, between the first detection and its confirmation: the unconfirmed lock withdrawn and counted as a loss, lock again at the next training and confirmed one frame later"
   ``conf_restart``, symbol 101, 1.9 GHz, "a restart flag on block 64 of frame 0, between the first detection and its confirmation, with the outcome of ``conf_hold``"
   ``phase``, symbol 44, −1.1 GHz, "the outputs of ``exchange`` with the Y stream turned by 2.0 rad against the X stream, so the crossed first detection carries an angle of 326 units of 2^-10 cycles"

The coarse word must lie within 2^23/240 (34952) of the true offset and every fine word within 1000 (7.6 MHz).

At 45 degrees either pairing is right, so ``check.py`` takes the pairing of a mixed training from the model and derives the rest of the events from the frame layout as usual. A confirmation one symbol from its first detection is covered by ``test_moved_confirmation`` of the model tests (``make model-test``), both ways across a block boundary, and not by the RTL testbench.

.. csv-table::
   :header: Case, Build, Result

   ``lock``, 16/4, "pass (lock at block 31 and confirmed at block 159, coarse words of the first detections at most 136 and of the confirmations at most 1000, and fine words at most 98 from the true offset)"
   ``edge0``, 16/4, pass (coarse words 821 and 469 from the true offset)
   ``edge119``, 16/4, pass (coarse words 1045 and 491 from the true offset)
   ``swap``, 16/4, "pass (four crossed first detections with exchange requests for tags 37, 165, 37 and 165, four drops, lock held unconfirmed from block 29 and never confirmed)"
   ``exchange``, 16/4, "pass (exchange requested for tag 38, lock at block 30, confirmed on the second training and every later training reported)"
   ``level``, 16/4, pass (all seven trainings reported from level 0.5)
   ``freq_edge``, 16/4, pass (coarse words at most 1144 and fine words at most 111 from the true offset)
   ``false_det``, 16/4, "pass (lock at the copy from block 33, withdrawn at block 161 and counted as a loss, lock on the real training at block 186 and confirmed at block 314)"
   ``hold``, 16/4, "pass (lock dropped at block 454 for the hold from block 430, lock again at block 544 on the first training after the hold and confirmed at block 672)"
   ``hold_fine``, 16/4, "pass (lock dropped at block 524 for the held block 500, no fine word for the frame that holds it, lock again at block 544 without a word of its own, because the guard after the lock that fell still runs, and confirmed at block 672)"
   ``mixed``, 16/4, "pass (the mixed training taken as a matched first detection with a coarse word 5144 from the true offset, lock at block 29, confirmed at block 157 with a coarse word 360 from the true offset)"
   ``conf_hold``, 16/4, "pass (lock at block 33, withdrawn at block 91, lock again at block 161 and confirmed at block 289)"
   ``conf_restart``, 16/4, "pass (lock at block 31, withdrawn at block 93, lock again at block 159 and confirmed at block 287)"
   ``phase``, 16/4, "pass (crossed first detection with its exchange requested for tag 39 and a blind response of 324 units, 1.9 units from the 2.0 rad of the stimulus, lock at block 31 and confirmed at block 159)"
   Every case above but ``phase``, 160/1, "pass, with every detection report, exchange request, peak, word, change of ``frame_lock`` and ``frame_conf`` and counter event equal in content and order to the 16/4 run (``compare_builds.py``), and every peak 40 to 48 cycles after its report. Not run again since the blind response was added"
   ``phase``, 160/1, "pass, with every event and the blind response equal in content and order to the 16/4 run (``compare_builds.py``), the peak 43 cycles after its report and the response 20 cycles after the peak"

The 26 blind responses of these cases at 16/4 all equal the model, follow their peak by 20 or 21 cycles and, outside ``mixed``, lie at most 5 units of 2^-10 cycles from the phase between the two streams of the stimulus.

You compare the two builds of a case with ``python3 dv/unit/sync/compare_builds.py --reduced OUT16 --full OUT160``, where each argument is the output folder of ``scripts/run_test.sh``. The full-width testbench build took 641 s of wall time and 240 s of CPU on the shared machine (``scripts/run_test.sh``), and an earlier build peaked at 2.2 GB in Verilator (``/usr/bin/time``).

The rk_sync part of ``make lint`` at full width (``verilator --lint-only -Wall``) is clean with the summed correlation, for which Verilator took 2.2 GB and 2.5 minutes (73 s of CPU) on the shared machine, measured with ``/usr/bin/time``. The full-width elaboration in ``make elab-full`` was not repeated.
