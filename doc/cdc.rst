Chromatic dispersion filter (rk_cdc)
====================================

``rk_cdc`` compensates chromatic dispersion by overlap-save filtering. For every block of 160 new interpolants per polarization it builds a window of 256 interpolants, transforms the windows of X and Y with two forward ``rk_fft`` instances, and multiplies every bin by the CD coefficient of the bank in use for the block. The output is the CD spectrum that rk_tr, rk_mimo and rk_upd take. The ports are listed in the unit interfaces page.

Window
------

The window of a block holds 96 old and 160 new interpolants in time order, old first. Window sample ``w[n]`` is the previous block's interpolant ``64 + n`` for ``n < 96`` and the current block's interpolant ``n - 96`` for ``n >= 96``. Both polarizations use the same window positions.

After the datapath reset the old part of the first window is zero. A control flag selects zeros in place of the stored old interpolants until the first block has been stored, so the data registers need no reset.

At reduced width the input carries 40 interpolants per beat and the transform takes 64 window samples per beat. The window is re-beated with a fixed latency of one cycle: transform beat ``b`` carries ``w[64*b]`` to ``w[64*b + 63]``. At full width the window goes to the transform in the cycle of the input beat.

Transform
---------

Each polarization goes through ``rk_fft`` with ``INVERSE = 0``, ``IN_W = 12`` and ``OUT_W = 14``. The arithmetic, the output bin order and the accuracy bound are given in the transforms page. The shift ``cfg_fft_scale`` is a tagged value. The unit keeps an applied copy, which it loads from ``cfg_fft_scale`` while ``rst_n`` is low and again at beat 0 of the block whose tag equals ``commit_tag`` while ``commit_pend`` is high. That block already uses the new value. The transform overflow flags are not reported.

Coefficient multiply
--------------------

Bin ``k`` of each polarization is multiplied by coefficient ``H[k]`` of the bank in use with ``rk_cmul`` (12 fraction bits):

* ``re = R(a_re*h_re - a_im*h_im, 12, 14)``
* ``im = R(a_re*h_im + a_im*h_re, 12, 14)``

``R`` rounds half up and saturates as defined in the transforms page. Bank 0 is ``cd_coef0_re`` and ``cd_coef0_im``, bank 1 is ``cd_coef1_re`` and ``cd_coef1_im``, both with coefficient ``k`` in element ``k``. The excess-band taper is part of the loaded table, and the unit applies nothing beyond the coefficients. Whether the table also holds the matched filter depends on the channel, as the settings for the impaired channel in the specification describe. The saturation of this multiply is not reported.

Bank swap
---------

The bank in use is decided once per block, when beat 0 of the block reaches the multiply, and is kept for every beat of the block, so no block mixes banks. The bank is ``cd_bank_sel``, or the other bank when ``cd_swap_pend`` is high and the tag of the block equals ``cd_swap_tag``. In that case ``cd_swap_done`` is asserted for one cycle, 19 cycles (full width) or 24 cycles (reduced width) after input beat 0 of the swap block.

rk_ctl flips ``cd_bank_sel`` and clears ``cd_swap_pend`` some cycles after the pulse. Until ``cd_bank_sel`` shows the new bank the unit keeps using the bank that it switched to, so the blocks that follow the swap block never fall back to the old bank. The same tag does not return for 256 blocks, so a late clear of ``cd_swap_pend`` cannot start a second swap.

Latency
-------

The latency is counted from the cycle of input beat 0 to the cycle of output beat 0, and the other beats follow on consecutive cycles. It contains the re-beat, the transform, one register for the bank decision and the three cycles of ``rk_cmul``.

.. csv-table::
   :header: Build, Re-beat, Transform, Decision, Multiply, Total

   Full width, 0, 18, 1, 3, 22
   Reduced width, 1, 22, 1, 3, 27

Accuracy
--------

Against a floating-point reference (the window transformed with ``numpy.fft.fft``, divided by ``2^S``, multiplied by the coefficients as ``h/4096``) every output bin lies within ``e*|h|/4096 + 0.71`` of the reference, in LSB, where ``e`` is the transform bound of the block and ``|h|`` the coefficient magnitude. The bound holds for blocks without saturation.

Verification
------------

The unit test in ``dv/unit/cdc`` sends 32 blocks of Gaussian interpolants at the nominal level. The first twelve blocks use random coefficient tables, with a commit of a new scale at tag 5 and a bank swap at tag 7. The next twelve use a bank of ones and a bank of ``j``, with a swap at tag 17, so every block shows which bank it used. A datapath reset then arrives with two blocks in flight, and six blocks with tags from 0 follow from the first cycle after the reset. The testbench stands in for rk_ctl and flips ``cd_bank_sel`` six cycles after each ``cd_swap_done``, so the next block at full width and at reduced width is decided before the flip.

``check.py`` compares every output block bit for bit with ``rk_model.cdc``, checks it against the floating-point reference and the bound above for the bank and scale that the request schedule gives, checks that every block of the ones and ``j`` phases lies wholly in one bank, and compares the output files of the two builds. ``dv/checkers/rk_cdc_chk.sv`` checks the stream rules, the single-cycle swap pulse and that the bank does not change inside a block.

.. csv-table::
   :header: Build, Blocks out, rk_model.cdc, Float bound, Other build

   16 4, 30 (2 dropped by the reset), Bit exact, Held, Identical
   160 1, 30 (2 dropped by the reset), Bit exact, Held, Identical

``make synth`` times rk_cdc in the reduced build with its transforms and complex multipliers as black boxes. Its worst setup slack is +1095.0 ps before layout (README, unit timing).
