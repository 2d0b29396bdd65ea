Loss budget
===========

The loss budget splits the distance of the floating-point model (``dv/model/rk_float.py``, the algorithms of the RTL without rounding) from the closed form at BER 1e-2 into the stages of the chain and the impairments of the target conditions. You run it with ``make budget`` (outside CI), which calls ``dv/model/rk_budget.py`` on ``BUDGET_JOBS`` processes (3 unless you set it) and then compares the floating-point and bit-exact models on the BER cases that depart (below).

Method
------

Every row is read from three points, run at the reference Es/N0 (7.33 dB for DP-QPSK and 13.90 dB for DP-16QAM, where the closed form gives 1e-2) and 0.5 dB below and above it. The log of the BER is interpolated linearly in Es/N0 at the reference, and the penalty is the reference minus the Es/N0 at which the closed form gives that BER. Every point uses the channel seed (31), frame offset and registers of the ``ber_*`` cases of ``dv/top/gen.py`` (the settings for the impaired channel in ``doc/specification.rst``) and the CD table without the matched filter. The runs are longer than those cases, so the realizations differ from theirs.

Bit errors are counted on the payload from block 1024 (eight frames) to the end of the run, so the rows give the settled loss. The runs are long enough for 5,000 bit errors at the closed form, and every row of the chain has more because it lies above it. The last row counts from the first frame start.

The stage rows add one stage of the design at a time, and every stage that is not yet added is replaced by a genie.

.. csv-table::
   :header: Stage, Genie while the stage is bypassed

   Timing recovery and Farrow interpolator, "Interpolants at the known symbol times, by a 64-tap windowed sinc, and no timing loop"
   CD filter, "No dispersion in the channel, and a table with the taper only. The AWGN is added after the dispersion, so this is an exact inverse"
   Blind equalizer update, "Weights at identity and the spectra multiplied by the matched filter at the carrier offset over the taper, the output level set from the known Es/N0"
   Polarization tracker, "Rotation taken back on the spectra at the time of the block centre, tracker held at identity"
   Frame search and frequency words, Frequency word of the known offset from block 0
   Phase search, "Phase of the 16 symbols either side against the sent symbols, applied to the derotated input of the carrier recovery"
   Slip correction, "Quadrant of the 16 symbols either side against the sent symbols, applied to the corrected output"

The impairment rows run the design on a channel with one impairment of the target conditions and AWGN. The rows with the fine phases around the centre symbol's coarse winner run the whole design with that variant (``centre_fine`` in ``rk_float.Chain``).

Budget
------

The table gives the BER and the penalty at the reference Es/N0 of the floating-point model with the second-order tracker, its default. The first step of ``make budget`` was run as ``python3 dv/model/rk_budget.py --jobs 2 --modulations 16qam`` and then with ``--modulations qpsk``, so every row was rerun but the whole target was not run as one command.

.. csv-table::
   :header: Row, DP-QPSK BER, DP-QPSK penalty (dB), Step (dB), DP-16QAM BER, DP-16QAM penalty (dB), Step (dB)

   Closed form, 1.00e-2, 0.00, , 1.00e-2, 0.00,
   "AWGN on the sent symbols, simulated", 1.01e-2, 0.00, 0.00, 9.90e-3, -0.02, -0.02
   Every stage by its genie, 1.06e-2, 0.07, +0.07, 1.05e-2, 0.07, +0.09
   "With timing recovery and interpolator", 1.08e-2, 0.11, +0.04, 1.19e-2, 0.27, +0.20
   With the CD filter, 1.15e-2, 0.20, +0.09, 1.16e-2, 0.23, -0.04
   With the blind equalizer update, 1.48e-2, 0.58, +0.38, 1.73e-2, 0.92, +0.69
   With the polarization tracker, 1.45e-2, 0.55, -0.03, 1.76e-2, 0.95, +0.03
   With frame search and frequency words, 1.45e-2, 0.55, 0.00, 1.76e-2, 0.95, 0.00
   "With the phase search, quadrant by genie", 1.58e-2, 0.68, +0.13, 1.99e-2, 1.18, +0.23
   With slip correction (the design), 1.58e-2, 0.68, 0.00, 1.99e-2, 1.18, 0.00
   "Fine phases around the centre winner, quadrant by genie", 1.50e-2, 0.60, -0.08, 1.86e-2, 1.05, -0.13
   Fine phases around the centre winner, 1.50e-2, 0.60, -0.08, 1.86e-2, 1.05, -0.13
   "Design, AWGN only", 1.50e-2, 0.60, , 1.96e-2, 1.15,
   "Design, 80 samples of dispersion alone", 1.51e-2, 0.61, +0.01, 1.99e-2, 1.18, +0.03
   "Design, 200 kHz linewidth alone", 1.50e-2, 0.60, 0.00, 1.99e-2, 1.18, +0.03
   "Design, 2 GHz carrier offset alone", 1.53e-2, 0.63, +0.03, 1.97e-2, 1.16, +0.01
   "Design, 1 Mrad/s rotation alone", 1.54e-2, 0.64, +0.04, 1.94e-2, 1.13, -0.02
   "Design, all together", 1.58e-2, 0.68, +0.08, 1.99e-2, 1.18, +0.03
   "Design, counted from the first frame start", 1.66e-2, 0.77, +0.09, 2.04e-2, 1.22, +0.04

The steps of the stage rows are taken against the row above, those of the two variant rows against the phase search and the design rows, and those of the impairment rows against AWGN only. The last row is taken against the design row. Every point has more than 4,900 bit errors (the AWGN check about 5,000 and every other row more), so the counting error of a penalty is about 0.02 dB. Each point is one realization, and the stage rows share it, so their steps are more certain than their totals. On the static DP-QPSK point at 6.83 dB, three further seeds (41 to 43) gave settled BERs from 2.03e-2 to 2.31e-2 in the floating-point model with the first-order tracker (2.26e-2 on seed 31), a spread of about 0.2 dB. They were not rerun.

The DP-16QAM column took 29 minutes and the DP-QPSK column 27 minutes, each on two processes of a machine shared with other jobs, and the comparison of the two models took about 10 more minutes on one process.

Main causes
-----------

The blind equalizer update is the largest item in both modulations, 0.38 dB for DP-QPSK and 0.69 dB for DP-16QAM, measured with the rotation taken back. It makes up most of the loss of the design on AWGN alone (0.60 and 1.15 dB). Part of it is the convergence of the weights, which is not finished when the count starts. Over the long run of ``slip_16qam`` the BER of each frame falls from about 2.1e-2 after frame lock to 1.6e-2 to 1.7e-2 after 4,000 blocks (``doc/upd.rst``), and at the DP-16QAM BER point a CD table that holds the matched filter gives 1.59e-2 against 2.10e-2 (``doc/mimo.rst``).

The polarization tracker no longer costs anything that the budget can see. Its step is -0.03 dB for DP-QPSK and +0.03 dB for DP-16QAM, against +0.80 and +1.36 dB with the first-order tracker, and the 1 Mrad/s rotation alone adds 0.04 dB and -0.02 dB to the design on AWGN. The DP-16QAM design row therefore describes a steady loss (BER 1.99e-2 from block 1024), where the outputs mixed with the first-order tracker and the phase search and the slip correction failed (BER 0.21).

The phase search is the second item, 0.13 dB for DP-QPSK and 0.23 dB for DP-16QAM, and the slip correction adds nothing to it from block 1024. Its fine search around the centre symbol's coarse winner gains 0.08 dB for DP-QPSK and 0.13 dB for DP-16QAM over the search as built, in which every symbol of the fine window is turned by its own coarse winner. Timing recovery adds 0.04 dB for DP-QPSK and 0.20 dB for DP-16QAM. The CD filter adds 0.09 dB and -0.04 dB (within the spread), and dispersion, linewidth and carrier offset alone each add at most 0.03 dB to the design on AWGN. The frequency words add nothing that the phase genie can see, because the genie also removes a residual frequency, so their effect is counted with the phase search. The genie row itself lies 0.07 dB above the closed form, which covers the converter, the table taper and the noise of the phase genie.

Counting from the first frame start adds 0.09 dB for DP-QPSK and 0.04 dB for DP-16QAM. The first frames after frame lock carry quadrant errors (below), which the settled rows leave out.

The design lies 0.68 dB (DP-QPSK) and 1.18 dB (DP-16QAM) from the closed form, against the target of 1.0 dB, so DP-16QAM must lose 0.18 dB more. The fine phases around the centre winner give 0.13 dB of it, which is below 0.2 dB. The only item that offers more is the blind update, and a CD table with the matched filter removes much of its loss. The target conditions leave the filter out of the table, because at a 4 GHz offset a filter centred on zero frequency removes one band edge and the Godard sum of rk_tr then holds too little signal for the timing preset (``TARGET_CD_MATCHED`` in ``dv/top/gen.py``). A filter moved to the carrier offset keeps both band edges of the signal. ``make tracker-study`` runs the table of the plan times that filter from block 0 (``--offset-table`` of ``rk_tracker_study.py``). Counted from block 512 as the BER points count, the results are:

.. csv-table::
   :header: Case, Seed, Table of the plan, Matched filter at zero frequency, Matched filter at the carrier offset

   ``ber_qpsk_b``, 31, 1.53e-2 (0.63 dB), not counted from block 512, 1.21e-2 (0.27 dB)
   ``ber_16qam_b``, 31, 2.10e-2 (1.28 dB), 1.59e-2 (0.76 dB), 1.43e-2 (0.58 dB)
   ``ber_16qam_b``, 41, 2.10e-2 (1.28 dB), 1.63e-2 (0.81 dB), 1.42e-2 (0.57 dB)
   ``ber_16qam_static_b``, 31, 2.09e-2 (1.27 dB), not counted from block 512, 1.52e-2 (0.68 dB)

The moved filter gains 0.59 to 0.71 dB in DP-16QAM and 0.36 dB in DP-QPSK at these points, and it is the one change found that gains more than 0.2 dB in DP-16QAM. It changes only the values that the firmware writes into the CD table, once the carrier offset is known. It was not built. These runs load the moved table from block 0 with the true offset, and the timing preset at 4 GHz was not run with it. The next section swaps the table in after frame lock at the offset that the receiver measures. The decision-directed error does not recover the loss of the blind update at the register default step (``doc/upd.rst``).

Matched filter swapped in at the measured offset
------------------------------------------------

Firmware can learn the carrier offset from the receiver itself and then move the matched filter into the CD table while traffic runs. You start with the table of the plan (dispersion and taper only) and wait for frame lock. You then read ``FREQ.WORD`` (21 bits signed, 2^-23 cycles per symbol), compute the table of the plan times the root-raised-cosine spectrum centred on that offset, round it to 14 bits, write it into the bank that is not in use, and request ``CMD.CD_SWAP`` on a tag. The weights, the tracker and the timing loop run on through the swap without a reset.

``make offset-study`` runs this procedure in the floating-point model (``dv/model/rk_offset_study.py``, outside CI). ``rk_float.Chain`` takes a ``firmware`` call after every block, which reads ``freq_register`` (the word rounded half up and saturated as the register holds it) and loads the new table with ``swap_cd``, and it applies the table at the block of the swap tag. The study swaps 16 blocks after the read. Each point is also run with the same read and no swap, on the same realization, and the table gives both. The read at block 400 takes the coarse word of the confirming detection, and the read 256 blocks after frame lock takes the fine word of the first whole frame under lock. Frame lock comes at block 359 in every run. The BER is counted from block 512, as ``make ber`` counts it, and from 128 blocks after the swap, which nearly coincide for a swap at block 416. The penalty against the closed form at the reference Es/N0 is given in parentheses. The tables below were taken from one run of ``make offset-study``, which took about 8 minutes on one process.

.. csv-table::
   :header: Case, Seed, Read, FREQ (true 262144), Swap block, "No swap, from block 512", "Swap, from block 512", "No swap, from the swap plus 128", "Swap, from the swap plus 128"

   ``ber_16qam_b``, 31, block 400, 261493, 416, 2.10e-2 (1.28 dB), 1.48e-2 (0.64 dB), 2.10e-2 (1.28 dB), 1.48e-2 (0.64 dB)
   ``ber_16qam_b``, 41, block 400, 261444, 416, 2.10e-2 (1.28 dB), 1.46e-2 (0.61 dB), 2.10e-2 (1.28 dB), 1.46e-2 (0.61 dB)
   ``ber_16qam_static_b``, 31, block 400, 262090, 416, 2.09e-2 (1.27 dB), 1.51e-2 (0.67 dB), 2.09e-2 (1.27 dB), 1.51e-2 (0.67 dB)
   ``ber_16qam_static_b``, 41, block 400, 260543, 416, 2.07e-2 (1.26 dB), 1.44e-2 (0.59 dB), 2.07e-2 (1.26 dB), 1.44e-2 (0.59 dB)
   ``ber_qpsk_b``, 31, block 400, 257423, 416, 1.53e-2 (0.63 dB), 1.19e-2 (0.25 dB), 1.53e-2 (0.63 dB), 1.19e-2 (0.25 dB)
   ``ber_16qam_b``, 31, lock plus 256, 262062, 631, 2.10e-2 (1.28 dB), 1.66e-2 (0.84 dB), 2.03e-2 (1.22 dB), 1.49e-2 (0.65 dB)
   ``ber_16qam_static_b``, 31, lock plus 256, 262103, 631, 2.09e-2 (1.27 dB), 1.66e-2 (0.84 dB), 2.02e-2 (1.21 dB), 1.50e-2 (0.65 dB)
   ``ber_qpsk_b``, 31, lock plus 256, 262179, 631, 1.53e-2 (0.63 dB), 1.22e-2 (0.29 dB), 1.53e-2 (0.63 dB), 1.19e-2 (0.24 dB)

A swap at block 416 gains 0.60 to 0.67 dB in DP-16QAM and 0.38 dB in DP-QPSK from block 512, and it lies within 0.06 dB of the table that holds the moved filter from block 0 (above). The coarse word lies up to 4721 (36 MHz) from the true offset in DP-QPSK and up to 1601 (12 MHz) in DP-16QAM, and the fine word within 82. The filter therefore does not need to wait for the fine word. A swap at block 631 gains 0.56 to 0.57 dB in DP-16QAM and 0.39 dB in DP-QPSK from 128 blocks after it, but the blocks before it count at the loss of the plan's table.

No run lost frame lock or equalizer lock between the later of frame lock and 64 blocks before the swap and the end of the run. The table below gives the decision error power of the corrected symbols over the symbol energy. It shows no transient at the swap. With the swap it lies 0.1 to 0.25 dB lower than without it in the first 64 blocks after the swap and 0.28 to 0.40 dB lower in the next 64.

.. csv-table::
   :header: Case, Seed, Read, 64 blocks before, "64 after, no swap", "64 after, swap", "64 to 127 after, no swap", "64 to 127 after, swap"

   ``ber_16qam_b``, 31, block 400, -11.77 dB, -13.19 dB, -13.43 dB, -13.42 dB, -13.82 dB
   ``ber_16qam_b``, 41, block 400, -11.82 dB, -13.17 dB, -13.37 dB, -13.54 dB, -13.93 dB
   ``ber_16qam_static_b``, 31, block 400, -11.83 dB, -13.24 dB, -13.45 dB, -13.45 dB, -13.85 dB
   ``ber_16qam_static_b``, 41, block 400, -11.88 dB, -13.27 dB, -13.46 dB, -13.51 dB, -13.88 dB
   ``ber_qpsk_b``, 31, block 400, -6.58 dB, -7.64 dB, -7.75 dB, -7.82 dB, -8.13 dB
   ``ber_16qam_b``, 31, lock plus 256, -13.44 dB, -13.58 dB, -13.79 dB, -13.49 dB, -13.87 dB
   ``ber_16qam_static_b``, 31, lock plus 256, -13.49 dB, -13.58 dB, -13.81 dB, -13.54 dB, -13.87 dB
   ``ber_qpsk_b``, 31, lock plus 256, -7.87 dB, -7.84 dB, -7.97 dB, -7.92 dB, -8.20 dB

The range edges were run on the DP-QPSK channel of ``freq_edge_p`` and ``freq_edge_m`` (seed 4, 7.33 dB, the settings of the impaired channel) at 0 and ±4 GHz, lengthened to 1536 blocks, with the read 64 blocks after frame lock and the swap at block 439. The H path is not modelled in ``rk_float``, so these runs adapt blindly, unlike the top-level cases.

.. csv-table::
   :header: Offset, FREQ, "No swap, from block 512", "Swap, from block 512", "No swap, from the swap plus 128", "Swap, from the swap plus 128"

   0, -2146, 1.57e-2 (0.68 dB), 1.20e-2 (0.26 dB), 1.57e-2 (0.67 dB), 1.20e-2 (0.26 dB)
   +4 GHz, 524093, 1.72e-2 (0.82 dB), 1.29e-2 (0.37 dB), 1.71e-2 (0.81 dB), 1.28e-2 (0.36 dB)
   -4 GHz, -523492, 2.31e-2 (1.34 dB), 1.68e-2 (0.79 dB), 2.29e-2 (1.32 dB), 1.66e-2 (0.76 dB)

The swap does no harm at the edges. Frame and equalizer lock hold from frame lock to the end of every run, and the gain from block 512 is 0.42 to 0.55 dB. The -4 GHz channel lies 0.4 to 0.5 dB above the +4 GHz channel with either table. The swap does not explain that difference, and it was not studied further.

The procedure is now part of the configuration under the target conditions (``doc/specification.rst``), and every BER point of ``make ber`` runs it. The testbench reads ``FREQ`` over AXI once ``LIVE.FRAME_LOCK`` is set, fails when the word differs from the one that ``dv/top/gen.py`` took from the bit-exact model, writes the moved table into the inactive bank and requests ``CMD.CD_SWAP``. The bit-exact model is run with the same table on the tag that the hardware gave, and the floating-point model of ``dv/top/ber.py`` reads its own word at its first block with frame lock and swaps on the same tag. In the reduced build the read of ``ber_16qam_b`` comes at block 331, and the 256 writes, made without AXI delays, end at block 436 (about 4.1 cycles per write). The tag of the ``CMD`` write lies 41 blocks ahead of the LLR output, so the swap lands at block 477. That is 61 blocks later than in the study and 35 blocks before the BER count starts. With one cycle of random delay per AXI channel the writes took 5.4 cycles each and the swap landed at block 510. At full width a block lasts one clock cycle, so the write takes thousands of blocks and the swap comes later still.

.. csv-table::
   :header: Case, "Hardware without the swap, ``make ber``", "Hardware with the swap at block 477", "Float model with the swap at block 477"

   ``ber_16qam_b``, 2.19e-2 (1.37 dB), "1.555e-2 (0.72 dB), 9,327 errors", "1.503e-2 (0.66 dB), 9,017 errors"
   ``ber_16qam_static_b``, not taken, "1.509e-2 (0.67 dB), 9,050 errors", "1.524e-2 (0.69 dB), 9,143 errors"
   ``ber_qpsk_b``, not taken, "1.235e-2 (0.30 dB), 6,665 errors", "1.191e-2 (0.25 dB), 6,427 errors"

Each point with the swap was run alone in the reduced build (``scripts/run_test.sh dv/top 16 4 CASE``), with every LLR block equal to the bit-exact model (1,152 blocks in DP-16QAM, 1,664 in DP-QPSK). The floating-point figures are ``float_ber`` of ``dv/top/check.py`` on the ADC codes of those runs, counted from block 512 to the end of the run as ``dv/top/ber.py`` counts them. ``make ber`` with the swap in every point puts the crossings at BER 1e-2 at 0.32 dB (DP-QPSK) and 0.67 dB (DP-16QAM) from theory, within 0.05 and 0.03 dB of the floating-point model, against 0.78 and 1.26 dB without the swap (README results).

If the carrier offset moves after the swap (for example after a loss of signal and a relock to another laser), the moved filter removes a band edge as the filter at zero frequency does, and the timing preset of the reacquisition can fail. Firmware should therefore load the plan's table again before a reacquisition. That case was not run.

Departures from the bit-exact model
-----------------------------------

``make budget`` runs both models on the ADC codes of three ``ber_*`` cases (``--departures`` of ``rk_budget.py``) and prints the BER from the first frame start, the BER from block 1024, the blocks with slips and the BER of each output per 64 blocks. The table gives the figures with the second-order tracker (``python3 dv/model/rk_budget.py --departures ber_16qam_static_b ber_qpsk_static_a ber_qpsk_a``, the second step of ``make budget``).

.. csv-table::
   :header: Case, "Float, from the first frame start", "Bit-exact, from the first frame start", "Float, from block 1024", "Bit-exact, from block 1024"

   ``ber_16qam_static_b`` (13.9 dB), 2.10e-2, 2.08e-2, 1.95e-2, 2.05e-2
   ``ber_qpsk_static_a`` (6.83 dB), 5.78e-2, 4.23e-2, 2.29e-2, 2.27e-2
   ``ber_qpsk_a`` (6.83 dB), 8.18e-2, 4.19e-2, 2.49e-2, 2.38e-2

All three cases reach frame lock at block 359 in both models, and the models depart only in the first frames after it. In ``ber_16qam_static_b`` every 64-block stretch of the two models agrees within 0.002 from block 448 on, and both take the slip decisions of blocks 371 to 403. In the two DP-QPSK cases both models take a slip decision about every 8 to 40 blocks from block 371 to about block 900, and the float model takes more of them (42 slip blocks against 27 in ``ber_qpsk_static_a``, and 54 against 30 in ``ber_qpsk_a``). The float BER of each output then lies up to 0.15 above the bit-exact one in blocks 448 to 895, and the two models come together as the blind update forms the matched filter. From block 1024 they agree within 0.006 per 64 blocks, and from block 1088 within 0.002. At this Es/N0 the phase search slips faster than the slip correction can repair, because a correction is decided at most once per 40 blocks (8 blocks of pilots and the 32 blocks until it takes effect).

From block 1024 the bit-exact BER lies between 5 % below and 5 % above the float BER (2.05e-2 against 1.95e-2 in ``ber_16qam_static_b``), which is the fixed-point loss and the spread of the slips. At the slope of these curves 5 % is about 0.1 dB. With the first-order tracker ``ber_qpsk_a`` failed in both models (float 0.449, bit-exact 0.183 from block 1024), with its outputs mixed from frame lock on. With the second-order tracker it settles like the static case. The comparison on seeds 41 to 43, in which the two models agreed within 0.014 from the first frame start, was run with the first-order tracker and has not been repeated.
