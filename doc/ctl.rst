Control unit (rk_ctl)
=====================

rk_ctl is the AXI4-Lite slave of ``rk_rx``. It holds the register file of ``doc/registers.inc``, the shadow and active copies of the configuration, the CD coefficient store, the tag allocator for commits and swaps, the single-weight access path to rk_mimo, the sticky status with its interrupt, the event counters, the performance monitor and the tap readout. It drives the datapath reset ``dp_rst_n``. rk_ctl is the only unit on the hardware reset ``rst_n``. The software view of the registers is given in ``doc/interface.rst``.

Structure
---------

``rtl/rk_ctl.v`` contains the port list, the instances below, the ``cfg_*`` field outputs, ``dp_rst_n``, ``noise_scale`` and the frame block of ``FRAME_POS``. Each submodule is placed once.

.. list-table::
   :header-rows: 1

   * - Module
     - Instance
     - Contents
   * - ``rk_ctl_axil``
     - ``u_axil``
     - AXI4-Lite channel registers, write and read scheduling, ``bvalid`` and ``bresp``, and the three-cycle read pipeline with the final data select
   * - ``rk_ctl_regs``
     - ``u_regs``
     - Address decode, write responses, the read value of every register, ``IRQ_EN``, ``CD_ADDR`` and ``W_ADDR``, the single weight write and the address select for the weight port and the CD store
   * - ``rk_ctl_tags``
     - ``u_tags``
     - Next tags, command decode, pending requests, the CD bank select, the mode and step for rk_upd, and the firmware freeze with its count of frozen blocks
   * - ``rk_ctl_cfg``
     - ``u_cfg``
     - Shadow and active copies, ``CTRL``, the soft reset count and ``dp_rst_n``
   * - ``rk_ctl_tap``
     - ``u_tap``
     - Tap readout index, swap generation and tracker capture
   * - ``rk_ctl_mon``
     - ``u_mon``
     - Performance monitor, with the error power of each beat (``rk_ctl_mon_err``), the normalization of each window sum (``rk_ctl_mon_norm``), two ``rk_recip`` and the noise scale and SNR (``rk_ctl_mon_scale``), one of each per polarization, and the DP-16QAM equalizer lock (``rk_ctl_eqlock``)
   * - ``rk_ctl_cd_store``
     - ``u_cd_store``
     - CD coefficient banks
   * - ``rk_ctl_status``
     - ``u_status``
     - Sticky status, interrupt, live status outputs and the 23 counters (``rk_ctl_counter``)

The slave hands a write to the register map in the cycle it is performed (``write_fire``) and holds its address, data and strobes until the next write is taken. The register map returns the write response in the same cycle, combinationally. A read is handed over in the same way (``read_fire``), and the register map answers with the register value, the response and the kind of data (register, CD store, weight port or tracker capture) that the slave selects two cycles later.

Ports
-----

The ports shared with other units are listed in ``doc/units.rst``. Every field of a register with access RWS leaves rk_ctl as ``cfg_<register>_<field>`` in lower case (for example ``cfg_tr_cfg_kp_wide`` and ``cfg_deskew_xi_int``), with the width of the field. The event and status inputs are listed below. A pulse input counts once per cycle in which it is high.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Source
     - Use
   * - ``ev_stuff`` ``ev_tr_slip`` ``ev_block``
     - 1
     - rk_tr
     - ``CNT_STUFF``, ``CNT_TR_SLIP``, ``CNT_BLOCK``
   * - ``ev_ovf``
     - 1
     - rk_tr
     - ``CNT_OVF`` and ``STATUS.ELASTIC_OVF``
   * - ``ev_tr_repeat``
     - 1
     - rk_tr
     - ``CNT_TR_REPEAT``
   * - ``ev_nco_step``
     - 32
     - rk_tr
     - ``TR_NCO``
   * - ``ev_clip_valid`` ``ev_clip_count``
     - 1/32
     - rk_ingest
     - ``CNT_CLIP_XI`` to ``CNT_CLIP_YQ`` add the four 8-bit counts (XI in bits 7:0)
   * - ``ev_clip_status``
     - 1
     - rk_ingest
     - ``LIVE.CLIP``, ``st_clip``, ``STATUS.CLIP`` on the rising edge
   * - ``ev_los_status``
     - 1
     - rk_ingest
     - ``LIVE.LOS``, ``st_los`` and ``freeze``
   * - ``ev_los``
     - 1
     - rk_ingest
     - ``CNT_LOS`` and ``STATUS.LOS``
   * - ``ev_frame`` ``ev_frame_miss``
     - 1
     - rk_sync
     - ``CNT_FRAME``, ``CNT_FRAME_MISS``
   * - ``ev_frame_loss``
     - 1
     - rk_sync
     - ``STATUS.FRAME_LOSS``
   * - ``ev_frame_lock``
     - 1
     - rk_sync
     - ``LIVE.FRAME_LOCK``, ``st_frame_lock``, ``STATUS.FRAME_LOCK`` on the rising edge
   * - ``ev_frame_sym`` ``ev_frame_ref_tag``
     - 7/8
     - rk_sync
     - ``FRAME_POS``
   * - ``ev_freq_word``
     - 21
     - rk_sync
     - ``FREQ``
   * - ``ev_eq_lock``
     - 1
     - rk_mimo
     - Equalizer lock in DP-QPSK (``LIVE.EQ_LOCK``, ``st_eq_lock``, ``STATUS.EQ_LOCK`` on the rising edge)
   * - ``ev_cycle_slip``
     - 2
     - rk_cpr
     - ``CNT_CYCLE_SLIP`` adds both bits, ``STATUS.CYCLE_SLIP``, ``st_slip``
   * - ``ev_phase_mon``
     - 16
     - rk_cpr
     - ``CPR_PHASE``
   * - ``ev_singular``
     - 2
     - rk_upd
     - Flagged bins of a written training estimate, up to two per cycle, ``CNT_SINGULAR`` adds both bits, ``STATUS.SINGULAR``
   * - ``ev_update``
     - 1
     - rk_upd
     - ``CNT_UPDATE``
   * - ``mon_*``
     - stream
     - rk_cpr, rk_demap
     - Corrected symbols, decisions, frame position and confirmed lock (``mon_frame_conf``) of rk_cpr's output, with ``beat_qam16`` of rk_demap as ``mon_qam16``
   * - ``llr_block``
     - 1
     - rk_demap
     - ``CNT_LLR_BLOCK``
   * - ``eq_valid`` ``eq_beat`` ``eq_tag`` ``eq_trk_re`` ``eq_trk_im``
     - stream
     - rk_mimo
     - Tracker matrix for the tap readout
   * - ``upd_swap_train``
     - 1
     - rk_upd
     - Marks ``upd_swap_req`` as training-derived
   * - ``cdc_freeze``
     - 1
     - rk_rx
     - Firmware freeze of the block on ``cdc_*``, for ``LIVE.UPD_FROZEN``

``cd_swap_done`` and ``mimo_swap_done`` also count in ``CNT_CD_SWAP`` and ``CNT_MIMO_SWAP``. ``CNT_FRAME_LOSS`` counts ``ev_frame_loss`` and ``CNT_EQ_LOSS`` the falling edges of the equalizer lock of the status (see the performance monitor). ``CNT_SINGULAR`` counts the flagged bins of every training estimate that rk_upd writes, from rk_cdiv's ``m_singular``. A weight swap whose request included ``upd_swap_req`` counts in ``CNT_SWAP_TRAIN`` when ``upd_swap_train`` was high with it and in ``CNT_SWAP_BLIND`` otherwise, in the cycle of its ``mimo_swap_done``. A firmware swap alone counts in neither. ``FRAME_POS.BLOCK`` is ``(t - ev_frame_ref_tag) mod 128`` for the tag ``t`` of the last block seen on the ``cdc_*`` stream.

AXI4-Lite timing
----------------

The slave holds one write address, one write data and one read address. ``awready`` and ``wready`` are high whenever the slave holds no address or no data of its own and ``rst_n`` is high, so the two channels are taken independently and in either order. The write is performed in the first cycle in which the slave holds both halves, no write response is waiting and the write is allowed to proceed. All register updates of the write happen at the end of that cycle, and ``bvalid`` is asserted in the next cycle. ``bvalid`` stays high until ``bready``.

A read is performed in the first cycle in which the slave holds a read address, no read is in progress, no read response is waiting and no write is performed in the same cycle. The value of every register except ``CD_DATA`` and ``W_DATA`` is taken in that cycle. ``rvalid`` is asserted three cycles later and stays high until ``rready``. Every access gets exactly one response. A response counts as waiting up to and including the cycle of its handshake.

Register access
---------------

.. list-table::
   :header-rows: 1

   * - Access
     - Write
     - Read
   * - RW
     - Bytes with ``wstrb`` set are written
     - Register value
   * - RWS
     - Bytes with ``wstrb`` set are written to the shadow copy
     - Shadow copy
   * - W1C
     - Each bit written as 1 in a byte with ``wstrb`` set is cleared
     - Register value
   * - WO (``CMD``)
     - All four strobes are needed
     - 0
   * - RO
     - SLVERR, nothing changes
     - Register value

``CD_DATA`` and ``W_DATA`` also need all four strobes. A write with fewer strobes to ``CMD``, ``CD_DATA`` or ``W_DATA`` returns SLVERR and has no effect. An address that is not in the register map returns SLVERR on a write and SLVERR with data 0 on a read. Bits outside the fields read as 0 and are ignored on writes.

Shadow copies and commit
------------------------

A write to a register with access RWS changes only its shadow copy. When a ``CMD`` write with ``COMMIT`` is performed, every shadow copy is copied to the active copy (the ``cfg_*`` outputs) at the end of that cycle, and ``commit_pend`` is set with ``commit_tag`` from the tag allocator. ``commit_pend`` is cleared by ``commit_done``. ``noise_scale`` is the active ``NOISE_SCALE.VALUE`` and ``cfg_mode_noise_ovr`` the active ``MODE.NOISE_OVR``, and rk_demap applies both at the commit tag.

rk_upd takes its modulation, step and error mode from ``upd_qam16``, ``upd_mu_shift`` and ``upd_err_mode`` rather than from the active copy, because it samples them in the cycle of each snapshot block on ``cdc_*`` and a block already past rk_cdc's input must keep the old values. They follow the active ``MODE.QAM16``, ``UPD_CFG.MU_SHIFT`` and ``UPD_CFG.ERR_MODE`` while the datapath is in reset. After that they change in the cycle that carries beat 0 of the block with tag ``commit_tag`` on ``cdc_*`` while ``commit_pend`` is high, and hold until the next such block. A commit therefore reaches the update from its own snapshot block in both builds.

Tag allocation
--------------

rk_ctl tracks the next tag of the two streams it watches. The next ``tr`` tag is the tag of the first block whose beat 0 appears on ``tr_*`` after the current cycle. It is the tag of the last beat 0 seen plus 1, or 0 if no beat 0 has been seen since the datapath reset. A beat 0 in the allocating cycle counts as seen. The next ``cdc`` tag is defined in the same way on ``cdc_*``.

All requests accepted in one cycle get one tag. The requests are the ``COMMIT``, ``CD_SWAP`` and ``MIMO_SWAP`` bits of a ``CMD`` write that is performed, ``upd_swap_req``, and a freeze request (a ``CTRL`` write with ``wstrb[0]`` that changes ``UPD_FREEZE``).

.. list-table::
   :header-rows: 1

   * - Requests in the cycle
     - Tag for all of them
   * - ``CD_SWAP``, ``COMMIT`` or a freeze request, alone or with others
     - Next ``tr`` tag
   * - ``MIMO_SWAP`` or ``upd_swap_req``, without ``CD_SWAP`` or ``COMMIT``
     - Next ``cdc`` tag

A commit takes a ``tr`` tag because rk_cdc applies the tagged ``cfg_fft_scale`` at its input, which is the rk_tr output stream. A tag from the ``cdc_*`` stream would already have passed rk_cdc. ``MIMO_SWAP`` and ``upd_swap_req`` in the same cycle make one weight swap. ``CMD_TAG`` holds the tag of the last request of each kind, including swaps requested by rk_upd. A freeze request and ``upd_swap_req`` can meet in one cycle, and the swap then takes the ``tr`` tag.

Pending requests
----------------

.. list-table::
   :header-rows: 1

   * - Request
     - Set
     - Cleared by
     - Refused while pending
   * - Commit
     - ``commit_pend``, ``commit_tag``
     - ``commit_done``
     - ``CMD.COMMIT``
   * - CD swap
     - ``cd_swap_pend``, ``cd_swap_tag``
     - ``cd_swap_done``, which also flips ``cd_bank_sel`` (only while the swap is pending)
     - ``CMD.CD_SWAP``, ``CD_DATA`` writes
   * - Weight swap
     - ``mimo_swap_pend``, ``mimo_swap_tag``
     - ``mimo_swap_done``
     - ``CMD.MIMO_SWAP``, ``W_DATA`` writes, ``upd_swap_req`` (ignored)
   * - Freeze
     - Freeze pending, ``CMD_TAG.FREEZE``
     - Beat 0 of the block with that tag on ``tr_*``
     - Nothing, a second request before that block gets the same tag

A ``CMD`` write in which any bit is refused returns SLVERR, and none of its bits take effect, ``CNT_CLEAR`` included. A done pulse clears its flag at the end of its cycle, so a request performed in that same cycle is still refused.

``CMD.MIMO_SWAP`` is also refused while ``LIVE.UPD_FROZEN`` is 0 (see firmware freeze below).

When the datapath reset starts, all four pending flags are cleared and ``cd_bank_sel`` does not flip, because the tagged blocks will never arrive. While the datapath is in reset both next tags are 0. A command performed during the datapath reset therefore gets tag 0 and applies to the first block after the reset.

CD coefficient store
--------------------

The store holds two banks of 256 complex coefficients of 14 bits per component in flip-flops, presented on ``cd_coef0_*`` and ``cd_coef1_*`` in natural bin order. ``cd_bank_sel`` names the active bank. A ``CD_DATA`` write stores RE and IM into bin ``CD_ADDR.BIN`` of the inactive bank. A ``CD_DATA`` read returns that entry of the inactive bank as it was in the cycle the read is performed. Every ``CD_DATA`` read and every ``CD_DATA`` write that returns OKAY increments ``CD_ADDR.BIN`` by one, wrapping from 255 to 0. The store, the bank select and ``CD_ADDR`` are reset only by ``rst_n``. Their contents after ``rst_n`` are 0 for the bank select and undefined for the coefficients.

Firmware freeze
---------------

``upd_freeze`` is the firmware freeze of the block whose beat 0 is on ``tr_*``. It changes to ``CTRL.UPD_FREEZE`` in the cycle that carries beat 0 of the block with the pending freeze tag, and holds until the next such block. While the datapath is in reset it follows ``CTRL.UPD_FREEZE``, one cycle late. rk_rx stores it with the loss-of-signal flag of each block and returns the value of the block on ``cdc_*`` as ``cdc_freeze``.

rk_ctl counts the blocks on ``cdc_*`` (beat 0) whose ``cdc_freeze`` is 1, up to 8, and restarts the count at 0 on a block with ``cdc_freeze`` 0 and during the datapath reset. ``LIVE.UPD_FROZEN`` is 1 while the count is 8 and ``CTRL.UPD_FREEZE`` is 1. It therefore falls in the cycle after an unfreeze write, before the unfreeze reaches any block.

Weight access
-------------

A ``W_DATA`` write drives ``w_one_valid`` for one cycle, in the cycle after the write is performed (the first cycle of ``bvalid``), with the bin and entry of ``W_ADDR`` and the written RE and IM. It is performed only while ``LIVE.UPD_FROZEN`` is 1, ``upd_busy`` is low and no weight swap is pending. Otherwise it returns SLVERR and does nothing. In rk_rx ``upd_busy`` is always low while ``LIVE.UPD_FROZEN`` is 1, because no update window of rk_upd opens on a frozen block, so the permission follows the count of frozen blocks on ``cdc_*``. During a soft reset the write waits, whatever ``CTRL.DP_EN`` is, and then returns SLVERR, because the datapath reset restarts the count of frozen blocks. Outside a soft reset, while ``CTRL.DP_EN`` is 0, it returns SLVERR at once, because the write channel would otherwise stay blocked until software enabled the datapath with a write that could not be performed. A ``W_DATA`` write waits during a soft reset whatever its strobes.

A ``W_DATA`` read presents ``W_ADDR`` on ``tap_rd_bin`` and ``tap_rd_entry`` and returns the active weight that rk_mimo returns two cycles later. While the datapath is in reset it returns SLVERR with data 0, as a ``TAP_DATA`` weight read does. Every ``W_DATA`` read or write that returns OKAY increments ``W_ADDR.BIN`` by one, wrapping from 255 to 0, and leaves ``W_ADDR.ENTRY`` unchanged.

Performance monitor
-------------------

The monitor watches every beat that leaves rk_cpr. For each dimension of each symbol it takes the decision level of the code in ``mon_dec_*``: ±256 or ±768 in 16QAM, and ±572 in QPSK and for training and pilot symbols in both modes (marked from the frame position as rk_cpr marks them). The error ``e = sat12(y - level)`` is squared, and the squares of both dimensions of the 120 symbols of a block are summed per polarization.

A noise window holds the 64 blocks with tags ``64k`` to ``64k + 63``. Its sum ``S`` (36 bits) closes with the last beat of the block whose tag is ``64k + 63``. From ``S`` the monitor forms, per polarization:

#. ``Sc = max(S, 2^13)``, ``x = floor(Sc / 2^e)`` with ``e`` chosen so that ``x`` has 14 bits (8192 to 16383)
#. ``y = recip(x)``, the Newton-Raphson reciprocal of rk_recip (``y`` close to ``2^27 / x``)
#. ``P = 15 y``, because the window holds ``15 * 2^10`` dimensions
#. the estimate ``min(0xFFFF, R(P))`` and the SNR ``R(5 P)``, where ``R(v) = v * 2^(7-e)`` for ``e <= 7`` and ``floor((floor(v / 2^(e-8)) + 1) / 2)`` otherwise

The estimate is ``2^24 / sigma^2`` with 8 fraction bits, the noise scale of rk_demap. The SNR is Es/N0 with 8 fraction bits, taken at the nominal symbol energy of 655,360 squared LSBs. The estimate leaves on ``mon_scale_*`` with the tag of the window's last block plus ``RK_EP_NOISE`` (48). ``MON_NOISE_*`` (``floor(S / 16)``), ``MON_SNR_*``, ``MON_SCALE`` and ``MON_WIN.SNR`` take their new values together, in the cycle in which the estimate leaves. They are updated even when a datapath reset in between drops the estimate, so the registers always describe the last window that closed.

A pilot window holds the blocks with tags 0 to 255. A block under confirmed frame lock (``mon_frame_conf``, rk_cpr's ``m_frame_conf``) whose frame block ``j`` is 2 to 127 and whose ``frame_sym`` is below 120 carries a pilot at symbol ``frame_sym``. Its two sign bits per polarization (bits 1 and 3 of the decision code, where 1 means a positive level and so bit 0) are compared with the pilot bits of ``rtl/rk_frame_tab.vh``. The errors count in ``CNT_PILOT_ERR_X`` and ``CNT_PILOT_ERR_Y`` in the cycle after the beat is decided, and the sums of the window go to ``MON_PILOT_*`` with the last beat of tag 255.

CPR lock is decided for each noise window. It is 1 when every block of the window held confirmed frame lock at rk_cpr's output and each polarization had at most 8 pilot bit errors in the window. It shows in ``LIVE.CPR_LOCK``, and its rising edge sets ``STATUS.CPR_LOCK``.

The windows, the CPR lock and the estimate on its way to rk_demap are reset by either reset. The ``MON_*`` registers are reset only by ``rst_n``, so they keep the last windows through a datapath reset. A noise window counts once its sum is complete, 11 cycles after its last beat on ``mon_*`` at reduced width and 13 cycles at full width. A datapath reset that starts before then drops the window from ``MON_WIN.SNR``, ``MON_NOISE_*``, ``MON_SNR_*`` and ``MON_SCALE``. ``MON_WIN`` counts windows since ``rst_n`` and wraps.

Equalizer lock from the output power
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

In DP-16QAM the equalizer lock of the status is judged on this monitor from the power of rk_cpr's output symbols. The power does not depend on the carrier phase, so the lock does not wait for rk_cpr to take the frequency word of the frame, and it can come before frame lock. rk_mimo's ring distance does not see an output at half gain or a mixed output, which this measure releases. In DP-QPSK the status takes ``ev_eq_lock`` from rk_mimo, so ``UPD_CFG.EQ_LOCK_THRESH`` acts on the status in DP-QPSK only.

For every symbol the monitor keeps the top 8 bits of each part (``a = floor(re / 16)`` and ``b = floor(im / 16)``) and forms the power ``P = a^2 + b^2`` in units of 256 squared LSBs. The distance ``d = P - 3379`` from the Godard radius of the nominal 16QAM constellation (``E|s|^4 / E|s|^2``, 865,075 squared LSBs) is saturated to -4096 to 4095 and squared. For each polarization the spread ``S`` sums ``d^2`` over the 120 symbols of every block of a window of 32 tags (tags ``32 k`` to ``32 k + 31``), 3,840 symbols in all. Training and pilot symbols count like the others. No decision, frame position or mode is used.

When the last beat of tag ``32 k + 31`` has been summed, the lock is judged against two fixed levels. ``G = 3840 * 3379^2 = 43,843,741,440`` is the spread of a window of zeros, and the ratio ``Q = G / S`` is given in dB for reference.

.. csv-table::
   :header: Condition, Value, Power lock

   "``S <= G / 3`` for both polarizations", "14,614,580,480 (``Q`` >= 4.77 dB)", 1
   "``S > 3 G / 8`` for either polarization", "16,441,403,040 (``Q`` < 4.26 dB)", 0
   Otherwise, , unchanged

``rk_ctl_eqlock`` squares the parts, adds them, subtracts and saturates the distance and squares it in four stages, so both multipliers (8 by 8 and 13 by 13 bits) are registered on both sides. It sums the beat in an adder tree with one level per stage, and the 36-bit window sum is compared with each level in two 18-bit halves that are joined in the next stage. The power lock is judged in both modes, from the blocks as they arrive, whatever their frame lock.

.. csv-table::
   :header: Mode of the block on ``mon_*``, "``LIVE.EQ_LOCK``, ``st_eq_lock``, ``STATUS.EQ_LOCK``, ``CNT_EQ_LOSS``"

   DP-16QAM (``mon_qam16`` = 1), Power lock
   DP-QPSK, ``ev_eq_lock`` of rk_mimo

The source is picked by the mode of the last block that has passed the monitor, which is the mode that rk_demap applies to it. A block has passed once its last beat has been summed and the window that it closes, if any, has been judged, so a change of source never shows a lock that the first block of the new mode is about to change. While the datapath is in reset the active ``MODE.QAM16`` picks it. No unit of the datapath takes the equalizer lock of the status, and the H path of rk_upd reads rk_mimo's own lock (``doc/upd.rst``). rk_upd's update lock and rk_sync's frame lock are their own.

rk_mimo's lock is taken from DP-QPSK blocks only. rk_ctl follows the mode of each block on ``eq_*`` as rk_mimo takes it, from the commit tag, and rk_mimo shows the lock judged on a block 9 cycles after the last beat of that block leaves on ``eq_*``. From the cycle in which rk_mimo has judged a DP-16QAM block, the DP-QPSK source holds the lock as it stood after the last DP-QPSK block, and it follows rk_mimo again once rk_mimo has judged a DP-QPSK block. The mode change therefore acts by tag on both sources, and the blocks between rk_mimo and the monitor, whose number differs between the builds, do not change what the status shows.

.. csv-table::
   :header: Event, Power lock, Status

   "``rst_n`` or the datapath reset", "0, and the windows restart with tag 0", "0 in DP-16QAM, ``ev_eq_lock`` in DP-QPSK (rk_mimo clears it as well)"
   Commit that changes ``MODE.QAM16``, "Kept, the windows run on", "Changes source once the first block of the new mode has passed the monitor"
   Loss of signal, "Judged on the blocks that pass, so it falls when a window of noise or zeros closes", Follows the source
   Firmware freeze, Judged as in normal operation, Follows the source

At a change to DP-16QAM with commit tag ``c`` the status shows rk_mimo's lock up to block ``c - 1``, holds the lock of block ``c - 1`` while blocks ``c`` and later travel from rk_mimo to the monitor, and then takes the power lock as it stands after block ``c``. The power lock runs in both modes, so it hands over the lock of the windows before the change, and the first window that holds DP-16QAM blocks judges it again. A DP-QPSK output lies at the middle ring, 823 units below the radius, and reads as locked above an Es/N0 of about 6 dB.

At a change to DP-QPSK the status keeps the power lock until block ``c - 1`` has passed the monitor and then takes rk_mimo's lock as it stands, which rk_mimo has already judged on the blocks after ``c``. A change of rk_mimo's lock among those blocks is not shown. The model gives each of them rk_mimo's lock of its own block, so such a change would be counted differently in ``CNT_EQ_LOSS``. No test covers a change to DP-QPSK while rk_mimo's lock changes.

At full width the power lock of a window takes effect on ``st_eq_lock`` 86 cycles, and so 86 blocks, after the last block of the window leaves rk_mimo: 68 blocks through rk_cpr (its delay line of 28 blocks, one beat and a pipeline of 39 cycles) and 18 cycles from the monitor input to ``st_eq_lock``. The windows are aligned on tags, so a lock can wait up to 31 more blocks for the next window to start. The acquisition budget of the specification includes both.

The bit-exact model (``rk_model.ctl.Monitor``) and the floating-point model (``rk_float.GodardLock``) judge the same rule, the latter on the full power of each symbol instead of the top 8 bits of its parts. Both give a DP-16QAM block of the chain the lock that the status holds once the block has passed the monitor, and a DP-QPSK block rk_mimo's lock after that block.

Study
"""""

``make eqlock-study`` (``dv/model/rk_eqlock_study.py``) runs the floating-point model on the channel of ``ber_16qam_static_b`` (seed 31, and 41 as a check) at the DP-16QAM reference Es/N0 of 13.9 dB and at 11.9 dB. From block 1024 the equalizer outputs take a fault matrix on their way to rk_sync and rk_cpr, while the equalizer and its update keep the true outputs, so the fault stays for the rest of the run. The measures are taken on rk_cpr's output. The table gives the range on seed 31 over the windows of 32 tags of both polarizations, for the right output over the 16 locked windows before block 1024 and the 30 windows after it, and for the faults over the 30 windows that start 72 blocks after the fault. Three measures were compared:

* the decision rule that this one replaces, the squared decision levels ``D`` against the decision error ``E`` over 16 tags, with lock at 12.0 dB and release at 11.5 dB
* the ring spread, the sum of the squared ring powers against the squared distance of each power from the nearest of the three rings at the nominal gain, saturated at the bounds of the middle ring
* the Godard spread ``Q`` above

.. csv-table::
   :header: Output, Matrix, "Es/N0 (dB)", "Ring spread (dB)", "``Q`` (dB)", Lock by the rule

   Right, identity, 13.9, 14.08 to 14.60, 5.46 to 5.97, held
   Right, identity, 11.9, 13.58 to 13.98, 5.24 to 5.72, held
   Half gain, 0.5 I, 13.9, 3.22 to 3.95, 1.61 to 1.71, released
   Half gain, 0.5 I, 11.9, 3.58 to 4.35, 1.57 to 1.66, released
   "Mixed, 45 degrees", "[[1, 1], [-1, 1]] / sqrt(2)", 13.9, 13.30 to 13.68, 3.68 to 3.97, released
   "Mixed, 45 degrees", "[[1, 1], [-1, 1]] / sqrt(2)", 11.9, 13.12 to 13.52, 3.66 to 3.95, released
   "Crosstalk, -7 dB", "[[1, 0.5], [-0.5, 1]] / sqrt(1.25)", 13.9, 13.23 to 13.59, 4.20 to 4.54, "never locked, released by some windows"
   "Crosstalk, -7 dB", "[[1, 0.5], [-0.5, 1]] / sqrt(1.25)", 11.9, 13.12 to 13.50, 4.14 to 4.47, "never locked, released by some windows"

The ring spread does not release a mixed output, because at the reference Es/N0 the noise already spreads the power across the whole width between two rings. The Godard spread holds the fourth moment of the output as well as its gain, so it separates both faults. The fourth moment alone (``N sum |y|^4 / (sum |y|^2)^2``) reads 1.27 to 1.45 dB for the right output and 2.18 to 2.36 dB for the mixed one, but it needs a square of a wide window sum and does not see a gain error.

At the reference the lowest window of the right output lies 0.69 dB above the lock level and 1.20 dB above the release level. At 11.9 dB it lies 0.47 dB above the lock level, so lock comes in the first window after the equalizer has converged. The highest window of the mixed output lies 0.29 dB below the release level at the reference and 0.31 dB at 11.9 dB, and the half-gain output lies at least 2.55 dB below it. With channel seed 41 every range moves by 0.07 dB or less, the lowest right window reads 5.45 dB at the reference and 5.23 dB at 11.9 dB, and the highest mixed window 3.98 dB. The decision rule read 8.6 to 10.5 dB for the mixed output against 13.3 to 14.1 dB for the right one over windows of 16 tags, but it needs the carrier phase.

Note that the output of a DP-16QAM receiver without noise already reads ``Q`` = 6.15 dB, because its three rings lie apart from the Godard radius, so the levels leave little room below the right output. A window of 16 tags widens every range by about 0.2 dB on each side, which would bring the mixed output to within 0.2 dB of the release level and makes an early lock during acquisition fall again, so the window holds 32 tags. On ``slip_16qam`` (13.9 dB, 1 Mrad/s, 4,608 blocks) the 144 windows that close from block 512 on read 5.43 to 5.86 dB, and on ``ber_16qam_a`` (13.4 dB, the lowest BER point) the 48 windows from block 512 on read 5.34 to 5.75 dB. In both runs the first lock comes with the window that closes at block 220, and one window before it lies above the release level.

Acquisition
"""""""""""

``make eqlock-study`` also runs the acquisition cases in floating point and gives the first window that locks. The blocks with the full-width latency add 15.6 blocks from the close of the window at rk_cpr's output to the status port of the reduced build (the offset of ``acq_16qam_1`` under the decision rule) and the 132 blocks of the full-width pipelines that ``dv/top/check.py`` adds.

In every one of the twelve cases (``acq_16qam_1`` to ``acq_16qam_6``, ``acq_16qam_p0_*`` and ``acq_16qam_p119_*``) the output power locks with the window that closes at block 220 of the chain, 367.6 blocks with the full-width latency, and no later window releases it. That window reads 4.96 to 5.14 dB, and the windows before it read 4.06 to 4.76 dB while timing recovery pulls in. The first window whose blocks all hold frame lock closes at block 444. On the same windows the decision rule locks at block 444 (591.6 blocks), because ``D / E`` stays below 12 dB until rk_cpr takes the frequency word of the frame.

Tap readout
-----------

``TAP_ADDR.SPACE`` selects what ``TAP_DATA`` reads: 0 the active equalizer weights (bin in ``INDEX[7:0]``, entry in ``INDEX[9:8]``), 1 and 2 the CD coefficient banks 0 and 1, and 3 the tracker matrix (entry in ``INDEX[1:0]``, ``xx`` ``xy`` ``yx`` ``yy``). After each ``TAP_DATA`` read that returns OKAY, ``INDEX`` increments and wraps within its space (1024, 256 or 4 entries). A write of ``TAP_ADDR`` with ``wstrb[0]`` sets ``INDEX[7:0]``, and with ``wstrb[1]`` sets ``INDEX[9:8]`` and ``SPACE``.

A weight read presents the bin and entry on ``tap_rd_*`` in the cycle the read is performed and returns the active weight that rk_mimo returns two cycles later. A CD read returns the bank entry as it was in that cycle. A read of tracker entry 0 captures the matrix of the last block seen with beat 0 on ``eq_*`` and its tag (``TAP_STAT.TRK_TAG``), and reads of entries 0 to 3 return the captured matrix.

``TAP_STAT.GEN`` is the number of ``mimo_swap_done`` pulses since the datapath reset (modulo 256), counted up to and including the cycle in which the last weight read was performed. It names the bank that read saw, because rk_mimo switches banks at the end of the cycle before ``mimo_swap_done``. ``TAP_STAT.MET`` is set when a weight read sees a different ``GEN`` from the first weight read after the last ``TAP_ADDR`` write, and it is cleared by a ``TAP_ADDR`` write.

Status, interrupt and counters
------------------------------

A ``STATUS`` bit is set by its event and stays set until software clears it. ``freeze`` is ``CTRL.UPD_FREEZE`` or ``ev_los_status``. rk_rx feeds rk_mimo and rk_upd with the firmware freeze or the loss-of-signal flag of their block (see the specification), so ``freeze`` only drives ``LIVE.FREEZE``. ``irq``, ``st_frame_lock``, ``st_eq_lock``, ``st_clip`` and ``st_los`` are registered, one cycle after the value they follow. ``st_slip`` gives one single-cycle pulse per counted cycle slip, so two slips in one cycle give pulses in two consecutive cycles. Every counter saturates at 0xFFFFFFFF.

Collisions
----------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - ``STATUS`` write of 1 and a hardware set of the same bit in one cycle
     - The bit stays set
   * - ``CMD.CNT_CLEAR`` and an event in one cycle
     - The counter is cleared and the event is counted, so it reads the event's increment (every ``CNT_*`` register)
   * - A write and a read due in the same cycle
     - The write is performed first and the read returns the written value
   * - ``CD_DATA`` write while a CD swap is pending
     - SLVERR, dropped
   * - ``CD_DATA`` read while a CD swap is pending
     - Returns the inactive bank as it was in the cycle the read is performed
   * - ``W_DATA`` write while a weight swap is pending
     - SLVERR, dropped
   * - ``W_DATA`` read and a weight swap
     - Returns the entry from whichever bank rk_mimo holds active when it serves the read, the order is free
   * - ``TAP_DATA`` weight read and a weight swap
     - Returns the bank active in the cycle the read is performed, ``TAP_STAT.GEN`` names it, and ``TAP_STAT.MET`` is set if the readout now spans two banks
   * - ``TAP_DATA`` weight or tracker read during the datapath reset
     - SLVERR with data 0, ``INDEX`` unchanged. CD reads are performed
   * - ``W_DATA`` read during the datapath reset
     - SLVERR with data 0, ``W_ADDR`` unchanged
   * - Monitor estimate and a commit of ``MODE.NOISE_OVR`` for the same block
     - Both apply to that block in rk_demap
   * - A second estimate while one is pending in rk_demap
     - The second replaces the first
   * - ``upd_swap_req`` and a ``CMD`` write in one cycle
     - One tag for all requests, ``MIMO_SWAP`` and ``upd_swap_req`` are one swap
   * - ``CTRL.SOFT_RST`` written as 1 while a soft reset runs
     - The 64-cycle count starts again, writing 0 does not stop it

Resets
------

``dp_rst_n`` is the AND of ``rst_n`` and a register that holds ``CTRL.DP_EN`` and the state of the soft-reset counter. It is low while ``rst_n`` is low, while ``CTRL.DP_EN`` is 0 and while a soft reset runs. The register is loaded from the values these conditions take at the end of the cycle, so ``dp_rst_n`` changes in the cycle in which ``bvalid`` is first asserted for the ``CTRL`` write that changes it, and it falls in the first cycle of ``rst_n``. A write of 1 to ``CTRL.SOFT_RST`` loads a counter with 64 at the end of the cycle in which the write is performed. The counter counts down once per cycle, and ``CTRL.SOFT_RST`` and ``LIVE.SOFT_RST`` read 1 while it is not zero. ``dp_rst_n`` is therefore low for exactly 64 cycles, starting in the cycle in which ``bvalid`` is first asserted for the write.

Verification
------------

The unit test in ``dv/unit/ctl`` drives the AXI port with random delays and a model of the tagged streams and the swap units. Besides the register file, commands, tags, the CD store, weight access, status and resets, it covers:

* every counter with its events, a clear in the same cycle as events of ``CNT_FRAME_LOSS``, ``CNT_LLR_BLOCK`` and ``CNT_TR_REPEAT``, and saturation of ``CNT_PILOT_ERR_X``
* 260 blocks on ``mon_*`` from ``gen.py``, with 16QAM from block 128, unlocked blocks and noisy pilots, against ``rk_model.ctl.Monitor``: every estimate on ``mon_scale_*`` with its tag, every ``MON_*`` register, the pilot error counters and the CPR lock, live and sticky, then a datapath reset that keeps the registers and clears the lock
* ``TAP_DATA`` reads of both CD banks, of the weights from one bank and across a swap (``GEN`` and ``MET``), of the captured tracker matrix while the next block arrives, and of each space during the datapath reset
* the swap counters for a firmware swap, a blind swap and a training-derived swap
* two reads posted back to back with ``rready`` high, and a second write taken while the first write response waits
* ``W_DATA`` reads with ``CTRL.DP_EN`` at 0 after ``rst_n`` and during a soft reset, which return SLVERR with data 0 and leave ``W_ADDR`` unchanged, with an OKAY read in between
* freeze requests: the tag in ``CMD_TAG.FREEZE``, ``upd_freeze`` changing exactly at the block with that tag on ``tr_*`` (with the stream held, so the tag is still ahead when it is read), an unfreeze that shares its tag with ``upd_swap_req``, a freeze written during the datapath reset that applies from block 0, and ``CMD.MIMO_SWAP`` refused until 8 frozen blocks have passed on ``cdc_*``. A monitor in the testbench compares ``LIVE.UPD_FROZEN`` with its own count of frozen blocks in every cycle

* the equalizer lock, with 16 windows of 32 blocks from ``gen.py`` against ``rk_model.ctl.Monitor``. For each polarization the spread of a window is drawn above the release level, between the levels or within the lock level, and two windows hold clean outputs at half gain and mixed by 45 degrees, which must read above the release level. The windows lock, hold between the levels, release on one polarization alone, hold a release and release both faults, and two DP-QPSK windows in between show ``ev_eq_lock`` while the power lock runs on. ``st_eq_lock`` is compared after every window, and ``CNT_EQ_LOSS`` and ``STATUS.EQ_LOCK`` after the last. A datapath reset then clears the lock in DP-16QAM, and a commit of DP-QPSK during the reset hands the status to ``ev_eq_lock``

The bound checker ``rk_ctl_chk`` also counts the open accesses of each kind, which may be one more than the slave holds, and asserts that ``dp_rst_n`` is low from the first cycle of ``rst_n``, that no weight or tracker tap read is performed during the datapath reset and that every estimate is a single pulse formed outside it. An estimate formed in the last cycle before a datapath reset still shows in its first cycle, where rk_demap drops it.

.. csv-table::
   :header: Build, Command, Result

   Reduced width, ``scripts/run_test.sh dv/unit/ctl 16 4``, "Pass (6,400 checks)"
   Full width, ``scripts/run_test.sh dv/unit/ctl 160 1``, "Pass (3,256 checks)"

The monitor alone (``rk_ctl_mon`` in ``syn/units.txt``, reduced build) had a setup slack of +244 ps before layout in ``make synth`` (``SYN_UNITS=rk_ctl_mon``), with 101,243 cells, while ``rk_ctl_eqlock`` still judged the decision error. Its worst path ran from the block tag through the window sum into the normalization of rk_ctl_mon_norm. The lock from the output power adds three multipliers per symbol and has not been synthesized.

The top-level cases ``eq_relock_16qam`` and ``eq_mix_16qam`` (``make full``, DP-16QAM at Es/N0 16 dB) freeze adaptation at block 512, write every weight through ``W_DATA``, swap them in and unfreeze. The weights are 0.5 I in the first case and the 45 degree mixing ``[[1, 1], [-1, 1]] / sqrt(2)`` in the second. ``check.py`` requires that the model's equalizer lock is held before the swap, falls after it and is regained and held to the end of the run, and it compares ``CNT_EQ_LOSS`` and ``STATUS.EQ_LOCK`` with the model as in every case. The figures below come from ``scripts/run_test.sh dv/top 16 4 CASE``, with every LLR equal to the model.

.. csv-table::
   :header: Case, Result, Lock lost, Lock regained, "BER X and Y, last 64 blocks"

   ``eq_relock_16qam``, Pass, "block 1119 (swap at 1106)", "block 2047", "0.190 and 0.173"
   ``eq_mix_16qam``, Pass, "block 1151 (swap at 1106)", "block 1663", "0.038 and 0.036"

The BER of the last 64 blocks is counted on the alignment of the first frame start. After the half-gain swap the blind update brings the gain back slowly, and the model's ``Q`` rises from 1.7 dB to the lock level by about 0.1 dB a window, so lock comes back with the window that closes at the last compared block. The status takes that lock after the stop of the run, and ``check.py`` therefore accepts ``CNT_EQ_LOSS`` with or without the edge that the lock of the last LLR block brings. rk_cpr counts 164 cycle slips in ``eq_relock_16qam`` (72 in ``eq_mix_16qam`` and 1 in ``awgn_16qam``), and each slip that is not undone turns the later bits against that alignment, so the high BER there is not an output at half gain. The slips were not studied further.

The DP-16QAM acquisition cases (``acq_16qam_1`` in ``make test``, the others in ``make full``) were run with ``scripts/run_test.sh dv/top 16 4 CASE``. Every LLR equals the model in all twelve, and every case reaches equalizer lock at 235.6 blocks in the reduced build, 367.6 blocks with the full-width latency of 132 blocks, against the target of 512. The six that fail read two more cycle slips in ``CNT_CYCLE_SLIP`` and ``st_slip`` at the end of the run than the highest count the model allows, as the DP-QPSK cases listed in ``dv/known_issues.txt`` do.

.. csv-table::
   :header: Case, Result, "Frame lock, full width (blocks)", "Equalizer lock, full width (blocks)", "``CNT_CYCLE_SLIP`` (model)"

   ``acq_16qam_1``, Pass, 441.7, 367.6, 9 (7 to 9)
   ``acq_16qam_2``, Pass, 441.7, 367.6, 10 (8 to 10)
   ``acq_16qam_3``, Pass, 441.7, 367.6, 10 (7 to 10)
   ``acq_16qam_4``, Fail, 441.7, 367.6, 8 (6)
   ``acq_16qam_5``, Fail, 441.7, 367.6, 11 (8 to 9)
   ``acq_16qam_6``, Fail, 441.7, 367.6, 10 (8)
   ``acq_16qam_p0_11``, Fail, 440.7, 367.6, 10 (8)
   ``acq_16qam_p0_12``, Fail, 440.7, 367.6, 8 (6)
   ``acq_16qam_p0_13``, Fail, 440.7, 367.6, 10 (8)
   ``acq_16qam_p119_11``, Pass, 441.7, 367.6, 9 (7 to 9)
   ``acq_16qam_p119_12``, Pass, 441.7, 367.6, 11 (9 to 11)
   ``acq_16qam_p119_13``, Pass, 441.7, 367.6, 8 (6 to 8)

The top-level cases ``mon_snr9`` and ``mon_snr12`` run DP-QPSK at Es/N0 9 dB and 12 dB with ``MODE.NOISE_OVR`` at 0, so every LLR also checks the estimate path into rk_demap against the model. ``check.py`` compares every ``MON_*`` register read after the run with the model, the pilot error counters with the model over the blocks seen, and ``MON_SNR_X`` and ``MON_SNR_Y`` with the channel's Es/N0, which they must match within 1.5 dB. The case ``tap_read`` reads every tap under traffic from block 384 and compares the CD banks with the loaded tables, the tracker matrix with the model's matrix of the captured tag, and each weight with the model's bank of a generation seen around its batch of 16 reads, and it requires that the readout meets a swap with ``TAP_STAT.MET`` set.

Both SNR cases pass in the reduced build (``scripts/run_test.sh dv/top 16 4 mon_snr9`` and ``mon_snr12``), with every LLR and every register read equal to the model. The registers read at the end of the run hold the twelfth noise window and the third pilot window.

.. csv-table::
   :header: Case, Channel Es/N0, ``MON_SNR`` X and Y, Pilot errors of the last window (X and Y)
   :widths: 20, 20, 35, 25

   ``mon_snr9``, 9 dB, "9.38 and 9.39 dB", "5 and 1 of 504 bits"
   ``mon_snr12``, 12 dB, "12.11 and 12.11 dB", "1 and 0 of 504 bits"

The case ``freeze_mid`` (DP-QPSK at Es/N0 9 dB) sets ``CTRL.UPD_FREEZE`` at LLR block 384 and clears it 100 blocks later, in mid-traffic. ``check.py`` reruns the model with both tags read from ``CMD_TAG.FREEZE`` and compares every LLR of the run. In the model alone, a freeze from tag 420 to tag 520 on the same channel changes 831 of the 1,250 LLR blocks from block 419 on. The case has not yet been run on the RTL.

In ``tap_read`` every LLR, every monitor register, every CD coefficient, the tracker matrix and all 1,024 weights equal the model, and ``TAP_STAT.MET`` is set. The timing preset of this channel misses the line and rk_tr repeats it at block 275 (``CNT_TR_REPEAT`` 1, as the model), so ``MON_SNR`` reads 9.60 and 9.55 dB on the 9 dB channel (``make top-tap_read``).
