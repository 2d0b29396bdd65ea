Front-end corrections (rk_ingest)
=================================

``rk_ingest`` takes the four ADC lanes (XI, XQ, YI, YQ) and hands corrected complex samples of both polarizations to rk_tr. Each lane is deskewed by an integer and a fractional delay, and its DC level is removed. Each polarization is then orthogonalized (Gram-Schmidt), and every lane is scaled toward the nominal RMS of 143. The unit also counts clipped codes and watches the signal power for loss of signal. The ports are listed in the unit interfaces page.

Samples and groups
------------------

The ADC input carries ``LANE_SAMPLES`` samples per lane in every cycle. It has no valid, so every cycle after the datapath reset carries new samples. Input sample ``n`` is the ``n``-th sample of a lane after the reset, counting from 0, and samples before sample 0 count as zero. Output sample ``n`` sits at the same position of the output stream, so a group is the same 160 sample positions at the input and at the output. Group ``g`` holds samples ``160*g`` to ``160*g + 159``. At full width a group is one beat. At reduced width it is ten beats.

Every ``cfg_*`` input is sampled with the first beat of a group and applies to that whole group, including the loop update made at its start. The deskew samples its settings as that beat enters and the loops one cycle later, so a commit can reach the deskew one group after the loop settings. At full width, where every beat starts a group, it always does.

Arithmetic
----------

In the formulas below ``R(v, s, W)`` rounds an exact integer ``v`` to ``W`` bits after a right shift by ``s``: it computes ``floor((v + 2^(s-1)) / 2^s)`` for ``s > 0`` and ``v`` for ``s = 0``, then saturates to ``-2^(W-1)`` to ``2^(W-1) - 1``. ``Rs(v, s)`` is the same rounding with no saturation. Every other operation is exact.

Deskew
^^^^^^

A lane with integer field ``i`` and fractional field ``f`` (0 to 15) is delayed by ``D = 8 + i`` whole samples and ``f/16`` of a sample. Values of ``i`` below -8 count as -8 and values above +8 count as +8, so ``D`` lies between 0 and 16. With ``a = x[n - D]`` and ``b = x[n - D - 1]`` the deskewed sample is

``s[n] = 16*a + f*(b - a)``

This is linear interpolation between neighbours, kept exact in units of 1/16 of an ADC code (12 bits signed). With all fields at zero, output sample ``n`` is input sample ``n - 8`` times 16.

Corrections
^^^^^^^^^^^

For one polarization let ``sI`` and ``sQ`` be the deskewed samples of its I and Q lanes. The corrections use the applied values of the group, ``dc`` per lane, ``rho`` per polarization and ``g`` per lane, whose formats follow in the next section.

.. csv-table::
   :header: Step, Formula, Word

   DC removal, "``dI = R(sI - dcI, 0, 13)`` and ``dQ = R(sQ - dcQ, 0, 13)``", 13 bits signed
   Orthogonalization, "``qQ = R(dQ*4096 - dI*rho, 12, 13)``", 13 bits signed
   Gain, "``yI = R(dI*gI, 12, 10)`` and ``yQ = R(qQ*gQ, 12, 10)``", 10 bits signed

``yI`` leaves on ``m_x_re`` (or ``m_y_re``) and ``yQ`` on ``m_x_im`` (or ``m_y_im``). The I lane passes the orthogonalization unchanged.

Correction loops
----------------

Each loop keeps a state per lane or per polarization. The state is updated once per group, at the start of the group, with the increment that was measured on the group 32 groups earlier. The effect point of the ingest loops is therefore 32 groups, in both builds. For group ``h`` the update is

``state[h] = state[h-1] + inc[h-32]``

where an increment of a group before group 0 is zero. The sum saturates to the state range. The applied value of group ``h`` is computed from ``state[h]``. The sums are measured on every group. While a correction is disabled (``cfg_dc_en``, ``cfg_iq_en`` or ``cfg_gain_en`` at 0 for group ``h``) its state is set to the reset value, which is also the bypass value, and ``inc[h-32]`` is dropped. When it is enabled again it starts from the reset value and adds the increments of the groups 32 back, whatever their own setting was.

In the table the sums run over the 160 samples of group ``h - 32``, and ``n`` is the loop step field (``cfg_dc_shift``, ``cfg_iq_shift`` or ``cfg_gain_shift``) sampled for group ``h``, the group that receives the update.

.. csv-table::
   :header: Loop, State, Reset value, Increment of a group, Applied value

   DC per lane, "21 bits signed, 2^-8 of the ``s`` LSB", 0, "``Rs(sum(d), n)``", "``dc = R(state, 8, 13)``"
   Orthogonalization per polarization, "22 bits signed, 20 fraction bits", 0, "``Rs(sum(yI*yQ), n)``", "``rho = R(state, 8, 14)``, 12 fraction bits"
   Gain per lane, "25 bits unsigned, 23 fraction bits", 2^21 (0.25), "``Rs(3271840 - sum(y*y), n)``", "``g = R(state, 11, 15)``, 12 fraction bits, 0 to 16383"

The DC sum is taken over the samples after the DC subtraction (``dI`` or ``dQ``). The orthogonalization and gain sums are taken over the output samples. The constant 3271840 is 160 times 143 squared. The gain state saturates to 0 and 2^25 - 1, and the applied gain is at most 16383 (just under 4). A bypassed gain is 1024, which maps one ADC code to four output LSBs.

The loop gains per group are roughly ``160 * 2^-(n+8)`` for DC, ``2^(21.6-n-20)`` for the orthogonalization and ``2^(24.6-n-23) * 0.25/g`` for the gain. With the reset steps (6, 8 and 8) all three stay below 2^-6 for ADC levels above about 9 codes RMS, which keeps them stable with the 32-group delay. Steps smaller than 4 can oscillate.

Clip counts
-----------

A sample counts as clipped when its ADC code is -128 or +127. The unit counts clipped samples per lane over each input group and presents the four counts on ``clip_count`` (lane XI in bits 7:0, then XQ, YI, YQ) with a one-cycle ``clip_valid`` pulse. The counts stay on ``clip_count`` until the next pulse.

The clip window is ``2^w`` groups, with ``w`` from ``cfg_clip_win_log2``. Windows tile the groups from group 0, and a window ends after group ``g`` when the low ``w`` bits of ``g`` are all ones. The window total is the sum of all four lane counts over the window. At the end of a window ``clip_status`` is set to 1 when the total is at least ``cfg_clip_thresh`` and to 0 otherwise. It holds that value until the end of the next window. ``w`` is sampled with every group, so if you change it the running total simply ends at the next group whose low bits match.

Loss of signal
--------------

The power of input group ``g`` is ``P = floor(sum(x*x) / 4096)``, where the sum runs over the 640 ADC codes of the group (all four lanes). ``P`` lies between 0 and 2560. Note that it is taken before any correction, so the gain loop cannot hide a loss.

While ``los_status`` is 0, a run counter counts consecutive groups with ``P < cfg_los_on``. While ``los_status`` is 1, it counts consecutive groups with ``P > cfg_los_off``. Any other group clears the counter. When the counter reaches ``max(cfg_los_blocks, 1)``, ``los_status`` toggles and the counter clears. ``los_event`` pulses for one cycle when ``los_status`` rises. Both outputs change in the same cycle as ``clip_valid`` for that group.

The datapath does not use ``los_status``, because its cycle differs between the builds. Every beat of output group ``h`` instead carries ``m_los``, the value of ``los_status`` decided on input group ``h - 2`` (0 for groups 0 and 1). At full width the decisions of groups up to ``h + 2`` are out when group ``h`` leaves, so the unit keeps the last eight decisions by group number and reads the one two groups back. rk_tr passes the flag on to the blocks (see the specification).

Output stream
-------------

``m_valid`` rises with the beat that carries output sample 0 and stays high until the next reset. ``m_group_first`` is asserted on the beat that carries the first sample of a group, which is every beat at full width and every tenth beat at reduced width.

Latency
-------

.. csv-table::
   :header: Path, Full width, Reduced width

   Input beat to output beat (cycles), 9, 9
   Last input beat of a group to ``clip_valid`` (cycles), 7, 7
   Loop effect point (groups), 32, 32

The sample delay through the deskew adds ``D`` samples on top of the cycle latency. The output beat that leaves 9 cycles after an input beat carries the same sample positions.

Verification
------------

The unit test in ``dv/unit/ingest`` drives ADC codes from ``gen.py`` and compares every output sample and every group report bit for bit with a reading of this page in ``ingest_ref.py``. ``gen.py`` also checks that reading bit for bit against ``rk_model.ingest`` before it writes the vectors. Run a case with ``scripts/run_test.sh dv/unit/ingest 16 4 CASE`` or ``... 160 1 CASE``.

.. csv-table::
   :header: Case, Stimulus, Extra checks

   ``deskew``, "Integer deskew -8, 0, +8 and +3 with fractions 0, 0, 15/16 and 9/16, corrections off", Closed-form linear interpolation on all four lanes
   ``loops``, "3000 groups with DC offsets, IQ skew of 10 and 5 degrees and unequal lane gains, all loops on", "Over the last 200 groups: mean below 3 LSB, RMS within 3 % of 143, IQ correlation below 0.01"
   ``clip``, "Normal level, a clipping burst, 40 groups of near silence, then normal level", "Clip counts and status, loss of signal raised and released, ``m_los`` of every group"

The bound checker ``dv/checkers/rk_ingest_chk.sv`` asserts that the output never pauses once valid, that groups are evenly spaced and that ``los_event`` and ``los_status`` change only with a group report. The testbench checks ``m_los`` of every output beat against the model's status two groups back in every case. The cfg inputs are held constant in every case, so changes of a setting in mid-run are not covered.
