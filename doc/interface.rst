Interface of rk_rx
==================

``rk_rx`` takes four ADC lanes on every cycle of one clock and delivers max-log LLRs for DP-16QAM or DP-QPSK. You control it through a 32-bit AXI4-Lite slave and watch it through a few status outputs and an interrupt. Everything is synchronous to ``clk`` and sampled on its rising edge.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full width
     - Reduced width
     - Meaning
   * - ``LANE_SAMPLES``
     - 160
     - 16
     - Samples per lane per cycle
   * - ``BLOCK_BEATS``
     - 1
     - 4
     - Beats per LLR block

No other pair elaborates. Both builds give the same LLRs for the same samples. Below, ``SY`` is ``120 / BLOCK_BEATS``, the number of symbols per polarization in one LLR beat.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock, 1.870 ns period
   * - ``rst_n``
     - in
     - 1
     - Hardware reset, synchronous, active low
   * - ``s_adc_xi`` ``s_adc_xq`` ``s_adc_yi`` ``s_adc_yq``
     - in
     - ``LANE_SAMPLES`` * 8
     - ADC samples, signed, earliest sample in bits 7:0
   * - ``s_axil_awvalid`` ``s_axil_awready``
     - in/out
     - 1
     - Write address handshake
   * - ``s_axil_awaddr`` ``s_axil_awprot``
     - in
     - 12/3
     - Byte address, protection (ignored)
   * - ``s_axil_wvalid`` ``s_axil_wready``
     - in/out
     - 1
     - Write data handshake
   * - ``s_axil_wdata`` ``s_axil_wstrb``
     - in
     - 32/4
     - Write data and byte strobes
   * - ``s_axil_bvalid`` ``s_axil_bready``
     - out/in
     - 1
     - Write response handshake
   * - ``s_axil_bresp``
     - out
     - 2
     - OKAY (0) or SLVERR (2)
   * - ``s_axil_arvalid`` ``s_axil_arready``
     - in/out
     - 1
     - Read address handshake
   * - ``s_axil_araddr`` ``s_axil_arprot``
     - in
     - 12/3
     - Byte address, protection (ignored)
   * - ``s_axil_rvalid`` ``s_axil_rready``
     - out/in
     - 1
     - Read data handshake
   * - ``s_axil_rdata`` ``s_axil_rresp``
     - out
     - 32/2
     - Read data, OKAY (0) or SLVERR (2)
   * - ``m_llr_valid``
     - out
     - 1
     - LLR beat valid
   * - ``m_llr_x`` ``m_llr_y``
     - out
     - ``SY`` * 20
     - LLRs of polarization X and Y
   * - ``m_llr_sof``
     - out
     - 1
     - A frame starts in this beat
   * - ``m_llr_sof_pos``
     - out
     - 7
     - Symbol of the frame start within the beat
   * - ``m_llr_qam16``
     - out
     - 1
     - Modulation of this beat, 1 for DP-16QAM
   * - ``st_frame_lock``
     - out
     - 1
     - Frame lock
   * - ``st_eq_lock``
     - out
     - 1
     - Equalizer lock
   * - ``st_slip``
     - out
     - 1
     - One single-cycle pulse per counted carrier cycle slip
   * - ``st_clip``
     - out
     - 1
     - Clip status
   * - ``st_los``
     - out
     - 1
     - Loss of signal
   * - ``irq``
     - out
     - 1
     - Interrupt, high while an enabled ``STATUS`` bit is set

ADC input
^^^^^^^^^

The ADC buses have no valid and no ready. ``rk_rx`` takes ``LANE_SAMPLES`` samples per lane on every cycle in which neither reset is active, and discards them during either reset. Sample ``i`` of a cycle is in bits ``8i+7:8i`` and is earlier in time than sample ``i+1``. The lanes carry the in-phase and quadrature parts of polarizations X and Y.

The first cycle in which the datapath is out of reset is the cycle in which ``s_axil_bvalid`` is first asserted for the ``CTRL`` write that ends the reset. This is the write that sets ``DP_EN``, or the write of ``SOFT_RST`` plus 64 cycles. The samples presented in that cycle are ADC samples 0 to ``LANE_SAMPLES`` - 1 of every lane. If you model the receiver, start the model's sample stream there.

LLR output
^^^^^^^^^^

Symbol ``s`` of a beat is held in bits ``20s+19:20s`` of ``m_llr_x`` and ``m_llr_y``. It contains four signed 5-bit LLRs with LLR 0 in the low bits. In DP-QPSK only LLRs 0 and 1 are used and the others are 0. The LLRs leave in blocks of 120 symbols per polarization, one block for every 160 interpolants out of timing recovery. The ``BLOCK_BEATS`` beats of a block are on consecutive cycles, earliest symbols first, and blocks leave in order. The ``k``-th LLR block after the datapath reset carries tag ``k mod 256``, the tag that every commit and swap refers to. ``m_llr_sof`` is high in the beat in which a frame starts, and ``m_llr_sof_pos`` gives the symbol within that beat. ``m_llr_valid`` is low during either reset.

Status outputs
^^^^^^^^^^^^^^

``st_frame_lock``, ``st_eq_lock``, ``st_clip`` and ``st_los`` follow the values shown in ``LIVE``. ``irq`` follows ``STATUS`` and ``IRQ_EN`` one cycle later. If two cycle slips are counted in one cycle, ``st_slip`` pulses in two consecutive cycles.

Register access
---------------

The slave takes the write address and the write data independently and in either order. It holds at most one of each, and one read address, so ``awready``, ``wready`` and ``arready`` go low while it holds one. An address or data word is held until its access is performed, so a second access can be taken while the response of the first waits. You may hold ``bready`` and ``rready`` low for as long as you like. Every access gets exactly one response. During ``rst_n`` all three ready outputs are low, and in the first cycle after it they are high.

.. list-table::
   :header-rows: 1

   * - Access
     - Write
     - Read
   * - RW
     - Bytes with ``wstrb`` set are written
     - Register value
   * - RWS
     - Bytes with ``wstrb`` set are written to the shadow copy, which takes effect on ``CMD.COMMIT``
     - Shadow copy
   * - W1C
     - Bits written as 1 are cleared, in bytes with ``wstrb`` set
     - Register value
   * - WO
     - All four strobes are needed
     - 0
   * - RO
     - SLVERR, nothing changes
     - Register value

``CMD``, ``CD_DATA`` and ``W_DATA`` need all four strobes, otherwise the write returns SLVERR and has no effect. An address outside the map returns SLVERR, and a read of it returns 0. Bits outside the fields read as 0.

A write takes effect at the end of the cycle before its ``bvalid``. A read returns the register values of the cycle three cycles before its ``rvalid``. When a write and a read reach the register file in the same cycle, the write goes first.

Commit and swaps
----------------

Datapath configuration is held in shadow registers (access RWS). You write the shadow copies, then write ``CMD.COMMIT``. The commit copies all shadow copies to the active configuration at once, and each unit applies it at the block boundary given by the commit tag. ``LIVE.COMMIT_PEND`` is high until the tagged block reaches the demapper.

The CD coefficients are held in two banks. You load the inactive bank through ``CD_ADDR`` and ``CD_DATA`` (``CD_ADDR.BIN`` increments after every ``CD_DATA`` read and every accepted ``CD_DATA`` write), then write ``CMD.CD_SWAP``. The banks swap at a tagged block boundary, and ``LIVE.CD_BANK`` and ``LIVE.CD_SWAP_PEND`` show the progress. The equalizer weights swap in the same way on ``CMD.MIMO_SWAP`` or on a request of the adaptation.

Every command in one ``CMD`` write gets one tag, shown in ``CMD_TAG``. A ``CTRL`` write that changes ``CTRL.UPD_FREEZE`` also gets a tag (``CMD_TAG.FREEZE``), and adaptation stops or resumes from that block, like a commit. A CD swap or a commit applies to the first block that has not yet reached the CD filter. A weight swap alone applies to the first block that has not yet reached the equalizer. A command that contains a CD swap or a commit applies all its parts to the same block, so a CD swap and a weight swap written together change the same block. Tags count LLR blocks as described under LLR output.

You can load the CD bank and write ``CMD.CD_SWAP`` while the datapath is in reset. The swap then applies to block 0.

Weights
-------

``W_DATA`` reads return the active equalizer weight at ``W_ADDR`` (bin and entry 0 xx, 1 xy, 2 yx, 3 yy). ``W_DATA`` writes go to the shadow weight bank, which becomes active on the next weight swap. A write is only performed while ``LIVE.UPD_FROZEN`` is 1 and no weight swap is pending. To replace the weights, set ``CTRL.UPD_FREEZE``, wait for ``LIVE.UPD_FROZEN``, write the weights and then write ``CMD.MIMO_SWAP``. A ``CMD.MIMO_SWAP`` is refused with SLVERR while ``LIVE.UPD_FROZEN`` is 0, because a swap from firmware must not meet an update of the adaptation. ``W_ADDR.BIN`` increments after every ``W_DATA`` read and every accepted ``W_DATA`` write. After either reset the equalizer uses the identity until the first weight swap.

Performance monitor
-------------------

The receiver measures the decision error power of each polarization over windows of 64 blocks (tags ``64k`` to ``64k + 63``). At the end of each window it updates ``MON_NOISE_X`` and ``MON_NOISE_Y`` (the sum of squared errors over the window's 15,360 dimensions, divided by 16), ``MON_SNR_X`` and ``MON_SNR_Y`` (Es/N0 with 8 fraction bits, so ``10 log10(MON_SNR / 256)`` is the SNR in dB) and ``MON_SCALE`` (the demapper scale ``2^24 / sigma^2`` that the window gives). Training and pilot symbols are measured against their QPSK levels in both modes.

When ``MODE.NOISE_OVR`` is 0 the demapper uses the estimate of each polarization, from the block 48 tags after the window's last block. When it is 1 (the reset value) the demapper uses ``NOISE_SCALE`` for both. A commit applies both fields at its tag, and after either reset the demapper uses ``NOISE_SCALE`` until the first estimate arrives.

Pilot bit errors are counted in ``CNT_PILOT_ERR_X`` and ``CNT_PILOT_ERR_Y`` and summed over windows of 256 blocks (tags 0 to 255) in ``MON_PILOT_X`` and ``MON_PILOT_Y``, with the number of pilot bits compared. The pilot BER of the window is ``ERRORS / BITS``. ``LIVE.CPR_LOCK`` is 1 when every block of the last 64-block window was frame-locked and each polarization had at most 8 pilot bit errors, and ``STATUS.CPR_LOCK`` is set when it rises. ``MON_WIN`` counts the windows, so you can tell a new value from an old one. The monitor registers keep their values through a datapath reset.

Tap readout
-----------

You read the taps through ``TAP_ADDR`` and ``TAP_DATA``. Write ``TAP_ADDR`` with the space and the first index, then read ``TAP_DATA`` once per entry, and the index steps by itself. Space 0 holds the 1,024 active equalizer weights (bin in bits 7:0 of the index, entry in bits 9:8), spaces 1 and 2 the 256 coefficients of CD banks 0 and 1, and space 3 the four entries of the polarization tracker matrix. A read of tracker entry 0 captures the whole matrix of the latest block, and ``TAP_STAT.TRK_TAG`` gives that block's tag.

The weights change at every weight swap, so a readout under traffic can span several banks. ``TAP_STAT.GEN`` gives the number of weight swaps since the datapath reset (modulo 256) as seen by the last weight read, and ``TAP_STAT.MET`` is set when the weight reads since the last ``TAP_ADDR`` write saw more than one bank. If you need one bank, read ``TAP_STAT`` after the readout and repeat the readout while ``MET`` is 1, or freeze adaptation first.

Resets
------

.. list-table::
   :header-rows: 1

   * - Reset
     - Cause
     - Clears
     - Keeps
   * - Hardware
     - ``rst_n`` low
     - Everything that has a reset value, the datapath, pending commands
     - Nothing (the CD coefficients are undefined)
   * - Datapath
     - ``CTRL.DP_EN`` = 0, or 64 cycles after a write of 1 to ``CTRL.SOFT_RST``
     - Every datapath unit and loop, pending commands, tags restart at 0, the equalizer weights are overridden by the identity
     - Registers, counters, ``STATUS``, the CD coefficients and ``LIVE.CD_BANK``

After ``rst_n``, ``CTRL.DP_EN`` is 0, so the datapath stays in reset until you set it. ``CTRL.SOFT_RST`` and ``LIVE.SOFT_RST`` read 1 while the soft reset runs and clear by themselves. While the datapath is in reset, ``m_llr_valid`` is low, the ADC samples are discarded and every register except the weight port and the weight and tracker spaces of ``TAP_DATA`` stays accessible.

Errors
------

.. list-table::
   :header-rows: 1

   * - Error
     - What you see
     - What the receiver does
   * - Elastic stage overflow
     - ``STATUS.ELASTIC_OVF``, ``CNT_OVF``
     - Restarts timing and frame acquisition from a block boundary. Blocks keep their order and tags.
   * - Singular bin
     - ``STATUS.SINGULAR``, ``CNT_SINGULAR`` counts the bins
     - Keeps the previous weights of that bin, or gives it zero weight when its fold partner is usable
   * - Loss of signal
     - ``STATUS.LOS``, ``CNT_LOS``, ``LIVE.LOS``, ``st_los``, ``LIVE.FREEZE``
     - Holds the timing and frame loops and freezes adaptation until the signal returns
   * - Clipping
     - ``STATUS.CLIP`` on the rising edge of the clip status, ``LIVE.CLIP``, ``st_clip``, ``CNT_CLIP_XI`` to ``CNT_CLIP_YQ``
     - Nothing, the samples are used as they are
   * - Frame loss
     - ``STATUS.FRAME_LOSS``, ``CNT_FRAME_LOSS``, ``LIVE.FRAME_LOCK`` low
     - Searches for the frame again. Frame lock is set at the first detection, and a lock that falls before its confirmation (no confirming training one frame later, a loss of signal, an elastic restart or a repeated timing preset) counts as a loss like a confirmed one. A datapath reset is not counted
   * - AXI error
     - SLVERR
     - Nothing changes, see the table below

.. list-table::
   :header-rows: 1

   * - Access
     - Response
   * - Address outside the map, or with bits 1:0 not 0
     - SLVERR, reads return 0, and a write has no effect
   * - Write to a read-only register
     - SLVERR
   * - ``CMD``, ``CD_DATA`` or ``W_DATA`` written with fewer than four strobes
     - SLVERR
   * - ``CMD`` with a ``COMMIT``, ``CD_SWAP`` or ``MIMO_SWAP`` of the same kind still pending
     - SLVERR, no bit of the write takes effect
   * - ``CMD`` with ``MIMO_SWAP`` while ``LIVE.UPD_FROZEN`` is 0
     - SLVERR, no bit of the write takes effect
   * - ``CD_DATA`` write while a CD swap is pending
     - SLVERR
   * - ``W_DATA`` write while ``LIVE.UPD_FROZEN`` is 0 or a weight swap is pending
     - SLVERR
   * - ``W_DATA`` write during a soft reset, whatever ``CTRL.DP_EN`` and the strobes are
     - Waits until the soft reset ends, then SLVERR, because the datapath reset clears ``LIVE.UPD_FROZEN``
   * - ``W_DATA`` write outside a soft reset while ``CTRL.DP_EN`` is 0
     - SLVERR at once
   * - ``W_DATA`` read while the datapath is in reset
     - SLVERR, reads 0, and ``W_ADDR`` does not step
   * - ``TAP_DATA`` read of the weights or the tracker while the datapath is in reset
     - SLVERR, reads 0, and ``TAP_ADDR`` does not step

Simultaneous requests
---------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Write of 1 to a ``STATUS`` bit and the event that sets it, in one cycle
     - The bit stays set
   * - ``CMD.CNT_CLEAR`` and an event of a counter, in one cycle
     - The counter reads the event's increment, for every ``CNT_*`` register
   * - Write and read in the same cycle
     - The write goes first, and the read returns the written value
   * - ``CD_DATA`` read while a CD swap is pending
     - Returns the inactive bank at the time of the read
   * - ``W_DATA`` read and a weight swap
     - Returns the weight of either bank, the order is free
   * - ``TAP_DATA`` weight read and a weight swap
     - Returns the bank active in the cycle the read is taken, ``TAP_STAT.GEN`` names it, and ``TAP_STAT.MET`` is set if the readout now spans two banks
   * - A monitor estimate and a commit of ``MODE.NOISE_OVR`` that reach the same block
     - Both apply to that block
   * - A command and a weight swap requested by the adaptation, in one cycle
     - Both get the command's tag, and two weight swaps are one swap
   * - ``CTRL.SOFT_RST`` written as 1 during a soft reset
     - The soft reset runs 64 cycles from the new write
   * - ``CTRL.DP_EN`` written as 0 during a soft reset
     - The datapath stays in reset until ``DP_EN`` is 1 and the soft reset has ended
   * - A commit or swap pending when the datapath reset starts
     - It is cancelled, and the CD bank does not change

Registers
---------

The map below is generated together with ``rtl/rk_regs.vh`` and ``sw/rk_regs.h``. ``SOFT_RST_CYCLES`` is 64.

.. include:: registers.inc
