Equalizer (rk_mimo)
===================

``rk_mimo`` equalizes both polarizations in the frequency domain. Every block of 256 CD-compensated bins per polarization passes a 2x2 complex butterfly per bin, is folded onto 192 bins, goes through two inverse 192-point ``rk_fft`` instances (X and Y), and loses 36 symbols at each end of the window. The 120 kept symbols per polarization then pass the polarization tracker, a single 2x2 complex matrix per block that is adapted every block from the blind error at its own output. The ports are listed in the unit interfaces page.

Notation
--------

All values are integers. ``floor`` rounds toward minus infinity and ``>>`` is an arithmetic right shift (``floor(v / 2^s)``). ``sat_W(v)`` clamps ``v`` to ``-2^(W-1)`` to ``2^(W-1) - 1``. ``rnd_s(v)`` is ``floor((v + 2^(s-1)) / 2^s)``, the round half up of the specification. Real and imaginary parts are rounded and saturated separately. Complex products are written out in full and are exact before the rounding.

Weight banks
------------

The weights live in two banks of flip-flops without reset, an active bank that feeds the butterfly and a shadow bank that takes writes. A bank holds four entries (``xx`` ``xy`` ``yx`` ``yy``, entry codes 0 to 3 from ``RK_W_XX`` to ``RK_W_YY``) for each of the 256 bins in natural order. Every weight is 14-bit signed with 12 fraction bits, so 4096 is 1.0.

.. csv-table::
   :header: Access, Port group, Behaviour

   Wide write, ``w_wr_*``, "Writes entry ``w_wr_entry`` of bins ``i*B + w_wr_beat`` from element ``i`` of ``w_wr_re`` and ``w_wr_im`` into the shadow bank"
   Single write, ``w_one_*``, "Writes entry ``w_one_entry`` of bin ``w_one_bin`` into the shadow bank"
   Wide read, ``w_rd_*``, "Returns entry ``w_rd_entry`` of bins ``i*B + w_rd_beat`` of the active bank in element ``i``, one cycle after the request"
   Single read, ``tap_rd_*``, "Returns entry ``tap_rd_entry`` of bin ``tap_rd_bin`` of the active bank, two cycles after the request"

Both writes take effect at the end of the cycle in which they are presented. When both hit the same word in one cycle, the single write wins. A read returns the bank as it stood in the cycle of the request.

Swap
^^^^

A swap copies the whole shadow bank into the active bank. It happens when beat 0 of the block whose tag equals ``swap_tag`` is presented at the input while ``swap_pend`` is high. That block is the first to use the new weights in every beat, so no block ever mixes the two banks. ``swap_done`` is asserted for one cycle, in the cycle after that beat 0. A write in the same cycle as the swap lands in the shadow bank only, and the copy takes the shadow bank as it stood before that write.

Identity override
^^^^^^^^^^^^^^^^^

Because the banks have no reset, ``rst_n`` sets an identity override. While it is set, the butterfly and both read ports see ``xx = yy = 4096 + 0j`` and ``xy = yx = 0`` for every bin, whatever the banks hold. The first swap after reset clears the override in the same cycle that it copies the shadow bank, so you must fill the whole shadow bank before you request that swap. Writes to the shadow bank are accepted while the override is set, but not while ``rst_n`` is low.

Tagged configuration
--------------------

``cfg_qam16`` and ``cfg_fft_scale`` are tagged. rk_mimo keeps an applied copy of each. While ``rst_n`` is low the applied copies follow the inputs. After reset they load the inputs when beat 0 of the block whose tag equals ``commit_tag`` is presented while ``commit_pend`` is high, and that block is the first to use the new values. ``cfg_trk_shift`` and ``freeze`` are sampled in the cycle that carries beat 0 of a block on ``t_*``, and they hold for that block. ``cfg_eq_lock_thresh`` is used as it stands when the lock rule evaluates a block.

Butterfly
---------

For every bin ``k`` of a block, with ``x`` and ``y`` the input bins of the two polarizations and ``w`` the weights of that bin, the butterfly forms

* ``ux_re = sat_14(rnd_12(wxx_re*x_re - wxx_im*x_im + wxy_re*y_re - wxy_im*y_im))``
* ``ux_im = sat_14(rnd_12(wxx_re*x_im + wxx_im*x_re + wxy_re*y_im + wxy_im*y_re))``
* ``uy_re = sat_14(rnd_12(wyx_re*x_re - wyx_im*x_im + wyy_re*y_re - wyy_im*y_im))``
* ``uy_im = sat_14(rnd_12(wyx_re*x_im + wyx_im*x_re + wyy_re*y_im + wyy_im*y_re))``

The four products of each sum are added exactly, with the rounding constant, before the shift. The identity override therefore passes the input bins through unchanged.

Fold
----

The fold maps the 256 butterfly outputs ``u(k)`` onto the 192 inverse-transform bins ``f(j)``. Counting bins as frequencies from -128 to 127, bins 96 to 127 add onto -96 to -65, bins -128 to -97 add onto 64 to 95, and bins -96 to 95 map directly. In natural indices this is

.. csv-table::
   :header: Inverse bin j, Value f(j)

   0 to 63, ``u(j)``
   64 to 127, ``sat_14(u(j) + u(j + 64))``
   128 to 191, ``u(j + 64)``

Bins ``j`` and ``j + 64`` travel in the same beat, so the fold needs nothing from another beat. Bin ``j`` leaves in element ``j div B`` of beat ``j mod B``, which is the input order of the inverse transform.

Inverse transform and discard
-----------------------------

Each polarization goes through ``rk_fft`` with ``INVERSE = 1``, ``IN_W = 14`` and ``OUT_W = 14``, and with the applied ``cfg_fft_scale`` of the block. The transform page gives its arithmetic. Of its 192 output points ``v(n)``, points 36 to 155 are kept and saturated to the symbol word:

* ``t(i) = sat_12(v(36 + i))`` for ``i`` from 0 to 119

No shift is applied at this point. The kept symbols are re-beated to ``SY`` symbols per beat (symbol ``i`` in element ``i mod SY`` of beat ``i div SY``) and leave on ``t_*`` with the block's tag. This is the tracker input stream.

The default ``cfg_fft_scale`` of 0x55 divides by 16, so with identity weights a CD spectrum at its nominal level gives symbols near their nominal level.

Polarization tracker
--------------------

The tracker applies the matrix ``R(b)`` of block ``b`` to every kept symbol pair of that block. The matrix is held in an accumulator ``A`` of 20-bit signed words with 18 fraction bits per real component, and the applied matrix is its rounded copy

* ``R = sat_14(rnd_6(A))`` per real component, 14-bit with 12 fraction bits

which leaves on ``m_trk_re`` and ``m_trk_im`` (``xx`` ``xy`` ``yx`` ``yy`` from element 0) with every beat of the block. The tracker output is

* ``zx_re = sat_12(rnd_12(Rxx_re*tx_re - Rxx_im*tx_im + Rxy_re*ty_re - Rxy_im*ty_im))``
* ``zx_im = sat_12(rnd_12(Rxx_re*tx_im + Rxx_im*tx_re + Rxy_re*ty_im + Rxy_im*ty_re))``

and ``zy`` likewise with ``Ryx`` and ``Ryy``. The symbols ``zx`` and ``zy`` leave on ``m_*``.

Error
^^^^^

The error of every output symbol ``z`` (120 per polarization per block) is a constant-modulus error, so it needs no carrier phase. With ``p = z_re^2 + z_im^2`` and the radius ``K`` of the mode:

* ``d = sat_14(rnd_8(p - K))``
* ``e_re = sat_14(rnd_10(z_re*d))`` and ``e_im = sat_14(rnd_10(z_im*d))``

.. csv-table::
   :header: Mode, K, Meaning

   QPSK, 654368, "2*572^2"
   16QAM, 865075, "``E|s|^4 / E|s|^2`` of 16QAM with the levels ±A and ±3A, A = 256, rounded"

The mode is the applied ``cfg_qam16`` of the block.

Gradient and update
^^^^^^^^^^^^^^^^^^^

In QPSK the gradient of each entry is summed exactly over the 120 symbols ``i`` of the block, where ``t`` is the tracker input of the same symbol and ``e`` the error of the output row that the entry feeds:

* ``G_rc_re = sum(e_r_re*t_c_re + e_r_im*t_c_im)``
* ``G_rc_im = sum(e_r_im*t_c_re - e_r_re*t_c_im)``

for the row ``r`` and column ``c`` in ``xx`` (``e_x``, ``t_x``), ``xy`` (``e_x``, ``t_y``), ``yx`` (``e_y``, ``t_x``) and ``yy`` (``e_y``, ``t_y``). Each sum fits in 34 bits. With ``s = cfg_trk_shift + 10``, the step of each real component is ``g = rnd_s(G)``.

In 16QAM the tracker keeps only the rotation part of the correlation ``C = sum(e z^H)`` of the error with the tracker output, and leaves the gain to the frequency-domain update. The skew-Hermitian part ``(C - C^H) / 2`` has four real values, summed exactly over the block with ``z`` the output symbol:

* ``p = sum(ex_im*zx_re - ex_re*zx_im)`` and ``q = sum(ey_im*zy_re - ey_re*zy_im)``
* ``a = sum(ex_re*zy_re + ex_im*zy_im - ey_re*zx_re - ey_im*zx_im)``
* ``b = sum(ex_im*zy_re - ex_re*zy_im + ey_im*zx_re - ey_re*zx_im)``

Each sum fits in 34 bits. They are rounded to ``P = rnd_s(p)``, ``Q = rnd_s(q)``, ``Ar = rnd_(s+1)(a)`` and ``Br = rnd_(s+1)(b)``, which form ``S = [[jP, Ar + jBr], [-Ar + jBr, jQ]]``, and the step is the product with the matrix ``R(b)`` of the same block:

* ``g = rnd_12(S R)`` per real component, with every product of the 2x2 complex matrix product summed exactly before the rounding

The tracker as built runs the second-order loop below, which adds a rate term to these steps and replaces the leak. The first-order loop, which the models keep for studies (``loop="first"`` of ``rk_model.mimo.Mimo`` and ``rk_float.FIRST_ORDER_LOOP``), leaks toward identity. With the leak applied to the accumulator ``A(b)`` of the same block, its update of block ``b`` in either mode is, per real component,

* ``L = rnd_12(A(b) - I)``, where ``I`` is 262144 (1.0) in the real part of ``xx`` and ``yy`` and 0 elsewhere
* ``U(b) = sat_20(-(g + L))``

The leak pulls the matrix toward identity by 2^-12 of its distance per block. It keeps the rotation that the tracker shares with the frequency-domain weights from drifting, and it is slow enough that the frequency-domain update absorbs the static part first. Note that the rounding of ``L`` gives no leak while an entry lies within 2^-7 of identity.

Choosing the step
^^^^^^^^^^^^^^^^^

The figures of this section were taken with the first-order loop. The loop delay of 16 blocks limits the step. A loop that applies its correction 16 blocks late is stable only for a loop gain below 2 sin(pi/66), about 0.095, and at ``cfg_trk_shift`` = 4 a DP-QPSK stream at the nominal level has a gain of 0.091. On a DP-QPSK stream mixed by a fixed rotation of 0.6 rad, the transaction-level model of this page locks after about 100 blocks at 4, and a value of 3 oscillates. The register default is 6.

The 16QAM update has no gain direction, so it takes a larger step. Under the 1 Mrad/s rotation of the targets you should set 3 for DP-16QAM and 5 for DP-QPSK. At 2 the 16QAM loop diverges. Note that the rotation step is exact only to first order, so every step raises the gain of ``R`` slightly and the leak must take it back. With identity weights and a fixed mixing of 0.6 rad, the tracker alone at 3 grows its gain without bound, while at 4 to 6 it separates the outputs. Shift 3 therefore relies on the frequency-domain weights to hold the static mixing, as they do under the targets.

Effect point
^^^^^^^^^^^^

The update from block ``b`` first acts on block ``b + 16`` (``RK_EP_TRK``) in both builds. For each block ``b`` in the order of arrival,

* ``A(b) = sat_20(A(b') + U(b - 16))``

where ``b'`` is the block before ``b``. The term ``U(b - 16)`` is the update of the last block whose tag equals the tag of ``b`` modulo 16, and it is 0 when no such block has reached the tracker's update since reset. While ``freeze`` is high for block ``b``, ``A(b) = A(b')`` and ``U(b - 16)`` is dropped. ``U(b)`` is still formed and stored, so the 16 blocks after ``freeze`` falls add the updates of the last 16 frozen blocks. Reset sets ``A`` to identity (262144 in the real part of ``xx`` and ``yy``, 0 elsewhere), so the first block after reset is applied with ``R = I``.

Row exchange
^^^^^^^^^^^^

rk_sync asks for a row exchange with ``exchange_valid`` and ``exchange_tag`` when it finds the training on the crossed outputs (``doc/sync.rst``). The tracker holds one request. When beat 0 of the block whose tag equals ``exchange_tag`` reaches the tracker, ``A`` and the 16 stored updates trade rows before the update of that block is added:

* ``A'(xx) = A(yx)``, ``A'(xy) = A(yy)``, ``A'(yx) = A(xx)`` and ``A'(yy) = A(xy)``, and the same for every stored ``U``
* ``A(b) = sat_20(A'(b') + U'(b - 16))``, or ``A(b) = A'(b')`` while ``freeze`` is high

An update of a block before the exchange block that is still in the pipeline when the exchange is applied is written in the new row order. A training-derived swap on the same block wins, so the tracker is preset or set to identity (see "Preset at a training-derived swap") and the exchange is dropped.

Equalizer lock
^^^^^^^^^^^^^^

``eq_lock`` comes from the mean error power over the last 16 blocks. In QPSK the lock error ``d`` of a symbol is its blind error. In 16QAM it is the distance to the nearest ring, ``d = sat_14(rnd_8(p - K))`` with ``K`` from the table below, and it is used for the lock rule only.

.. csv-table::
   :header: Condition, K, Meaning

   ``p < 393216``, 131072, "Inner ring, 2*A^2"
   ``393216 <= p < 917504``, 655360, "Middle ring, 10*A^2"
   ``p >= 917504``, 1179648, "Outer ring, 18*A^2"

The thresholds 6*A^2 and 14*A^2 pick the nearest ring in power, and a tie goes to the outer ring. For each lock error ``d`` of both polarizations, ``w = (d >> 4)^2``. The block power is ``P(b) = floor(sum(w) / 256)`` over the 240 errors of the block, and ``S(b)`` is the sum of ``P`` over block ``b`` and the 15 blocks before it. After each block:

.. csv-table::
   :header: Condition, eq_lock
   :widths: 60, 20

   "Fewer than 16 blocks since reset", 0
   "``S(b) < 16*cfg_eq_lock_thresh``", 1
   "``S(b) >= 32*cfg_eq_lock_thresh``", 0
   Otherwise, unchanged

The equalizer locks when the mean block power falls below the threshold and releases when it reaches twice the threshold. A block power of about 2048 (the register default) corresponds to an RMS of ``p - K`` near 0.29 of ``K`` in QPSK. ``eq_lock`` takes its new value 9 cycles after the last beat of the block leaves on ``m_*``, in both builds. In that cycle ``eq_lock_valid`` is asserted for one cycle with the tag of the block on ``eq_lock_tag``, for every block and also in the first 16 blocks after reset, when ``eq_lock`` is 0. rk_upd keeps the lock after each block by this tag (``doc/upd.rst``). At the Es/N0 where DP-QPSK reaches a BER of 1e-2, the error power of a converged equalizer lies above the reset threshold, so you must raise the threshold there (``doc/specification.rst``).

The 16QAM lock rule does not use the constant-modulus error, because its power cannot tell a separated output from an unequalized one. The three rings of 16QAM lie at 2, 10 and 18 A^2 around the radius of 13.2 A^2, so a clean separated output at unity gain has a block power of about 10,100, while a Gaussian output of the same power has about 10,700. The ring distance is small on a separated output and large on a mixed one. It is bounded, so an output that settles at a wrong gain can still pass the threshold, but the constant-modulus error has no stable point at a low gain (see below).

Choice of the 16QAM error and tracker
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

An earlier design used a radius-directed error for 16QAM (the nearest of the rings 2, 10 and 18 A^2) and the QPSK gradient in both modes. That error pulls the two outputs apart only while the output gain is close to 1. Noise spreads the middle ring across both ring thresholds, so at the 16QAM reference Es/N0 of 13.9 dB it stops pulling on the gain near a gain of 0.9, and at 0.85 and below its pull toward separated outputs vanishes or reverses. The blind adaptation of the target channel reaches a gain of about 0.8, so the outputs kept their mixing and turned with the 1 Mrad/s rotation.

The constant-modulus error settles near a gain of 0.97 and pulls the outputs apart two to three times as hard. With the QPSK gradient it still does not follow the rotation, because the gain direction of the tracker is three to five times steeper than the polarization direction and limits the step. At ``cfg_trk_shift`` = 5 the outputs lag the rotation by 0.14 to 0.20 rad, and at 4 the gain swings between 0.72 and 1.10. The rotation update removes the gain direction from the tracker. Note that the output gain then drifts down under rotation (from 0.98 to 0.87 over the run of ``ber_16qam_b``), and the runs are too short to show where it settles.

``make tracker-study`` runs the floating-point model with each variant on the channels of the top-level cases. The table gives the BER. The built design runs at the registers of each case (shift 3 under the targets and 6 in ``awgn_16qam``), and the variants with the QPSK gradient run at shift 6 and do not exchange rows.

.. csv-table::
   :header: Case, Built design, Constant-modulus error with the QPSK gradient, Radius-directed error with the QPSK gradient

   ``ber_16qam_static_b``, 1.66e-2, 1.64e-2, 7.95e-2
   ``ber_16qam_b``, 2.07e-2, 0.444, 0.495
   ``acq_16qam_2``, 1.87e-2, 0.413, 0.490
   ``awgn_16qam``, 5.58e-3, 5.27e-3, 6.76e-3

At shift 2 the built design diverges in ``ber_16qam_b`` (BER 0.500).

DP-QPSK keeps its gradient. With the rotation update at shift 5 the floating-point model of ``ber_qpsk_b`` reaches a BER of 0.212 against 2.76e-2, as its mixing grows to 0.76 rad. At shift 3 the rotation update gives 1.47e-2 in ``ber_qpsk_b`` and 1.34e-2 in ``acq_qpsk_1``, against 2.76e-2 and 2.38e-2, with a mixing of at most 0.14 rad, but the gain drifts from 0.86 to 0.64 over the run of ``ber_qpsk_b``.

Second-order loop
^^^^^^^^^^^^^^^^^

The first-order loop above lags a rotation at constant speed by that speed over its loop gain, and the 16-block delay keeps the gain low. Under the 1 Mrad/s rotation of the targets (1.9 mrad per block) the DP-QPSK outputs lag by 0.16 to 0.27 rad, which is most of the tracking penalty of ``make ber``. The tracker is therefore specified as a second-order loop with a different leak, described here in real values and under "Arithmetic" below in integers. The RTL runs this loop, and so do the transaction-level model (``loop="second"`` of ``rk_model.mimo.Mimo``, its default) and the floating-point model (``rk_float.SECOND_ORDER_LOOP``, its default). The study figures below come from the floating-point model (``make tracker-study``).

A rate term ``W`` is formed with every update and added to it, so the matrix keeps turning at the speed that the updates have measured. ``W`` takes the part of each update that comes from the block, scaled by 2^-8, on every block without ``freeze``. With ``g`` the QPSK step and ``S`` the 16QAM skew matrix of the first-order loop, and ``L`` the leak below:

* QPSK: ``D(b) = g(b) + L(b)``, ``W(b) = W(b') + 2^-8 D(b)`` and ``U(b) = -(D(b) + W(b))``
* 16QAM: ``W(b) = W(b') + 2^-8 S(b)`` and ``U(b) = -((S(b) + W(b)) R + L(b))``

In QPSK ``W`` is a matrix step like ``U``. In 16QAM it is a skew-Hermitian matrix like ``S``, so it can only turn the matrix.

The leak no longer pulls toward identity. Such a leak also pulls the gain of a matrix that holds a turn ``θ`` toward ``cos θ``, and under rotation the tracker holds the turn of the channel (see below). The leak then drives the tracker gain down faster than the frequency-domain weights can follow. Over the long run of ``slip_16qam`` the output gain falls to 0.58 and the BER reaches 0.30, with the first-order loop as built and with the second-order loop alike. The leak of the second-order loop pulls ``A`` toward the nearest unitary matrix instead, with ``M`` the value of ``A`` (1.0 at 2^18):

* ``L = 2^-8 (M M^H - I) M / 2``, in the units of ``A``

It corrects the gain and the unequal singular values of the matrix and leaves its turn alone. It is 16 times as strong as the leak of the first-order loop, because nothing else holds the gain of the 16QAM tracker. Every noisy turn step raises that gain slightly, and at 2^-12 the float tracker alone, fed clean DP-16QAM under the rotation of the targets, grows its gain without bound after about 1400 blocks.

.. csv-table::
   :header: Mode, ``cfg_trk_shift`` under the targets, Proportional step, Rate step, Loop gain per block, Phase margin at 16 blocks

   DP-QPSK, 5, 2^-15, 2^-23, 0.011 to 0.023, 61 to 60 degrees
   DP-16QAM, 3, 2^-13, 2^-21, 0.049 to 0.066, 42 to 27 degrees

The loop gain is the fraction of an angle error that one update takes back. The floating-point study measures it by turning the applied matrix of a settled block by ±0.02 rad. The lower figure is the median over the blocks of ``ber_qpsk_b`` and ``ber_16qam_static_b`` with the second-order loop, and the upper one is taken on clean symbols at the nominal level. The phase margin is that of the loop ``K z^-16 (1 + 2^-8 / (1 - z^-1)) / (1 - z^-1)`` at its crossover. The first-order loop at the same gains has 80 to 70 degrees in QPSK and 46 to 31 degrees in 16QAM. ``make tracker-study`` prints both figures.

A rotation at constant speed leaves no steady error in the linear loop, and the leak does not act on the turn. The mean output mixing under the rotation of the targets is 0.05 rad in DP-QPSK, against 0.04 rad without rotation, and 0.02 rad in DP-16QAM, the same as without rotation (table below).

Handover to the frequency-domain weights
""""""""""""""""""""""""""""""""""""""""

The tracker and the frequency-domain weights share the matrix. If the rate could cancel the leak, every split of a static matrix between the two stages would be at rest, and gradient noise would walk the split until a matrix saturates. No explicit handover is needed, because of three rules:

* In QPSK the rate takes the leak together with the gradient. The loop is then at rest only where the gradient balances the leak, as in the first-order loop, so the frequency-domain update sees the residual error and takes back the gain and the unequal singular values.
* In 16QAM the rate is skew-Hermitian, and the leak is a Hermitian matrix times ``M``, so the rate cannot cancel it.
* The turn is left to the tracker. A unitary tracker matrix has every entry within ±1 and cannot saturate ``A``, and the frequency-domain update, with a loop of about 120 blocks, cannot follow 1 Mrad/s anyway.

The tracker matrix therefore stays near a unitary matrix, not near identity. A fold of the tracker into the weights at every swap also holds it near identity, but it needs a 2x2 product for every bin in the weight path of rk_upd. The floating-point model shows these rules to hold over the long run of ``slip_16qam`` (table below).

Events
""""""

.. csv-table::
   :header: Event, Matrix ``A`` and stored updates, Rate ``W``

   ``freeze`` (from the register or a loss of signal), As in the first-order loop, "Held. Updates formed while frozen still add ``W`` but do not change it"
   Row exchange (``RK_EP_EXCHANGE``), As in the first-order loop, "QPSK trades rows like ``A``. 16QAM trades ``p`` with ``q`` and negates ``a``, which is the same exchange of the output rows"
   Training-derived swap, "Preset, or identity without a capture, and discarded", "Turned by the preset (QPSK by the inverse, 16QAM into the frame), otherwise kept"
   Firmware weight swap, Unchanged, Kept
   Commit that changes the mode, Unchanged, "Kept, and the components that the new mode does not use hold"
   ``rst_n`` or the datapath reset, Identity and cleared, Zero

The channel goes on turning at the same speed across a training-derived swap, so the rate is not cleared there. The QPSK rate is a matrix step in the frame of the old weights and is turned with the preset below. The 16QAM rate acts through the product with ``R``, so only the frame of the new weights moves it. A firmware swap leaves the tracker and its rate alone in both loops.

Arithmetic
""""""""""

The leak is formed from the applied matrix ``R`` of the block (12 fraction bits), not from ``A``. The Gram error ``E = R R^H - I`` is held at 14 fraction bits:

* ``Exx = sat_14(rnd_10(Rxx_re^2 + Rxx_im^2 + Rxy_re^2 + Rxy_im^2 - 2^24))``
* ``Eyy = sat_14(rnd_10(Ryx_re^2 + Ryx_im^2 + Ryy_re^2 + Ryy_im^2 - 2^24))``
* ``Exy_re = sat_14(rnd_10(Rxx_re*Ryx_re + Rxx_im*Ryx_im + Rxy_re*Ryy_re + Rxy_im*Ryy_im))``
* ``Exy_im = sat_14(rnd_10(Rxx_im*Ryx_re - Rxx_re*Ryx_im + Rxy_im*Ryy_re - Rxy_re*Ryy_im))``

``Exx`` and ``Eyy`` are real, and ``Eyx`` is the conjugate of ``Exy``. The leak in the units of ``A`` is

* ``L = rnd_17(E R)`` per real component, with every product of the 2x2 complex matrix product summed exactly before the rounding

``L`` lies within ±1536, so it needs no saturation. ``E`` saturates when the power of a row of ``R`` leaves 0.5 to 1.5 or the correlation of its rows exceeds 0.5 in a real or imaginary part, and the leak then pulls in the same direction with less than its full strength. Note that ``L`` is 0 while every component of ``E R`` lies below 2^-10, which is a gain error of about 2^-11.

The rate ``W`` has eight real components of 24 bits with 26 fraction bits, so that 2^-8 of a step in the units of ``A`` adds without a shift. Reset clears it. The update of block ``b`` adds the rate as it stood before the block, ``W(b')``, so that the rate and the update can be formed in the same pipeline stage. This differs from the real-valued loop above by 2^-8 of the step of the block. In QPSK the update is, per real component:

* ``D = g + L``, exact
* ``U(b) = sat_20(-(D + rnd_8(W(b'))))``
* ``W(b) = sat_24(W(b') + D)``, or ``W(b) = W(b')`` while ``freeze`` is high

In 16QAM the rate holds the four skew values ``Wp``, ``Wq``, ``Wa`` and ``Wb`` in the components ``xx`` im, ``yy`` im, ``xy`` re and ``xy`` im of ``W``. The other four components are neither read nor written in 16QAM. With ``P``, ``Q``, ``Ar`` and ``Br`` the rounded sums of the first-order loop:

* ``P' = P + rnd_8(Wp(b'))``, and likewise ``Q'``, ``Ar'`` and ``Br'``, exact
* ``g = rnd_12(S' R)``, where ``S'`` is formed from ``P'``, ``Q'``, ``Ar'`` and ``Br'`` as ``S`` is formed from the rounded sums
* ``U(b) = sat_20(-(g + L))``
* ``Wp(b) = sat_24(Wp(b') + P)``, and likewise ``Wq`` with ``Q``, ``Wa`` with ``Ar`` and ``Wb`` with ``Br``, all held while ``freeze`` is high

.. csv-table::
   :header: Word, Width, Fraction bits, Range

   ``R``, 14, 12, saturated
   ``E``, 14, 14, saturated
   ``L``, 12, 18, exact
   ``D``, 25, 18, exact
   ``W``, 24, 26, saturated
   ``P'`` ``Q'`` ``Ar'`` ``Br'``, 25, 18, exact
   ``U``, 20, 18, saturated

At a row exchange the rate is traded before the update of the exchange block is formed. The QPSK rate trades rows like ``A``. The 16QAM rate trades ``Wp`` with ``Wq`` and replaces ``Wa`` by ``sat_24(-Wa)``, and its other components hold. A training-derived swap turns both rates as given below, and a commit that changes the mode leaves it as it stands.

``test_bit_exact_second_order_tracker_follows_the_float_one`` in ``dv/model/tests/test_float.py`` (``make model-test``) feeds the same clean symbols, turning at the rate of the targets, to the tracker of both models for 1200 blocks, with row exchanges at blocks 100 and 500 and a freeze of blocks 700 to 739. The bit-exact matrix stays within 0.00041 of the float one per component in DP-QPSK at shift 5 and within 0.00062 in DP-16QAM at shift 3. The mixing left over the last 200 blocks is 0.0125 rad in DP-QPSK in both models, and 0.0197 rad (float) and 0.0195 rad (bit-exact) in DP-16QAM, against 0.098 rad and 0.048 rad for the first-order loop.

Preset at a training-derived swap
"""""""""""""""""""""""""""""""""

The weights of a training undo the channel as it stood at the training block ``r``, while the tracker follows the polarization over the 576 blocks to the swap at ``s = r + 576`` (tag ``r + 64`` modulo 256). The tracker is therefore preset at the swap to the turn that it has followed since the training:

* ``A(s) = R(s - 4) M^-1``, where ``M = R(r)`` is the applied matrix of the training block

The floating-point study of this preset is given in ``doc/upd.rst`` ("Tracker preset at the swap").

The training block is known only from the detection report of rk_sync, up to 50 blocks later at full width. The tracker therefore writes the applied matrix ``R`` of every block, with its tag, into a store of 64 entries behind ``rk_ram``, at the entry given by the low six bits of the tag. Every first detection (``det_valid`` high and ``det_confirm`` low) reads the entry of ``det_tag``. If that entry has been written since reset by a block of the same tag and the power below lies in range, the inverse ``N`` is formed and held with the tag as the capture. Otherwise the held capture is dropped. rk_mimo does not see whether rk_upd starts an estimate on the detection, so every first detection is captured.

With ``P`` the exact sum of the squares of the eight components of ``M`` (24 fraction bits) and ``y = recip(x)`` from rk_recip (``doc/cdiv.rst``), the inverse is

.. csv-table::
   :header: Range of P, Operand x, Inverse component

   "2^25 <= P < 2^26", ``P >> 12``, ``sat_14(rnd_14(c * y))``
   "2^24 <= P < 2^25", ``P >> 11``, ``sat_14(rnd_13(c * y))``
   Otherwise, none, The capture fails

where ``c`` runs over the components of ``M^H``, so ``N_xx = conj(M_xx)``, ``N_xy = conj(M_yx)``, ``N_yx = conj(M_xy)`` and ``N_yy = conj(M_yy)``, with the imaginary part negated before the product. ``N`` has 12 fraction bits and equals ``M^H / (P/2)``, which is exact for any multiple of a unitary matrix. The leak of the second-order loop holds the tracker near one, and half the power must lie between 0.5 and 2.

While a capture with tag ``r`` is held, every block with tag ``r + 60`` forms the product of its own applied matrix with ``N``, and every block with tag ``r + 44`` forms the turned rate from the rate that its own update leaves:

* ``Q = sat_20(rnd_6(R N))``
* ``V = sat_24(rnd_12(W N))``

Both are 2x2 complex matrix products with every product summed exactly before the rounding. They are formed again every 256 blocks, so the swap uses those of blocks ``s - 4`` and ``s - 20``.

A training-derived swap on block ``s`` takes the preset when the held capture has the tag ``s - 64`` and ``Q`` has been formed since that capture. Then:

* ``A(s) = Q``, with no update added, also while ``freeze`` is high
* the 16 stored updates and the updates of earlier blocks still in the pipeline are discarded
* in QPSK, if ``V`` has been formed since the capture, the update of block ``s`` uses ``V`` in place of ``W(s')``, so ``U(s) = sat_20(-(D + rnd_8(V)))`` and ``W(s) = sat_24(V + D)``, or ``W(s) = V`` while ``freeze`` is high

Otherwise the tracker is set to identity, the updates are discarded and the rate is kept. Every training-derived swap drops the capture. A firmware swap leaves the tracker, the rate and the capture alone, and ``rst_n`` clears the store and the capture.

The matrix and the rate are turned in the frame of the blind outputs, while the new weights put each sequence on its own output at a common phase. The preset is therefore taken in the frame of the new weights, ``G_s^-1 Q G``, where ``G`` is the blind response at the training (which output carries which sequence, and the phase of each) and ``G_s`` is ``G`` after the row exchange that a crossed detection requests. Without this the preset turns the wrong way on crossed outputs and puts the wrong phase on the cross terms whenever the two outputs settled at different phases (``doc/upd.rst``, "Timing advance at the swap", gives the study).

rk_sync measures ``G`` with the peak of every first detection and presents it after the peak on its own strobe (``det_frame_*``, ``doc/sync.rst``): the pairing bit ``x`` of the detection (1 when crossed) and the angle ``a`` of the correlation between the two outputs over the training, in 10 bits of 2^-10 cycles,

* ``c = sum over the 240 training symbols of o_X(n) conj(o_Y(n)) conj(T_X'(n)) T_Y'(n)``

where ``o_X`` and ``o_Y`` are the reduced symbols ``r`` that rk_sync's peak reads from its delay line, the training symbols are ±1 per dimension and ``T_X'`` and ``T_Y'`` are the sequences that outputs X and Y carry (``T_X`` and ``T_Y`` when matched, ``T_Y`` and ``T_X`` when crossed). The sum is exact, ``c`` is shifted like the peak until both parts fit 13 bits, and ``a = rnd_8(angle(c)) mod 1024`` with the 18-step CORDIC of rk_sync (2^-18 cycles). The carrier and the common phase cancel in the product, so ``a`` is the phase of output X less that of output Y. The capture holds ``x`` and ``a`` of its detection.

The frame is folded into the inverse, because at full width the accumulator has no spare cycle to turn ``Q`` after it is formed. Because ``G_s`` is diagonal up to the exchange, row ``r`` of ``G_s^-1 R N G`` is row ``r`` of ``R`` times ``N G`` divided by the entry of ``G_s`` on that row, so each row of the products takes its own inverse. With ``u = exp(j 2 pi a / 1024)`` formed from the table and the quarter turns of rk_cpr (``C`` and ``S`` of the carrier route in ``doc/upd.rst``) and ``turn(v, u) = sat_14(rnd_12(v u))``, with the complex product exact before the rounding, four components of ``N`` are turned:

* ``T_xx = turn(N_xx, u)`` and ``T_yx = turn(N_yx, u)``
* ``T_xy = turn(N_xy, conj(u))`` and ``T_yy = turn(N_yy, conj(u))``

Row x of ``Q`` and ``V`` then takes ``N_x`` in place of ``N``, and row y takes ``N_y``:

.. csv-table::
   :header: Pairing, "``N_x`` (xx, xy, yx, yy)", "``N_y`` (xx, xy, yx, yy)"

   "Matched, ``x`` = 0", "``N_xx``, ``T_xy``, ``N_yx``, ``T_yy``", "``T_xx``, ``N_xy``, ``T_yx``, ``N_yy``"
   "Crossed, ``x`` = 1", "``N_xy``, ``T_xx``, ``N_yy``, ``T_yx``", "``T_xy``, ``N_xx``, ``T_yy``, ``N_yx``"

The 16QAM rate is a skew matrix that acts from the left, so it moves to ``G_s^-1 W G_s``. Its diagonal components hold, and its off-diagonal component ``Wa + jWb`` becomes ``sat_24(rnd_12((Wa + jWb) u'))`` with ``u' = conj(u)`` when matched and ``u' = u`` when crossed. This turned rate is formed with ``V`` from the rate that the update of block ``s - 20`` leaves, and in 16QAM the update of block ``s`` uses its ``Wp``, ``Wq``, ``Wa`` and ``Wb`` in place of those of ``W(s')``, like ``V`` in QPSK. The rate steps of blocks ``s - 19`` to ``s - 1`` are then lost in both modes.

A capture without ``G`` (a detection without a peak) takes no preset, because its estimate is dropped for want of a frequency word. ``G`` reaches rk_mimo after the peak, at most 84 cycles (full width) or 93 cycles (reduced width) after the detection report, and the inverse is turned 5 cycles after ``det_frame_valid`` for a capture of the same tag. ``Q`` and ``V`` are formed only from then on, so they wait for the next blocks with tags ``r + 60`` and ``r + 44``. At full width the first of these blocks can pass the tracker before ``G`` arrives. The swap at ``r + 576`` uses the products of blocks ``r + 572`` and ``r + 556``, formed long after ``G``, in both builds, while a swap at ``r + 64``, which only a unit test makes, takes the preset only if ``G`` arrives before block ``r + 44`` reaches the tracker.

The frame is modelled in ``rk_model.mimo`` (``frame_inverse`` and ``frame_skew``, checked against ``G_s^-1 R N G`` by ``test_preset_frame_turns_in_the_frame_of_the_new_weights``) and ``rk_model.sync`` (``frame_angle``, checked by ``test_frame_angle_measures_the_phase_between_the_outputs``), and the chain applies it (``PRESET_FRAME``).

The matrix four tags back and the rate 20 tags back give the full-width pipeline its time, because a block can reach the tracker every cycle there. The updates of blocks ``s - 3`` to ``s - 1`` and the rate steps of blocks ``s - 19`` to ``s - 1`` are lost. The tags are the same in both builds. Note that a row exchange on blocks ``s - 19`` to ``s - 1`` is not applied to ``V``, so the QPSK rate then keeps the old row order after the swap. At the top level such an exchange cannot arise while the trainings keep one frame grid. An exchange lands 32 blocks after the block that ends a crossed training, and the swap 576 blocks after a training block, so modulo a frame of 128 blocks the exchange comes 30 or 31 blocks before the swap. Only a unit test can place it closer.

.. csv-table::
   :header: Word, Width, Fraction bits, Range

   ``P``, 30, 24, exact
   ``N``, 14, 12, saturated
   ``T``, 14, 12, saturated
   ``Q``, 20, 18, saturated
   ``V``, 24, 26, saturated

Study results
"""""""""""""

``make tracker-study`` runs the floating-point model of both loops on the channels of the BER points at the reference Es/N0 and of the long runs. The output mixing is the angle of the least-squares matrix from the sent symbols to the outputs, every 16 blocks from block 256. The penalty is read against theory at the BER of each run, and the tracking penalty is the difference between the rotating and the static channel of the same loop. Each figure rests on one seed. Note that the study loads a CD table with the matched filter, which the top-level cases under the target conditions do not, so its figures lie below those of the RTL (see "CD table of the study" below).

.. csv-table::
   :header: Case, Blocks, First-order BER, First-order output, Second-order BER, Second-order output

   ``ber_qpsk_b``, 1664, 3.44e-2, "gain 0.74 to 0.81, mixing 0.16 to 0.27 rad", 1.37e-2, "gain 0.77 to 0.85, mixing 0.01 to 0.16 rad"
   ``ber_qpsk_static_b``, 1664, 1.33e-2, "gain 0.77 to 0.84, mixing 0.01 to 0.07 rad", 1.34e-2, "gain 0.78 to 0.85, mixing 0.01 to 0.07 rad"
   ``ber_16qam_b``, 1152, 2.06e-2, "gain 0.87 to 0.98, mixing 0.02 to 0.08 rad", 1.60e-2, "gain 0.93 to 0.99, mixing 0.01 to 0.04 rad"
   ``ber_16qam_static_b``, 1152, 1.66e-2, "gain 0.93 to 0.97, mixing 0.01 to 0.06 rad", 1.68e-2, "gain 0.93 to 0.97, mixing 0.01 to 0.06 rad"
   ``slip_16qam``, 4608, 0.300, "gain 0.58 to 0.97, mixing 0.01 to 0.19 rad", 1.53e-2, "gain 0.92 to 0.98, mixing 0.00 to 0.05 rad"
   ``slip_qpsk``, 6656, 2.11e-2, "gain 0.73 to 0.83, mixing 0.09 to 0.26 rad", 1.29e-2, "gain 0.76 to 0.87, mixing 0.01 to 0.16 rad"

The tracking penalty of the floating-point model falls from 1.71 dB to 0.03 dB in DP-QPSK and from 0.41 dB to -0.09 dB in DP-16QAM, where the rotating run happens to have fewer errors than the static one. The penalty against theory under rotation falls from 2.13 dB to 0.46 dB in DP-QPSK and from 1.25 dB to 0.77 dB in DP-16QAM. Over ``slip_16qam`` the tracker gain stays between 1.011 and 1.019 and the ratio of its singular values below 1.001, while its turn follows the channel through more than a full cycle. With the leak toward identity the second-order loop reaches 1.41e-2 in ``ber_qpsk_b`` and 1.82e-2 in ``ber_16qam_b``, but 0.272 in ``slip_16qam``, and with the fold at every swap instead of the new leak it reaches 1.42e-2 in ``slip_16qam`` with the tracker within 0.01 rad and 0.001 of identity. With the leak toward identity, a rate shift of 7 gave 1.38e-2 and 1.84e-2 in these two cases, with less phase margin.

Without rotation (``--static``) the long runs give 1.26e-2 in ``slip_qpsk`` and 1.56e-2 in ``slip_16qam`` with the second-order loop, so its tracking penalty over the long runs is 0.04 dB and -0.03 dB. The tracker then stays within 0.02 rad of identity in DP-QPSK (gain 0.91 to 0.97) and within 0.04 rad in DP-16QAM (gain 1.002 to 1.005). With the rate fed the gradient only, the static DP-QPSK run shows no walk of the split over its 6656 blocks either (tracker gain 0.90 to 0.93), so these runs do not show that the QPSK rate must take the leak, and that rule rests on the argument above.

``test_second_order_tracker_removes_the_lag`` in ``dv/model/tests/test_float.py`` drives the float tracker alone with clean symbols turning at the rate of the targets. The mixing left over the last 200 of 1200 blocks falls from 0.098 to 0.014 rad in DP-QPSK and from 0.048 to 0.019 rad in DP-16QAM.

Top-level runs
""""""""""""""

The rotating BER points and the long runs were run on the RTL with the second-order loop, one case at a time (``make top-CASE``), and every LLR equals the transaction-level model. The table sets them against the floating-point study above. The long runs print the BER of each output against its own polarization, not the payload BER of the study.

.. csv-table::
   :header: Case, RTL, "Floating point, second order", "Floating point, first order"

   ``ber_qpsk_b``, 1.60e-2, 1.37e-2, 3.44e-2
   ``ber_16qam_b``, 2.19e-2, 1.60e-2, 2.06e-2
   ``slip_16qam``, "1.94e-2 (X), 1.98e-2 (Y), 8.1 slips per 10^6 symbols", 1.53e-2, 0.300
   ``slip_qpsk``, "1.59e-2 (X), 1.59e-2 (Y), 0.7 slips per 10^6 symbols", 1.29e-2, 2.11e-2

The RTL follows the rotation over the long runs in both modes. With the first-order loop the RTL gave 2.72e-2 in ``ber_qpsk_b`` and 2.70e-2 in ``ber_16qam_b`` (``make ber``, before the rk_sync delay line).

CD table of the study
"""""""""""""""""""""

The floating-point columns above do not describe the chain of the top-level cases. The study loads a CD table that holds the matched filter of the channel pulse (``channel.cd_table`` with the pulse of the channel), while the BER cases and the long runs load the table of their plan (``gen.cd_bank``). Under the target conditions that table holds the dispersion and the excess-band taper only (``TARGET_CD_MATCHED`` = 0 in ``dv/top/gen.py``), so the equalizer must form the matched filter. The channel, seed, run length, registers and tracker steps of the two chains are the same. The RTL counts its BER points from block 512 and the study from the first frame start, which moves the figures by less than 1 %.

With ``--firmware-table`` the study loads the table of the plan. The table gives the payload BER of the floating-point model with the second-order loop on seed 31, the seed of the cases, from block 512 as the BER points count it, and the RTL figure above.

.. csv-table::
   :header: Case, RTL, "Floating point, table of the plan", "Floating point, matched table"

   ``ber_qpsk_b``, 1.60e-2, 1.53e-2, 1.37e-2 (from the first frame start)
   ``ber_qpsk_static_b``, not run, 1.53e-2, 1.34e-2 (from the first frame start)
   ``ber_16qam_b``, 2.19e-2, 2.10e-2, 1.59e-2
   ``ber_16qam_static_b``, not run, 2.09e-2, 1.68e-2 (from the first frame start)

On seed 41 the DP-16QAM points give 2.10e-2 (rotating) and 2.07e-2 (static) with the table of the plan and 1.63e-2 and 1.60e-2 with the matched table, so the difference holds on a second seed.

The gap between the RTL and the study in ``ber_16qam_b`` (2.19e-2 against 1.60e-2) therefore comes from the CD table. The reference for the RTL is the floating-point model with the table of the plan, which ``make ber`` and ``check.float_ber`` also use. Against it the RTL lies 0.09 dB above in DP-16QAM and 0.07 dB above in DP-QPSK at these points. The matched table is worth 0.52 dB in DP-16QAM (0.48 dB on seed 41) and 0.18 dB in DP-QPSK (from the first frame start) in the floating-point model, which is the part of the matched filter that the blind update does not form. ``doc/budget.rst`` gives the same runs with the filter moved to the carrier offset. With the table of the plan the tracking penalty of the second-order loop is 0.01 dB in DP-16QAM (1.28 against 1.27 dB from theory) and 0.00 dB in DP-QPSK. The floating-point figures of the long runs above rest on the matched table. ``make upd-study`` runs ``slip_16qam`` with the table of the plan and gives 1.86e-2 from block 512 (``doc/upd.rst``), and ``slip_qpsk`` was not rerun with it.

Pipeline and latency
--------------------

The latencies are counted from the cycle that carries input beat 0 to the cycle that carries output beat 0. The other beats follow on consecutive cycles.

.. csv-table::
   :header: Point, Full width, Reduced width

   Input to inverse-transform input, 6, 6
   Input to ``t_*``, 26, 32
   Input to ``m_*``, 31, 37

At reduced width the re-beat waits for input beat 1 of the transform output, because output beat 0 draws on points 36 to 65.

Inside the tracker the steps of a beat follow the cycle in which it arrives on ``t_*`` (cycle 0) in both builds. The update of a block is formed on its last beat.

.. csv-table::
   :header: Step, Cycle

   "Accumulator takes the update of the block 16 tags back (beat 0)", 0
   "Applied matrix ``R`` at the symbol slices", 2
   "Output on ``m_*``", 5
   "Leak ``L`` of the block", 6
   "Error products of the beat", 10
   "Beat sums added to the block sums in carry-save form", 11
   "Block sums resolved", 12
   "Step ``g`` or ``P`` ``Q`` ``Ar`` ``Br`` after the variable shift", 13
   "Rate ``W`` updated, QPSK update and 16QAM product rows registered", 14
   "Update ``U`` registered", 15
   "Update written into its slot", "end of 15"
   "Applied matrix written to the store", 1
   "Preset product ``Q`` summed in carry-save form and resolved", "2 and 3"
   "Turned rate ``V`` summed and resolved, after the update of the block", "12 and 13 of the last beat"

At full width a block can arrive every cycle, so the block 16 tags later reads the slot in cycle 16, right after the write. This leaves no spare cycle in the loop. The variable shift and the 40-bit add of the 16QAM product each have a cycle of their own, and the rate is used in the same cycle as it is updated, because the update of block ``b`` adds ``W(b')``.

Resets
------

``rst_n`` clears the valid pipelines, the tracker accumulator, its update slots and its rate, the store of applied matrices and the preset capture, the lock window, ``eq_lock``, ``eq_lock_valid`` and ``eq_lock_tag``. It sets the identity override, and the applied configuration follows the inputs while it is low. The weight banks and the data registers are not reset. ``m_*`` and ``t_*`` data are undefined while their valid is low.

Verification
------------

The unit test in ``dv/unit/mimo`` drives one stimulus stream through the unit and compares every block with the transaction-level model and with float references. Blocks follow each other back to back or with short gaps. The stream contains, in order:

* 200 blocks of DP-QPSK mixed by a fixed rotation (0.6 rad, phase 0.4 rad) with noise, from reset under the identity override, with ``cfg_trk_shift`` at 4
* four blocks that each hold one tone, at bins 20, 100, 140 and 230
* 72 blocks of Gaussian bins at the nominal level, with two swaps, a freeze of 10 blocks, a step change to 6, a commit to 16QAM with ``cfg_fft_scale`` 0x56 and a tag wrap
* three row exchanges, at rotated block 150, inside the freeze and on the block of the second swap, each requested 8 cycles before its block reaches the tracker, so the updates of earlier blocks are still in the pipeline
* a datapath reset after the stream has drained, then 8 blocks with a third swap

Shadow writes (wide and single, one pair on the same word, one write during the reset and one in the first cycle after it) and reads of both ports run throughout.

The ``qam16`` case runs the same stream in 16QAM mode from reset. Its first 200 blocks carry DP-16QAM (levels ±256 and ±768) under the same rotation, with ``cfg_trk_shift`` at 5 and ``cfg_eq_lock_thresh`` at 0x1800, so they exercise the constant-modulus error of 16QAM, the rotation update and the 16QAM block power. Its row exchanges trade and negate the 16QAM rate, and the freeze holds it.

The ``preset`` case runs the stream of the first case with detection reports and training-derived swaps. The first detection of block 100 is reported after block 110, its blind response (crossed, ``a`` = 300) and a confirmation after block 130, and a first detection of block 120 after block 190, when its store entry has been overwritten. The first swap, at block 164, is training-derived and brings in ``G^-1 M`` on every bin, with ``M`` the applied matrix of block 100, so the tracker is preset in the frame of ``G``. The first row exchange of this case lands on block 134, where the crossed detection of the training asks for it. The swap at block 254, on the block of the third row exchange, is training-derived without a capture and sets the tracker to identity. The tone check passes the tones through the weights in use.

All cases run the second-order loop of the model. The rate is not visible at the ports, so it is checked through ``m_trk_*`` of every later block. The saturation of ``W`` and the most negative ``Wa`` at an exchange are not reached by these streams.

.. csv-table::
   :header: Check, Reference, Bound
   :widths: 40, 40, 20

   "``t_*``, ``m_*``, ``m_trk_*`` and ``eq_lock`` of every block", transaction-level model, exact
   "``eq_lock_valid`` and ``eq_lock_tag``, one pulse per block 9 cycles after its last beat on ``m_*``, and ``eq_lock`` in that cycle", "tag and lock of the block in the transaction-level model", exact
   "``eq_lock`` moves only in a cycle with ``eq_lock_valid`` or after a reset cycle", none, exact
   Butterfly output (probed), float product of the weights in use, 0.5 LSB per component
   Fold output (probed), exact sum of the probed butterfly output, exact
   Tone blocks at ``t_*``, "float tone scaled by the transform gain", 4 LSB in magnitude
   Tracker convergence, "mean of ``|p - K| / K`` at ``m_*``, or in the ``qam16`` case the mean distance of ``p`` to the nearest 16QAM ring over the middle ring", below 0.15 in the last 20 rotated blocks
   ``swap_done``, cycle after each swap block, exact
   ``w_rd_*`` and ``tap_rd_*``, bank state per cycle in the generator, exact
   ``t_*`` and ``m_*`` of the two builds, output of the other build for the same blocks, exact

The bound checker ``rk_mimo_chk`` asserts that the beats of every stream are consecutive, that the transform output follows its input by the latency that the mode delay assumes, that ``swap_done`` follows each swap once, that only a swap clears the override, that the update a block reads was written by the block 16 tags earlier, that a row exchange is requested only after the previous one has been applied and its earlier updates have been written, that the rate ``W`` moves only on the last beat of a block, and in a frozen block only by an exchange, and that ``eq_lock_valid`` comes exactly 9 cycles after the last beat of every block on ``m_*`` with its tag, and ``eq_lock`` moves only with it.

Results
^^^^^^^

.. csv-table::
   :header: Build, Command, Result

   Reduced width, ``scripts/run_test.sh dv/unit/mimo 16 4``, "Pass (284 blocks exact with three row exchanges, butterfly within 0.5 LSB, tones within 1.42 LSB, dispersion from 0.604 to 0.088)"
   Full width, ``scripts/run_test.sh dv/unit/mimo 160 1``, "Pass (same figures, ``t_*`` and ``m_*`` identical to the reduced build)"
   "Reduced width, ``qam16``", ``scripts/run_test.sh dv/unit/mimo 16 4 qam16``, "Pass (284 blocks exact, dispersion from 0.253 to 0.087)"
   "Full width, ``qam16``", ``scripts/run_test.sh dv/unit/mimo 160 1 qam16``, "Pass (same figures, ``t_*`` and ``m_*`` identical to the reduced build)"
   "Reduced width, ``preset``", ``scripts/run_test.sh dv/unit/mimo 16 4 preset``, "Pass (284 blocks exact, tracker preset in the crossed frame of ``G`` at block 164 and set to identity at block 254, dispersion 0.066 over the 8 blocks before the preset swap, 0.129 over the 8 from it on and 0.134 over the last 20 rotated blocks)"
   "Full width, ``preset``", ``scripts/run_test.sh dv/unit/mimo 160 1 preset``, "Pass (same figures, ``t_*`` and ``m_*`` identical to the reduced build, with the preset in the frame of ``G``)"
