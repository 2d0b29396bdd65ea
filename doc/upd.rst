Adaptation engine (rk_upd)
==========================

``rk_upd`` adapts the frequency-domain weights of rk_mimo. It takes one block in eight, forms the blind error of every symbol at the tracker output, carries the error back through the tracker, transforms it, forms the gradient of the four weight entries of every bin, constrains the gradient to the equalizer span and writes ``W_active - 2^-mu * G`` into the shadow bank. The new weights are swapped in 120 blocks after the block they were measured on, in both builds.

The ports are listed in ``doc/units.rst``.

Notation
--------

All values are integers, and real and imaginary parts are handled separately unless a formula says otherwise. ``>>`` is an arithmetic right shift, ``rnd_s(v) = (v + 2^(s-1)) >> s`` for ``s > 0`` and ``rnd_0(v) = v`` (round half up), and ``sat_W(v)`` clamps ``v`` to ``-2^(W-1)`` to ``2^(W-1) - 1``. ``neg_14(v) = sat_14(-v)``, so that ``neg_14(-8192) = 8191``. Sums and products are exact before the rounding.

``FWD256(x, sc)`` and ``INV192(x, sc)`` are the two ``rk_fft`` transforms of the transform page, with the input and output orders given there and the stage shifts ``sc``. rk_upd uses the 256-point module for both directions and the 192-point module for its forward transform, by conjugating the data around them. The conjugations are folded into the formulas below, so you never negate a word except where ``neg_14`` appears.

Snapshot
--------

A block is a snapshot when its tag is a multiple of 8 and ``freeze`` is low in the cycle that carries its beat 0 on ``cd_*``. Call its tag ``s``. The update of snapshot ``s`` uses

* the CD spectrum ``X(k)`` and ``Y(k)`` of block ``s`` (``cd_*``, bins 0 to 255 in natural order)
* the tracker output symbols ``z_x(i)`` and ``z_y(i)`` of block ``s`` (``y_*``, ``i`` from 0 to 119)
* the tracker matrix ``R`` of block ``s`` (``y_trk_*``, taken with beat 0 of the block)
* ``cfg_qam16`` and ``cfg_mu_shift`` as they stand in the cycle that carries beat 0 of block ``s`` on ``cd_*``

The tracker input ``t_*`` is not needed by the blind error, and the ports are kept for the decision-directed error. The CPR phase and decisions (``p_*``), ``freq_word`` and the frame position are likewise unused until the decision-directed and pilot errors are added.

Error at the tracker output
---------------------------

The error of every symbol ``z`` is the one that rk_mimo's tracker uses. With ``p = z_re^2 + z_im^2`` and the ring constant ``K``:

* ``d = sat_14(rnd_8(p - K))``
* ``e_re = sat_14(rnd_10(z_re*d))`` and ``e_im = sat_14(rnd_10(z_im*d))``

.. csv-table::
   :header: Mode, Condition, K

   QPSK (CMA), always, 654368
   16QAM (radius-directed), ``p < 393216``, 131072
   16QAM (radius-directed), ``393216 <= p < 917504``, 655360
   16QAM (radius-directed), ``p >= 917504``, 1179648

Back through the tracker
------------------------

The tracker output is ``z = R t``, so the error at the tracker input is ``R^H e``. With ``R`` in 12 fraction bits, the exact sums are

* ``Ax = Rxx_re*ex_re + Rxx_im*ex_im + Ryx_re*ey_re + Ryx_im*ey_im``
* ``Bx = Rxx_re*ex_im - Rxx_im*ex_re + Ryx_re*ey_im - Ryx_im*ey_re``
* ``Ay = Rxy_re*ex_re + Rxy_im*ex_im + Ryy_re*ey_re + Ryy_im*ey_im``
* ``By = Rxy_re*ex_im - Rxy_im*ex_re + Ryy_re*ey_im - Ryy_im*ey_re``

The error at the tracker input is ``A + jB``. The transform takes it conjugated, and the rounding is applied to the negated sum:

* ``c_p(36 + i) = sat_14(rnd_12(A_p(i))) + j*sat_14(rnd_12(-B_p(i)))`` for ``i`` from 0 to 119 and ``p`` in ``x``, ``y``

Error transform
---------------

Each polarization's frame ``c_p(n)`` has 192 points. Points 36 to 155 hold the error of the kept symbols, and points 0 to 35 and 156 to 191 are zero. The frame passes the 192-point module:

* ``o_p = INV192(c_p, 0x44)``, that is stage shifts 0, 1, 0, 1

``o_p(m)`` is the complex conjugate of the error spectrum ``E_p(m)`` scaled by 1/4, so you can use it as it is in the next step.

Gradient
--------

The gradient of entry ``rc`` in bin ``k`` is ``G_rc(k) = E_r(m(k)) * conj(S_c(k))``, where ``S_x = X``, ``S_y = Y`` and the error bin ``m(k)`` undoes rk_mimo's fold:

.. csv-table::
   :header: Bin k, Error bin m(k)

   0 to 127, ``k``
   128 to 255, ``k - 64``

The entries are ``xx`` (error ``x``, spectrum ``X``), ``xy`` (``x``, ``Y``), ``yx`` (``y``, ``X``) and ``yy`` (``y``, ``Y``). rk_upd forms the conjugate of the gradient, which is what the next transform takes:

* ``h_rc_re(k) = sat_14(rnd_9(o_r_re(m)*S_c_re(k) - o_r_im(m)*S_c_im(k)))``
* ``h_rc_im(k) = sat_14(rnd_9(o_r_re(m)*S_c_im(k) + o_r_im(m)*S_c_re(k)))``

with ``m = m(k)``.

Gradient constraint
-------------------

The gradient is constrained to the 13 taps of the equalizer span by an inverse transform, a mask and a forward transform, all on the 256-point module. For each entry:

* ``a_rc = FWD256(h_rc, 0x5A)``, that is stage shifts 2, 2, 1, 1. The output index ``n`` of ``a`` is the lag.
* ``q_rc(n) = a_rc_re(n) + j*neg_14(a_rc_im(n))`` for the lags ``n`` from 0 to 6 and 250 to 255, and ``q_rc(n) = 0`` for the other lags
* ``P_rc = FWD256(q_rc, 0x00)``, with ``q_rc(n)`` presented as time sample ``n``

``P_rc(k)`` is four times the projection of ``G_rc(k)`` onto the span.

Weight update
-------------

With ``mu = cfg_mu_shift`` of the snapshot and ``W`` the active weight read back from rk_mimo (identity while its override is set), every weight of every entry and bin is written as

* ``W_new = sat_14(W - rnd_mu(P))``

per real component. With this scaling the gain of the loop on a common gain error is about ``11.7 * 2^-mu`` per update for QPSK at the nominal level, so steps of ``mu`` = 4 and more are stable. The register default of 10 gives a time constant near 90 updates (700 blocks). Because a weight has 12 fraction bits, a projected gradient below ``2^(mu-1)`` leaves the weight unchanged.

Update timing
-------------

The update of snapshot ``s`` is written into the shadow bank while blocks ``s + 112`` to ``s + 118`` enter rk_mimo, and it is swapped in at block ``s + 120`` (``RK_EP_UPD``). The rules are the same in both builds:

#. The write window opens in the cycle that carries beat 0 of block ``s + 112`` on ``cd_*``. If ``freeze`` is high in that cycle, the update is dropped. The swap of the previous update happens at this block, so the active bank then holds the previous update.
#. Once the window is open and ``swap_pend`` is low, rk_upd drives ``w_rd_entry`` and ``w_rd_beat`` for each entry (``xx`` to ``yy``) and beat (0 to ``B - 1``) in turn, and drives ``w_wr_*`` with the new weights of the same entry and beat in the next cycle. A write that falls in a cycle with ``swap_pend`` high is held back, and its read is repeated after ``swap_pend`` falls.
#. ``swap_req`` is high for the one cycle that carries beat 0 of block ``s + 119`` on ``cd_*``, when all ``4*B`` writes are done (the last one may be in that cycle) and ``freeze`` is low. rk_ctl gives the swap the tag of the next block, ``s + 120``. The output is combinational from ``cd_valid``, ``cd_beat``, ``cd_tag`` and ``freeze``.
#. ``update_event`` pulses in the cycle after the last write, and ``busy`` is high from the window opening to the last write.

With rk_mimo's swap in the cycle of beat 0 and rk_ctl clearing ``swap_pend`` two cycles later, the full-width window leaves five cycles for the four writes. An update whose writes are not all done when block ``s + 119`` arrives is dropped without a swap request, which only happens when a swap from firmware is pending during the window. The gradient must be in the store when block ``s + 112`` arrives, and the checker flags a gradient that arrives later.

Freeze
^^^^^^

While ``freeze`` is high no snapshot starts, an update that has started writing completes, and no ``swap_req`` is raised. An update whose block ``s + 112`` arrives while ``freeze`` is high is dropped. After ``freeze`` falls, the next block with a tag that is a multiple of 8 starts a snapshot, and an update that was already in the pipeline is written as usual if its window block arrives after the freeze.

Pipeline and latency
--------------------

The engine is a chain of stages with a queue of snapshot tags between them, so several updates are in flight. The 192-point module transforms the ``x`` and ``y`` error frames back to back. The 256-point module is shared by the inverse and the forward constraint transforms of all entries, in sets of four transforms (``4*B`` cycles), and a forward set that is ready goes ahead of an inverse set. The inverse set of a snapshot starts as soon as its ``x`` error spectrum is in, and its forward set is queued ``L + B`` cycles later, where ``L`` is the 256-point latency, so that the forward set reads each entry's taps after they arrive. At full width this spacing also places the forward set between the inverse sets of later snapshots. A forward set waits until block ``s + 64`` (full width) or ``s + 96`` (reduced width) has been seen, which bounds the number of gradients that wait for their window.

The latencies below are counted from the cycle that carries beat 0 of a snapshot's block on ``y_*`` to the cycle in which the point is first visible, when the shared module is free.

.. csv-table::
   :header: Point, Full width (cycles), Reduced width (cycles)

   Error frame complete and 192-point input of the ``x`` frame, 10, 13
   Error spectrum of ``x`` complete, 30, 40
   256-point input of the inverse set (entry ``xx``), 34, 44
   Taps of entry ``xx`` complete, 53, 70
   256-point input of the forward set, 54, after block ``s + 96``
   Projected gradient of all entries complete, 76, 42 after the forward set starts

At full width rk_mimo presents block ``s`` on ``y_*`` 29 cycles after its beat 0 on ``cd_*``, so the gradient is in the store 106 cycles after the snapshot, six cycles ahead of the earliest possible window. At reduced width the gradient waits in the store for its window.

Storage
-------

.. csv-table::
   :header: Store, Slots (full / reduced), Contents, Addressed by

   CD snapshot ring, 16 / 8, "Both spectra of one snapshot, 256 bins", tag bits 6 to 3 (full) or 5 to 3 (reduced)
   Error spectrum, 2, "``o_x`` and ``o_y``, 192 points", tag bit 3
   Tap ring, 16, "``q`` of four entries, 13 lags", tag bits 6 to 3
   Gradient store, 8 / 4, "``P`` of four entries, 256 bins", tag bits 5 to 3 (full) or 4 to 3 (reduced)

The H estimation ring is not built yet. It must hold every consecutive CD spectrum from the block that rk_sync reports back to three blocks before it. At full width the report arrives 24 blocks after the block reaches rk_sync, and that block left ``cd_*`` 29 cycles earlier, so the ring needs 24 + 29 + 3 = 56 blocks, which is rounded up to 64 slots addressed by tag bits 5 to 0. At 2 polarizations, 256 bins and 28 bits per bin that is 917,504 flip-flops.

Ports not yet in use
--------------------

``h_valid`` is held low and ``h_id``, ``h_re`` and ``h_im`` are zero. The rk_cdiv results (``hi_*``), the CPR phase and decisions (``p_*``), the tracker input (``t_*``), ``freq_word`` and the frame position (``frame_*``) are not read. The lint waivers in the RTL say so.

Unit test
---------

The unit test in ``dv/unit/upd`` drives ``cd_*`` with the spectra of a static channel (a polarization rotation of 0.3 rad with a differential group delay of half a sample), written by ``gen.py``. The testbench holds rk_mimo's banks, identity override and swap, and rk_ctl's swap tag, as behavioural models. It equalizes every snapshot block with the active bank in floating point, applies a fixed tracker matrix, and drives ``y_*`` 29 (full width) or 35 (reduced width) cycles after beat 0. Blocks arrive every cycle at full width, with a missing cycle every 37 blocks, and every 10 cycles at reduced width. The step is ``mu`` = 8, ``freeze`` is high for blocks 953 to 1039, and a swap from firmware is requested once while an update is writing.

.. csv-table::
   :header: Check, Pass condition

   First update against the floating-point reference, "Every weight within 1 LSB. The reference saturates at the same word boundaries as the hardware, but not inside the transforms."
   First update against ``rk_model.upd``, Every weight equal
   Convergence (QPSK), Mean CMA distance of blocks 800 to 879 below a quarter of that of blocks 0 to 39
   One update per eight blocks, "A swap at block ``s + 120`` for every snapshot ``s`` whose blocks ``s``, ``s + 112`` and ``s + 119`` are not frozen, and for no other"
   Freeze, "No swap request while frozen, and an update caught by the freeze while writing completes"
   Pending swap, "No shadow write while ``swap_pend`` is high (testbench and checker)"

Run it with ``scripts/run_test.sh dv/unit/upd 16 4`` or ``160 1``, and add ``qam16`` for the radius-directed error. In 16QAM only the first update and the control checks are judged.

Both builds pass the QPSK run, with the first update within 0.76 LSB of the reference and equal to the model. The 16QAM case has been run at reduced width only, where the first update is within 0.55 LSB and equal to the model. At full width the update that the firmware swap interrupts is dropped, while at reduced width it completes, so the two builds follow different weights after that point. The swap from firmware is timed in cycles here, not in blocks.
