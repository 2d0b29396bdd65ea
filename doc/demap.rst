Demapper (rk_demap)
===================

``rk_demap`` turns the corrected symbols from rk_cpr into max-log LLRs, four per symbol for DP-16QAM and two per symbol for DP-QPSK, scaled by the inverse noise variance and saturated to 5 bits. Every symbol is handled on its own, so the unit is a fixed-latency pipeline with one output beat per input beat. It also marks the beat in which a frame starts. The ports are listed in the unit interfaces page.

Constellation and bit order
---------------------------

Each symbol carries the bits ``b0`` to ``b3``. The real part (I) carries ``b0`` and ``b2`` and the imaginary part (Q) carries ``b1`` and ``b3``. The levels per dimension are Gray coded as follows.

.. csv-table::
   :header: Mode, Sign bit (b0 or b1), Magnitude bit (b2 or b3), Level

   16QAM, 0, 0, +256
   16QAM, 0, 1, +768
   16QAM, 1, 0, -256
   16QAM, 1, 1, -768
   QPSK, 0, none, +572
   QPSK, 1, none, -572

Training and pilot symbols follow the QPSK row in both modes, so a 0 bit maps to a positive level as in the frame definition. The demapper does not treat them apart from the payload.

LLR ``j`` of symbol ``i`` of a beat is placed in bits ``[20*i + 5*j +: 5]`` of ``m_llr_x`` or ``m_llr_y``, two's complement. ``j`` is the bit index, so ``j = 0`` is ``b0`` (I sign), 1 is ``b1`` (Q sign), 2 is ``b2`` (I magnitude) and 3 is ``b3`` (Q magnitude). In QPSK mode LLRs 2 and 3 are 0. A positive LLR means that the bit is more likely 0.

LLR arithmetic
--------------

A noise scale ``N`` is the inverse of the noise variance per real dimension, unsigned with 8 fraction bits, with the variance counted in units of ``A^2`` (``A`` = 256 symbol LSBs). It equals ``2^24 / sigma^2`` when ``sigma^2`` is in squared symbol LSBs. Each polarization of a block uses its own ``N`` (see Noise scale below), from which its scale ``S`` is formed:

* 16QAM: ``S = N``
* QPSK: ``S = floor((572*N + 128) / 256)``

Each dimension value ``y`` (12-bit signed, ``x_re`` ``x_im`` ``y_re`` ``y_im`` alike) gives one or two metrics.

.. csv-table::
   :header: Mode, LLR, Metric m

   16QAM, sign bit, "``y`` when ``-512 <= y <= 512``, ``2*y - 512`` when ``y > 512``, ``2*y + 512`` when ``y < -512``"
   16QAM, magnitude bit, "``512 - |y|``"
   QPSK, sign bit, ``y``

The LLR is

* ``LLR = min(15, max(-15, floor((m*S + 16384) / 32768)))``

which is the max-log LLR ``(min over bit 1 of |y - s|^2 - min over bit 0 of |y - s|^2) / (2*sigma^2)``, rounded half up and saturated to ±15. The value -16 never occurs. The product ``m*S`` is exact (``m`` fits 14 bits and ``S`` 18 bits).

As an example, with ``noise_scale`` 0x100 a 16QAM dimension at ``y = 300`` gives a sign LLR of ``floor((300*256 + 16384) / 32768) = 2`` and a magnitude LLR of ``floor((212*256 + 16384) / 32768) = 2``.

Mode, scale select and commit
-----------------------------

``cfg_qam16``, ``cfg_noise_ovr`` and ``noise_scale`` are tagged. The unit keeps an applied copy of each, which follows the input while ``rst_n`` is low. After reset it loads all three when beat 0 of the block whose tag equals ``commit_tag`` is presented while ``commit_pend`` is high. That block and the blocks after it use the new values. ``commit_done`` is asserted for one cycle, in the cycle after that beat 0, and ends the commit. ``m_llr_qam16`` shows the mode used for each output beat, and ``beat_qam16`` shows the mode applied to the beat at the input in the same cycle, for the monitor in rk_ctl.

Noise scale
-----------

The applied ``cfg_noise_ovr`` selects the scale of both polarizations. When it is 1, ``N`` is the applied ``noise_scale`` (``MODE.NOISE_OVR``, reset value 1, so firmware owns the scale after reset). When it is 0, ``N`` is the estimate of each polarization.

The estimates ``E_x`` and ``E_y`` come from the monitor in rk_ctl on ``mon_scale_x`` and ``mon_scale_y``. A cycle with ``mon_scale_valid`` makes the values and ``mon_scale_tag`` pending, and replaces any estimate still pending. The pending estimate becomes ``E_x`` and ``E_y`` when beat 0 of the block whose tag equals ``mon_scale_tag`` is presented, and that block is the first to use it. While ``rst_n`` is low the pending estimate is dropped and ``E_x`` and ``E_y`` follow ``noise_scale``, so the first blocks after a reset use the firmware value until the monitor delivers. The monitor gives each estimate the tag of the last block of its window plus ``RK_EP_NOISE`` (48), so a change of scale reaches the same block in both builds. A commit and an estimate that take effect on the same block are both applied to it.

.. csv-table::
   :header: Port, Dir, Width, Meaning

   ``cfg_noise_ovr``, in, 1, "Scale select, tagged, 1 for ``noise_scale``"
   ``mon_scale_valid``, in, 1, "An estimate is presented"
   ``mon_scale_tag``, in, TAG, "Block that first uses the estimate"
   ``mon_scale_x`` ``mon_scale_y``, in, 16, "Estimates ``E_x`` and ``E_y``"
   ``beat_qam16``, out, 1, "Mode applied to the input beat of this cycle"
   ``m_llr_block``, out, 1, "High with beat 0 of every output block"

The scale registers of the multiplier stage are copied once per group of six symbols and per polarization. One register that drove every multiplier of the stage missed the clock by 84 ps before layout (``make synth``). With the copies the stage still missed by 51 ps (``make synth``, reduced build), with the 14 x 18 multiply itself as the worst path. The multiply is therefore split into two registered products, one by the low nine bits of ``S`` and one by the high nine bits, and the rounding stage adds them together with the rounding constant. The result is the same exact product, and the latency stays at 5 cycles. The ``make synth`` run of rk_demap after the split was stopped by its 40-minute limit in ABC on the shared machine, so the slack of the split stage has not been measured.

Frame sideband
--------------

For a beat ``b`` of the block with tag ``t``, sampled with ``frame_lock``, ``frame_sym`` and ``frame_ref_tag`` in the cycle that the beat is presented:

* ``m_llr_sof`` is 1 when ``frame_lock`` is 1, ``(t - frame_ref_tag) mod 128`` is 0 and ``b*SY <= frame_sym < (b + 1)*SY``
* ``m_llr_sof_pos`` is ``frame_sym - b*SY`` on that beat and 0 on every other beat

``SY`` is 120 at full width and 30 at reduced width. A ``frame_sym`` of 120 or more never marks a beat.

Latency and reset
-----------------

Every output appears 5 cycles after its input beat in both builds, together with ``m_llr_valid``, ``m_llr_qam16`` and the sideband. ``m_llr_valid`` and ``m_llr_sof`` are low from the first cycle of ``rst_n`` and in the first 5 cycles after it. Their pipeline registers still show the beat of the cycle before in the first reset cycle, so both are gated with ``rst_n`` at the output. ``commit_done`` is registered and is low from the second cycle of ``rst_n``. The LLR data are undefined while ``m_llr_valid`` is low.

Verification
------------

The unit test in ``dv/unit/demap`` sends 48 blocks with noisy QPSK and 16QAM symbols, 15% of them drawn over the whole 12-bit range so that the LLRs saturate. Six tagged commits change the mode, the scale select and the override scale (tags 6, 10, 20, 26, 30 and 40), with the inputs changed two blocks before each commit tag. Between commits ``noise_scale`` changes at random, and no block may use it. Estimates from 0x10 to 0xFFFF arrive on beat 0 of every third block for the block three tags later, and some are replaced by a later estimate before their tag. A reset of 3 cycles follows block 35 with no gap, while ``cfg_qam16`` is 1 and ``cfg_noise_ovr`` is 0, so that the beats in flight are lost and the next blocks run in 16QAM on the reset scale without a commit. The frame reference is set so that several blocks are frame block 0, and ``frame_lock`` drops now and then. The case ``reset_busy`` sends the six blocks before the reset with no gap and makes the reset one cycle long, so that a beat leaves in the first reset cycle in both builds. The testbench samples the outputs after the inputs of each cycle, so it sees the reset of that cycle.

.. csv-table::
   :header: Check, Reference, Bound
   :widths: 40, 40, 20

   Every LLR, "closed-form max-log over the constellation with ``sigma^2 = 2^24 / N`` per polarization", "exact in 16QAM, one step in QPSK where the rounded ``S`` can move the rounding"
   Scale and mode of every block, rules of this page against ``rk_model.demap``, exact
   Every LLR, transaction-level model, exact
   ``m_llr_valid``, "input valid five cycles earlier with no reset in between or in the output cycle", exact
   ``m_llr_qam16`` ``m_llr_sof`` ``m_llr_sof_pos``, rules of this page, exact
   ``commit_done``, cycle after each commit block (six pulses), exact
   ``m_llr_block``, "``m_llr_valid`` of a beat 0, every cycle", exact

The bound checker ``rk_demap_chk`` asserts consecutive input beats, no valid or frame start from the first cycle of reset, no estimate still pending after a reset cycle, no LLR of -16, the sideband only with valid and within the beat, and single ``commit_done`` pulses.

Results
^^^^^^^

.. csv-table::
   :header: Build, Command, Result

   Reduced width, ``scripts/run_test.sh dv/unit/demap 16 4``, "Pass (188 beats, 4 lost to the reset as expected)"
   Full width, ``scripts/run_test.sh dv/unit/demap 160 1``, "Pass (45 beats, 3 lost to the reset as expected)"
   Reduced width, ``scripts/run_test.sh dv/unit/demap 16 4 reset_busy``, "Pass (187 beats, 5 lost to the reset as expected)"
   Full width, ``scripts/run_test.sh dv/unit/demap 160 1 reset_busy``, "Pass (43 beats, 5 lost to the reset as expected)"
