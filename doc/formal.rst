Formal proofs
=============

A few properties of the design depend on rare orderings of events that a simulation reaches only by chance: a timing stuff in the cycle of a write, a swap tag that meets a block boundary, a read of a delay line slot that was just written over. These properties are proved with SymbiYosys on the smallest module that carries each of them, inside a small harness in ``dv/formal``. Each property also stands as a concurrent assertion in the bound checker of its unit (``dv/checkers``), so the unit and top-level tests check it on real traffic.

Running the proofs
------------------

``make formal`` runs every ``.sby`` file of ``dv/formal`` through ``scripts/formal.sh``, ``JOBS`` proofs at a time, and writes the work folders and logs to ``$BUILD/formal``. Each proof adds one line ``PASS formal.NAME`` or ``FAIL formal.NAME`` to ``$BUILD/results.txt``, and the target ends with a count:

.. code-block:: text

   == formal: 9 properties, 8 proved, 1 bounded to depth 36, 0 failed

A failed, undecided or timed-out proof, a tool error and a missing tool all fail the target. A bounded proof passes only to its stated depth, and the count line gives that depth. ``FORMAL_TIMEOUT`` (600 s by default) limits each proof.

The harness is read with ``read_slang``. Yosys takes immediate assertions and a clocked ``assert property`` of one expression, so the harness keeps the previous values it needs in its own registers instead of using ``$past``, ``|->`` or ``##1``. The harness looks into the module through hierarchical names. A submodule that does not bear on the property is read as a black box and its outputs are cut to free values (``--blackboxed-module`` and ``cutpoint -blackbox``), which can only add behaviour. Every harness starts in reset. Where a proof watches one address of a memory, the address is an uninitialized register that holds its value, so the solver may pick any address.

Properties
----------

.. csv-table::
   :header: Label, Property, Module, Parameters, Engine, Depth, Result

   ``formal.tr_accounting``, "Every sample written to the elastic store is read once, with its stuff or slip, dropped by a flagged overflow or still unread. The backlog never exceeds the store, the read position is the backlog behind the write position, and an overflow is flagged on the first beat of the next block. The reduced build never overflows.", rk_tr (rk_tr_ted and rk_tr_farrow cut), "``LANE_SAMPLES`` 16, ``BLOCK_BEATS`` 4", abc pdr, unbounded, proved
   ``formal.cdc_swap``, "The CD bank of every block is the bank of the block before it, changed exactly at the block whose tag equals ``cd_swap_tag`` while ``cd_swap_pend`` is high. The first block after reset takes ``cd_bank_sel``. Outside a swap in flight the bank in use equals ``cd_bank_sel``, so the bank that rk_ctl loads is never in use. ``cd_swap_done`` follows exactly the swapped blocks.", rk_cdc (rk_fft and rk_cmul cut), "16, 4", abc pdr, unbounded, proved
   ``formal.mimo_swap``, "A weight swap is taken only at beat 0 of the block of its tag. The active weights take the shadow weights at a swap and hold otherwise, so they are constant through the beats of a block, and the identity override ends only at a swap.", "rk_mimo with rk_mimo_bank (rk_mimo_bfly, rk_fft, rk_mimo_rebeat and rk_mimo_trk cut)", "16, 4, active words 0, 517 and 1,023", abc pdr, unbounded, proved
   ``formal.ctl_axil``, "The ready outputs are low in reset and high in the first cycle after it. Every accepted write address, write data and read address is held, answered in this cycle or answered once, so every access gets exactly one response. Responses hold until taken. A write goes before a read in the same cycle, takes effect in the cycle before its ``bvalid`` and returns the response of the register map. A read is answered three cycles after it reaches the register map.", rk_ctl_axil, none, abc pdr, unbounded, proved
   ``formal.sync_line``, "A replayed beat that is not flagged stale carries the tag, beat and entries that were last written for it.", rk_sync_line, "``SY`` 1, ``BLOCK_BEATS`` 1", abc pdr, unbounded, proved
   ``formal.cpr_line``, "Every beat leaves the slip delay line as the beat of the same place ``DELAY_BLOCKS`` blocks later enters it.", rk_cpr_line, "``SY`` 1, ``BLOCK_BEATS`` 4, ``DELAY_BLOCKS`` 3", abc pdr, unbounded, proved
   ``formal.upd_ring``, "A hit of the H ring reads a word that was last written for the wanted tag. Any other read is a miss.", rk_upd_ring, "``BLOCK_BEATS`` 4", abc pdr, unbounded, proved
   ``formal.cpr_unwrap``, "Neighbouring symbols of the unwrapped phase differ by at most 64 (45 degrees), within a beat and from the last symbol of the previous beat, except at a beat that takes a slip offset. Such a beat follows an ``offset_set`` that was not yet applied.", rk_cpr_unwrap, "``SY`` 2", abc pdr, unbounded, proved
   ``formal.cpr_start_queue``, "At most 15 slip starts wait in the queue, and the oldest is applied when its block leaves the line.", rk_cpr_line_fix, "``SY`` 1, line of 28 blocks", abc bmc3, 36 cycles, bounded

Assumptions
-----------

Each assumption below is placed in the harness. Where it describes a neighbour of the module, the bound checker named with it asserts the same rule in simulation.

.. csv-table::
   :header: Proof, Assumption, Reason

   ``tr_accounting``, "The phase carry of the NCO is a free value other than -2.", "A step is below 2^21 and the step with the half-symbol added below 2^24 in magnitude, and the phase is below 2^24, so the sum lies between -2^24 and 2^25. Cutting the carry removes the loop and the result queue from the proof, which then holds for any sequence of stuffs and slips."
   ``cdc_swap``, "``cd_bank_sel`` changes only after a ``cd_swap_done`` that it has not yet followed, and no swap is taken before it has followed the last one.", "rk_ctl_tags flips its bank in the cycle after the pulse and drops ``cd_swap_pend`` in the same cycle. The rk_cdc testbench flips it some cycles later and keeps the swap pending until then (``bank_flip_after_pulse``, ``swap_after_flip`` in rk_cdc_chk)."
   ``mimo_swap``, "Input beats of a block come on consecutive cycles from beat 0 with one tag.", "rk_cdc_chk asserts this on the rk_cdc output, which feeds rk_mimo."
   ``mimo_swap``, "Three words of the active bank are watched.", "Every word is written and copied by the same generate loop, and watching all 1,024 words puts both banks (57,344 bits) into the proof."
   ``sync_line``, "A measurement request never meets a replay, and input beats stay below ``BLOCK_BEATS``.", "rk_sync_line_chk asserts ``one_replay`` in simulation."
   ``sync_line`` and ``upd_ring``, "Only words written since the reset are judged.", "The RAM behind rk_ram is not cleared by a reset (see Limits)."
   ``upd_ring``, "Input beats of a block come on consecutive cycles from beat 0 with one tag.", "rk_cdc_chk asserts this on the rk_cdc output."
   ``cpr_line``, "Beats enter in order and tags count blocks from the reset.", "rk_cpr_chk asserts the order of the blocks that leave rk_cpr (``beat_order``)."
   ``cpr_start_queue``, "Block ``k`` leaves the line as block ``k`` + 28 enters it.", "The line is a fixed delay of 28 blocks, which ``formal.cpr_line`` proves at a smaller depth."
   ``cpr_start_queue``, "At least two blocks enter between two starts.", "Decisions are at least a group apart, and a group holds at least two blocks (``cfg_slip_blocks_log2`` is clamped to 1 to 3)."
   ``cpr_start_queue``, "A start names a block that has entered the line and not yet left it, and it lies after every start that still waits.", "The search locates the start among the 16 blocks before the decided block and after the previous start, and the start is known within 25 blocks at full width (doc/cpr.rst)."

The harness of ``cpr_start_queue`` also asserts the facts behind the bound: the age of every waiting start, its spacing from the next one in blocks entered, and the fill of the line. The bounded proof checks them as well.

Assertions in the checkers
--------------------------

.. csv-table::
   :header: Proof, Checker, Assertions, Tests that run them

   ``tr_accounting``, rk_tr_chk, "``samples_accounted``, ``store_not_overrun``, ``read_behind_write``, ``overflow_owed``, ``overflow_flagged``, ``overflow_full_width_only``", "``tr`` unit tests in both builds, top level"
   ``cdc_swap``, rk_cdc_chk, "``bank_follows_tags``, ``bank_matches_select``, ``swap_done_on_tag``, ``bank_flip_after_pulse``, ``swap_after_flip``", "``cdc``, top level"
   ``mimo_swap``, "rk_mimo_chk, rk_mimo_bank_chk", "``a_swap_on_tag``, ``a_override_held``, ``a_active_on_swap`` (every word)", "``mimo``, top level"
   ``ctl_axil``, rk_ctl_axil_chk in rk_ctl_chk.sv, "``a_ready_after_reset``, ``a_write_address_held``, ``a_write_data_held``, ``a_read_held``, ``a_write_first``, ``a_write_response``, ``a_write_response_code``, ``a_read_response``", "``ctl`` in both builds, top level"
   ``sync_line``, rk_sync_line_chk, ``replay_of_tag``, "``sync``, top level"
   ``cpr_line``, rk_cpr_line_chk in rk_cpr_chk.sv, ``a_line_delay``, "``cpr``, top level"
   ``upd_ring``, rk_upd_ring_chk in rk_upd_chk.sv, ``a_hit_of_tag``, "top level (``hest_acq``), because the ``upd`` unit test does not run the H path"
   ``cpr_unwrap``, rk_cpr_chk, "``unwrap_steady_x``, ``unwrap_steady_y``, ``jump_counted_x``, ``jump_counted_y``", "``cpr``, top level"
   ``cpr_start_queue``, rk_cpr_line_fix_chk, "``queue_depth``, ``queue_overflow``", "``cpr``, top level"

Limits
------

The proofs hold for the parameters in the table. rk_tr was also tried at ``LANE_SAMPLES`` = 160, where the overflow path is live, and pdr did not decide it within 20 minutes, so the full-width elastic stage is covered by the ``tr`` unit tests at 160 (``overflow``, ``long0``, ``long400``) and not by a proof. rk_sync_line with ``BLOCK_BEATS`` = 4 was proved once in 146 CPU-seconds and is left out of ``make formal`` to keep it short. The slip start queue was not decided by pdr or by k-induction, so its proof is bounded.

The RAM behind rk_ram keeps its words through a datapath reset, and tags restart at 0. A word written before the reset with the tag that a replay of rk_sync_line or a read of the H ring asks for after the reset returns as a hit. Both proofs and their assertions judge only words written since the reset, and no test makes a request that reaches back past a reset.

Note that a cut submodule makes a proof stronger, not weaker, for the properties above, but a property of the cut submodule itself is not proved.
