Loss budget
===========

The loss budget splits the distance of the floating-point model (``dv/model/rk_float.py``, the algorithms of the RTL without rounding) from the closed form at BER 1e-2 into the stages of the chain and the impairments of the target conditions. You run it with ``make budget`` (outside CI), which calls ``dv/model/rk_budget.py`` on three processes and then compares the floating-point and bit-exact models on the BER cases that depart (below).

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

The table gives the BER and the penalty at the reference Es/N0, as ``python3 dv/model/rk_budget.py --jobs 3``, the first step of ``make budget``, measured them on this model (the impairment rows again with ``--only impairment``, with the same figures). The whole target was not run as one command.

.. csv-table::
   :header: Row, DP-QPSK BER, DP-QPSK penalty (dB), Step (dB), DP-16QAM BER, DP-16QAM penalty (dB), Step (dB)

   Closed form, 1.00e-2, 0.00, , 1.00e-2, 0.00,
   "AWGN on the sent symbols, simulated", 1.01e-2, 0.00, 0.00, 9.90e-3, -0.02, -0.02
   Every stage by its genie, 1.06e-2, 0.07, +0.07, 1.05e-2, 0.07, +0.09
   "With timing recovery and interpolator", 1.08e-2, 0.11, +0.04, 1.19e-2, 0.27, +0.20
   With the CD filter, 1.15e-2, 0.20, +0.09, 1.16e-2, 0.23, -0.04
   With the blind equalizer update, 1.48e-2, 0.58, +0.38, 1.73e-2, 0.92, +0.69
   With the polarization tracker, 2.36e-2, 1.38, +0.80, 3.32e-2, 2.28, +1.36
   With frame search and frequency words, 2.36e-2, 1.38, 0.00, 3.32e-2, 2.28, 0.00
   "With the phase search, quadrant by genie", 2.58e-2, 1.54, +0.16, 5.29e-2, 3.55, +1.27
   With slip correction (the design), 2.58e-2, 1.54, 0.00, 2.08e-1, 10.74, +7.19
   "Fine phases around the centre winner, quadrant by genie", 2.46e-2, 1.46, -0.08, 5.16e-2, 3.47, -0.08
   Fine phases around the centre winner, 2.46e-2, 1.46, -0.08, 1.90e-1, 9.98, -0.76
   "Design, AWGN only", 1.50e-2, 0.60, , 1.93e-2, 1.12,
   "Design, 80 samples of dispersion alone", 1.52e-2, 0.62, +0.02, 1.99e-2, 1.18, +0.06
   "Design, 200 kHz linewidth alone", 1.50e-2, 0.60, 0.00, 1.95e-2, 1.14, +0.02
   "Design, 2 GHz carrier offset alone", 1.52e-2, 0.62, +0.02, 1.96e-2, 1.15, +0.03
   "Design, 1 Mrad/s rotation alone", 2.50e-2, 1.48, +0.88, 2.18e-1, 11.14, +10.02
   "Design, all together", 2.58e-2, 1.54, +0.94, 2.08e-1, 10.74, +9.62
   "Design, counted from the first frame start", 3.31e-2, 2.05, +0.51, 1.18e-1, 6.82, -3.92

A DP-16QAM BER above 0.1 marks a failure rather than a loss (below), and its penalty only records how far the curve lies. The steps of the stage rows are taken against the row above, those of the two variant rows against the phase search and the design rows, and those of the impairment rows against AWGN only. The last row is taken against the design row. Every point has more than 4,900 bit errors (the AWGN check about 5,000 and every other row more), so the counting error of a penalty is about 0.02 dB. Each point is one realization, and the stage rows share it, so their steps are more certain than their totals. On the static DP-QPSK point at 6.83 dB, three further seeds (41 to 43) gave settled BERs from 2.03e-2 to 2.31e-2 in the floating-point model (2.26e-2 on seed 31), a spread of about 0.2 dB.

The budget took 45 minutes on three processes of a machine shared with other jobs, and the comparison of the two models took about 10 more minutes on one process.

Main causes
-----------

The polarization tracker is the largest item in both modulations. At 1 Mrad/s it adds 0.80 dB for DP-QPSK and 1.36 dB for DP-16QAM. The design on AWGN alone, which holds the tracker at rest and the phase search, lies only 0.02 dB above the blind equalizer row for DP-QPSK (0.60 against 0.58 dB), so the tracker loss comes from following the rotation and not from the noise of its update at rest. In DP-16QAM the outputs also mix more and more as the run goes on. At 13.9 dB the BER with the phase genie rises from 0.021 in blocks 640 to 703 to 0.045 in blocks 1472 to 1535, and from block 1152 the phase search and the slip correction fail (BER 0.16 to 0.41 per output). The DP-16QAM rows from the tracker on therefore describe this failure rather than a steady loss, and the ``make ber`` point at 13.9 dB (1,152 blocks) ends before it.

The blind equalizer update is the second item, 0.38 dB for DP-QPSK and 0.69 dB for DP-16QAM, measured with the rotation taken back. It makes up most of the loss of the design on AWGN alone (0.60 and 1.12 dB).

The stages without adaptation cost little. Timing recovery adds 0.04 dB for DP-QPSK and 0.20 dB for DP-16QAM, the CD filter 0.09 dB and -0.04 dB (within the spread), and dispersion, linewidth and carrier offset alone each add at most 0.06 dB to the design on AWGN. The frequency words add nothing that the phase genie can see, because the genie also removes a residual frequency, so their effect is counted with the phase search. The phase search adds 0.16 dB for DP-QPSK. Its fine search around the centre symbol's coarse winner gains 0.08 dB in both modulations over the search as built, in which every symbol of the fine window is turned by its own coarse winner. The genie row itself lies 0.07 dB above the closed form, which covers the converter, the table taper and the noise of the phase genie.

Counting from the first frame start adds 0.51 dB for DP-QPSK. The first frames after frame lock carry quadrant errors (below), which the settled rows leave out.

For the 1.0 dB target, the stages without adaptation and the phase search take about 0.36 dB of DP-QPSK (0.07 + 0.04 + 0.09 + 0.16). The tracker under 1 Mrad/s and the blind update must then share the remaining 0.6 dB, against 1.18 dB today. The tracker must follow a steady rotation without a lag that grows at the lowest Es/N0 and must keep the 16QAM outputs apart over runs of several frames. The update error must remove most of the 0.4 to 0.7 dB that the blind error costs on a channel without rotation.

Departures from the bit-exact model
-----------------------------------

``make budget`` runs both models on the ADC codes of three ``ber_*`` cases (``--departures`` of ``rk_budget.py``) and prints the BER from the first frame start, the BER from block 1024, the blocks with slips and the BER of each output per 64 blocks.

.. csv-table::
   :header: Case, "Float, from the first frame start", "Bit-exact, from the first frame start", "Float, from block 1024", "Bit-exact, from block 1024"

   ``ber_16qam_static_b`` (13.9 dB), 2.92e-2, 2.06e-2, 1.96e-2, 2.02e-2
   ``ber_qpsk_static_a`` (6.83 dB), 0.141, 0.065, 2.26e-2, 2.25e-2
   ``ber_qpsk_a`` (6.83 dB), 0.437, 0.318, 0.449, 0.183

The two cases without rotation depart only in the first frames after frame lock (block 359, first frame start at block 460). In ``ber_16qam_static_b`` the float model takes a quadrant error on output X from the first frame start until its slip correction at block 515, which the bit-exact model does not take (BER 0.251 against 0.027 in blocks 448 to 511). From block 512 on, every 64-block stretch of the two models agrees within 0.002. In ``ber_qpsk_static_a`` both models take a slip decision about every 40 blocks from block 371 to about block 900 (24 slip blocks in the float model, 14 in the bit-exact one), and which stretches are hit differs. During these blocks the outputs are not mixed (each carries less than 0.1 of the other polarization), but the normalized correlation of each output with its polarization still rises from 0.69 at block 400 to 0.78 at block 1100 in the float model, while the blind update forms the matched filter. At this Es/N0 the phase search then slips faster than the slip correction, which decides at most once per 40 blocks (8 blocks of pilots and the 32 blocks until a correction takes effect), can repair. On seeds 41 to 43 of the same points the two models agree within 0.014 from the first frame start (float 2.11e-2, 2.27e-2 and 6.09e-2 against 2.21e-2, 2.36e-2 and 4.76e-2 for DP-QPSK, and 2.06e-2, 2.23e-2 and 2.10e-2 against 2.06e-2, 2.29e-2 and 2.24e-2 for DP-16QAM), and neither model has more slips than the other on average. The departures are therefore not a fault of the floating-point model. They come from the slips after lock, whose timing depends on small differences between the models. From block 1024 the bit-exact BER lies between 0.4 % below and 6 % above the float BER in all eight runs (2.02e-2 against 1.96e-2 in ``ber_16qam_static_b``), which is the fixed-point loss. At the slope of these curves 6 % is about 0.1 dB.

``ber_qpsk_a`` fails in both models, so its figure does not rest on the floating-point model. Its outputs are mixed from frame lock on, and the mixing grows steadily. In the float model output X carries 0.63 of X and 0.19 of Y at block 400, and 0.31 of X and 0.62 of Y at block 1264. The channel turns by 1.6 rad over these blocks, so the tracker at ``TRK_SHIFT`` 5 follows only part of the rotation at 6.83 dB. With mixed outputs the pilots never match their reference, and the slip correction fires at every chance (every 40 blocks) to the end of the run. The bit-exact model brings output X back from block 1088 (BER 0.05 to 0.07 per 64 blocks) and the float model does not, which is the departure of this case. Setting the frequency word to the true offset from block 0 leaves the float BER at 0.43, and limiting the blind error and its product to 14 bits as the RTL does leaves it at 0.43 from block 1024 as well. Neither the frequency words nor the missing limits are the cause, and the late recovery of one loop that has already failed was not traced further.
