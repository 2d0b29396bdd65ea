Frame search and frequency estimation (rk_sync)
===============================================

rk_sync watches the tracker output of rk_mimo, finds the training sequence of every frame by differential correlation, keeps frame lock and measures the carrier frequency offset. It drives the frame position used by rk_cpr, rk_upd and rk_demap and the frequency word used by rk_cpr and rk_upd. It never changes the symbol stream.

Symbols are numbered in stream order. Symbol ``i`` of the block with tag ``t`` sits at position ``120 t + i`` of the stream, and beat ``b`` of the block carries ``i = b*SY`` to ``(b+1)*SY - 1``. Every rule below is stated on this numbering, so the results do not depend on the build. All rounding is round half up (add half an LSB, shift arithmetically), and ``sat(v, W)`` clamps to a signed ``W``-bit word.

Differential products
---------------------

You should expect the input near the nominal level, with QPSK training at ±572 per dimension. Each input symbol ``s`` of both outputs (X and Y) is first reduced to a 4-bit signed value per dimension:

``a = sat(round(s / 2^7), 4)`` (range −8 to 7)

The differential product of position ``m`` multiplies by the conjugate of the previous position:

``p_re = a_re[m] a_re[m-1] + a_im[m] a_im[m-1]``

``p_im = a_im[m] a_re[m-1] - a_re[m] a_im[m-1]``

and is reduced to 4 bits signed per dimension:

``q = sat(round(p / 2^3), 4)``

The previous position of the first symbol of a beat is the last symbol of the previous beat. After reset the quantized symbol before the first one is taken as 0, and every ``q`` before the first symbol is taken as 0.

Correlation
-----------

Let ``T_X[n]`` and ``T_Y[n]`` (``n`` = 0 to 239) be the training symbols of ``rtl/rk_frame_tab.vh`` as ±1 per dimension. The differential training symbol ``D[n] = T[n] conj(T[n-1]) / 2`` for ``n`` = 1 to 239 is one of 1, j, −1, −j. For every stream position ``e`` the correlation of output ``o`` (X or Y) against sequence ``k`` (X or Y) is

``C_ok(e) = sum over n = 1..239 of q_o[e - 239 + n] conj(D_k[n])``

so ``e`` is the position of the last training symbol when the training starts at ``e - 239``. Multiplying by ``conj(D)`` is exact (a swap and negation), and every sum is exact in 12 bits signed per dimension. The four correlations are XX, YY (matched) and XY, YX (crossed). The detection metric uses the L1 magnitude ``M_ok = |C_ok_re| + |C_ok_im|``.

The sums are exact, so the order of the additions does not change any result. The RTL uses this to share work between end positions and between the two sequences of one output. For every position ``m`` of output ``o`` it forms the 16 triple sums

``S_o(m; d1, d2) = q_o[m] + j^-d1 q_o[m+1] + j^-d2 q_o[m+2]``

once, when ``q_o[m+2]`` arrives, and keeps them for 234 positions. With ``r[n]`` the code of ``D[n] = j^r[n]``, the correlation is the sum of 79 rotated triples and one closing pair:

``C_ok(e) = sum over g = 0..78 of j^-r[3g+1] S_o(e - 238 + 3g; r[3g+2] - r[3g+1], r[3g+3] - r[3g+1]) + conj(D_k[238]) q_o[e-1] + conj(D_k[239]) q_o[e]``

with the code differences taken modulo 4. A negated triple enters the adder tree inverted, and the count of inversions is added as one constant term. This needs about a third of the adders of 239 separate terms per end position and keeps the full-width build small enough to simulate.

Detection
---------

Position ``e`` is a detection when both of the following hold, with ``cfg_thresh`` unsigned:

* ``M_XX + M_YY >= cfg_thresh``
* ``M_XX + M_YY > M_XY + M_YX``

The second rule rejects exchanged polarizations. When output X carries the Y training, the crossed sum is the large one, so no detection is made and lock is never declared.

The first rule ties detection to the input level, because the reduction to 4 bits is coarse. Training at 0.78 of the nominal level or more reduces to ``a`` = ±4 or more and ``q`` = 4 or more, and the matched metric is near 1912 without noise. Below 0.78 of nominal it reduces to ``a`` = ±3 and ``q`` = 2, the metric falls near 956, and with the default ``cfg_thresh`` of 0x400 no frame is found even without noise. You must therefore keep the equalizer output within about 2 dB below its nominal level for frame search to work.

Every block gives one search result. When several positions of one block are detections, the one with the lowest symbol index ``i`` wins, and its peak ``P = C_XX(e) + C_YY(e)`` (complex, 13 bits per dimension) is kept with it. The block with tag ``t`` and winning index ``i`` places the training start at

* ``frame_sym = i + 1`` and ``frame_ref_tag = t - 2`` for ``i`` from 0 to 118
* ``frame_sym = 0`` and ``frame_ref_tag = t - 1`` for ``i`` = 119

Frame lock
----------

The lock state machine takes one search result per block in tag order. It keeps the expected tag ``x_tag`` and the expected index ``x_idx``. A result matches when it is a detection at index ``x_idx`` in the block with tag ``x_tag``.

.. csv-table::
   :header: State, Result, Action, Next state

   SEARCH, detection at index ``i`` in block ``t``, ``x_tag = t + 128`` and ``x_idx = i``, CONFIRM
   CONFIRM, match in block ``x_tag``, lock is declared (``frame_event``) and the coarse estimate starts, LOCK
   CONFIRM, other detection in block ``x_tag``, ``x_tag = t + 128`` and ``x_idx = i``, CONFIRM
   CONFIRM, no detection in block ``x_tag``, none, SEARCH
   LOCK, match in block ``x_tag``, ``frame_event``, miss count cleared and ``x_tag = x_tag + 128``, LOCK
   LOCK, no match in block ``x_tag``, ``frame_miss_event`` and the miss count is incremented, ``x_tag = x_tag + 128``, LOCK
   LOCK, miss count reaches ``cfg_miss_limit``, ``frame_loss_event``, SEARCH

Results of blocks other than ``x_tag`` are ignored in CONFIRM and LOCK. A limit of 0 behaves like 1. ``frame_loss_event`` also pulses when ``restart`` or ``hold`` drops an existing lock. ``restart`` returns the state machine to SEARCH, and ``hold`` keeps it there while it is high.

Frame position outputs
----------------------

A lock decision made on the block with tag ``t`` is applied at the block with tag ``t + 24``. ``frame_lock``, ``frame_sym`` and ``frame_ref_tag`` change in the clock edge at which rk_sync accepts beat 0 of that block. A unit that samples them with beat 0 of each block on the same stream therefore sees the new values from block ``t + 25`` on, in both builds. A loss decision is applied in the same way. ``restart`` and ``hold`` clear ``frame_lock`` at once, without waiting for a block.

``frame_event``, ``frame_miss_event`` and ``frame_loss_event`` pulse for one cycle when the decision is made. Their cycle depends on the build, only their count and order are fixed.

Coarse frequency
----------------

When lock is declared, the phase of the confirming peak ``P`` gives the phase advance per symbol. It is measured with the angle function below, giving ``A_c`` in 2^-18 cycles, and the coarse word is

``W_c = sat(32 A_c, 21)``

It is presented with ``freq_tag = t + 64``, where ``t`` is the tag of the confirming block.

Fine frequency
--------------

Once lock is applied, the reference symbol of each block is the symbol at ``frame_sym`` of frame block ``j = (t - frame_ref_tag) mod 128``. Its known value ``K[j]`` is training symbol 0 for ``j`` = 0, training symbol 120 for ``j`` = 1 and the pilot of frame block ``j`` otherwise, so the reference symbols of a frame are exactly 120 symbols apart. rk_sync uses the values of ``frame_lock``, ``frame_sym`` and ``frame_ref_tag`` that it drives when beat 0 of the block is accepted.

For both outputs, the reference symbol is stripped of its modulation and reduced:

``z = sat(round(s conj(K) / 2^4), 8)``, with ``K`` as ±1 per dimension

For ``j`` = 1 to 127, when the reference symbol of frame block ``j - 1`` was taken in the previous block, the product ``z[j] conj(z[j-1])`` of X and that of Y are added to the sum ``F`` (26 bits signed per dimension), which is cleared at ``j`` = 0. When frame block 127 ends with all 127 products in ``F``, the fine estimate starts. Its angle ``D`` (2^-18 cycles) is the phase advance over 120 symbols, modulo one cycle. With the word ``W`` presented last (the coarse word in the first frame), the number of whole cycles is taken from ``W``:

``k = floor((120 W - 32 D + 2^22) / 2^23)``

``T = 2^23 k + 32 D``

``W_f = sat(floor((T R + 2^27) / 2^28), 21)`` with ``R`` = 2236962, the rounded value of 2^28/120

``W_f`` is presented with ``freq_tag = t + 64``, where ``t`` is the tag of frame block 127. The fine estimate is unambiguous while ``W`` is within 1/240 cycle per symbol (267 MHz at 64 GBd) of the true offset, which the coarse estimate must meet.

Angle function
--------------

The angle of a vector ``(x, y)`` is computed by an 18-step vectoring CORDIC on 28-bit signed words. The inputs are sign-extended to 28 bits. When ``x < 0`` the vector is negated and the angle starts at −2^17 (half a cycle), otherwise at 0. Step ``i`` (0 to 17) then does:

* when ``y >= 0``: ``x' = x + (y >>> i)``, ``y' = y - (x >>> i)``, ``z' = z + ATAN[i]``
* otherwise: ``x' = x - (y >>> i)``, ``y' = y + (x >>> i)``, ``z' = z - ATAN[i]``

with ``ATAN[i] = round(2^18 atan(2^-i) / (2 pi))``. The angle is ``z`` wrapped to 18 bits signed. The table is generated by ``scripts/gen_sync_tab.py`` into ``rtl/rk_sync_tab.vh``, together with the differential training codes.

Ports
-----

The ports are listed in ``doc/units.rst``. The configuration inputs are not tagged and take effect at the next block.

Latency
-------

.. csv-table::
   :header: Path, Full width, Reduced width

   Last beat of a block to its search result, 15 cycles, 15 cycles
   Search result to lock decision and counter events, 1 cycle, 1 cycle
   Lock decision to frame outputs, block ``t + 24`` by tag, block ``t + 24`` by tag
   Lock decision to coarse ``freq_upd``, 21 cycles, 21 cycles
   Last beat of frame block 127 to fine ``freq_upd``, 60 cycles, 60 cycles

At full width the coarse word is presented 38 blocks after its block and the fine word 60 blocks after frame block 127, both before their effect point of 64 blocks.

Verification
------------

The unit test in ``dv/unit/sync`` drives symbol streams with 16QAM data, QPSK training and pilots, 200 kHz combined linewidth and AWGN at Es/N0 = 16 dB, with random gaps between beats. ``check.py`` derives the expected lock changes, counter events and word tags from the frame layout of the stimulus, checks every word against the true offset, and compares all of them with ``rk_model.sync``. You run a case with ``scripts/run_test.sh dv/unit/sync 16 4 [CASE]``.

.. csv-table::
   :header: Case, Frame start, Offset, What it covers

   ``lock`` (default), symbol 37, 1.5 GHz, lock after two frames, loss after three missed trainings, relock
   ``edge0``, symbol 0, −3.9 GHz, detection at index 119 and the range edge
   ``edge119``, symbol 119, +3.9 GHz, detection at index 118 and the range edge
   ``swap``, symbol 64, 0.8 GHz, X and Y trainings exchanged, no lock

The coarse word must lie within 2^23/240 (34952) of the true offset and every fine word within 1000 (7.6 MHz).

A lint of rk_sync alone at full width (``verilator --lint-only -Wall``) needs about 2.7 GB and 6 minutes, and at reduced width about 0.6 GB and 1 minute. The reduced-width simulator build of the unit test needs about 0.7 GB and 11 minutes on a loaded machine. At full width the Verilator step of the simulator build finishes in about 5 minutes at 2.2 GB, and the C++ compile that follows did not finish within 28 minutes on a loaded machine.

.. csv-table::
   :header: Case, Build, Result

   ``lock``, 16/4, pass (fine words within 98 of the true offset)
   ``edge0``, 16/4, pass
   ``edge119``, 16/4, pass
   ``swap``, 16/4, pass
   all, 160/1, not run (the simulator build was stopped during the C++ compile on the loaded shared machine)
