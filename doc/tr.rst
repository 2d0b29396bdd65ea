Timing recovery (rk_tr)
=======================

``rk_tr`` resamples the corrected samples from rk_ingest onto the recovered symbol clock, at 4/3 interpolants per symbol, and cuts the interpolant stream into tagged blocks of 160. A numerically controlled oscillator (NCO) sets the position of every interpolant, and a cubic Farrow interpolator computes it. The NCO step comes from a Godard timing error detector that works on the CD spectrum returned by rk_cdc, first through a feed-forward frequency estimate and then through a PI loop. The ports are listed in the unit interfaces page.

Interpolant positions
---------------------

Input sample ``n`` is the ``n``-th sample with ``s_valid`` high after the datapath reset, counting from 0, and samples before sample 0 count as zero. Block ``m`` holds interpolants ``160*m`` to ``160*m + 159`` and carries the tag ``m mod 256``.

The NCO step offset ``delta`` is a signed integer in units of 2^-24 samples per interpolant, limited to ±8389 (±500 ppm, a resolution of 0.0596 ppm). It is constant within a block. ``delta[m]`` is the value for block ``m``. Interpolant ``j`` of block ``m`` (0 to 159) sits at input position

``t = 160*m + j + theta[m] + j*delta[m]*2^-24``

where ``theta[0] = 0`` and ``theta[m+1] = theta[m] + (160*delta[m] + h[m])*2^-24``, all exact. ``h[m]`` is 0 unless block ``m`` carries a half-symbol step of the loop (see Half-symbol step). The unit keeps ``theta`` as the integer ``S[m] = floor(theta[m])`` and the 24-bit fraction ``phi[m]``. For interpolant ``j`` let ``q = phi[m] + j*delta[m]`` (exact, in units of 2^-24). The base sample is ``p = 160*m + S[m] + j + floor(q/2^24)`` and the fractional position is ``mu = floor((q mod 2^24) / 2^14)``, a 10-bit unsigned value.

``floor(q/2^24)`` is -1, 0 or +1 because ``|159*delta| < 2^24``. The NCO moves the read base by ``S[m+1] - S[m]``, which is also -1, 0 or +1, also with a half-symbol step. A block with ``S[m+1] - S[m] = +1`` is a stuff (one input sample is skipped) and a block with -1 is a slip (one input sample is used twice).

Farrow interpolator
-------------------

Each interpolant is a cubic polynomial in the fractional position whose four coefficients (the branches) are six-tap FIR outputs over ``x[p-2]`` to ``x[p+3]``. The same positions and ``mu`` serve all four real streams (X and Y, real and imaginary). The kernel is symmetric about ``p + 1/2``, so each branch works on the sums or differences of the three sample pairs around that point:

* ``s_k = x[p+k] + x[p+1-k]`` and ``d_k = x[p+k] - x[p+1-k]`` for ``k`` = 1, 2, 3 (11 bits, exact)
* ``w = mu - 512``, the position measured from the centre (-512 to 511)

The coefficients ``C[n][k]`` are 14-bit signed integers in units of 2^-12, generated into ``rtl/rk_tr_farrow_tab.vh`` by ``scripts/gen_tr_farrow.py``:

.. csv-table::
   :header: Branch n, Pairs used, C[n][1], C[n][2], C[n][3]

   0, ``s_k``, 2536, -671, 239
   1, ``d_k``, 5038, -421, 79
   2, ``s_k``, -1982, 2744, -994
   3, ``d_k``, -3800, 1704, -322

The interpolant is evaluated exactly as follows, with every word at most 14 bits:

.. csv-table::
   :header: Word, Formula, Width

   ``b0``, "``R(C[0][1]*s_1 + C[0][2]*s_2 + C[0][3]*s_3, 10, 14)``", 14
   ``b1``, "``R(C[1][1]*d_1 + C[1][2]*d_2 + C[1][3]*d_3, 10, 14)``", 14
   ``b2``, "``R(C[2][1]*s_1 + C[2][2]*s_2 + C[2][3]*s_3, 10, 14)``", 14
   ``b3``, "``R(C[3][1]*d_1 + C[3][2]*d_2 + C[3][3]*d_3, 10, 14)``", 14
   ``h2``, "``R(b2*1024 + w*b3, 10, 14)``", 14
   ``h1``, "``R(b1*1024 + w*h2, 10, 14)``", 14
   Interpolant, "``R(b0*1024 + w*h1, 10, 12)``", 12

``R(v, s, W)`` rounds half up after a right shift by ``s`` and saturates to ``W`` bits, as in the transforms page. The branches carry four times the sample level and cannot saturate for any 10-bit input. The interpolant is four times the interpolated sample, which takes the nominal RMS from 143 to 572.

The kernel is a weighted least-squares fit over positions ``w/1024`` and frequencies up to half the sample rate, weighted by the power spectrum of the line (root-raised-cosine pulses with a roll-off of 0.1 at 4/3 samples per symbol) plus a floor of 10^-3 that keeps the gain bounded outside the band. Its in-band error, the error power against the signal power averaged over ``mu``, is -31.9 dB for the quantized table (``make lint``, which runs ``scripts/gen_tr_farrow.py --check``). The bit-true formula gives -32.0 dB on a root-raised-cosine line at the nominal level (``make model-test``, ``test_farrow_inband_error``). The closed-form 16QAM pre-FEC BER of 1e-2 falls at an Es/N0 of about 16 dB, so the interpolator error sits about 16 dB below the noise there.

In the RTL each lane registers the pair sums and differences, the twelve constant products, the branches, and then the three multiply and add steps of the Horner evaluation, nine stages in all.

Elastic stage
-------------

Input samples are written into a circular store of ``N`` samples per stream, one beat of ``LANE_SAMPLES`` samples at a time. ``N`` is 640 at full width and 320 at reduced width. The interpolator reads a window of ``IP + 6`` consecutive samples per beat, starting two samples before the beat's first base sample. It takes the window with one barrel shift by the read position and then lets every lane ``i`` of the beat choose its six samples starting at offset ``i - 1``, ``i`` or ``i + 1`` of the window for ``floor(q/2^24)`` of -1, 0 or +1.

The backlog is the number of written samples from the read position of the next block onward. A block starts (beat 0 leaves the NCO) in the first cycle in which the backlog is at least 166, the previous block has issued all its beats, and the unit is not in reset. The beats of a block follow on consecutive cycles. At full width one block can start per cycle. Under the clock contract the line runs up to 400 ppm slower than ``delta = 0`` assumes, so a block takes 160 or 161 samples, and one cycle goes without a block for every 160 stuffs.

Overflow can only happen at full width, when the line runs faster than the clock contract allows and slips pile up. It is declared in a cycle that writes a beat while the backlog (before that cycle's read) plus ``LANE_SAMPLES`` exceeds ``N``. No block starts in that cycle. The store holds at least 155 net slips before this happens, against the 11 slips that a whole frame (128 blocks) at -500 ppm produces. On overflow the unit drops the oldest ``2*LANE_SAMPLES`` samples of the backlog (the read position moves forward by two beats), sets ``delta`` to 0 from the next block on and restarts acquisition at that block. One dropped beat holds the samples that the cycle's write overwrites, and the second brings the backlog low enough that the next cycle does not overflow again (481 falls to 321 at full width, so the next block can start at once). The first block after the drop (block ``r``) leaves with ``ovf_event`` and ``restart`` asserted on its beat 0. Tags keep counting.

Timing error detector
---------------------

For the CD spectrum block with tag ``t`` the unit forms the Godard sum over the bins ``k = 128`` to 191, whose partners ``k + 192 mod 256 = k - 64`` lie one symbol rate higher:

``G[t] = sum over X and Y of sum over k of A[k]*conj(A[k-64])``

The products and the sum are exact (36 bits signed per part). The sum is normalized to 14 bits by a leading-one shift. Let ``b`` be the larger bit length of the two parts, where the bit length of ``v`` counts the bits of ``v`` for ``v >= 0`` and of ``-v - 1`` for ``v < 0``. Then ``Gn = G >> max(0, b - 13)`` with an arithmetic (floor) shift, so both parts of ``Gn`` lie in -8192 to 8191.

The phase of ``G`` advances by ``240*pi*(e - delta*2^-24)`` radians per block, where ``e`` is the relative amount by which the symbol clock is slower than nominal. At 400 ppm and ``delta = 0`` the step is about 0.30 rad per block.

Loop
----

Every result measured on the CD spectrum of block ``t`` takes effect at block ``t + 50`` (``RK_EP_TR``), in both builds. A result is a new ``delta`` together with the tag ``t + 50`` of the block it applies to. Results enter a 64-entry queue in tag order, at most one per block. When block ``m`` starts and the head of the queue carries tag ``m``, the block takes its ``delta`` and the entry leaves the queue. Otherwise ``delta[m] = delta[m-1]``. At full width a result can be used 50 cycles after block ``t`` starts (11 cycles through rk_tr, 22 through rk_cdc and 17 in the detector), and block ``t + 50`` starts at least 50 cycles after block ``t``, so every result is in time. At reduced width a result waits in the queue until its block.

The loop moves through four states. The ``cfg_*`` inputs are sampled once per CD spectrum block, when its Godard sum is complete, and ``hold`` is sampled with its beat 0. In rk_rx ``hold`` is the loss-of-signal flag of that block, so a hold acts on the same blocks in both builds. A block sampled with ``hold`` high makes no update in any state, and it ends Acquire and Settle, because the first block after the hold restarts acquisition.

.. csv-table::
   :header: State, Entered, Action per CD block
   :widths: 12, 30, 58

   Wait, "reset, overflow, end of a hold outside Track, repeat of the preset", "Ignore blocks until the tag equals the start tag ``t0``, then go to Acquire with that block as the first."
   Acquire, from Wait, "Average the phase step over ``2^a`` blocks (``a`` = ``cfg_acq_log2`` sampled at ``t0``). At the last block ``t1 = t0 + 2^a`` write the preset to entry ``t1 + 50`` and go to Settle."
   Settle, from Acquire, "Ignore blocks until the tag equals ``t1 + 50``, then go to Track with that block as the first."
   Track, from Settle, "Update the PI loop and write ``delta`` to entry ``t + 50``. A preset that missed is repeated through Wait (see Missed preset)."

After the datapath reset the start tag is 0 and ``delta`` is 0. After an overflow it is the tag of block ``r``, and the integrator is cleared. A hold only stops updates, so ``delta`` keeps its last value while ``hold`` is high.

When ``hold`` falls (a block sampled with ``hold`` low after one sampled high), a loop in Track resumes on that block ``t`` with its held integrator and writes its result to entry ``t + 50`` as usual. The line clock does not move during a loss of signal, while a new acquisition would leave the timing phase without correction for ``2^a + 100`` blocks, and the equalizer would have to follow the drift. A loop in any other state writes the held integrator ``floor(integ / 2^16)`` to entry ``t + 50`` and waits for tag ``t + 50``, so that acquisition starts again. Note that a line whose clock moves during the loss by more than the PI loop pulls in (about ``K/32`` units, see PI loop) needs a datapath reset to be acquired again.

Acquisition
^^^^^^^^^^^

The preset comes from the phase advance of ``G`` over four blocks, because over one block the detector's self-noise can move the preset beyond the frequency error that the PI loop holds. For every block ``t`` from ``t0 + 4`` to ``t1`` the unit adds ``Gn[t]*conj(Gn[t-4])`` (exact, 28 bits per part) into a 44-bit accumulator ``A``, which starts at zero at ``t0``. ``A`` is then normalized to 14 bits in the same way as ``G``, giving ``(ax, ay)``. The angle of ``(ax, ay)`` comes from 10 CORDIC vectoring iterations on 16-bit ``x`` and ``y``. Starting from ``x = ax``, ``y = ay`` and ``z = floor(integ / 2^16)``, iteration ``i`` (0 to 9) does

* if ``y >= 0``: ``x += y >> i``, ``y -= x >> i`` (with the old ``x``), ``z += T[i]``
* otherwise: ``x -= y >> i``, ``y += x >> i``, ``z -= T[i]``

with arithmetic shifts and ``T = 4369, 2579, 1363, 692, 347, 174, 87, 43, 22, 11``, which is ``round(2^24/(960*pi) * atan(2^-i))``. ``z`` is then in the units of ``delta``. After a hold outside Track the blocks of the window are interpolated with the held integrator as ``delta``, so the angle measures only the remaining step, and ``z`` starts from ``floor(integ / 2^16)``. After the datapath reset and after an overflow the integrator is 0. When ``ax <= 0`` the CORDIC is skipped and ``z`` is +8389 for ``ay >= 0`` and -8389 otherwise. A step of ±8389 turns ``G`` by 1.51 rad in four blocks, so every step within the clamp keeps ``ax`` positive apart from noise. The preset is ``z`` limited to ±8389. It sets ``delta`` at entry ``t1 + 50`` and sets the PI integrator to ``preset * 2^16``.

``cfg_acq_log2`` must be at least 2. With 0 or 1 no product enters ``A`` and the preset is +8389. At the reset value of 5, model runs on the test signal of the verification section (five offsets from -400 to 400 ppm, eight seeds each) put the preset 94 units RMS (5.6 ppm) from the line, and 184 units at most. Under the impaired channel of the targets a longer average is needed, and you should set 7 (``doc/specification.rst`` gives the reason).

PI loop
^^^^^^^

In Track the error of block ``t`` is ``err = Im(Gn[t])``, or ``-Im(Gn[t])`` for the 50 blocks after a half-symbol step is decided (see Half-symbol step). With ``kp`` and ``ki`` from the gear in use:

* ``integ = clamp(integ + err * 2^(16 - ki))``
* ``prop = err * 2^(19 - kp)``
* ``delta[t + 50] = clamp(floor((integ + prop) / 2^16))``

The integrator clamps to ±8389 * 2^16 and ``delta`` to ±8389. The wide gear (``cfg_kp_wide``, ``cfg_ki_wide``) serves the first ``cfg_gear_blocks`` tracked blocks, counting the first block of Track as 1, and the narrow gear (``cfg_kp_narrow``, ``cfg_ki_narrow``) serves the rest. Skipped blocks are not counted.

A result acts 50 blocks after its block, and the detector sees the middle of the block, so the loop delay is 50.5 blocks. Near lock ``err`` is ``K*theta``, where ``theta`` is the phase of ``G`` in radians and ``K`` is the real part of ``Gn``. The normalization puts ``K`` between 4096 and 8191, so the loop gain can change by a factor of two from one line to the next. One unit of ``delta`` turns ``G`` by ``c = 240*pi*2^-24 = 4.49e-5`` rad per block. The open loop is therefore

``L(z) = K*c*(2^(3 - kp) + 2^(-ki)/(1 - z^-1)) * z^-50.5 / (z - 1)``

and the proportional gain per block is ``K*c*2^(3 - kp)``. Each step of ``kp`` below 8 doubles the proportional gain, and at ``kp`` of 7 the phase margin falls to about 22° for ``K`` near 8191, so ``kp`` should not go below 8. The margins at the reset gains, computed from ``L(z)`` by ``test_loop_margins`` (``make model-test``), are:

.. csv-table::
   :header: Gear, kp, ki, K, Proportional gain, Crossover (rad per block), Phase margin, Gain margin
   :widths: 10, 6, 6, 8, 14, 16, 12, 12

   Wide, 8, 13, 4096, 0.0058, 0.0067, 40°, 13.7 dB
   Wide, 8, 13, 8191, 0.0115, 0.0121, 37°, 7.7 dB
   Narrow, 8, 15, 4096, 0.0058, 0.0058, 63°, 14.4 dB
   Narrow, 8, 15, 8191, 0.0115, 0.0116, 51°, 8.4 dB

The proportional path alone holds lock against a frequency error of up to about ``K/32`` units (128 to 256), which is why the preset has to be close. The wide gear at its reset gains tracks out a preset error faster than the narrow gear but does not pull in sooner, because the phase pull-in is limited by the proportional gain, which both gears share. ``GEAR_BLOCKS`` therefore resets to 0. With ``kp`` of 6 the loop has no phase margin at either end of the ``K`` range, and it overshoots by several hundred units and rings for several frames.

Half-symbol step
^^^^^^^^^^^^^^^^

The Godard detector has a stable point at the phase 0 of ``G`` and an unstable point at 180°, where ``err`` and the detector gain are near zero. The phase of ``G`` turns by 360° for one symbol of timing, so half a symbol moves it from one point to the other. On some lines the timing phase at the start of Track lies near the unstable point (the dispersion of the CD table at a large carrier offset can set it there), and the PI loop then takes several hundred blocks to pull in, because the phase moves at no more than about ``K/32`` units of ``delta``. A lock check in Track moves the interpolants by half a symbol instead.

The check sums ``2 Re(Gn) + Im(Gn)`` and ``2 Re(Gn) - Im(Gn)`` over windows of 16 tracked blocks (exact, 20 bits each). The first window starts with the first block of Track, and held blocks are not counted. A window is negative when both sums are negative at its 16th block ``t``. That holds exactly when ``2 sum Re(Gn) + |sum Im(Gn)| < 0``, which means that the phase of the sum of ``Gn`` over the window lies more than 116.6° (180° less ``atan(2)``) from lock. Within the pull-in time (see Missed preset) the first negative window of a Track makes a half-symbol step on the result of block ``t`` (entry ``t + 50``). After any other window the next window starts with the next tracked block. The step does not change ``delta`` or the integrator.

A step is decided 50 blocks before it acts, and near 90° the phase can move by tens of degrees in that time through the preset error and the loop's corrections. A window just past 90° therefore cannot tell whether a step will help. The detector pulls hardest near 90°, so the loop needs no step there. Beyond 116.6° the pull falls off and a phase that drifts away from lock rarely comes back past 90° before the step acts, while a bound of 135° would leave lines between the two bounds, such as ``hest_swap_clean`` at 130°, without a step until the pull-in time ends.

Blocks ``t + 1`` to ``t + 50`` are measured before the step takes effect, but their results act after it, when ``G`` has turned by half a turn. Their error is therefore taken as ``-Im(Gn)``, both in the integrator and in the proportional path. With ``+Im(Gn)`` these results would go on turning the phase the way it turned before the step, away from the new lock point.

After a step the check ignores the blocks up to and including ``t + 100``, and the next window starts with the first tracked block from ``t + 101`` on. Block ``t + 101`` is the first one measured after the results of blocks measured after the step have started to act. These block numbers count every CD block, held or not, and the start of Track ends the wait.

A block ``m`` that takes a queue entry carrying the step adds

``h[m] = +11184811`` if ``delta[m] >= 0``, and ``h[m] = -11184811`` otherwise

to the NCO advance after its last interpolant. 11184811 is ``round(2^25/3)``, two thirds of a sample, which is half a symbol at 4/3 samples per symbol. Because the step takes the sign of ``delta``, ``S[m+1] - S[m]`` is 0 or +1 for ``delta[m] >= 0`` and 0 or -1 otherwise, so a block never both stuffs and slips, and the events of both builds agree. A block that takes no entry, or starts after an overflow, has ``h[m] = 0``.

Missed preset
^^^^^^^^^^^^^

The PI loop pulls in only when the preset lands within about ``K/32`` units of the line. A preset further off leaves the timing phase turning, or holds it between 90° and 116.6° from lock, where no window is negative. A half-symbol step cannot remove a frequency error, so the check repeats the preset instead.

The pull-in time covers the first ``cfg_gear_blocks + 192`` tracked blocks, counted as for the gear. It covers the loop delay and the time the proportional path needs to bring a phase from the bound of the step back under 90°. A phase that is still more than 90° from lock after that shows that the preset missed the line. The check also keeps the exact window sum of ``Re(Gn)``, which is negative when the phase of the sum of ``Gn`` lies more than 90° from lock. A window whose 16th block ``t`` is tracked block ``n`` acts as follows:

.. csv-table::
   :header: Tracked block n, Window, Earlier step in this Track, Action

   ``n <= cfg_gear_blocks + 192``, "Negative (beyond 116.6°)", No, "Half-symbol step on the result of block ``t``"
   ``n <= cfg_gear_blocks + 192``, "Negative (beyond 116.6°)", Yes, "No step. Block ``t + 2`` repeats the preset"
   ``n > cfg_gear_blocks + 192``, "Sum of ``Re(Gn)`` negative (beyond 90°)", Any, "No step. Block ``t + 2`` repeats the preset"

Any other window leaves the loop as it is.

Block ``t + 1`` is tracked as usual and starts the next window. Block ``t + 2`` makes no PI update. It writes the held integrator ``floor(integ / 2^16)`` to entry ``t + 52`` and sends the loop to Wait with the start tag ``t + 52``, exactly as the end of a hold outside Track does, and it asserts ``repeat_event`` for one cycle. The integrator is kept. Acquisition then measures the remaining step with ``a`` sampled again at its first block, and the new preset starts from ``floor(integ / 2^16)``.

A Track starts afresh at every entry to Track, after the datapath reset, an overflow, a repeat or the restart of an acquisition that a hold ended. The step flag is cleared and the pull-in time is counted again from the first block of Track, so a repeated preset that misses again is repeated again. A hold inside Track keeps the step of the Track.

The decision waits two blocks because at full width block ``t + 1`` can reach the loop state in the cycle after block ``t``, before the window sum is known. A repeat leaves ``delta`` at the held integrator from block ``t + 52`` until the new preset takes effect, so the loop runs without correction for ``2^a + 102`` blocks after block ``t``, which is 134 blocks at the reset ``ACQ_LOG2`` and 230 blocks at 7.

A pending repeat is dropped by a held block (``hold`` high) before block ``t + 2``. A hold also drops the window in progress. When the hold ends, Track resumes on its held state and the lock check starts a new window with the first block after the hold, or with block ``t + 101`` of a step whose blocks are still ignored. An overflow and the datapath reset drop it together with the rest of the loop state. ``CNT_TR_REPEAT`` counts the repeats.

Timing phase report
^^^^^^^^^^^^^^^^^^^

The H path of rk_upd turns the weights of a training by the timing phase that moved between the training and the swap (``doc/upd.rst``, "Timing advance at the swap"). The unit therefore reports the phase of its Godard sum, filtered and unwrapped, for every CD block. The NCO phase would not serve, because it also advances with the clock offset, which the interpolant stream already follows.

For every CD block ``t`` sampled with ``hold`` low, with ``Gn[t]`` the normalized sum above and ``t'`` the last such block before it:

* ``F = F + Gn[t] - (F >> 5)`` per part, 20 bits signed, so ``F`` is about 32 times the mean of ``Gn``
* ``(fx, fy)`` is ``F`` normalized to 14 bits by the rule of ``Gn``
* if ``fx < 0`` then ``x = -fx``, ``y = -fy`` and ``z = 2048``, otherwise ``x = fx``, ``y = fy`` and ``z = 0`` (16 bits)
* ten CORDIC iterations as in Acquisition, with ``T = 512, 302, 160, 81, 41, 20, 10, 5, 3, 1`` (``round(4096/(2 pi) * atan(2^-i))``), give ``a[t] = z mod 4096``, the angle of ``F`` in 2^-12 cycles
* ``U[t] = (U[t'] + sext_12((a[t] - a[t']) mod 4096)) mod 2^20``, where ``sext_12`` reads a 12-bit value as signed

``F``, ``a`` and ``U`` start at zero after the datapath reset, and an overflow, a hold or a repeat of the preset leaves them as they are. A held block repeats the report of ``t'``. The report of block ``t`` is ``U[t]`` on ``phase`` with ``phase_tag`` = ``t`` and a one-cycle ``phase_valid``.

The Godard phase turns by -0.75 cycles for every interpolant that the sampling moves later on the signal, so ``U`` falls by 3072 for each such interpolant, and a difference of reports is the advance of the interpolants against the signal. Note that a half-symbol step moves ``U`` by half a cycle, which the unwrap cannot tell from a turn of the other sign, and the report does not yet add the steps.

``rk_tr_report`` inside ``rk_tr_ted`` forms the report from the registered ``Gn`` of each block. It filters with one three-operand add, normalizes, takes the half turn, runs one CORDIC iteration per stage and then the difference and the unwrap in two more stages, so the report leaves 15 cycles after ``Gn``. rk_rx passes it to the H path of rk_upd (``tr_phase_*``).

The model (``rk_model.tr``, ``Tr.report``) is checked by ``test_timing_phase_report_unwraps_the_godard_phase`` and ``test_timing_phase_report_follows_the_sampling_phase`` (``make model-test``). The unit test compares every report of the cases with a synthetic CD stream with the model, in order, by tag and value (``phase.hex`` from ``gen.py``). The closed-loop and overflow cases have no model CD stream and print that their reports are not compared. The checker ``rk_tr_chk`` asserts that every report carries the tag after that of the report before it.

Detector RTL
^^^^^^^^^^^^

``rk_tr_ted`` decides the loop state once per CD block and passes the action of the block (a step of Acquire, Track or a restart) down a nine-stage pipeline, together with the tag of its result. It also normalizes ``G`` and registers the result with its NCO step. Three submodules hold the arithmetic, and they take their enables from the stages of the action pipeline:

.. csv-table::
   :header: Module, Contents

   ``rk_tr_godard``, "Godard products, the three eight-to-one sum stages (``rk_tr_sum8``) and, in the reduced build, the sum over the beats of a block"
   ``rk_tr_acq``, "Four-block history, phase step products, the accumulator ``A`` with its normalization, the CORDIC and the limited preset"
   ``rk_tr_pi``, "Gear selection, the integrator with its clamp and the clamped ``delta`` of Track"

The lock check sits in ``rk_tr_ted`` itself, on the registered ``Gn``, and its flag travels with the result through the queue. The wait after a step is a count of CD blocks, held ones included, and not a tag compare, so a hold over block ``t + 101`` cannot stretch it to the next turn of the tags. Each of the sums of ``2 Re(Gn) + Im(Gn)`` and ``2 Re(Gn) - Im(Gn)`` is kept in its own register with one three-operand add (the doubling is a wire shift), and a third register keeps the sum of ``Re(Gn)``. The check takes the sign of each sum and does not add the first two. The error then passes one more register, where its sign is turned for the blocks ``t + 1`` to ``t + 50``, so the PI loop runs one stage behind the check. The error is 15 bits wide there because ``-Im(Gn)`` reaches 8192. A flag keeps the step of the Track and is cleared with the first block of Track. The end of the pull-in time is registered with the block action from the tracked count, which is 9 bits wide and stops at 511, so it cannot wrap before ``255 + 192``. A repeat is kept pending with its tag ``t + 2`` for the loop state, so the repeat needs no path back from the window sum in the same cycle. At full width block ``t + 1`` can reach the check in the cycle after block ``t``. The wait count and the step flag are registered in the cycle of the check of block ``t``, so block ``t + 1`` takes its decision. ``rk_tr`` adds the signed half-symbol step to the NCO step of an entry when the entry is loaded into the queue head, so the phase adder of the NCO stays a two-input add and only picks the step of the last beat through one more multiplexer.

Output and events
-----------------

The output stream follows the block stream rules of the unit interfaces page. ``nco_step`` shows ``delta`` of the block that last started, sign-extended to 32 bits, for the ``TR_NCO`` register. Each event pulses for one cycle together with an output beat, so each pulses at most once per cycle.

.. csv-table::
   :header: Event, Output beat

   ``block_event``, Beat 0 of every block
   ``stuff_event``, The beat in which the block's read base moves by +1
   ``slip_event``, The beat in which the block's read base moves by -1
   ``ovf_event`` ``restart``, Beat 0 of the first block after an overflow

``repeat_event`` is not tied to an output beat. It pulses in the cycle after the detector takes the CD block that repeats the preset.

``m_search`` carries the search flag of the block on every beat. Each queue entry carries the flag, set for a preset and for a Track result and clear for the held integrator that restarts acquisition (the end of a hold outside Track and a repeated preset). A block that takes an entry takes its flag, another block keeps the flag of the block before it, and the first block after an overflow and every block after the datapath reset carry it clear. rk_sync searches only the blocks that carry it (``doc/sync.rst``).

``m_los`` carries the loss-of-signal flag of the block on every beat. ``s_los`` is stored with each written beat, and a block takes the flag of the beat that holds its first base sample (position ``p`` of interpolant 0), which is the flag of the rk_ingest group that holds input sample ``160*m + S[m]``.
Latency
-------

.. csv-table::
   :header: Path, Full width, Reduced width

   Block start to output beat 0 (cycles), 11, 11
   Last needed input beat to block start (cycles at the earliest), 1, 1
   CD beat 0 of a block to its loop result in the queue (cycles), 17, 21
   Loop effect point (blocks), 50, 50
   Lock check window to its repeat (blocks), 2, 2

Verification
------------

The testbench in ``dv/unit/tr`` drives samples from ``gen.py`` (raised-cosine QPSK at 4/3 samples per symbol with a clock offset) and checks the block stream, the events and the sample accounting in every case. The accounting rule is that the samples consumed by the blocks, plus the samples dropped on overflow, plus the final backlog equal the samples written. Where a case has expected interpolants, they come from a reading of this page in ``tr_ref.py``, which ``gen.py`` first checks bit for bit against ``rk_model.tr``. Run a case with ``scripts/run_test.sh dv/unit/tr 16 4 CASE`` or ``... 160 1 CASE``.

.. csv-table::
   :header: Case, Builds, What it shows

   ``nominal``, both, "Open loop at ``delta = 0``, interpolants bit for bit"
   ``preset``, both, "A synthetic CD spectrum rotating at a chosen rate, acquisition preset, first stuff in block 154, interpolants and moves bit for bit over 600 blocks"
   ``presetn``, both, "A synthetic CD spectrum rotating at 300 ppm with noise of standard deviation 1000 on each part against an amplitude of 3000, which makes the preset depend on the four-block lag, interpolants and moves bit for bit over 300 blocks"
   ``hold``, both, "A CD spectrum that turns by a 300 ppm line less the loop's own step, with the noise of ``presetn`` and ``hold`` on the CD blocks 10 to 19 (in Acquire) and 220 to 269 (in Track). Acquisition restarts at block 70 from the held integrator, block 217 ends with a half-symbol step, and Track resumes at block 270. Interpolants and moves bit for bit over 450 blocks"
   ``repeat``, both, "The spectrum of ``hold`` with noise of 500 and no hold, turned 40 ppm faster over the first acquisition window, so the first preset lands 756 units off the line. ``G`` turns, and block 227 ends with a half-symbol step. The first window after the wait (blocks 278 to 293, tracked blocks 197 to 212) lies more than 90° from lock after the pull-in time, so block 295 repeats the preset. The second preset lands 48 units off. ``repeat_event`` counted against the reading of this page, interpolants and moves bit for bit over 600 blocks"
   ``unstable``, both, "A noise-free spectrum that follows the loop on a 136 ppm line and starts Track (block 82) with ``G`` at 139.8°, past the bound of the step. The first window (blocks 82 to 97) ends negative, block 147 ends with a half-symbol step, no preset is repeated and ``G`` settles. Interpolants and moves bit for bit over 600 blocks"
   ``holdstep``, both, "The spectrum of ``repeat`` starting at 180°, so the first window (blocks 82 to 97) ends negative and block 147 ends with a half-symbol step, with ``hold`` on the CD blocks 140 to 209, over the end of the wait after the step. The window 210 to 225 ends negative within the pull-in time and block 227 repeats the preset. Interpolants, moves and ``repeat_event`` checked as in ``repeat``"
   ``ninety``, both, "A noise-free spectrum that follows the loop on a 136 ppm line and turns 7 ppm faster over the first acquisition window, so Track starts (block 82) with ``G`` at 93.4° and the preset 125 units off the line toward lock. No window ends negative, and no window after the pull-in time lies more than 90° from lock, so there is no step and no repeat. Interpolants, moves and ``repeat_event`` checked as in ``repeat``"
   ``stalled``, both, "A noise-free spectrum that follows the loop on a 136 ppm line and turns 8 ppm slower over the first acquisition window, so the first preset lands below the line and ``G`` stays between 86° and 103° from lock from the start of Track (block 82) to block 289. No window of the pull-in time ends negative. The window 274 to 289 (tracked blocks 193 to 208) lies more than 90° from lock, and block 291 repeats the preset. The new Track steps once (decided at block 438) and ``G`` settles. Interpolants, moves and ``repeat_event`` checked as in ``repeat``"
   ``long0``, both, "10^6 symbols at 0 ppm, exact accounting"
   ``long400``, both, "10^6 symbols with the symbol clock 400 ppm slow and a matching preset, exact accounting and moves"
   ``overflow``, full width, "A held step of -500 ppm (a line beyond the clock contract), one overflow with ``ovf_event`` and ``restart``, exact accounting"
   ``pull400n`` ``pullm400n``, reduced width, "Closed loop through ``rk_cdc`` with identity coefficients from ±400 ppm at the reset values of ``TR_CFG`` (narrow gear only), mean step error over 64 blocks within 450 (27 ppm) in the first window after one frame and within 150 (9 ppm) in the last window of 1250 blocks, no repeated preset"
   ``pull400`` ``pullm400``, reduced width, "The same with ``GEAR_BLOCKS`` at 128, so the wide gear at its reset gains serves the first 128 tracked blocks and the gear switch is covered"

The synthetic CD stream arrives 22 cycles (full width) or 27 cycles (reduced width) after each output block, the rk_cdc latency, so the full-width cases also check that every loop result is in time. The closed loop runs only in the reduced build because the full-width transforms take too long to build for every case. The model test ``test_half_step`` checks the window, the bound at 116.6°, the wait after a step and the sign rule of the NCO advance. ``test_repeat`` checks that the next negative window after a step repeats the preset two blocks later, that the next Track steps again, that a held block drops the repeat, that the gear does not move the check, and that a hold drops the window in progress, ends the wait and keeps the step. ``test_no_step_near_90_degrees`` starts Track at about 92° on a 136 ppm line with the preset 125 units off toward lock, and at 96.8° with the preset on the line, and checks that neither steps nor repeats and that ``G`` settles. ``test_step_then_repeat_on_a_missed_preset`` misses the line by 755 units and checks one step, one repeat and a settled ``G``. ``test_turned_error_after_a_step`` checks that exactly the 50 blocks after the step decision turn the sign of the error. Every case drives ``s_los`` from a fixed pattern of input groups (runs of 37 groups, every third run flagged) and checks ``m_los`` of every block against the group of its first base sample. Mid-run changes of the cfg inputs are not covered.

Pull-in study
-------------

``make tr-study`` runs the floating-point model on the channels of ten top-level cases and of ``tr_step_clean``, once with the design and once with each candidate change to acquisition and to the loop. It then runs the bit-exact model on the same channels and a few more, and the floating-point model on the BER points. The candidates are the following:

.. csv-table::
   :header: Variant, Change against the design

   ``no_step``, "No lock check, so no step and no repeat"
   ``acq7``, "No lock check, and ``ACQ_LOG2`` of 7 where the case leaves the reset value of 5 (``tap_read``, ``awgn_qpsk``, ``awgn_16qam`` and ``tr_step_clean``)"
   ``wide7``, "No lock check, and a wide gear of ``kp`` 7 for the first 128 tracked blocks"
   ``fold``, "No lock check, and ``err = Im(Gn) + sign(Im(Gn))*|Re(Gn)|`` while ``Re(Gn) < 0``, an error that keeps growing beyond 90°"
   ``no_repeat``, "The step of the design, and the preset is never repeated"
   ``main_rule``, "The earlier lock check, which judges every window on the sum of ``Re(Gn)``, steps on every negative window of the first ``cfg_gear_blocks + 64`` tracked blocks and repeats the preset after them"

The script also runs ``acq6``, ``wide7_256``, ``fold_acq7`` and ``design_acq7``, which the tables below leave out. The variants ``check90`` (a window of ``Re(Gn)`` alone under the step and repeat of the design), ``pull2``, ``pull8`` and ``pull4`` are no longer run, because the design judges the late windows on ``Re(Gn)`` itself and ``main_rule`` takes the place of ``pull4``.

Every figure of this section comes from ``make tr-study`` on the lock check above, but with the bound of the step at 135° from lock, before it was moved to 116.6°. The study was not run again with the bound of 116.6°. The payload BER is counted as in the top-level check, from the first frame start to the end of the case. Timing lock is the first block from which the phase of ``G``, averaged over 16 blocks, stays within 45° of lock to the end of the case. A dash means that it is not reached.

Floating-point model
^^^^^^^^^^^^^^^^^^^^

.. csv-table:: Floating-point model, payload BER
   :header: Case, ``no_step``, ``acq7``, ``wide7``, ``fold``, ``no_repeat``, ``main_rule``, Design, "Steps, repeats of the design"

   ``tap_read``, 0.445, 1.45e-2, 7.88e-2, 0.129, 0.445, 0.256, 0.196, "1, 1"
   ``freq_edge_m``, 9.64e-2, 9.64e-2, 6.54e-2, 7.06e-2, 5.80e-2, 5.80e-2, 5.80e-2, "1, 0"
   ``freq_in_m``, 0.152, 0.152, 7.73e-2, 3.81e-2, 5.50e-2, 5.50e-2, 5.50e-2, "1, 0"
   ``freq_edge_p``, 6.30e-2, 6.30e-2, 3.52e-2, 6.28e-2, 6.30e-2, 6.30e-2, 6.30e-2, "0, 0"
   ``freq_in_p``, 5.97e-2, 5.97e-2, 5.80e-2, 5.90e-2, 5.97e-2, 5.97e-2, 5.97e-2, "0, 0"
   ``acq_qpsk_p3_11``, 0.294, 0.294, 4.54e-2, 0.193, 0.294, 0.377, 0.391, "1, 1"
   ``acq_qpsk_1``, 1.60e-2, 1.60e-2, 3.01e-2, 1.60e-2, 1.60e-2, 1.60e-2, 1.60e-2, "0, 0"
   ``acq_16qam_1``, 5.08e-2, 5.08e-2, 4.90e-2, 5.08e-2, 5.08e-2, 5.08e-2, 5.08e-2, "0, 0"
   ``awgn_qpsk``, 4.76e-3, 1.79e-2, 3.35e-3, 4.74e-3, 4.76e-3, 4.76e-3, 4.76e-3, "0, 0"
   ``awgn_16qam``, 1.72e-2, 1.83e-2, 1.77e-2, 1.72e-2, 1.72e-2, 1.72e-2, 1.72e-2, "0, 0"
   ``tr_step_clean``, 8.21e-2, 6.20e-2, 9.64e-2, 8.19e-2, 8.21e-2, 0.229, 8.21e-2, "0, 0"

The lock check acts only in ``tap_read``, ``freq_edge_m``, ``freq_in_m`` and ``acq_qpsk_p3_11``. In every other case the design gives the figures of ``no_step``. On the -4 GHz channels (``freq_edge_m``, ``freq_in_m``) the timing phase at the start of Track lies 161° from lock, and the step brings timing lock from blocks 523 and 558 to block 239. With the step ``freq_in_m`` also reaches frame lock one frame earlier, at block 359 against 487, while ``freq_edge_m`` locks at block 231 either way.

In ``tap_read`` and ``acq_qpsk_p3_11`` the first Track makes no step, because no window of the pull-in time lies beyond the bound of the step, so ``no_repeat`` equals ``no_step`` there. The design repeats the preset after the pull-in time and steps in the next Track. ``tap_read`` then reaches timing lock at block 482 (468 with ``main_rule``) and keeps it, whereas ``acq_qpsk_p3_11`` never does with the design and does at block 644 with ``main_rule``. In ``tr_step_clean`` Track starts at 89.5°, and the design neither steps nor repeats. ``main_rule`` steps twice there and repeats once, and frame lock falls once and is held again from block 456.

``acq7`` locks ``tap_read`` but puts frame lock of both AWGN cases one frame later (block 241 against 113), so the reset value stays 5. ``wide7`` settles ``acq_qpsk_p3_11`` best of all variants, but it changes the reset gains that every case runs, doubles the BER of ``acq_qpsk_1``, and ``kp`` of 7 leaves about 22° of phase margin at the top of the ``K`` range (see PI loop). ``fold`` helps ``freq_in_m`` more than the step but leaves ``tap_read`` and ``acq_qpsk_p3_11`` near 0.13 to 0.19.

Bit-exact model
^^^^^^^^^^^^^^^

The bit-exact runs take the variants ``no_step``, ``no_repeat``, ``main_rule`` and the design through the lock check of this page. ``tr_step_fast`` is the line of ``tr_step_clean`` 136 ppm fast on seed 7 with the timing phase 42.1, which the script defines as a study channel. Frame lock is the first block of the model's status with frame lock. "Held from" is the first block of the frame lock that holds to the end of the case.

.. csv-table:: Bit-exact model
   :header: Case, "Timing lock, ``no_step``", "Timing lock, design", "Frame lock, design", "Held from, design", "BER, ``no_step``", "BER, design", "Own BER X/Y, design", "Steps, repeats"

   ``tap_read``, ``-``, 482, 113, 497, 0.443, 0.146, 0.037/0.040, "1, 1"
   ``freq_edge_m``, 525, 238, 359, 359, 3.59e-2, 7.55e-2, 0.017/0.017, "1, 0"
   ``freq_in_m``, 510, 239, 359, 359, 6.25e-2, 3.66e-2, 0.017/0.017, "1, 0"
   ``acq_qpsk_p3_11``, ``-``, 729, 232, 744, 0.252, 0.412, 0.176/0.174, "1, 1"
   ``freq_edge_p``, 635, 635, 231, 231, 5.26e-2, 5.26e-2, 0.025/0.026, "0, 0"
   ``freq_in_p``, 369, 369, 231, 231, 3.18e-2, 3.18e-2, 0.018/0.019, "0, 0"
   ``acq_qpsk_1``, 179, 179, 231, 231, 5.89e-2, 5.89e-2, 0.016/0.017, "0, 0"
   ``acq_16qam_1``, 179, 179, 231, 231, 4.96e-2, 4.96e-2, 0.022/0.022, "0, 0"
   ``awgn_qpsk``, 195, 195, 113, 113, 1.56e-2, 1.56e-2, 0.005/0.005, "0, 0"
   ``awgn_16qam``, 83, 83, 113, 113, 2.91e-2, 2.91e-2, 0.007/0.007, "0, 0"
   ``tr_step_clean``, 514, 514, 200, 200, 2.89e-2, 2.89e-2, 0.011/0.011, "0, 0"
   ``tr_step_fast``, 590, 590, 200, 200, 9.27e-3, 9.27e-3, 0.009/0.009, "0, 0"
   ``acq_qpsk_worst``, 179, 179, 330, 330, 5.28e-2, 5.28e-2, 0.016/0.017, "0, 0"
   ``acq_16qam_worst``, 179, 179, 330, 330, 5.75e-2, 5.75e-2, 0.022/0.022, "0, 0"

Without the lock check every case reaches frame lock at the same block as the design, and it holds frame lock to the end except in ``tap_read``, where it falls once and holds from block 1009. The step does not move frame lock in any case. In ``tr_step_clean``, ``tr_step_fast``, ``acq_qpsk_worst`` and ``acq_16qam_worst`` the design neither steps nor repeats, and ``no_repeat`` and ``main_rule`` give the figures of the design in every case but ``tap_read``, ``acq_qpsk_p3_11``, ``tr_step_clean`` and ``tr_step_fast``.

The step halves the time to timing lock of ``freq_edge_m`` and ``freq_in_m`` and lowers their polarization BER from 0.022 to 0.017 and from 0.027 to 0.017 (X). The payload BER of ``freq_in_m`` falls with it, but that of ``freq_edge_m`` doubles, which this study did not trace. In ``tap_read`` the repeat and the step that follows bring timing lock at block 482, and frame lock falls once and is held again from block 497. ``acq_qpsk_p3_11`` repeats, steps and falls out of frame lock in the same way, and its payload BER rises from 0.252 to 0.412.

``main_rule`` also repeats once and steps once in ``tap_read`` (timing lock at block 467, BER 0.148) and in ``acq_qpsk_p3_11`` (timing lock at block 643, BER 0.499). On the clean lines it acts where the design does not. In ``tr_step_clean`` it steps twice and repeats once, frame lock falls once and is held again from block 456, and the payload BER is 7.91e-2. In ``tr_step_fast`` it steps three times and repeats twice, and neither timing lock nor frame lock holds to the end (payload BER 0.497).

Repeat of a missed preset
^^^^^^^^^^^^^^^^^^^^^^^^^

The presets that miss the line are 2971 units in ``tap_read`` and 3015 in ``acq_qpsk_p3_11`` (bit-exact model), against 3145 to 3401 in the other cases on the same line clock (every case of the table but ``tr_step_clean`` and ``tr_step_fast``). In both the phase is still more than 90° from lock after the pull-in time, so the design repeats the preset. The loop then runs without correction for 134 blocks in ``tap_read`` and 230 blocks in ``acq_qpsk_p3_11`` (``ACQ_LOG2`` of 7), and frame lock falls once in both cases.

The BER points run with the firmware swap to the matched filter at block 477, where the reduced build makes it, and their BER is counted from block 512 as in ``make ber``. They are run in the floating-point model with ``no_repeat``, ``main_rule`` and the design. The lock check acts only in ``ber_qpsk_a``, whose preset of 3038 units misses the line as well. The design repeats the preset once and then steps once, which brings timing lock at block 706 against 1073 for ``no_repeat``. Frame lock falls once and is held again from block 743, and the BER from block 512 rises from 7.17e-2 to 0.288. ``main_rule`` gives the same figures. Every other BER point gives the same figures with all three variants.

On the RTL (``make top-tap_read``, ``top-acq_qpsk_p3_11``, ``top-freq_edge_m``, ``top-tr_step_clean`` and ``top-tr_step_fast``, reduced build) every LLR and counter of these cases equals the model.
