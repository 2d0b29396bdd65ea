Adaptation engine (rk_upd)
==========================

``rk_upd`` adapts the frequency-domain weights of rk_mimo. It takes one block in eight, forms the error of every symbol in the mode that ``UPD_CFG.ERR_MODE`` selects, carries the error back through the tracker, transforms it, forms the gradient of the four weight entries of every bin, constrains the gradient to the equalizer span and writes ``W_active - 2^-mu * G`` into the shadow bank. The new weights are swapped in 120 blocks after the block they were measured on, in both builds.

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
* ``cfg_qam16``, ``cfg_mu_shift`` and ``cfg_err_mode`` as they stand in the cycle that carries beat 0 of block ``s`` on ``cd_*``

rk_ctl applies a commit of ``UPD_CFG`` to these inputs at the commit tag on ``cd_*``, so the snapshot of the commit block is the first to take the new values. The tracker input ``t_*`` and ``freq_word`` are not used by the errors. The route of the snapshot and the error of the carrier route are given below under the error modes.

Error at the tracker output
---------------------------

The error of every symbol ``z`` is the constant-modulus error that rk_mimo's tracker uses, rounded one bit further in 16QAM. With ``p = z_re^2 + z_im^2``, the radius ``K`` of the mode (654368 for QPSK and 865075 for 16QAM) and ``n`` = 10 for QPSK and 11 for 16QAM:

* ``d = sat_14(rnd_8(p - K))``
* ``e_re = sat_14(rnd_n(z_re*d))`` and ``e_im = sat_14(rnd_n(z_im*d))``

The constant-modulus error of 16QAM stays large on a separated output, because the rings of 16QAM lie well inside and outside its radius. At the scale of QPSK the error frames of a separated 16QAM output at the reference Es/N0 often saturate the inverse 192-point transform, which the extra bit avoids. The step shift of 16QAM is one less to make up for it (below).

In the radius-directed mode (``cfg_err_mode`` = 1) a 16QAM symbol takes the squared radius of the nearest ring at the nominal gain in place of ``K``, with the same edges as the lock window of rk_mimo:

.. csv-table::
   :header: Power ``p``, Radius used

   below 393216, 131072
   393216 to 917503, 655360
   917504 and above, 1179648

Neither edge is a sum of two squares, so no symbol lies on an edge. The radius-directed error has the same loop gain on a common gain error as the constant-modulus error, so the step shift is the same for both. In QPSK the mode gives the constant-modulus error bit for bit. The ring is chosen in the stage that subtracts the radius, and the step between rings (2^19) is added after the shift by 8, so the error path keeps its latency.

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

With ``mu = cfg_mu_shift`` of the snapshot in QPSK, ``mu = cfg_mu_shift - 1`` in 16QAM (0 when ``cfg_mu_shift`` is 0), and ``W`` the active weight read back from rk_mimo (identity while its override is set), every weight of every entry and bin is written as

* ``W_new = sat_14(W - rnd_mu(P))``

per real component. With this scaling the gain of the loop on a common gain error is about ``11.7 * 2^-mu`` per update for QPSK at the nominal level. Because each update is formed from active weights that do not yet contain the previous 15 updates, the loop behaves as a gradient step delayed by 15 updates, and it is stable only for a gain well below 1/15. You should therefore use ``mu`` = 8 or more (gain 0.046). The register default of 10 gives a time constant near 90 updates (700 blocks). Because a weight has 12 fraction bits, a projected gradient below ``2^(mu-1)`` leaves the weight unchanged.

Update timing
-------------

The update of snapshot ``s`` is written into the shadow bank while blocks ``s + 112`` to ``s + 118`` enter rk_mimo, and it is swapped in at block ``s + 120`` (``RK_EP_UPD``). The rules are the same in both builds:

#. The write window opens in the cycle that carries beat 0 of block ``s + 112`` on ``cd_*``. If ``freeze`` is high in that cycle, the update is dropped. The swap of the previous update happens at this block, so the active bank then holds the previous update.
#. Once the window is open and ``swap_pend`` is low, rk_upd drives ``w_rd_entry`` and ``w_rd_beat`` for each entry (``xx`` to ``yy``) and beat (0 to ``B - 1``) in turn, and drives ``w_wr_*`` with the new weights of the same entry and beat in the next cycle. A write that falls in a cycle with ``swap_pend`` high is held back, and its read is repeated after ``swap_pend`` falls.
#. ``swap_req`` is high for the one cycle that carries beat 0 of block ``s + 119`` on ``cd_*``, when all ``4*B`` writes are done (the last one may be in that cycle) and ``freeze`` is low. rk_ctl gives the swap the tag of the next block, ``s + 120``. The output is combinational from ``cd_valid``, ``cd_beat``, ``cd_tag`` and ``freeze``.
#. ``update_event`` pulses in the cycle after the last write, and ``busy`` is high from the window opening to the last write.

At full width, with cycle 0 carrying block ``s + 112``, the swap of the previous update in cycle 0 keeps ``swap_pend`` high in cycles 0 and 1. The reads are issued in cycles 2 to 5 and the writes fall in cycles 4 to 7, so the last write is made in the cycle of the request block, which step 3 allows. An update whose writes are not all done when block ``s + 119`` arrives is dropped without a swap request, so the window fails only if ``swap_pend`` is high for another cycle in it. rk_ctl takes a swap from firmware only after the firmware freeze has covered 8 blocks on ``cdc_*`` (``doc/specification.rst``), and a window block under the freeze drops its update. The training-derived swap lies at least 8 blocks from every blind window, because the H path holds the snapshots whose window would come nearer. The exception is a swap request of rk_upd in the cycle in which a freeze request is performed. That swap takes the ``tr`` tag of the freeze (``doc/ctl.rst``) and can stay pending beyond the window of the next update, which is then dropped, as it is at full width. The gradient must be in the store when block ``s + 112`` arrives, and the checker flags a gradient that arrives later.

Freeze
^^^^^^

While ``freeze`` is high no snapshot starts, an update that has started writing completes, and no ``swap_req`` is raised. An update whose block ``s + 112`` arrives while ``freeze`` is high is dropped. After ``freeze`` falls, the next block with a tag that is a multiple of 8 starts a snapshot, and an update that was already in the pipeline is written as usual if its window block arrives after the freeze.

Pipeline and latency
--------------------

The engine is a chain of stages with a queue of snapshot tags between them, so several updates are in flight. The 192-point module transforms the ``x`` and ``y`` error frames back to back. The 256-point module is shared by the inverse and the forward constraint transforms of all entries, in sets of four transforms (``4*B`` cycles), and a forward set that is ready goes ahead of an inverse set. The inverse set of a snapshot starts as soon as its ``x`` error spectrum is in, and its forward set is queued ``L + B`` cycles later, where ``L`` is the 256-point latency, so that the forward set reads each entry's taps after they arrive. At full width this spacing also places the forward set between the inverse sets of later snapshots. A forward set waits until block ``s + 64`` (full width) or ``s + 96`` (reduced width) has been seen, or ``s + 112`` in both builds for a carrier job, which bounds the number of gradients that wait for their window.

The blind path is built from three modules, and ``rtl/rk_upd.v`` places them beside the H path and shares the weight port between the two.

.. csv-table::
   :header: Module, Instance, Contents

   ``rk_upd_intake``, ``u_intake``, "Last tag on ``cd_*``, snapshot start, step and mode of each job, wait queue, route and skip rule, tracker matrix store and queue of the carrier route, carrier error and update lock (``rk_upd_carrier``), error at the tracker output and the step back through the tracker (``rk_upd_err``)"
   ``rk_upd_transform``, ``u_transform``, "Error spectrum (``rk_upd_espec``), inverse and forward queues, set commands, gradient (``rk_upd_grad``), taps (``rk_upd_taps``), the shared 256-point module and the gradient store (``rk_upd_gstore``)"
   ``rk_upd_write``, ``u_write``, "Write queue of both routes, write window and its abort, reads and writes of the shadow bank, done count, ``swap_req``, ``update_event`` and the weight step"

The latencies below are counted from the cycle that carries beat 0 of a snapshot's block on ``y_*`` to the cycle in which the point is first visible, when the shared module is free.

.. csv-table::
   :header: Point, Full width (cycles), Reduced width (cycles)

   Error frame complete and 192-point input of the ``x`` frame, 10, 13
   Error spectrum of ``x`` complete, 30, 40
   256-point input of the inverse set (entry ``xx``), 34, 44
   Taps of entry ``xx`` complete, 53, 70
   256-point input of the forward set, 54, after block ``s + 96``
   Projected gradient of all entries complete, 76, 42 after the forward set starts

At full width rk_mimo presents block ``s`` on ``y_*`` 31 cycles after its beat 0 on ``cd_*``, so the gradient is in the store 108 cycles after the snapshot, four cycles ahead of the earliest possible window. At reduced width the gradient waits in the store for its window.

Loop margin at full width
^^^^^^^^^^^^^^^^^^^^^^^^^

The loop is counted at full width with one block in every cycle, which is the tightest case. A timing stuff leaves every count in cycles unchanged and only delays the later blocks. Cycle 0 carries beat 0 of snapshot ``s`` on ``cd_*``, and updates are taken every 8 blocks, so the update of snapshot ``s - 8`` is swapped in at block ``s + 112``.

.. csv-table::
   :header: Step, Cycles, Ends at cycle

   "rk_mimo, block ``s`` on ``y_*``", 31, 31
   "Error frame, 192-point input of the ``x`` frame", 10, 41
   "Error spectrum of ``x`` complete", 20, 61
   "256-point input of the inverse set", 4, 65
   "Taps of entry ``xx`` complete", 19, 84
   "256-point input of the forward set (block ``s + 64`` seen in cycle 64)", 1, 85
   "Projected gradient of all entries complete", 22, 107
   "Job in the write queue", 1, 108
   "Margin to the window, which opens with block ``s + 112``", 4, 112
   "Swap of update ``s - 8`` at block ``s + 112``, ``swap_pend`` low", 2, 114
   "Reads issued from cycle 114, writes in cycles 116 to 119", 5, 119
   "``swap_req`` with block ``s + 119``, rk_mimo swaps at block ``s + 120``", 1, 120

The gradient therefore reaches the store 4 cycles ahead of its window, and ``RK_EP_UPD`` = 120 holds at full width. The rk_sync delay line and the rk_cpr slip line do not lie in this loop, because rk_upd takes the tracker output (``eq_*`` of rk_rx) ahead of both units. The ``p_*`` stream from behind the rk_cpr line drives only the H path.

Note that the blind write window has no spare cycle in steady state. The last write falls in the cycle of the request block, so any cycle added between rk_mimo's swap and the fall of ``swap_pend`` (for example a register on ``mimo_swap_pend`` in rk_rx) will drop every blind update at full width. A stage added between ``y_*`` and the gradient store can take at most the 4 cycles of margin. Beyond that ``RK_EP_UPD`` must be raised, which moves the window and the request block by the same number of blocks.

Error modes
-----------

``UPD_CFG.ERR_MODE`` selects the error that firmware wants for its channel:

.. csv-table::
   :header: Code, Error of the symbols that are not known

   0, "Constant-modulus, the reset value"
   1, Radius-directed
   2, "Decision-directed, under the update lock"
   3 to 7, "Reserved, acts as 0"

The field reads back as written. A change takes effect through ``COMMIT`` at the commit tag, as described under the snapshot.

The blind errors form the matched filter only in part, because they constrain the modulus of each symbol and not its position. Under the target conditions the CD table carries no matched filter (``doc/specification.rst``), so the equalizer must form it, shifted with the carrier offset. The decision-directed and pilot errors compare each symbol with the symbol that was sent, or with rk_cpr's decision, so the weights converge to the minimum mean-square response, which contains that filter. These errors are formed on the carrier-corrected symbol and turned back by the carrier phase of the same symbol before they enter the tracker step above. Every later step of the update is unchanged.

Routes
^^^^^^

Each snapshot takes one of two routes, chosen by the confirmed frame lock of its own block. The confirmed lock of block ``s`` is the ``frame_conf`` that rk_sync presents with beat 0 of block ``s`` on ``eq_*``, which rk_cpr takes with the block and carries ahead of and behind its slip delay line. Frame lock itself is declared at the first detection, and a false detection holds it until its confirmation fails (``doc/sync.rst``), so the known-symbol error waits for the confirmation and a withdrawn lock never feeds it.

.. csv-table::
   :header: Route, Taken when, Error from, Write window, ``swap_req``, Effect point

   Tracker, block ``s`` without frame lock, "Tracker output ``y_*``", ``s + 112``, ``s + 119``, ``s + 120``
   Carrier, block ``s`` with frame lock, "rk_cpr's block ``s`` ahead of the line", ``s + 160``, ``s + 167``, ``s + 168``

The errors of each route are:

.. csv-table::
   :header: Route, Symbol, Error

   Tracker, every symbol, "Blind error of the mode at the tracker output, constant-modulus for code 2"
   Carrier, training and pilot symbols, "Known-symbol error, in every mode"
   Carrier, "other symbols, code 2 and ``U(s)`` = 1", Decision-directed error
   Carrier, other symbols otherwise, "Blind error of the mode on the corrected symbol, turned back"

Training and pilot symbols therefore take the error from the known symbol whenever the confirmed frame lock holds. ``U(s)`` is the update lock of ``doc/specification.rst``, which holds only after confirmed frame lock, equalizer lock and CPR lock, so in code 2 the snapshots switch to the decision-directed error at the first snapshot after a locked window and back at the first snapshot after a window that is not locked. A switch between the errors of one route and a commit of ``ERR_MODE`` keep the effect point, so every update in flight lands in snapshot order and none is dropped.

A change of route changes the effect point, and the rule below keeps the updates in snapshot order:

* Tracker to carrier, first carrier snapshot ``t``: the last tracker update (``t - 8``) takes effect at block ``t + 112`` and the first carrier update at ``t + 168``. No update is dropped, and the weights are held between the two.
* Carrier to tracker, last carrier snapshot ``t - 8``: a tracker snapshot is not taken when a carrier snapshot was taken within the 48 blocks before it, so snapshots ``t`` to ``t + 40`` are skipped. The last carrier update takes effect at ``t + 160`` and the update of snapshot ``t + 48`` at ``t + 168``. These skipped snapshots are the only updates lost at a switch.

The effect point of the tracker route is ``RK_EP_UPD``, and the carrier route adds 48 blocks to it. The freeze acts on each update at its own write window and request block, as in the update timing above. The RTL keeps one write queue for both routes and enters a carrier job with the tag ``s + 48``, which the skip rule leaves free.

What is built
^^^^^^^^^^^^^

The RTL and ``rk_model.chain`` build the rule of this section: both routes with the skip rule and one write queue, the known-symbol error, the update lock and the decision-directed error in code 2, and the turn back by the carrier phase. ``rk_model.upd`` holds them to the bit (``Upd.route``, ``Upd.carrier``, ``carrier_frames``, ``carrier_reference``, ``carrier_error`` and ``UpdateLock``), and ``rk_float.Upd`` runs the same rule with ``upd_error`` = ``"route"``. The RTL places the carrier error and the update lock in ``rk_upd_carrier``. It holds a window on ``c_frame_conf``, the confirmed lock that rk_cpr carries with the block, and counts the pilots of the window under ``c_frame_lock``, which gives the same result because frame lock holds in every block that holds the confirmed lock. Its update lock sums the squares of the decision error of every symbol of a beat in an adder tree of one level per stage, and it is ready 14 cycles after the beat at full width, which the rule of the 80 tags of ``doc/specification.rst`` covers.

While an H estimate holds the snapshots (from block ``r + P_H - 127``), a carrier job whose block ``s + 48`` falls in the hold is dropped at its write window, because its write would come after the hold starts and could meet the training write. A tracker job of the same blocks lands before the training write, so the rule drops the carrier jobs of at most six snapshots ahead of a training swap.

``make synth`` with ``SYN_UNITS=rk_upd_carrier`` timed an earlier version of the module in the reduced build at a setup slack of +216.7 ps, with the worst path through a multiplier of the turn back, and a hold slack of -47.4 ps with an ideal clock, which is left to hold buffering in layout. It maps to 77,194 um2. The frame position of a beat is formed from the tag, the reference tag, the beat and ``frame_sym`` in one stage, which is more than one add, and this stage and the window sum of the update lock lie within that slack. ``rk_upd_intake``, ``rk_upd_write``, ``rk_upd_transform`` and the full-width build have not been timed again.

At the top level the cases ``dd_route_qpsk`` and ``dd_route_16qam`` run code 2 from the bring-up on the channels of ``awgn_qpsk`` and ``awgn_16qam``, and ``dd_route_los`` runs code 2 on the DP-QPSK channel with a loss of signal of 32 blocks from block 320. The loss releases the update lock and then frame lock, so the snapshots go back to the blind error on the carrier route and then to the tracker route with the skip rule, and come back to the carrier route after the next frame lock. The reduced build gave every LLR equal to the model in each case (``make top-dd_route_qpsk`` and the others). The model's route counts of these runs are below. In the other cases with frame lock every snapshot under frame lock now takes the carrier route, and ``awgn_qpsk``, ``awgn_16qam``, ``err_commit``, ``acq_qpsk_1``, ``acq_16qam_1``, ``hest_acq``, ``dprst_mid``, ``rst_mid``, ``freeze_mid``, ``mimo_swap``, ``clip_los``, ``mode_change`` and ``false_det`` also gave every LLR equal to the model in the reduced build. Until the route is connected to a confirmed frame lock, a false detection puts the snapshots of its frame on the carrier route with the known-symbol error at false positions, as in ``false_det``.

.. csv-table::
   :header: Case, Tracker route, Carrier route, Decision-directed, Skipped

   ``dd_route_qpsk``, 31, 129, 110, 0
   ``dd_route_16qam``, 31, 129, 110, 0
   ``dd_route_los``, 62, 92, 62, 2
   ``awgn_qpsk`` (code 0), 31, 129, 0, 0

The unit cases ``radius`` (DP-16QAM) and ``radius_qpsk`` check the first radius-directed update against the model and a float reference, and ``radius`` also checks that it differs from the constant-modulus update. At the top level ``awgn_16qam_radius`` runs code 1 from the bring-up on the channel of ``awgn_16qam``, and ``err_commit`` commits code 1 in mid-traffic on the same channel. Before the carrier route was built, every snapshot took the tracker route, and on that RTL the LLRs of ``err_commit`` left those of a run without the commit from block 551, 120 blocks after the first snapshot that takes the commit, and equalled the model with the commit. On the same RTL and the ``awgn_16qam`` channel code 1 gave BER 6.36e-3 against 6.03e-3 for code 0 (1.45 and 1.38 dB from theory, ``make top-awgn_16qam_radius`` and ``make top-awgn_16qam``). These figures have not been measured again with the carrier route. The study variants that put every snapshot on the carrier route (``"decision"`` and the others below) are kept for the results at the end of this section.

Inputs from rk_cpr
^^^^^^^^^^^^^^^^^^

The error of snapshot ``s`` is formed from rk_cpr's block with tag ``s`` as it enters the slip delay line, 28 blocks ahead of rk_cpr's output, so that the loop does not carry the line. rk_cpr presents every block there on its ``c_*`` ports, beat by beat as the unwrap finishes them, and rk_rx connects them to the ``c_*`` ports of rk_upd. At reduced width the beats of a block can be separated by the first beats of the next block, and rk_upd takes them as they come.

.. csv-table::
   :header: Port, Width, Meaning

   ``c_valid``, 1, A beat is present
   ``c_beat``, 2, Beat of the block
   ``c_tag``, TAG, Tag of the block
   "``c_x_re``, ``c_x_im``, ``c_y_re``, ``c_y_im``", 12 per symbol, "Symbol ``c`` corrected with the unwrap offset of the block, as written into the line"
   "``c_phase_x``, ``c_phase_y``", 16 per symbol, "Phase ``phi`` removed from the input symbol (``m_phase`` ahead of the line), 2^-16 cycles"
   "``c_frame_lock``, ``c_frame_sym``, ``c_frame_ref_tag``", 1/7/TAG, "Frame values that rk_cpr took with beat 0 of the block"
   ``c_frame_conf``, 1, "Confirmed frame lock that rk_cpr took with beat 0 of the block, for the update lock"
   ``c_qam16``, 1, Mode that rk_cpr applied to the block

The decision codes are taken on ``c`` inside rk_upd by the rule of ``doc/cpr.rst``, so the stream carries none. The route is chosen on a separate input, ``y_frame_lock``, which rk_rx drives with rk_sync's ``frame_conf`` and which rk_upd samples with beat 0 of the snapshot on ``y_*``. This is the only signal that the route rule reads. The known symbols of the carrier error follow the ``c_frame_lock`` that rk_cpr carries with the block, which holds wherever ``frame_conf`` held for the snapshot. The update lock judges its windows on ``c_frame_conf``, so a window that held frame lock before its confirmation is not locked.

The tracker matrix ``R`` of a carrier snapshot is held in a store of 8 slots, addressed by tag bits 5 to 3, until the block arrives from rk_cpr. The tracker output ``y_*`` is then no longer needed for the error, and the CD spectrum is read from the snapshot ring as before.

Reference and error
^^^^^^^^^^^^^^^^^^^

A symbol is known when its block holds frame lock and the symbol is a training or pilot symbol, by the rule of ``doc/cpr.rst``. Its reference ``r`` is the known symbol, ±572 per dimension (``rtl/rk_frame_tab.vh``). Every other symbol takes the level of its decision code as ``r``:

.. csv-table::
   :header: Mode, Code 0, Code 1, Code 2, Code 3

   QPSK, -572, , , 572
   16QAM, -768, -256, 256, 768

The error ``u`` in the corrected frame depends on the mode and on the update lock ``U(s)`` of the snapshot (``doc/specification.rst``, adaptation error), with ``g`` = 4 for QPSK and 2 for 16QAM:

.. csv-table::
   :header: Symbol, Error ``u`` per real component

   "Known, or not known with code 2 and ``U(s)`` = 1", ``sat_14(g*(c - r))``
   "Not known, otherwise", "Blind error of the mode on ``c``, the formula of the error at the tracker output with ``z`` replaced by ``c``"

The gain ``g`` makes the loop gain on a common gain error 4/5 of that of the blind error in QPSK, and in 16QAM it keeps the extra bit of the blind error, so the step shift of each mode is the same for both errors.

The error is turned back by ``phi`` with the rotation table of rk_cpr (``C(j) = round(4096 cos(2 pi j / 1024))`` and ``S(j) = round(4096 sin(2 pi j / 1024))``, ``j`` from 0 to 255):

* ``a = rnd_6(phi) mod 1024``, ``q = a >> 8`` and ``j = a mod 256``
* ``v = u`` turned forward by ``q`` quarter turns, where one turn maps ``(re, im)`` to ``(neg_14(im), re)``
* ``e_re = sat_14(rnd_12(v_re*C(j) - v_im*S(j)))`` and ``e_im = sat_14(rnd_12(v_re*S(j) + v_im*C(j)))``

``e`` replaces the blind error in the step back through the tracker. Because the blind error commutes with a rotation, the blind error of ``c`` turned back equals the blind error at the tracker output up to the rounding.

Note that a known symbol seen in a quadrant other than the true one gives an error as large as the symbol. Ahead of the delay line the blocks between a slip and its correction at block ``t + 32`` are in such a quadrant, and so is the stream from frame lock to the first slip decision. The floating-point model measures at most 0.03 dB from it at the step of the register default (variant ``locked`` below, which takes the known symbols only under the update lock).

Effect point of the carrier route
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A carrier update takes effect at block ``s + 168``. The rules of the update timing above apply with 112, 119 and 120 replaced by 160, 167 and 168. The full-width budget, counted in cycles from beat 0 of block ``s`` on ``cd_*``, is:

.. csv-table::
   :header: Step, Cycles, Ends by cycle

   "rk_mimo, block ``s`` on ``y_*``", 31, 31
   "rk_cpr, block ``s + 1`` accepted and block ``s`` finished ahead of the line", 1 + 37, 69
   "Error and back through the tracker, as in the blind path", 10, 79
   "Turn by the carrier phase", 4, 83
   "Error transform, gradient and constraint, gradient in the store", 67, 150
   "Margin for a timing stuff and for the new stages", 10, 160

The four cycles of the turn are a budget, and the margin also covers a later change to them. The loop is then a gradient step delayed by 20 updates instead of 15. A step delayed by ``D`` updates is stable for a gain below about ``pi / (2 D + 1)``, 0.077 at ``D`` = 20. The decision error has a loop gain of about ``9.4 * 2^-mu`` on a common gain error in QPSK, so you should use ``mu`` = 9 or more. The register default of 10 is unchanged.

The later arrival changes the queues. A forward set of the carrier route waits until block ``s + 112`` has been seen in both builds, the gradient store has 8 slots in both builds, and the tap ring keeps its 16 slots because the forward set of snapshot ``s`` reads its taps before snapshot ``s + 128`` writes them. A carrier job enters the write queue with the tag ``s + 48``, so its gradient takes the store slot of tag bits 5 to 3 of ``s + 48``, its write window opens with block ``s + 160`` and its request comes with block ``s + 167``. rk_cpr's output toward rk_demap keeps the line.

In the RTL the carrier error takes 10 cycles from ``c_*`` to ``e`` (``rk_upd_carrier``) and enters ``rk_upd_err`` at the product stage of the step back through the tracker, which adds 4 cycles, so the two rows of the budget above take 14 cycles together. The blind error of ``c`` is formed in ``rk_upd_carrier`` by its own multipliers. The two routes share the tracker matrix register of ``rk_upd_err`` with the stages after it, the frame mux of ``rk_upd_intake`` and the frame store of ``rk_upd_espec``. A tracker block holds the matrix register from the load of its first beat until five cycles after the load of its last beat, when its last product is formed. A frame holds the frame store from its first beat until ``2B - 1`` cycles after its last beat, when its last point is fed to the 192-point module. The bound checker asserts that no carrier beat loads the matrix register while a tracker block holds it (``routes_apart``) and that no beat of one route enters the frame store while a frame of the other route holds it (``frames_apart``). At a switch back to the tracker route the last carrier block can reach ``rk_upd_err`` a few cycles before the first tracker block after the skip, which is legal because they use no stage at the same time.

Floating-point results
^^^^^^^^^^^^^^^^^^^^^^

``make upd-study`` (``dv/model/rk_upd_study.py``) runs the floating-point model on channels of ``dv/top/gen.py`` with the blind error and with the error of this section. The model runs the second-order tracker of ``doc/mimo.rst`` (its default) and has no H path, so adaptation starts from the identity. It keeps the register default ``mu`` = 10 and, unless ``--effect-point`` says otherwise, ``RK_EP_UPD`` = 120, so that the figures show the effect of the error alone. ``--effect-point 168`` moves the write window and the request of every update by 48 blocks, as the RTL would have to. ``--seed`` runs a case on another channel seed. The script prints the payload BER from the first frame start and from block 512 (where the BER points of the top level start to count), each with its penalty against theory at the Es/N0 of the case, the output gain, the windows of the update lock and two measures of the equalizer response:

* the response of the active weights at the end of the run, ``W Hcd H`` folded, with ``H`` the channel generator's response (the measure of ``dv/top/check.py``)
* the response at rk_cpr's output, from a symbol-spaced 2 x 2 fit of 13 taps from the sent symbols to the last 512 blocks but 64 that leave rk_cpr, as the power of every tap but the main one against the main tap

The lines of the target were run one at a time, not as one command. The table gives the penalty from block 512. Seed 31 is the seed of the BER cases, and the channel of the response cases has seed 9. The last column counts the snapshots that took the decision-directed error at ``RK_EP_UPD`` = 120.

.. csv-table::
   :header: Case, Seed, Blind (dB), "Decision, 120 blocks (dB)", "Decision, 168 blocks (dB)", Decision snapshots

   ``ber_qpsk_static_b``, 31, 0.63, 0.58, 0.59, 208 of 272
   ``ber_qpsk_b``, 31, 0.63, 0.58, 0.59, 208 of 272
   ``ber_16qam_static_b``, 31, 1.27, 1.28, 1.31, 96 of 208
   ``ber_16qam_b``, 31, 1.28, 1.25, 1.30, 136 of 208
   ``ber_16qam_static_b``, 41, 1.26, 1.27, 1.29, 96 of 208
   ``ber_16qam_b``, 41, 1.28, 1.26, 1.33, 112 of 208
   ``resp_2g``, 9, 0.70, 0.70, not run, 224 of 288
   ``resp_4g``, 9, 0.70, 0.70, not run, 224 of 288

The BER cases have 7,900 to 12,900 bit errors from block 512 and the response cases about 1,900, so the counting error of a penalty is about 0.02 dB and 0.03 dB. The two errors of one row share the channel realization, so their difference is more certain than either figure.

.. csv-table::
   :header: Case, Weights blind (dB), Weights decision (dB), Output blind (dB), Output decision (dB)

   ``ber_qpsk_static_b``, -19.0, -19.3, -28.0, -31.7
   ``ber_16qam_static_b``, -19.3, -19.5, -26.4, -27.0
   ``resp_2g``, -19.4, -20.1, -27.4, -31.6
   ``resp_4g``, -10.6, -10.4, -29.3, -33.0

The decision-directed error runs from the first locked window after frame lock.

The two measures of the response disagree because rk_tr samples the stream at a timing phase of its own, which the response of the weights leaves out. A fractional timing phase turns the two bins of a fold pair against each other, so the measure of the weights counts it as an error that the receiver does not see. In that measure the identity weights hold a delay of -1.90 symbols at 2 GHz and -3.85 symbols at 4 GHz, while the best response within the 13-tap span lies at -1.00 and -3.00 (``--span``), and their error rises from -29.5 dB (2 GHz) and -19.9 dB (4 GHz) at the band centre to -5.0 dB at output bin -96 and +1.1 dB at output bin -94. The adapted weights keep about the same delay (-1.90 and -3.80 symbols). At rk_cpr's output both errors meet the bound of -25 dB in every case, and in DP-QPSK the decision-directed error gains 3.7 to 4.2 dB, which is the matched filter of the roll-off band. In ``ber_16qam_static_b`` it runs in fewer snapshots and gains 0.6 dB. With the identity weights and tracker held (``--frozen``) the response at the output is -24.0 dB at 2 GHz and -26.1 dB at 4 GHz, so the blind error improves it by 3.4 and 3.2 dB and the decision-directed error by 7.6 and 6.9 dB. In the floating-point model the misses of ``resp_2g`` and ``resp_4g`` therefore come from the measure of the weights, and not from the equalizer. The RTL has not been measured at its output.

With the second-order tracker ``ber_16qam_b`` on seed 31 no longer slips after the first slip decisions (blocks 371 to 403). The update lock holds in 17 of the 19 windows after frame lock, against four with the first-order tracker, and the decision-directed error runs in 136 snapshots instead of 32. The static channel of the same seed slips at blocks 475, 579 and 1011, and the pilot errors that each slip leaves ahead of the delay line release more windows (96 snapshots). The DP-16QAM loss of 0.44 dB under rotation that the first-order tracker showed is gone. Taking the known symbols only under the update lock (variant ``locked``) changes the penalty of each of the four BER cases by 0.01 dB or less.

Two other lock rules were run on the rotating cases. The last column gives the BER of the long run ``slip_16qam`` (seed 32, 4,608 blocks) from block 512.

.. csv-table::
   :header: Lock rule, ``ber_qpsk_b`` (dB), ``ber_16qam_b`` (dB), ``slip_16qam`` BER

   "Blind error throughout", 0.63, 1.28, 1.86e-2
   "Pilots counted ahead of the line (``decision``)", 0.58, 1.25, 1.82e-2
   "No pilot count (``power``)", 0.58, 1.26, 1.82e-2
   "Pilots counted on the blocks that leave the line (``corrected``)", 0.58, 1.26, 1.83e-2

Over the long run the decision-directed error gains 0.05 dB in DP-16QAM (1.00 against 1.05 dB from theory), and the response at rk_cpr's output improves from -33.4 to -37.5 dB. The blind error no longer collapses in ``slip_16qam`` as it did with the first-order tracker (BER 0.295), and the other two lock rules come within 0.02 dB of the decision rule. With every error the BER of each frame falls from about 2.1e-2 after frame lock to 1.6e-2 to 1.7e-2 in the last four frames, so the weights are still converging after 4,000 blocks.

In DP-16QAM the decision-directed error gains little because the update itself converges slowly at ``mu`` = 10. Over the 1,152 blocks of a DP-16QAM point the response of the weights improves by only 0.2 to 0.3 dB over the blind error and the response at rk_cpr's output by 0.6 to 1.3 dB, while a CD table that holds the matched filter gains 0.5 dB at the same point (``doc/mimo.rst``). Every snapshot before the first locked window, and in every window that a slip releases, still takes the blind error (72 to 112 of 208 in the DP-16QAM runs).

The route rule of this page was run with ``--errors route`` and ``--err-mode``, one line at a time, on seed 31 with the register default step. These runs read the update lock of the last window before the snapshot, before the rule of the 80 tags, and they have not been run again. The built rule (``blind``) gives the tracker route to every snapshot. The table gives the penalty from block 512 and the BER behind it.

.. csv-table::
   :header: Case, "Built, code 0", "Built, code 1", "Route, code 0", "Route, code 2"

   ``ber_qpsk_b``, "0.63 dB (table above)", same as code 0, "0.64 dB, 1.540e-2", "0.59 dB, 1.488e-2"
   ``ber_16qam_b``, "1.28 dB, 2.096e-2", "1.46 dB, 2.289e-2", "1.29 dB, 2.110e-2", "1.27 dB, 2.084e-2"

With the route rule the decision-directed error gains 0.05 dB in DP-QPSK and 0.02 dB in DP-16QAM over code 0 on the same route, and the known-symbol error with the longer loop of the carrier route (route, code 0) lies within 0.01 dB of the built rule. The radius-directed error loses 0.18 dB in DP-16QAM against the constant-modulus error. The cause was not traced. In the runs of code 2 the decision-directed error took 208 of 227 carrier snapshots in DP-QPSK and 144 of 163 in DP-16QAM, and no snapshot was skipped, because frame lock held to the end of every run.

Reset mode
^^^^^^^^^^

Code 0 is the reset value. The loss budget (``doc/budget.rst``) and the results above show no mode clearly better than the constant-modulus error at the register default step, and the radius-directed error is worse. At the carrier effect point of 168 blocks the decision-directed error loses 0.02 to 0.05 dB against the blind error in DP-16QAM and gains 0.04 dB in DP-QPSK, and at 120 blocks, which the carrier route cannot reach, it would gain between -0.01 and +0.03 dB in DP-16QAM. The error of the frequency-domain update is not where the DP-16QAM loss of the blind update can be recovered at this step size. The other codes remain for channels where firmware finds them better.

H estimation from the training
------------------------------

When rk_sync reports a detection of the training, rk_upd estimates the channel matrix ``H(k)`` of every bin from the training blocks, inverts it through rk_cdiv, combines the inverses of each fold pair and swaps the result in as a training-derived update. The estimate starts on the first detection and does not wait for frame lock. The path has its own 256-point module, so the blind update keeps its transforms. It is enabled by ``cfg_hest_en`` (``UPD_CFG.HEST_EN``, reset 0). While it is 0 no report is taken and the blind update runs exactly as described above.

Ports of the H path
^^^^^^^^^^^^^^^^^^^

The H path adds these ports to the list in ``doc/units.rst``. The ``det_*`` ports come straight from rk_sync and the ``mimo_lock*`` ports from rk_mimo.

.. csv-table::
   :header: Port, Dir, Width, Meaning

   ``cfg_hest_en``, in, 1, Enable H estimation (``UPD_CFG.HEST_EN``)
   ``det_valid``, in, 1, One-cycle pulse for every detection that rk_sync makes
   ``det_sym``, in, 7, Symbol position of training symbol 0 within its block
   ``det_tag``, in, 8, Tag of the block that holds training symbol 0
   ``det_confirm``, in, 1, With ``det_valid``: the detection confirms an earlier one (not used by rk_upd)
   ``det_drop``, in, 1, One-cycle pulse when a first detection found no confirmation one frame later
   ``det_peak_valid``, in, 1, One-cycle pulse when rk_sync presents the peak of a first detection
   ``det_peak_tag``, in, 8, ``det_tag`` of the first detection that the peak belongs to
   ``det_peak``, in, 26, "Normalized peak ``P`` of rk_sync's coarse estimate, real part in bits 25 to 13"
   ``tr_phase_valid``, in, 1, One-cycle pulse with the timing phase report of a CD block from rk_tr
   ``tr_phase_tag``, in, 8, Tag of the CD block of the report
   ``tr_phase``, in, 20, "Filtered and unwrapped Godard phase ``U`` of the block (``doc/tr.rst``)"
   ``mimo_lock_valid``, in, 1, "One-cycle pulse from rk_mimo (``eq_lock_valid``) when ``mimo_lock`` shows the equalizer lock after block ``mimo_lock_tag``"
   ``mimo_lock_tag``, in, 8, Tag of that block (``eq_lock_tag`` of rk_mimo)
   ``mimo_lock``, in, 1, Equalizer lock of rk_mimo (``eq_lock``)
   ``swap_train``, out, 1, "With ``swap_req``, the swap carries training-derived weights, so rk_mimo presets its tracker at the swap tag"
   ``hest_drop``, out, 1, "Pulse when an estimate is abandoned or refused, so it ends without a swap"
   ``singular``, out, 2, "Flagged bins of an estimate, passed on two per cycle from its write block"

Report and blocks read back
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The H path searches after a reset. A report is a ``det_valid`` pulse that arrives while the path is searching and idle, with ``cfg_hest_en`` = 1 and ``report_freeze`` low in that cycle. rk_rx drives ``report_freeze`` with the firmware freeze of block ``det_tag``, looked up by tag (``doc/specification.rst``), so a report is taken or refused by the freeze of its own training block in both builds. The loss-of-signal flag is left out, because the detected block itself is never flagged. A report ends the search. The search starts again when rk_sync pulses ``det_drop``, when ``frame_lock`` falls on the ``p_*`` stream (sampled with beat 0 of every block), or when an estimate is dropped without a swap. A successful swap therefore holds the training weights until frame lock is lost, and an estimate refused because the blind weights have converged (see the swap below) holds the search off in the same way.

A ``det_drop`` pulse also frees the path in its own cycle (see the abort below), so a ``det_valid`` in the same cycle is a report. rk_sync asserts both together when a new first detection replaces a pending one.

With ``r = det_tag`` and ``f = det_sym`` of the report, the training fills symbols ``f`` to ``f + 239`` counted from symbol 0 of block ``r``, so it lies in blocks ``r``, ``r + 1`` and ``r + 2``. These three CD spectra are read back from the H ring.

The frequency word ``w`` of the estimate comes from the detection peak, because rk_sync presents a word only at frame lock. rk_sync measures the peak over the training of the first detection itself, from its delay line, and presents it with ``det_peak_valid`` and ``det_peak_tag`` at most 52 cycles after the report (``doc/sync.rst``). After a report the path waits for the first peak with ``det_peak_tag = r`` and ignores every other peak. The angle ``A`` of ``det_peak`` is taken with rk_sync's CORDIC, and ``w = 8 A`` as for rk_sync's coarse word, because the peak is measured over pairs four symbols apart. The ring read and the time transforms run while the path waits, and the correlation starts once the angle is in.

Note that rk_sync presents no peak for a confirming report, nor for a first detection that follows another measured one within 64 blocks. If the path takes such a report (a confirming report after an earlier estimate was dropped while frame lock is held), no peak comes, and the estimate is dropped when block ``r + P_H - 8`` arrives.

H ring
^^^^^^

The H ring holds the CD spectra of consecutive blocks as they leave ``cd_*``, addressed by tag, with the tag of each slot stored beside it. It must still hold block ``r`` when the report has arrived and the three blocks have been read. The distance from block ``r`` on ``cd_*`` to the end of the read is the sum of the following parts. At reduced width the cycles are counted as blocks at the fastest rate of one block per ``B`` cycles.

.. csv-table::
   :header: Part, Full width, Reduced width

   ``r`` to the detection block (``r + 2`` for ``f`` from 0 to 118), 2 blocks, 2 blocks
   Detection block on ``cd_*`` to the same block on ``y_*`` (rk_mimo), 31 cycles, 37 cycles
   Last beat on ``y_*`` to ``det_valid`` (search result and two registers), 17 cycles, 17 cycles
   Reading both polarizations of the three blocks, 10 cycles, 28 cycles
   Total, 60 blocks, at most 23 blocks

The ring has 128 slots at full width (tag bits 6 to 0) and 64 slots at reduced width (tag bits 5 to 0). A slot holds both spectra of one block, 256 bins of 28 bits each, so the ring is 1,835,008 bits at full width and 917,504 bits at reduced width. Because only three blocks are read per estimate, the ring sits behind the RAM wrapper ``rk_ram``, which is built of flip-flops in the RTL and can be replaced by a memory macro. A slot whose stored tag is not the wanted one (a block that never arrived, or one already overwritten) abandons the estimate, and ``hest_drop`` pulses. Note that 64 slots would cover the full-width latency as well. The three blocks are read on the report, so the peak that rk_sync's delay line delivers after it does not add to this distance.

Time-domain samples
^^^^^^^^^^^^^^^^^^^

Each of the six spectra (blocks ``r + q`` for ``q`` = 0 to 2, polarizations ``p`` in ``x`` and ``y``) is taken back to time on the 256-point module, with the conjugation folded in:

* ``g_pq = FWD256(S_pq*, 0x55)``, where ``S_pq*`` is bin ``k`` of the spectrum with its imaginary part replaced by ``neg_14`` of it
* window sample ``m`` of block ``r + q`` is ``conj(g_pq(m))``, the conjugate being exact except that ``neg_14`` is applied

At the default scaling the samples have the interpolant level (RMS 572 per component). The training is read from one sample stream per polarization, ``v_p(j)`` for ``j`` from -6 to 485, which is window sample ``48 + j - 160 q`` of block ``r + q`` with ``q = 0`` for ``j < 160``, ``q = 1`` for ``160 <= j < 320`` and ``q = 2`` for ``j >= 320``. The samples 0 to 479 are the 160 valid samples of the three blocks. The six samples at each end come from the window margins of blocks ``r`` and ``r + 2``, which lie inside the dispersion allowance of the overlap budget.

Derotation
^^^^^^^^^^

The constant table ``ROT[i] = round(5866 cos(2 pi i/1024)) + j round(5866 sin(2 pi i/1024))`` for ``i`` from 0 to 1023 serves both rotations below. Its magnitude of 5866 (1.4321 with 12 fraction bits) sets the tap scaling.

* ``iota(j) = rnd_15(3 w j) mod 1024``, the phase of interpolant ``j`` in 2^-10 cycles, because an interpolant is 3/4 of a symbol
* ``d_p(j) = sat_14(rnd_12(v_p(j) conj(ROT[iota(j)])))``, as a complex product per component

Correlation on the 4/3 grid
^^^^^^^^^^^^^^^^^^^^^^^^^^^

Training symbol ``n`` (0 to 239) of polarization ``q`` is ``T_q(n) = (1 - 2 b_2n) + j (1 - 2 b_2n+1)`` with the bits of ``RK_TRAIN_X`` or ``RK_TRAIN_Y``. It sits at symbol ``sigma = f + n`` from the start of block ``r``, that is at interpolant ``4 sigma / 3``. Its polyphase ``phi = sigma mod 3`` and base sample ``j_n = 4 floor(sigma/3) + phi`` place it ``phi/3`` of an interpolant after ``j_n``. Every phase holds exactly 80 training symbols. For the 13 lags ``l`` from -6 to 6 of the equalizer span, each receive polarization ``p``, training polarization ``q`` and phase ``phi``:

* ``C_pqphi(l) = sum over n of phase phi of d_p(j_n + l) conj(T_q(n))``, exact, 22 bits signed per component
* ``c_pqphi(l) = sat_14(rnd_7(C_pqphi(l)))``

The product with ``conj(T)`` is an exact sum or difference of the two components.

Least-squares fit
^^^^^^^^^^^^^^^^^

The correlation taps are not the channel taps yet. The training is not white on the 4/3 grid, so every tap also holds the other training symbols of all three phases, each weighted by its own channel tap. This self-noise is near the signal level divided by the 80 symbols of a phase, summed over every tap of the fit, and it lies above the channel noise at the Es/N0 of the tests. The fit removes it by solving for the channel taps against the known correlation of the training.

For each receive polarization ``p`` the taps ``c_pqphi(l)`` of lags -4 to 4, both trainings ``q`` and the three phases form a vector ``c_p`` of 54 entries, with entry ``a = (3 q + phi) 9 + l + 4``. With ``s = f mod 3``:

* ``t_p(a) = sat_14(rnd_12(sum over b of M_s(a, b) c_p(b)))``, as a complex product sum, exact

Write ``t_pqphi(l)`` for ``t_p(a)`` at lags -4 to 4 and 0 at lags -6, -5, 5 and 6. The steps below take ``t`` in place of ``c`` on all 13 lags.

``M_s`` is a constant table. Column ``(q, phi, l)`` of the training matrix ``A`` holds ``T_q(n)`` in row ``j_n + l`` for every training symbol ``n`` of phase ``phi``, so the correlation is ``A^H d``. ``G_s = A^H A`` is the correlation of the training with itself on the 4/3 grid. It depends on ``f`` only through ``s``, its entries are integers and its diagonal is 160. The table holds

* ``M_s(a, b) = round(4096 * 160 * G_s^-1(a, b))`` per component, round half up

``M_s`` is Hermitian, its entries lie between -878 and 5129, and ``M_s`` would be ``4096 I`` for a white training, so ``t`` keeps the scale of ``c``. ``scripts/gen_upd_hest_fit.py`` writes the three tables into ``rtl/rk_upd_hest_fit_tab.vh`` from ``rk_model.hest``, and ``make lint`` checks the file against it.

The fit takes the lags -4 to 4 (three symbols on each side of the main tap) because the residual channel after CD compensation needs no more. More lags carry more noise, and fewer lags cut off the tails of the pulse and the differential group delay. Note that the confirming training is not averaged in. Its report arrives after block ``r + 178``, and it gains only 0.1 dB in the study below.

Floating-point results of the fit
"""""""""""""""""""""""""""""""""

``make hest-study`` (``dv/model/rk_hest_study.py``) builds the CD spectra of a stream with two trainings one frame apart, adapts the floating-point rk_mimo and rk_upd blindly from the identity, and measures the error power at the equalizer output over blocks ``r + 144`` to ``r + 207``. Each set of weights is applied to the same blocks with the tracker at identity, as after the swap. The error power is taken against the sent symbols of each output after the carrier, the best delay and one complex gain are removed. The weights are formed in floating point with the inversion, the flags and the fold rule of this page. The channel of the top-level H path cases has a raised-cosine pulse with roll-off 0.1, no rotation and a 2 GHz offset, with the training at ``f`` = 48. The table gives the mean over seeds 1 to 3 in dB.

.. csv-table::
   :header: Mode, Es/N0 (dB), Blind before the swap, Inverse of the true channel, Correlation, "Fit, lags -6 to 6", "Fit, lags -4 to 4", "Fit, lags -4 to 4, two trainings"

   DP-QPSK, 40, -38.45, -37.70, -11.50, -24.50, -23.11, -23.37
   DP-QPSK, 12, -10.80, -11.76, -8.18, -11.21, -11.28, -11.37
   DP-QPSK, 7.33, -6.14, -7.09, -5.10, -6.59, -6.73, -6.83
   DP-16QAM, 12, -10.66, -11.75, -8.19, -11.20, -11.27, -11.36
   DP-16QAM, 13.90, -12.59, -13.65, -9.09, -13.00, -13.04, -13.14

At Es/N0 40 dB the correlation leaves -11.5 dB, which is the self-noise of the training alone. It confirms the cause of the loss of equalizer lock after the swap in ``hest_acq_swap``, where the correlation raises the error power 2.6 dB above that of the blind weights at 12 dB. The fit of lags -4 to 4 lies 0.41 to 0.64 dB below the blind weights at every Es/N0 of the tests and in every seed. At 40 dB the fit leaves -23 dB, from the payload around the training and the lags it leaves out, so at high Es/N0 the blind weights are better once they have converged. On the channel of the H path unit test (rotation, differential group delay, dispersion and roll-off 0.3) the blind weights have not converged by block ``r + 144`` after 1,944 blocks, and the fit of lags -4 to 4 lies within 0.15 to 0.19 dB of the inverse of the true channel, while lags -2 to 2 lose 0.37 to 1.14 dB against it.

At the top level the fit does not yet reach the aim that the error power after the swap is no higher than before it. In ``hest_acq_swap`` (DP-QPSK, Es/N0 12 dB, 2 GHz) equalizer lock now holds through the swap at block 662, where the correlation lost it 8 blocks later, but the decision error power of the first monitor window after the swap (``MON_NOISE_X`` + ``MON_NOISE_Y``) is 3.1 times that of the last window before it, against 3.5 times with the correlation. The training of that case lies at block 86, four blocks after the timing preset takes effect, while the wide-gear loop still pulls in. Between the training and the swap the NCO of rk_tr in the bit-exact model advances 0.27 interpolants less than the sample clock, so the weights meet a channel delayed by about 0.2 symbols. The fit study reproduces this with ``--delay 0.27``, which samples the blocks up to the end of the training 0.27 interpolants away from the later ones (second run of ``make hest-study``, channel of the top-level cases, seeds 1 to 3). The fit of lags -4 to 4 then lies 3.9 to 4.0 dB above the blind weights in DP-QPSK at 12 dB (-6.59 dB against -10.54 dB on average), 1.8 to 1.9 dB above at 7.33 dB, 3.7 to 3.9 dB above in DP-16QAM at 12 dB and 4.8 to 5.1 dB above at 13.90 dB. The weights of a training therefore hold only if the sampling phase of rk_tr stays where it was at the training, or if they are moved by the advance (see "Timing advance at the swap" below).

Derotation of the taps
^^^^^^^^^^^^^^^^^^^^^^

rk_mimo applies its weights ahead of rk_cpr's derotation, so it must see the channel shifted by the frequency offset. Each tap is therefore rotated forward by the offset over its own lag ``l - phi/3`` before the transform:

* ``kappa = rnd_15(w (3 l - phi)) mod 1024``
* ``e_pqphi(l) = sat_14(rnd_12(t_pqphi(l) ROT[kappa]))``

Forward transform to H(k)
^^^^^^^^^^^^^^^^^^^^^^^^^

The taps of each ``p``, ``q`` and ``phi`` are placed at time sample ``l mod 256``, with zeros elsewhere, and transformed:

* ``F_pqphi = FWD256(e_pqphi, 0x00)``

The three phases are brought to the common grid by their fractional delay and summed. With ``nu(k) = k`` for ``k < 128`` and ``k - 256`` otherwise, the constant table ``RAMP_phi(k) = round(2860 exp(j 2 pi nu(k) phi / 768))`` (``RAMP_0 = 2860``) gives

* ``H_pq(k) = sat_14(rnd_12(F_pq0(k) RAMP_0(k) + F_pq1(k) RAMP_1(k) + F_pq2(k) RAMP_2(k)))``

with the sum exact. ``H(k)`` has 12 fraction bits, so a channel that passes both polarizations unchanged gives 4096 in ``H_xx`` and ``H_yy`` in the pass band. The matrix of bin ``k`` goes to rk_cdiv with the entries ``H_xx``, ``H_xy``, ``H_yx`` and ``H_yy`` in the places of a, b, c and d, where ``H_pq`` maps training ``q`` onto received polarization ``p``. The inverse comes back in the weight entry order ``xx``, ``xy``, ``yx``, ``yy``.

.. csv-table::
   :header: Word, Width, Format

   Time-domain sample ``v``, 14, Signed, RMS 572 per component
   ``ROT`` and ``RAMP`` entries, 14, Signed, magnitude 5866 and 2860
   Derotated sample ``d``, 14, "Signed, RMS 819"
   Correlation sum ``C``, 22, Signed
   Fit entries ``M``, 14, "Signed, 12 fraction bits, -878 to 5129"
   Fit sum, 35, Signed
   "Taps ``c``, ``t`` and ``e``", 14, "Signed, main tap near 1024 and 1467 for a unit channel"
   Transform output ``F``, 14, Signed
   ``H(k)`` and ``H(k)^-1``, 14, "Signed, 12 fraction bits"
   Power ``P(k)``, 30, Unsigned
   Fold weight ``c``, 13, "Unsigned, 12 fraction bits, 0 to 4096"

Inversion and the fold-pair combination
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

rk_cdiv inverts two bins per cycle. In cycle ``i`` (0 to 63) engine 0 takes bin ``64 + i`` and engine 1 its fold partner ``128 + i``. In cycle ``64 + i`` engine 0 takes the unfolded bin ``i`` and engine 1 the unfolded bin ``192 + i``. The bin index is sent as the identifier. Each result returns with its ``m_singular`` flag, and both results of a pair come back in the same cycle.

An unfolded bin takes ``W(k) = H(k)^-1``. For a fold pair ``k`` and ``k' = k + 64`` (``k`` from 64 to 127) rk_upd forms the power of each bin and the weight ``c`` with the shared reciprocal:

* ``P(k) = sum over the four entries of re^2 + im^2``, exact
* ``Q = P(k) + P(k')`` (31 bits). With ``h`` the position of its leading one, ``x = floor(Q 2^(13-h))`` and ``z = floor(P(k) 2^(13-h))``, so ``x`` has bit 13 set and ``z <= x``
* ``y = recip(x)``, the rk_recip function of the inversion page
* ``c = min(rnd_15(z y), 4096)`` and ``c' = 4096 - c``
* ``W(k) = sat_14(rnd_12(c H(k)^-1))`` and ``W(k') = sat_14(rnd_12(c' H(k')^-1))`` per component

Because ``c + c' = 4096``, the folded sum ``W(k) H(k) + W(k') H(k')`` is the identity up to the rounding of ``W``. The flags decide which bins take these values.

.. csv-table::
   :header: Bins, Flagged, Weights written

   Unfolded bin, no, ``H(k)^-1``
   Unfolded bin, yes, Previous weights
   Fold pair, neither, ``c H(k)^-1`` and ``c' H(k')^-1``
   Fold pair, ``k`` only, 0 for ``k`` and ``H(k')^-1`` for ``k'``
   Fold pair, ``k'`` only, ``H(k)^-1`` for ``k`` and 0 for ``k'``
   Fold pair, both, Previous weights for both
   Any, ``Q = 0``, Previous weights (both bins of the pair are then flagged anyway)

The previous weights are the active weights read back through ``w_rd_*`` in the cycle before each shadow write, as in the blind update.

The flagged bins of an inversion are counted, and the count is passed on through ``singular`` to rk_ctl when the estimate writes its weights, so ``CNT_SINGULAR`` grows by the number of flagged bins of every estimate that is written. ``swap_train`` goes to rk_ctl with ``swap_req``, and the swap counts in ``CNT_SWAP_TRAIN``.

Shadow write, swap and tracker reset
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The training-derived update takes effect at block ``r + P_H``, with ``P_H`` = 576 (``RK_EP_HEST``), the same in both builds. rk_upd counts the blocks on ``cd_*`` from the report, starting from ``(cd_tag - r) mod 256``, so the 8-bit tag never has to span the distance. Every step below is bound to a block count, never to the cycle in which a computation ends, so the two builds agree.

#. The weights wait in the combination store until block ``r + P_H - 8`` arrives on ``cd_*``. They are then written with ``w_rd_*`` and ``w_wr_*``, one entry and beat per cycle, ``4*B`` writes in all, while ``swap_pend`` is low. The first read is issued in the cycle of block ``r + P_H - 8`` itself, and the reads do not wait for ``swap_pend``. A write that would fall in a cycle with ``swap_pend`` high is held back and its read repeated, so every write takes a read made after any swap at that block.
#. ``swap_req`` and ``swap_train`` are high for the one cycle that carries beat 0 of block ``r + P_H - 1`` on ``cd_*``, so rk_ctl gives the swap the tag ``r + P_H``.
#. rk_mimo presets its tracker at the block with that tag, or sets it to identity without a capture of the training block (``doc/mimo.rst``, "Preset at a training-derived swap"), without folding the old tracker into the weights, and drops the tracker updates of earlier blocks that are still in its pipeline. This keeps the training weights from inheriting a tracker rotation that could settle with X and Y exchanged.
#. The blind path takes no snapshot of a block ``r + P_H - 127`` to ``r + P_H - 1`` while the estimate is live. Its last update is then swapped in at block ``r + P_H - 8`` at the latest, before the training weights are written, and its first update after the swap is measured on the training weights.
#. If ``freeze`` is high at the start of a block, a block read back from the H ring is missing, or the weights are not ready when block ``r + P_H - 8`` arrives (which includes a peak that never came), the estimate is dropped and ``hest_drop`` pulses. The path then writes nothing and requests no swap, and it stays busy until block ``r + P_H - 1`` so that the next report is taken at the same block in both builds. A freeze at a block start drops the estimate even where it would be refused at that block ("Converged blind weights" below). After every drop the search starts again at block ``r + P_H - 1``.
#. If ``det_drop`` pulses, the estimate is abandoned at once (see the abort below).

At a block start an estimate can also be refused on converged blind weights or dropped on a clear confirmed lock, by the reads described below. An estimate that is refused or dropped holds the blind snapshots no longer. ``hold`` is low already in the cycle in which the refusal or drop is decided, so a snapshot block ``t`` (a tag multiple of 8) at which the estimate ends takes its own snapshot when ``freeze`` is low, and the carrier job of tag ``t - 48`` is not cancelled at that block.

A false first detection is therefore withdrawn before its weights go live. Its ``det_drop`` arrives one frame after the detection plus the report latency (at most block ``r + 188`` at full width), well ahead of the write at ``r + P_H - 8``.

At full width, with cycle 0 carrying block ``r + P_H - 8``, the writes fall in cycles 2 to 5, also when a blind swap at that block (step 4) keeps ``swap_pend`` high in cycles 0 and 1. They are therefore done one cycle before the request block in cycle 7. At reduced width the window lasts at least 28 cycles.

Block record
""""""""""""

``rk_upd_hest`` keeps two bits for each of the last 64 blocks, in a slot addressed by tag bits 5 to 0. Either reset of rk_upd clears every bit. The slot of block ``b`` is written by block ``b`` and next by block ``b + 64``.

.. csv-table::
   :header: Bit, Value for block ``b``, Source

   ``conf(b)``, "Confirmed frame lock of block ``b``, as rk_upd samples ``y_frame_lock`` (rk_sync's ``frame_conf``) with beat 0 of the block on ``y_*``. This is the value that the route rule reads", "``y_valid`` with ``y_beat`` = 0, ``y_tag`` and ``y_frame_lock``"
   ``eq(b)``, "rk_mimo's equalizer lock after block ``b``, the value that ``eq_lock`` takes when rk_mimo's lock rule has evaluated block ``b``", "``mimo_lock_valid``, ``mimo_lock_tag`` and ``mimo_lock``"

rk_mimo pulses ``eq_lock_valid`` for every block with its tag on ``eq_lock_tag``, in the first cycle in which ``eq_lock`` shows the value after that block. The pulse also comes in the first 16 blocks after reset, where ``eq_lock`` is 0. rk_rx passes the three signals to rk_upd as ``mimo_lock_valid``, ``mimo_lock_tag`` and ``mimo_lock``. The lock is judged from the mean error power at the tracker output over the last 16 blocks, the constant-modulus error in DP-QPSK and the ring distance in DP-16QAM (``doc/mimo.rst``, "Equalizer lock"). Note that in DP-16QAM this is not the equalizer lock of the status, which rk_ctl judges on rk_cpr's output (``doc/ctl.rst``).

With beat 0 of every block ``t`` on ``cd_*`` the path reads the record of block ``t - 48``, from slot ``(t - 48)[5:0]`` with tags counted modulo 256. At full width block ``t - 48`` reaches ``y_*`` 31 cycles after its beat 0 on ``cd_*``, and its equalizer lock is evaluated 9 cycles after its last beat on ``m_*``, so both bits are in 8 blocks before block ``t``. Block ``t + 16``, the next to write the slot, reaches ``y_*`` only after the read. A timing stuff only delays the later blocks, and at reduced width the same cycles span fewer blocks. Both builds therefore read the same bits at every block.

Converged blind weights
"""""""""""""""""""""""

A training-derived swap must never replace blind weights that have converged. The rule below meets this except where its reads come too late or its measures do not show convergence (see "Limits of the rule"). The training-derived weights are worse than converged blind weights in every measured case, and such a swap can lose both frame and equalizer lock. Two measures of convergence are read, because neither is enough alone. The update lock windows are read 160 tags late, so they miss weights that converge shortly before the write block, and they miss converged weights whose pilots show errors for another reason. rk_mimo's equalizer lock needs no pilots and is read 48 tags late.

The path keeps a flag that the link has locked, because the update lock of one window can be lost while the weights stay converged, for example by a missed training, a loss of signal, an elastic restart, a pilot burst or a noise burst. Reset of rk_upd clears the flag, and nothing else does. With beat 0 of every block ``t`` on ``cd_*``, whether an estimate is in flight or not, the path reads the update lock result of the window that contains tag ``t - 160``, from the four results that ``rk_upd_carrier`` keeps by tag bits 7 and 6, and sets the flag if that window is locked.

Let ``n`` be the number of blocks on ``cd_*`` counted from ``r``, so ``t = r + n``. An estimate in flight that has not been dropped is refused at the first block start ``t`` at which either condition holds:

* the flag is set, or the read of block ``t`` shows a locked window
* ``n >= 64`` and ``eq(t - 48)`` is set, so rk_mimo's equalizer lock held after a block from ``r + 16`` on

The conditions are checked at every block start from the first one after the cycle of the report up to the write block ``r + P_H - 8``. The equalizer lock counts from ``n = 64``, because at full width the report can come with block ``r + 50``, and from there on every read is made in both builds. Equalizer lock before block ``r + 16`` does not count, which also keeps out the DP-16QAM ring distance that can read locked for a few dozen blocks after reset, before timing lock.

A refused estimate writes no weight, requests no swap and passes no flagged bin on to ``singular``, and ``hest_drop`` pulses. The path stays busy until block ``r + P_H - 1``, as for a drop. The search does not start again until ``frame_lock`` falls or rk_sync pulses ``det_drop``. Once the flag is set, the estimate of every later report is refused at its first block.

The window result is formed from every block of rk_cpr's stream ahead of the line in every ``ERR_MODE``, and only the decision-directed error of code 2 depends on the code. rk_mimo's equalizer lock does not depend on the code at all, so the rule acts the same in every mode.

The distance of 160 tags makes the window result complete at full width, where one block arrives every cycle. The window that contains tag ``t - 160`` ends by tag ``t - 97``. That block leaves rk_cpr ahead of the line 69 cycles after its beat 0 on ``cd_*`` (31 in rk_mimo and 38 in rk_cpr), and the window sum is ready 14 cycles later, so the result is in 13 blocks before block ``t``. The slot of that window is next written by the window that contains tag ``t + 96``, so both builds read the same result at every block and set the flag at the same block. The rule of the 80 tags, which the blind snapshots use, would read a window that is still summing at full width.

The update lock holds only after confirmed frame lock, with at most 8 pilot bit errors per polarization and a decision error power below the bound of the mode over the whole window (``doc/specification.rst``). An estimate refused before block ``r + P_H - 127`` stops no blind snapshot, and one refused inside the hold stops the snapshots from block ``r + P_H - 127`` up to the block before the refusal. No register counts a refusal. rk_rx leaves ``hest_drop`` unconnected, and a refusal is seen as an estimate without ``CNT_SWAP_TRAIN`` and without ``CNT_SINGULAR``.

Confirmed lock since the training
"""""""""""""""""""""""""""""""""

A training-derived swap needs the link as it was at the training. Its weights, the tracker preset from the capture of its own first detection and the timing turn all depend on it. A fall of the confirmed frame lock after the training breaks that, for example after a missed training under ``SYNC_CFG.MISS_LIMIT``, a loss of signal or an elastic restart.

From block ``r + 224`` up to the write block ``r + P_H - 8``, an estimate in flight that has not been dropped is dropped at the first block start ``t`` at which ``conf(t - 48)`` is clear, unless it is refused at the same block. The confirmed lock must therefore hold at every block from ``r + 176`` to ``r + 520``. The confirmation of training ``r`` comes one frame after it, by block ``r + 160``, so every read from ``r + 224`` on must find it. The drop passes no flagged bin on to ``singular``, ``hest_drop`` pulses, and the search starts again at block ``r + P_H - 1``.

At one block start the first matching row of the table below decides.

.. csv-table::
   :header: Event at the block start, Outcome, Search
   :widths: 50, 20, 30

   ``freeze`` high, Dropped, Again at block ``r + P_H - 1``
   "Flag set, locked window read, or ``eq(t - 48)`` set with ``n >= 64``", Refused, "Off until ``frame_lock`` falls or ``det_drop`` pulses"
   "``conf(t - 48)`` clear, ``n`` from 224 to ``P_H - 8``", Dropped, Again at block ``r + P_H - 1``
   "Write block ``r + P_H - 8`` with the weights not ready", Dropped, Again at block ``r + P_H - 1``

Limits of the rule
""""""""""""""""""

A training-derived swap is taken only when no update lock window has locked since the reset of rk_upd, rk_mimo's equalizer lock held after no block from ``r + 16`` to ``r + 520``, and the confirmed frame lock held at every block from ``r + 176`` to ``r + 520``. This is a frame-locked link whose blind equalizer has not locked. The rule has these limits:

* An equalizer lock or a fall of the confirmed lock in blocks ``r + 521`` to ``r + 575`` is not seen, because their records would be read only after the write block.
* Converged DP-QPSK weights near the reference Es/N0 are not seen at the reset ``UPD_CFG.EQ_LOCK_THRESH``. Their error power lies above that threshold, so ``eq_lock`` stays low and only the update lock windows can refuse the estimate, unless firmware raises the threshold as ``doc/specification.rst`` asks.
* The DP-16QAM ring distance can read locked on mixed outputs, so the estimate is refused although the blind weights have not separated the polarizations.

Abort on a drop
"""""""""""""""

A ``det_drop`` pulse while an estimate is in flight stops every step of it, whatever step it has reached, and ``hest_drop`` pulses unless the estimate had already been dropped. The path is idle in the next cycle, and a ``det_valid`` in the cycle of the drop is already taken as the next report. The abandoned estimate writes no weight, requests no swap and no longer stops the blind snapshots.

.. csv-table::
   :header: Step in flight, What the abort does

   Ring read, "The read stops, and beats still leaving the RAM are kept out of the transform"
   Time and forward transforms, "No further input. Results still in the 256-point module carry the estimate bit (tag bit 7) of the old estimate and are ignored"
   Peak and its angle, "A peak of the old report is no longer awaited, and an angle still in the CORDIC is discarded"
   "Correlation and its set-up, fit, forward step, combination", "Each stops in the next cycle. Results that drain from a stage after the abort start no later step, because a step starts only while the estimate is in the state that waits for it"
   Inversion, "Requests stop. Results that return later are not counted"
   Shadow writes, "The remaining writes are not issued"

The flags of an inversion are counted in ``CNT_SINGULAR`` only when the estimate writes its weights. From block ``r + P_H - 8`` the path passes the count of its job on through ``singular``, two flags per cycle, so an estimate that is abandoned during its inversion counts nothing in either build.

Stale results leave their stages within the latency of one step (at most the 256-point latency plus 31 cycles). A new estimate reaches each step later than that, because it must first read the ring, transform the blocks and wait for its peak, which comes at least 40 cycles after its report.

Pipeline and latency of the H path
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The estimate is a sequence of steps, each started when the previous one is done. The cycle counts below are those of the RTL, with ``L`` the 256-point latency (18 cycles at full width, 22 at reduced width).

.. csv-table::
   :header: Step, Full width (cycles), Reduced width (cycles)

   "Ring read and six time transforms", "4 + 6 + L + 3", "4 + 24 + 4 + L + 3"
   "Angle of the peak and correlation set-up, from ``det_peak_valid``", 1 + 20 + 41, 1 + 20 + 41
   "Correlation, six passes of ten chunks", 60 + 11, 60 + 11
   "Least-squares fit, 54 rows", 54 + 11, 54 + 11
   "Twelve forward transforms, ramp and sum", "12 + 5 + L + 5", "48 + 5 + L + 5"
   "Inversion of 128 bin pairs, combination and store", 128 + 31, 128 + 31
   "Timing turn, from the report of block ``r + P_H - 64``", 6 + 8 + 8, 6 + 32 + 8
   "Shadow writes, from block ``r + P_H - 8``", 2 + 4, 2 + 16

The budget of ``P_H`` at full width, worst training position first, is given in blocks after block ``r`` on ``cd_*``:

.. csv-table::
   :header: Step, Blocks, Ends by block

   "Report (block ``r + 2`` on ``cd_*``, 31 cycles to ``y_*``, 15 cycles in rk_sync and 2 registers)", 50, r + 50
   "Peak from rk_sync's delay line, after the report", 52, r + 102
   "Set-up, correlation, fit, forward transforms, inversion and combination", 400, r + 502
   Margin, 66, r + 568
   Shadow writes and swap request, 7, r + 575
   Swap, 1, r + 576

The steps end by block ``r + 502``. The ring read and the time transforms end long before the peak. The reduced build takes about 435 cycles for the same steps, or 44 blocks at the nominal rate, so its weights wait for their write block.

``P_H`` stays at 576. With ``P_H`` = 464 the top-level case ``freq_edge_p`` ended with both outputs above its polarization BER limit of 0.25, but the effect point was not the cause. Its run of 768 blocks ends before ``r + 576``, so with ``P_H`` = 576 no training-derived swap happens in it at all. When the bit-exact model runs the same channel for 896 blocks with ``P_H`` = 576, both outputs reach a BER of 0.49 to 0.51 in the frame after the swap, with the correlation and with the fit alike. The cause is the polarization rotation of 1 Mrad/s under the target conditions. The channel turns by about 1.1 rad between the training and the swap at ``r + 576`` (0.87 rad at ``r + 464``), the weights undo the channel of the training, and the tracker starts from the identity at the swap. Without the rotation the same run keeps the polarizations apart after the swap, at a BER of 0.026 to 0.054 per 16 blocks and polarization against 0.014 to 0.021 before it, apart from one stretch of 32 blocks on Y that reaches 0.43. Every effect point therefore needs the tracker preset at the swap before it can come down.

Tracker preset at the swap
""""""""""""""""""""""""""

The RTL and both models preset the tracker at the training-derived swap as ``doc/mimo.rst`` specifies ("Preset at a training-derived swap"), in the frame of the blind response. The built form takes the matrix of the block four tags before the swap and the rate of the block 20 tags before it (variant ``preset_built``). The other variants of the study below take the matrix and rate of the swap block itself unless their name says otherwise.

The weights of a training undo the channel as it stood at block ``r``. If the fit were perfect they would equal ``M(r) W``, the product of the tracker matrix ``M(r)`` applied to the training block and the weights in use then. Over the 576 blocks to the swap the polarization turns by about 1.1 rad at 1 Mrad/s, and the tracker follows it. With the tracker at identity after the swap, the new weights meet a channel that has turned since the training. The preset keeps the turn that the tracker has followed. At the swap block ``s`` the accumulator becomes

* ``A(s) = (A(s') + U(s - 16)) M(r)^-1``

and the stored updates are discarded. In DP-QPSK the rate ``W`` is a matrix step in the frame of the old weights, so it is multiplied by the same inverse. The 16QAM rate is a skew matrix that acts through the product with ``R`` and is kept as it stands. With perfect weights the equalizer output then goes on across the swap as if the weights had not changed, and what is left is the gain of the fit over the blind weights.

The inverse is taken as ``M^H / (P/2)``, where ``P`` is the sum of the squares of the eight real components of ``M``. This is exact for any multiple of a unitary matrix, which is what the leak of the second-order loop holds the tracker to, and it needs one real reciprocal (rk_recip) but no square root and no complex division. ``M^H / |det M|`` is also exact there, but needs the square root of ``|det M|^2``, and the exact inverse needs a complex division (rk_cdiv). In the study all three give the same error power within 0.01 dB. ``M^H`` alone loses up to 0.06 dB in the first window after the swap and up to 0.11 dB in the next.

To capture ``M(r)``, the tracker must keep the applied matrix of every block until the detection report names the training block, up to 50 blocks later at full width. That is 64 entries of eight 14-bit words, addressed by tag. At full width the accumulator takes a new block every cycle and has no spare cycle for a 2x2 complex product, so the product must be formed from the matrix of an earlier block and the updates since then discarded. In the study, the matrix of the block four tags before the swap, which leaves four cycles for the product at full width, loses at most 0.06 dB in the first window after the swap against ``A(s)``, and that of the block 16 tags before loses up to 0.21 dB (variants ``preset_back4`` and ``preset_back16``).

The study (``make hest-study``, runs three to six) feeds the floating-point rk_mimo and rk_upd with the CD spectra of a stream whose polarization turns at 1 Mrad/s ahead of the channel, with ``cfg_trk_shift`` at 5 (DP-QPSK) or 3 (DP-16QAM). The blind path adapts from the identity, takes no snapshot of blocks ``r + P_H - 127`` to ``r + P_H - 1``, and the weights of the fit (lags -4 to 4, training ``r``) are swapped in at block ``r + P_H`` with the tracker set as the variant asks. The error power against the sent symbols is measured as above over the 64 blocks before the swap, the 64 blocks after it and the 64 blocks after those. The two channels are those of the fit study. The table gives the mean over seeds 1 to 3 in dB, with ``P_H`` = 576.

.. csv-table::
   :header: Channel, Mode, Es/N0 (dB), Before the swap, "Identity, after", "Identity, later", "Preset, after", "Preset, later"

   Top-level H path cases, DP-QPSK, 12, -10.79, -5.15, -7.31, -11.11, -10.83
   Top-level H path cases, DP-QPSK, 7.33, -6.16, -3.23, -4.65, -6.64, -6.50
   Top-level H path cases, DP-16QAM, 13.90, -12.55, -5.01, -5.22, -13.01, -12.96
   H path unit test, DP-QPSK, 12, -7.36, -5.09, -7.57, -11.03, -10.75
   H path unit test, DP-QPSK, 7.33, -3.30, -2.99, -4.59, -6.42, -6.31
   H path unit test, DP-16QAM, 13.90, -8.73, -4.90, -5.05, -12.91, -12.88

The built form (``preset_built``, run with the channel of the top-level cases) gives -11.07 dB after the swap and -10.75 dB later in DP-QPSK at 12 dB, -6.62 and -6.46 dB at 7.33 dB, and -12.99 and -12.94 dB in DP-16QAM, that is 0.88 to 0.95 times the error power before the swap in every seed. With the preset the error power after the swap lies below that before it in every seed, by a factor of 0.88 to 0.94 on the channel of the top-level cases and 0.37 to 0.50 on the channel of the unit test, where the blind weights have not converged. With the tracker at identity it is 1.04 to 5.96 times as high. With the swap at ``r + 150`` (run four) the identity leaves 1.44 to 3.00 times the error power on the channel of the top-level cases, and the preset 0.90 to 0.97 times. With the carrier offset at 4 GHz (run five, DP-QPSK) the identity leaves 1.89 to 3.70 times and the preset 0.87 to 0.95 times.

Two parts of the fix first listed for DR-23 in the design review did not hold up in the study. Keeping the QPSK rate as it stands (with the writes held) leaves the error power of the first window up to 0.48 dB higher on the channel of the unit test, and the output then drifts away, to -7.65 dB in the next window at 12 dB and -4.93 dB at 7.33 dB, because the old rate keeps turning the new matrix in the old frame. Holding the blind writes from the training to the swap changes the error power after the swap by at most 0.03 dB, and on the channel of the unit test it raises the error power before the swap by 0.5 to 1.1 dB, because the blind weights stop converging for 576 blocks. The preset therefore turns the QPSK rate and does not hold the blind writes. Turning the 16 stored updates as well instead of discarding them gains at most 0.19 dB in the later window.

``test_tracker_preset_keeps_the_turn_across_a_training_swap`` in ``dv/model/tests/test_float.py`` (``make model-test``) drives the float tracker alone with clean symbols turning at the rate of the targets and swaps in the tracker matrix of the training block as the weights, 400 blocks after the training. Over the 64 blocks after the swap the largest mixing of the whole equalizer is 0.041 rad (DP-QPSK) and 0.033 rad (DP-16QAM) with the preset, against 0.85 and 0.76 rad with the identity, and 0.049 and 0.033 rad with the built preset, which takes the matrix four tags and the rate 20 tags before the swap. Most of the 0.041 rad comes from the discarded updates, and with them turned it falls to 0.013 rad.

Timing advance at the swap
""""""""""""""""""""""""""

The weights of the fit are also tied to the sampling phase of rk_tr at the training. If the interpolants at the swap sit ``d`` interpolants later on the signal than at the training, bin ``k`` of the new weights must be multiplied by

* ``exp(-j 2 pi nu d / 256)``, with ``nu = k`` for ``k`` from 0 to 127 and ``nu = k - 256`` for ``k`` from 128 to 255

so the bins above 127 count as negative frequencies, as the fold does. The sixth run of ``make hest-study`` samples the blocks up to the end of the training 0.27 interpolants later than the blocks from the swap on, and moves the sampling linearly from one to the other in between, so ``d`` = -0.27. The study takes ``d`` as known.

.. csv-table::
   :header: Mode, Es/N0 (dB), Before the swap, Identity, "Identity, timing term", Preset, "Preset, timing term"

   DP-QPSK, 12, -10.42, -3.14, -5.16, -6.50, -11.20
   DP-QPSK, 7.33, -6.08, -1.66, -3.24, -4.13, -6.68
   DP-16QAM, 13.90, -11.91, -3.03, -5.02, -7.12, -13.06

The columns after the swap give its first window. With the preset and the timing term the error power after the swap is 0.75 to 0.88 times that before it in every seed, so the two together remove the loss of the ``--delay 0.27`` fit study. The opposite sign of the term gives -0.58 dB at 12 dB, and the natural bin index without the fold gives +1.55 dB.

The advance is measured on the timing phase that rk_tr reports by tag, the filtered and unwrapped phase of its Godard sum (``doc/tr.rst``, "Timing phase report"). The Godard phase turns by -0.75 cycle for every interpolant that the sampling moves later on the signal, and it does not move with the clock offset, which the NCO already follows, so the report measures exactly the advance that the weights must take. The NCO phase is the wrong measure, because at 400 ppm it advances by about 8 interpolants between the training and the swap.

The filter of the report lags a phase that moves at a constant rate by 31 blocks, and at the training the timing loop is often still pulling in. The H path therefore takes each phase from the report 32 blocks later. It keeps the reports of the last 64 blocks by tag bits 5 to 0, with the tag beside each entry, and takes ``U_r``, the report of block ``r + 32``, from that store when the detection report arrives, or when the report itself arrives if it comes later. It takes ``U_s``, the report of block ``r + P_H - 64``, which measures the phase at block ``r + P_H - 96``, when that report arrives. If either report is missing at block ``r + P_H - 8``, the estimate is dropped as for a missing ring block. Every weight that the combination writes (not the previous weights that a flagged bin copies) is then turned per bin:

* ``D = sat_13((U_s - U_r) mod 2^20)``, the 20-bit difference read as signed and limited to ±4095 (one cycle of the Godard phase, 4/3 interpolants)
* ``s = rnd_16(D * 1398101)``, which is ``D * 64/3`` in steps of 2^-14 of the table index
* ``j(k) = rnd_14(nu(k) * s) mod 1024``, with ``nu(k) = k`` for ``k`` from 0 to 127 and ``k - 256`` for ``k`` from 128 to 255
* ``W'(k) = W(k)`` turned forward by ``j(k)`` with the rotation table and the quarter turns of the carrier route above (``C`` and ``S`` of rk_cpr), per entry

The turn is ``exp(-j 2 pi nu d / 256)`` with ``d = -D/3072`` interpolants. It runs as a pass over the combination store between the report of block ``r + P_H - 64`` and the shadow writes at block ``r + P_H - 8``, so the 96 blocks before the swap are the part of the advance that it leaves out.

``rk_upd_hest_advance`` holds the store and runs the pass. The store is an rk_ram of 64 words, each with the tag and the report, and a valid bit per word that the datapath reset clears. Because ``P_H - 64`` = 512 is a multiple of 256, the report of block ``r + P_H - 64`` carries the tag of block ``r``. It is therefore taken only once the count of blocks on ``cd_*`` has reached ``r + P_H - 128``, which keeps out the report of block ``r + 256``. While ``U_r`` is missing, a later report with its tag is taken as well (that of block ``r + 288``), as in the model.

Once both reports are held and the weights wait for their write block, the pass reads ``32/B`` bins of all four entries from the combination store in every cycle (``B`` = ``BLOCK_BEATS``), turns each weight with one registered complex multiplier and writes it back 8 cycles after the read. The index of each bin takes one registered multiplier and one add. The bins that keep their previous weights are turned in the store too, but the shadow write replaces them with the active weights as before. The pass ends ``14 + 8 B`` cycles after the report of block ``r + P_H - 64`` arrives. If it has not ended when block ``r + P_H - 8`` arrives, the estimate is dropped as late, which is also how a missing report drops it. At full width with one block in every cycle the report leaves rk_tr 21 cycles after beat 0 of its block on ``cd_*``, so the pass ends 43 cycles after that beat and 13 cycles ahead of block ``r + P_H - 8``.

``make hest-study`` runs the built form on the channel of the top-level cases with ``--delay 0.27`` (runs seven to nine). Its report is the float Godard sum of each block, filtered with a shift of 5 and unwrapped, taken 32 blocks after blocks ``r`` and ``r + P_H - 96``, and its blind response ``G`` comes from the correlation of the tracker outputs with both training sequences over the training, as a unit phase on each pairing. The run starts the blind tracker at the identity, with the outputs crossed (the tracker rows are then exchanged 34 blocks after the training, as rk_sync requests) and with a phase of 2 rad between the outputs. ``preset_built`` is the built preset without either term, ``preset_timing`` adds the known advance of the stream, and ``built_frame``, ``built_timing`` and ``built_both`` add the frame of ``G``, the measured advance and both. The table gives the ratio of the error power of the first window after the swap to that before it, the range over seeds 1 to 3.

.. csv-table::
   :header: Start, Mode, Es/N0 (dB), ``preset_built``, ``preset_timing``, ``built_frame``, ``built_timing``, ``built_both``

   Identity, DP-QPSK, 12, 2.32 to 2.57, 0.82 to 0.84, 2.32 to 2.56, 0.89 to 0.93, 0.89 to 0.93
   Identity, DP-QPSK, 7.33, 1.47 to 1.64, 0.86 to 0.88, 1.48 to 1.63, 0.89 to 0.95, 0.89 to 0.95
   Identity, DP-16QAM, 13.90, 2.89 to 3.10, 0.75 to 0.78, 2.88 to 3.10, 0.81 to 0.90, 0.81 to 0.89
   Crossed, DP-QPSK, 12, 9.97 to 11.37, 7.73 to 8.67, 2.32 to 2.56, 7.58 to 8.54, 0.89 to 0.93
   Crossed, DP-QPSK, 7.33, 4.49 to 5.34, 3.55 to 4.11, 1.48 to 1.63, 3.50 to 4.11, 0.89 to 0.95
   Crossed, DP-16QAM, 13.90, 13.50 to 18.19, 10.26 to 14.11, 2.88 to 3.10, 10.24 to 13.87, 0.81 to 0.89
   Phased, DP-QPSK, 12, 11.96 to 14.00, 9.23 to 10.52, 2.32 to 2.56, 9.50 to 10.85, 0.89 to 0.93
   Phased, DP-QPSK, 7.33, 5.26 to 6.54, 4.15 to 5.01, 1.48 to 1.63, 4.26 to 5.17, 0.89 to 0.95
   Phased, DP-16QAM, 13.90, 14.89 to 18.11, 11.14 to 13.85, 2.88 to 3.10, 11.55 to 14.61, 0.81 to 0.89

The measured advance is -0.17 to -0.23 interpolants, against -0.27 up to the training and a linear return to 0 at the swap in the stream, so -0.23 at block ``r + P_H - 96``. With both terms the error power after the swap is 0.81 to 0.95 times that before it at every start, mode and seed, and the window after that gives 0.82 to 1.02 times (1.02 in DP-QPSK at 12 dB on one seed, where the built preset without the sampling delay gives up to 1.04 in that window). Each term alone fails whenever the other is needed. Without the sampling delay the built form gives 0.88 to 0.95 with the identity start, within 0.01 of the built preset without the terms (a run of ``--variants preset_built built_both`` by hand, not in the target).

These settings were chosen by hand runs at the identity start, before the reports were taken 32 blocks late. Taking the report 8 blocks before the swap instead of 64 gave 0.75 to 0.89. With the report 40 blocks back, a filter shift of 4 gave up to 0.98, 5 up to 0.94 and 6 up to 0.91, and with it 90 blocks back a shift of 4 gave up to 0.97. The study's stream holds its delay constant up to the training, so it does not show the lag of the filter. The bit-exact chain of ``hest_acq_swap`` does (below), and the reports taken 32 blocks late follow from it.

The study does not run a timing loop, so a line at ±200 ppm and a loop that is still pulling in at the swap are covered only by the stream's delay ramp. A half-symbol step of the timing loop between the training and the swap moves the Godard phase by half a cycle, which the unwrap cannot tell from a turn of the opposite sign. Such an estimate gets the wrong turn, and rk_tr does not yet add the steps to its report.

Status of the H path
^^^^^^^^^^^^^^^^^^^^

The H path is built as ``rk_upd_hest`` with the ring (``rk_upd_ring``, ``rk_upd_turn``, ``rk_ram``), the correlation (``rk_upd_hest_corr``), the least-squares fit (``rk_upd_hest_fit``), the forward step (``rk_upd_hest_fwd``), the combination (``rk_upd_hest_comb``) and the timing turn (``rk_upd_hest_advance``), and rk_upd instantiates it with its own 256-point module. rk_rx passes it the timing phase report of rk_tr (``rk_tr_report``) and rk_mimo's equalizer lock of every block (``eq_lock_valid``, ``eq_lock_tag`` and ``eq_lock`` on the ``mimo_lock*`` ports). ``rk_upd_hest`` keeps the block record, reads the window results of ``rk_upd_carrier`` (``lock_results``) for the flag, and refuses or drops an estimate by the rule above. The unit test compares every ``H`` and weight with the model in both builds, with a turn of zero and with one that is not, and runs the refusal and the lock drop case by case (see the H path unit test).

``rk_model.upd`` builds the same rule. The flag is ``Upd.link_locked``, set from ``UpdateLock.converged`` in every call of ``Upd.process``. ``Upd`` keeps the block record in 64 slots by tag, which the chain writes with every block through ``Upd.block_conf`` (the ``frame_conf`` that the route rule takes) and ``Upd.block_eq_lock`` (rk_mimo's ``eq_lock`` after the block). A refusal sets ``hest_refuse`` in the block result, and ``hest_reason`` names the cause of every end of an estimate (``window`` or ``eq`` for a refusal, ``conf``, ``freeze``, ``abort``, ``ring``, ``late`` or ``report`` for a drop). The model counts an estimate from the block after the one whose rk_sync step gave the report, without the report latency of the hardware. An estimate on a link whose flag was set before its report is therefore refused in the model up to that latency ahead of the RTL. Unless ``freeze`` rises within those blocks, the outcome of every estimate and every snapshot are still the same in both, because the hold starts at block ``r + P_H - 127`` and the reads of the block record act only from block ``r + 64`` and ``r + 224``, after the report in both builds. ``rk_float`` does not run the H path.

The top-level cases of the rule gave every LLR equal to the model in the reduced build (``make top-CASE``). The table gives the training block of each estimate and how it ended, in the block numbers of the model.

.. csv-table::
   :header: Case, Line, Estimates, Result

   ``hest_swap_clean``, "Static DP-QPSK line at 12 dB, 248 ppm slow", "86 refused on the equalizer lock at 359", "Pass, BER and locks kept"
   ``hest_swap_pdl``, "The same line at 14 dB under 10 dB of PDL", "86 refused on the equalizer lock at 238", "Pass, BER and locks kept"
   ``hest_acq``, "DP-QPSK at 12 dB with a 2 GHz offset", "86 refused on the equalizer lock at 150", Pass
   ``hest_swap_miss``, "DP-QPSK at 14 dB under 10 dB of PDL, 76 ppm slow, its second training sent as random symbols under ``SYNC_CFG.MISS_LIMIT`` 1", "89 refused on the equalizer lock at 395, 729 at 793", "Frame lock back at 500 and held, every BER window within its limit. Fails on the quarter turns before the missing training (known issue)"
   ``pdl_fold``, "DP-16QAM at 13.9 dB under 10 dB of PDL, on which the blind equalizer does not converge", "204 swapped in at 780", "Pass, all 1,024 weights equal to the model, ``CNT_SINGULAR`` 56"
   ``hest_swap_late``, "Clean DP-QPSK line at 12 dB, 114 ppm slow, whose blind equalizer locks at block 582, 173 blocks before the write block, while the first update lock window that locks is read at block 800", "187 refused on the equalizer lock at 630", "Pass. Both locks held wherever they hold with ``HEST_EN`` = 0, BER 0 to 4.6e-4 per 32-block window"
   ``hest_swap_fall``, "DP-QPSK at 14 dB under 10 dB of PDL, turned by 0.77 rad, with the training of block 744 sent as random symbols under ``SYNC_CFG.MISS_LIMIT`` 1", "104 abandoned on ``det_drop``, 232 refused on the equalizer lock at 637, 872 refused on the flag at 875", "Pass. One planned frame loss as with ``HEST_EN`` = 0, BER 0 in every window"

``hest_swap_late`` and ``hest_swap_fall`` are judged against a model run of the same samples with ``UPD_CFG.HEST_EN`` = 0, from the write block of the first estimate that reaches it: every lock that run holds must hold, ``CNT_FRAME_LOSS`` and ``CNT_EQ_LOSS`` may not exceed its counts, and the payload BER of every 32-block window may be at most twice its own plus 1e-3. On the previous rule both cases took the swap (at blocks 763 and 808) and failed with the payload BER of 16 and 8 windows at 0.29 to 0.69. ``hest_swap_miss``, ``hest_swap_late`` and ``hest_swap_fall`` also run at full width (``make full``).

``rk_model.tr`` forms the timing phase report, ``rk_model.upd`` keeps the reports of the last 64 blocks and ``rk_model.hest.new_weights`` turns the weights by their difference. The chain runs with the turn switched on (``upd.HEST_TIMING_TURN``), as the RTL builds it. ``make model-test`` checks the report against the Godard phase and the turn against its float form.

The frame of the tracker preset (``doc/mimo.rst``) is built. rk_sync measures ``G`` with the peak of every first detection (``rk_sync_peak`` and a third ``rk_sync_cordic``), rk_rx passes it to rk_mimo, and rk_mimo_trk_preset folds it into one inverse per row (``rk_mimo_trk_frame``). The chain applies it (``mimo.PRESET_FRAME``), and ``make model-test`` checks the angle of ``G`` against the phase between two outputs and the folded preset against ``G_s^-1 R N G``. The unit tests of rk_sync and rk_mimo compare every ``G`` and every preset with the model. The top-level case ``hest_cross`` starts the blind tracker with its outputs crossed.

The figures below come from ``make full`` runs made before the refusal of converged blind weights was built, in which every estimate was swapped in. With the timing turn, ``hest_acq_swap`` reports a difference of 924 (-0.30 interpolants), equalizer lock holds through the swap, and the decision error power of the first window after the swap falls from 3.20 to 1.29 times that of the window before it (``make top-hest_acq_swap``, every LLR equal to the model in the reduced build). Its training at block 86 falls in the pull-in of the timing loop, where the unfiltered Godard phase moved about 100 units per block over the 20 blocks before it. With the reports of blocks ``r`` and ``r + P_H - 64`` themselves the filter lag made the difference 1394 and the ratio 2.00, and a difference forced to 868 (the mean of the unfiltered phase over 16 blocks around ``r`` and around the swap) gives 1.29, 600 gives 1.53 and 1100 gives 1.42. In ``hest_ref_qpsk`` the difference is -228 and the ratio 1.19 against 1.18 without the turn, and in ``hest_ref_16qam`` -116 and 1.14 against 1.22 (``make top-hest_ref_qpsk`` and ``make top-hest_ref_16qam``, every LLR equal to the model), so the remaining loss of all three cases has a further cause that these runs did not find. ``rk_model.sync`` measures ``G`` with the peak of each first detection (``frame_angle``) and the chain passes it to the capture. ``G`` is matched in all three cases, with angles of 1 (``hest_acq_swap``), 11 and -2 (``hest_ref_qpsk``) and -1 and -1 (``hest_ref_16qam``) in 2^-10 cycles, at most 0.07 rad, and the preset in its frame with the timing turn gives 1.29, 1.19 and 1.14, the same as the turn alone, because the blind tracker of these cases starts at the identity. A measurement by hand from the tracker outputs over each training gives the same angles. In ``hest_cross`` the decision error power of the first window after the swap was 1.36 times that of the window before it, and equalizer lock fell 8 blocks after the swap.

Verification bounds
^^^^^^^^^^^^^^^^^^^

For a channel whose response lies within the equalizer span, ``H(k)`` must match the true response, shifted by the frequency offset, within the bounds below. The error is taken per entry over the bins where the true response has an entry above 0.25, after one common phase is removed from the estimate. That phase is the carrier phase at the training, which rk_cpr removes. The training is surrounded by random QPSK payload, which the fit leaves in the samples at both ends of the training. ``W H`` must lie within 2^-9 of the identity for every unfolded bin that is not flagged and for every folded sum of a pair with at least one unflagged bin, with ``H`` the words sent to rk_cdiv.

.. csv-table::
   :header: Check, Bound

   RMS entry error of ``H(k)``, 0.20
   Largest entry error of ``H(k)``, 0.45
   ``W H`` per unfolded bin and per folded sum, 2^-9 per entry

Storage
-------

.. csv-table::
   :header: Store, Slots (full / reduced), Contents, Addressed by

   CD snapshot ring, 16 / 8, "Both spectra of one snapshot, 256 bins", tag bits 6 to 3 (full) or 5 to 3 (reduced)
   Error spectrum, 2, "``o_x`` and ``o_y``, 192 points", tag bit 3
   Tap ring, 16, "``q`` of four entries, 13 lags", tag bits 6 to 3
   Gradient store, 8, "``P`` of four entries, 256 bins", "tag bits 5 to 3, of ``s + 48`` for a carrier job"
   Tracker matrix store, 8, "``R`` of a carrier snapshot", tag bits 5 to 3
   Update lock results, 4, "Lock result of one window of 64 tags, read by the carrier snapshots and by the H path", tag bits 7 and 6
   Block record, 64, "Confirmed frame lock and rk_mimo's equalizer lock of one block, read by the H path", tag bits 5 to 0
   H ring, 128 / 64, "Both CD spectra and the tag of one block, 256 bins", tag bits 6 to 0 (full) or 5 to 0 (reduced)
   Combination store, 1, "New weights of four entries, 256 bins", none

The gradient store sits behind the RAM wrapper ``rk_ram``, with one word per slot, entry and beat that holds the real and imaginary parts of a beat side by side (1,792 bits in 128 words at reduced width, 7,168 bits in 32 words at full width). The memory must be read-first, because a beat can be written in the cycle in which it is read, and the read must then return the old word. The gradient is shifted by ``mu`` on the output register of the RAM, and the bit below the shift leaves ``rk_upd_gstore`` beside the shifted value, one cycle after the read address. ``rk_upd_write`` forms ``W - rnd_mu(P)`` as ``W + ~(P >> mu) + 1 - b`` in one 16-bit add, where ``b`` is that bit, so no rounding add stands in front of the subtraction. The result equals the rounded step for every ``mu`` from 0 to 15.

The store of ``H(k)`` in ``rk_upd_hest_fwd`` stays in flip-flops, because each read takes 16 bins of every entry at once. Each read selects among the eight constant groups of 16 bins with ``rd_index[6:4]``, and then among 16 bins with the low index bits, so no index is computed into the 14,336 bits of the store.

Ports not used
--------------

The CPR phase and decisions behind the delay line (``p_phase_*``, ``p_dec_*``, ``p_tag``), the tracker input (``t_*``), ``freq_word``, ``frame_sym``, ``frame_ref_tag`` and ``det_confirm`` are not read. The lint waivers in the RTL say so. The carrier route takes its stream on the ``c_*`` ports, ahead of the delay line, and the H path reads only ``p_valid``, ``p_beat`` and ``frame_lock`` of the stream behind it.

Unit test
---------

The unit test in ``dv/unit/upd`` drives ``cd_*`` with the spectra of a static channel (a polarization rotation of 0.3 rad with a differential group delay of half a sample), written by ``gen.py``. The testbench holds rk_mimo's banks, identity override and swap, and rk_ctl's swap tag, as behavioural models. It equalizes every snapshot block with the active bank in floating point, applies a fixed tracker matrix, and drives ``y_*`` 31 (full width) or 37 (reduced width) cycles after beat 0. Blocks arrive every cycle at full width, with a missing cycle every 37 blocks, and every 10 cycles at reduced width. The step is ``mu`` = 8, ``freeze`` is high for blocks 953 to 1039, and a swap from firmware is requested once while an update is writing.

.. csv-table::
   :header: Check, Pass condition

   First update against the floating-point reference, "Every weight within 1 LSB. The reference saturates at the same word boundaries as the hardware, but not inside the transforms."
   First update against ``rk_model.upd``, Every weight equal
   Convergence (QPSK), Mean CMA distance of blocks 800 to 879 below a quarter of that of blocks 0 to 39
   One update per eight blocks, "A swap at block ``s + 120`` for every snapshot ``s`` whose blocks ``s``, ``s + 112`` and ``s + 119`` are not frozen, and for no other"
   Freeze, "No swap request while frozen, and an update caught by the freeze while writing completes"
   Pending swap, "No shadow write while ``swap_pend`` is high (testbench and checker)"

Run it with ``scripts/run_test.sh dv/unit/upd 16 4`` or ``160 1``, and add ``qam16`` for the 16QAM error. In 16QAM only the first update and the control checks are judged.

The cases ``carrier``, ``decision``, ``decision_qam16``, ``switch``, ``switch_late`` and ``unconfirmed`` also drive ``y_frame_lock``, ``c_frame_conf`` and the ``c_*`` stream, 38 cycles after ``y_*`` (39 in ``switch_late``). ``y_frame_lock`` and ``c_frame_conf`` carry the confirmed lock, and ``c_frame_lock`` the frame lock. ``gen.py`` writes corrected symbols that carry the training and pilots of the frame at ``frame_sym`` = 37 and ``frame_ref_tag`` = 5, random payload with a noise of 40 LSB, and a phase per symbol that turns by 211 units per symbol with a random spread. These symbols are not tied to the tracker output, so the convergence is not judged. ``check.py`` runs ``rk_model.upd`` over the whole plan with the tracker outputs that the testbench formed, and compares every update (the active bank it was formed on and the weights written) and every swap block with the design. The firmware swap is not injected in these cases.

.. csv-table::
   :header: Case, Frame lock, What it covers

   ``carrier``, "Every block, code 0", "Known-symbol error on training and pilots and the blind error of ``c`` on every carrier snapshot"
   ``decision``, "Every block, code 2", "Decision-directed error under the update lock, and the noise of 600 LSB in blocks 330 to 400, which releases the lock for the windows that hold them"
   ``decision_qam16``, "Every block, code 2 in 16QAM", The same with the 16QAM levels and gain
   ``switch``, "Blocks 200 to 599, code 2", "A switch to the carrier route with the last tracker updates in flight, and back with the skip rule and the carrier updates in flight"
   ``switch_late``, "Blocks 200 to 599, code 2", "The same with rk_cpr's blocks one cycle later, as after a timing stuff, so at full width the last carrier block reaches ``rk_upd_err`` 8 cycles before the first tracker block after the skip"
   ``unconfirmed``, "Every block, confirmed from block 384, code 2", "Windows that hold frame lock without its confirmation are not locked, so the first carrier snapshots take the blind error"

Each case must take the routes and errors it is named for, and every update and swap must equal the model. The cases ``carrier``, ``decision``, ``decision_qam16`` and ``switch`` pass in both builds, each with 110 updates equal to the model. In ``decision`` 114 of the 140 carrier snapshots take the decision-directed error, and in ``switch`` the model counts 84 tracker snapshots, 50 carrier snapshots (33 of them decision-directed) and 6 skipped ones. ``unconfirmed`` passes in both builds with 110 updates equal to the model, which counts 48 tracker snapshots and 92 carrier snapshots, 82 of them decision-directed from snapshot 464 on. ``switch_late`` passes in both builds with the routes of ``switch``. At the same time the cases of the tracker route (the default case, ``qam16`` and ``radius``) pass unchanged in the reduced build, and the default case at full width.

Both builds pass the QPSK run, with the first update within 0.76 LSB of the reference and equal to the model. Both builds pass the 16QAM case, with the first update within 0.66 LSB and equal to the model. At full width the update that the firmware swap interrupts is dropped, while at reduced width it completes, so the two builds follow different weights after that point. The swap from firmware is timed in cycles here, not in blocks.

H path unit test
----------------

The unit test in ``dv/unit/hest`` runs the H path (``rk_upd_hest``) with its own 256-point module and rk_cdiv, as rk_upd does. ``gen.py`` builds the CD spectra of a channel with a polarization rotation of 0.5 rad, a differential group delay of half a symbol, residual dispersion and a raised-cosine pulse with roll-off 0.3, with the training placed at ``frame_sym`` in block 40 and random QPSK payload around it. ``cfg_hest_en`` is tied high in the testbench, the detection report arrives 50 blocks after the training block, and the active bank is the identity. Every update lock window is unlocked unless the case sets it. The testbench drives ``lock_results`` per block from ``windows.hex`` and changes them only with beat 0, as rk_upd_carrier presents them. It also drives the block record on ``blk_*`` and ``lock_*``, one pulse of each for every block, with the confirmed lock set and the equalizer lock clear unless the case sets them. The peak comes 102 blocks after the training block, the latest it can come at full width, one block after a peak with another tag that the path must ignore. It has a magnitude of 3000 at the phase advance of the channel offset over four symbols, and the word that rk_sync's coarse rule gives for that peak is the one the reference uses. The independent reference ``hest_ref.py`` follows this page with ``numpy.fft`` in place of the rounded transforms, solves the fit with its own floating-point inverse of ``A^H A`` in place of the table, takes the inversion from ``rk_model.cdiv`` and forms the timing turn with its own tables. The testbench sends the timing phase report of every block 32 cycles after the block's beat 0 on ``cd_*``, which is 11 cycles later than rk_tr at full width. The reports hold one value in every case but ``turn`` and ``report_miss``, so the turn of the other cases is zero.

.. csv-table::
   :header: Check, Pass condition

   Swap, "One ``swap_req`` with ``swap_train``, on block ``r + P_H - 1``, and no ``hest_drop``"
   Inversion requests, All 256 bins sent to rk_cdiv
   ``H(k)`` against the reference, Every word within 24 LSB (the design rounds after every transform stage)
   ``H(k)`` and weights against ``rk_model.hest``, Every word equal
   ``H(k)`` against the channel, The bounds of the verification table above
   Weights against the combination, "Every weight equal to the combination of this page applied to the design's ``H(k)`` and turned by the advance"
   ``W H``, "Within 2^-9 of the identity per unfolded bin and folded sum, with the turn of each bin taken out of ``W``"
   Timing turn (case ``turn``), "Reports that rise by 7 per block from 0xFF9E0, so ``U_s - U_r`` = 3360 across the wrap of 2^20 and every quarter is used. The turn is written back before block ``r + P_H - 8`` and the checks above hold"
   Missing report (case ``report_miss``), "No report of block ``r + P_H - 64``, so one ``hest_drop``, no turn, no shadow write and no swap"
   Pairs with one flagged bin, "At least one such pair, and its folded sum within 2^-9 of the identity with the whole weight on the partner"
   Flagged bins and training swaps, "Pulses on ``singular`` equal to the flags of ``rk_model.hest``, and one swap with ``swap_train``"
   Withdrawal (case ``drop``), "``det_drop`` at block ``r + 180`` drops the estimate once, with no shadow write and no swap"
   Drop and a new training (cases ``retrain`` and ``retrain_mid``), "One ``hest_drop`` for a false detection, then every check above for the training reported in the cycle of the drop, and no flag of the false estimate counted"
   Hold, "With beat 0 of every snapshot block, ``hold`` high in blocks ``r + P_H - 127`` to ``r + P_H - 1`` before the estimate ends and low from the block at which it ends, and never high outside blocks ``r + P_H - 128`` to ``r + P_H``"
   ``hest_drop`` cycle, "An estimate that ends at a block start, or on ``det_drop``, raises ``hest_drop`` in beat 0 of that block or the cycle after"

The case ``blind_swap`` adds a blind swap at block ``r + P_H - 8``, the write block of the estimate, with the training at block 40, a multiple of 8. The testbench raises ``swap_pend`` the cycle after block ``r + P_H - 9`` and clears it two cycles after the swap, as rk_ctl does, and the active bank then holds a fixed blind bank in place of the identity. Every check above applies, with the previous weights taken from that bank. No shadow write may fall while ``swap_pend`` is high, and every shadow write must take a read made after the swap.

The cases below set window results or the block record. ``gen.py`` takes the block at which the estimate ends from the rule of this page and from ``rk_model.upd``, and stops if the two differ. An estimate that is refused or dropped on a read must give one ``hest_drop``, no shadow write, no swap and no flagged bin on ``singular``. After it the testbench reports again at block ``r + P_H + 8`` and withdraws that report with ``det_drop`` at block ``r + P_H + 24``. A ``hest_drop`` on that ``det_drop`` shows that the search started again, which must happen after a drop and not after a refusal.

.. csv-table::
   :header: Case, Window results or block record, Outcome

   ``converged``, "Lock in the slot that the write block reads, from block ``r + P_H - 21``", Refused at block 608 and the search off
   ``converged_early``, "Lock in slot 1 over blocks 140 to 299, read from block 224", Refused at block 224 and the search off
   ``converged_before``, "Lock in slot 2 over blocks 20 to 59, read before the report", "Refused at block 91, the first after the report, and the search off"
   ``eq_before``, "Equalizer lock after blocks ``r - 39`` to ``r + 15``, with the report at block ``r + 8``, so it is read from block ``r + 9`` with fewer than 64 blocks counted", "Ignored, so the swap and every check of the default case hold"
   ``eq_early``, "Equalizer lock from block 140 (``r + 100``) on", "Refused at block 188 (``r + 148``) and the search off"
   ``eq_write``, "Equalizer lock in block 560 (``r + 520``) only", "Refused at the write block 608, with ``hold`` low there, and the search off"
   ``eq_late``, "Equalizer lock from block 561 (``r + 521``) on", "Not seen, so the swap and every check of the default case hold"
   ``conf_before``, "Confirmed lock clear in block 215 (``r + 175``) only", "Ignored, so the swap and every check of the default case hold"
   ``conf_first``, "Confirmed lock clear from block 216 (``r + 176``) on", "Dropped at block 264 (``r + 224``) and the search on"
   ``conf_write``, "Confirmed lock clear in block 560 (``r + 520``) only", "Dropped at the write block 608 and the search on"
   ``eq_conf``, "Equalizer lock set and confirmed lock clear in block ``r + 300`` only", "Refused at block 388 and the search off"

The case ``ring`` checks the H ring alone. Blocks arrive with random gaps, reads at distances up to the worst report latency must return the stored spectra in time order, and reads beyond the ring must miss. The cases ``f0_o0`` to ``f119_o4`` set ``frame_sym`` to 0, 48, 100 or 119 and the offset to 0, 2 or 4 GHz, so the three tables of the fit are all used, and the default case is ``frame_sym`` 48 at 2 GHz. In ``retrain`` and ``retrain_mid`` the training lies at block 168 or 100, and a false detection of block 40 over blocks without a training is reported at block 90 with its own peak at block 142. rk_sync drops it at block 218 or 150 and reports the training in the same cycle. The drop meets the false estimate in its correlation (``retrain`` at full width and ``retrain_mid`` at reduced width), in its angle (``retrain_mid`` at full width) and while its weights wait for their write block (``retrain`` at reduced width). Without the abort the path would stay busy until block 615 and refuse the training. You run a case with ``scripts/run_test.sh dv/unit/hest 16 4 [CASE]`` or ``160 1``. ``make test`` runs ``f119_o0``, ``f48_o2``, ``f100_o4``, ``drop``, ``retrain``, ``retrain_mid`` and ``report_miss`` in the reduced build and ``blind_swap``, ``turn``, the three window cases (``converged`` and the two after it) and the eight cases of the block record in both builds, and ``make full`` runs the first seven of these at full width and ``ring`` in both builds. At full width the turn of ``turn`` is written back 5 cycles ahead of block ``r + P_H - 8``.
