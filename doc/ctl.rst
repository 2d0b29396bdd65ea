Control unit (rk_ctl)
=====================

rk_ctl is the AXI4-Lite slave of ``rk_rx``. It holds the register file of ``doc/registers.inc``, the shadow and active copies of the configuration, the CD coefficient store, the tag allocator for commits and swaps, the single-weight access path to rk_mimo, the sticky status with its interrupt, and the event counters. It drives the datapath reset ``dp_rst_n``. rk_ctl is the only unit on the hardware reset ``rst_n``. This page describes the behaviour that a model of rk_ctl needs. What software sees is summarized in ``doc/interface.rst``.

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
     - ``LIVE.EQ_LOCK``, ``st_eq_lock``, ``STATUS.EQ_LOCK`` on the rising edge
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
     - rk_cdiv
     - One pulse per flagged bin and engine, ``CNT_SINGULAR`` adds both bits, ``STATUS.SINGULAR``
   * - ``ev_update``
     - 1
     - rk_upd
     - ``CNT_UPDATE``

``cd_swap_done`` and ``mimo_swap_done`` also count in ``CNT_CD_SWAP`` and ``CNT_MIMO_SWAP``. ``FRAME_POS.BLOCK`` is ``(t - ev_frame_ref_tag) mod 128`` for the tag ``t`` of the last block seen on the ``cdc_*`` stream.

AXI4-Lite timing
----------------

The slave holds one write address, one write data and one read address. ``awready`` and ``wready`` are high whenever the slave holds no address or no data of its own and ``rst_n`` is high, so the two channels are taken independently and in either order. The write is performed in the first cycle in which the slave holds both halves, no write response is waiting and the write is allowed to proceed. All register updates of the write happen at the end of that cycle, and ``bvalid`` is asserted in the next cycle. ``bvalid`` stays high until ``bready``.

A read is performed in the first cycle in which the slave holds a read address, no read is in progress, no read response is waiting and no write is performed in the same cycle. The value of every register except ``CD_DATA`` and ``W_DATA`` is taken in that cycle. ``rvalid`` is asserted three cycles later and stays high until ``rready``. Every access gets exactly one response.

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

A write to a register with access RWS changes only its shadow copy. When a ``CMD`` write with ``COMMIT`` is performed, every shadow copy is copied to the active copy (the ``cfg_*`` outputs) at the end of that cycle, and ``commit_pend`` is set with ``commit_tag`` from the tag allocator. ``commit_pend`` is cleared by ``commit_done``. ``noise_scale`` is the active ``NOISE_SCALE.VALUE`` for either value of ``MODE.NOISE_OVR``, because the monitor estimate does not exist yet.

Tag allocation
--------------

rk_ctl tracks the next tag of the two streams it watches. The next ``tr`` tag is the tag of the first block whose beat 0 appears on ``tr_*`` after the current cycle. It is the tag of the last beat 0 seen plus 1, or 0 if no beat 0 has been seen since the datapath reset. A beat 0 in the allocating cycle counts as seen. The next ``cdc`` tag is defined in the same way on ``cdc_*``.

All requests accepted in one cycle get one tag. The requests are the ``COMMIT``, ``CD_SWAP`` and ``MIMO_SWAP`` bits of a ``CMD`` write that is performed, and ``upd_swap_req``.

.. list-table::
   :header-rows: 1

   * - Requests in the cycle
     - Tag for all of them
   * - ``CD_SWAP`` or ``COMMIT``, alone or with others
     - Next ``tr`` tag
   * - ``MIMO_SWAP`` or ``upd_swap_req``, without ``CD_SWAP`` or ``COMMIT``
     - Next ``cdc`` tag

A commit takes a ``tr`` tag because rk_cdc applies the tagged ``cfg_fft_scale`` at its input, which is the rk_tr output stream. A tag from the ``cdc_*`` stream would already have passed rk_cdc. ``MIMO_SWAP`` and ``upd_swap_req`` in the same cycle make one weight swap. ``CMD_TAG`` holds the tag of the last request of each kind, including swaps requested by rk_upd.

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

A ``CMD`` write in which any bit is refused returns SLVERR, and none of its bits take effect, ``CNT_CLEAR`` included. A done pulse clears its flag at the end of its cycle, so a request performed in that same cycle is still refused.

When the datapath reset starts, all three pending flags are cleared and ``cd_bank_sel`` does not flip, because the tagged blocks will never arrive. While the datapath is in reset both next tags are 0. A command performed during the datapath reset therefore gets tag 0 and applies to the first block after the reset.

CD coefficient store
--------------------

The store holds two banks of 256 complex coefficients of 14 bits per component in flip-flops, presented on ``cd_coef0_*`` and ``cd_coef1_*`` in natural bin order. ``cd_bank_sel`` names the active bank. A ``CD_DATA`` write stores RE and IM into bin ``CD_ADDR.BIN`` of the inactive bank. A ``CD_DATA`` read returns that entry of the inactive bank as it was in the cycle the read is performed. Every ``CD_DATA`` read and every ``CD_DATA`` write that returns OKAY increments ``CD_ADDR.BIN`` by one, wrapping from 255 to 0. The store, the bank select and ``CD_ADDR`` are reset only by ``rst_n``. Their contents after ``rst_n`` are 0 for the bank select and undefined for the coefficients.

Weight access
-------------

A ``W_DATA`` write drives ``w_one_valid`` for one cycle, in the cycle after the write is performed (the first cycle of ``bvalid``), with the bin and entry of ``W_ADDR`` and the written RE and IM. It is performed only while ``freeze`` is high, ``upd_busy`` is low and no weight swap is pending. Otherwise it returns SLVERR and does nothing. During a soft reset the write waits and is performed when the reset ends. While ``CTRL.DP_EN`` is 0 it returns SLVERR instead of waiting, because the write channel would otherwise stay blocked until software enabled the datapath with a write that could not be performed.

A ``W_DATA`` read presents ``W_ADDR`` on ``tap_rd_bin`` and ``tap_rd_entry`` and returns the active weight that rk_mimo returns two cycles later. Every ``W_DATA`` read and every ``W_DATA`` write that returns OKAY increments ``W_ADDR.BIN`` by one, wrapping from 255 to 0, and leaves ``W_ADDR.ENTRY`` unchanged.

Status, interrupt and counters
------------------------------

A ``STATUS`` bit is set by its event and stays set until software clears it. ``freeze`` is ``CTRL.UPD_FREEZE`` or ``ev_los_status``. ``irq``, ``st_frame_lock``, ``st_eq_lock``, ``st_clip`` and ``st_los`` are registered, one cycle after the value they follow. ``st_slip`` gives one single-cycle pulse per counted cycle slip, so two slips in one cycle give pulses in two consecutive cycles. Every counter saturates at 0xFFFFFFFF.

Collisions
----------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - ``STATUS`` write of 1 and a hardware set of the same bit in one cycle
     - The bit stays set
   * - ``CMD.CNT_CLEAR`` and an event in one cycle
     - The counter is cleared and the event is counted, so it reads the event's increment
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
   * - ``upd_swap_req`` and a ``CMD`` write in one cycle
     - One tag for all requests, ``MIMO_SWAP`` and ``upd_swap_req`` are one swap
   * - ``CTRL.SOFT_RST`` written as 1 while a soft reset runs
     - The 64-cycle count starts again, writing 0 does not stop it

Resets
------

``dp_rst_n`` is registered. It is low while ``rst_n`` is low, while ``CTRL.DP_EN`` is 0 and while a soft reset runs. It is computed from the values these conditions take at the end of the cycle, so it changes in the cycle in which ``bvalid`` is first asserted for the ``CTRL`` write that changes it. A write of 1 to ``CTRL.SOFT_RST`` loads a counter with 64 at the end of the cycle in which the write is performed. The counter counts down once per cycle, and ``CTRL.SOFT_RST`` and ``LIVE.SOFT_RST`` read 1 while it is not zero. ``dp_rst_n`` is therefore low for exactly 64 cycles, starting in the cycle in which ``bvalid`` is first asserted for the write.
