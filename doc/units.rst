Unit interfaces
===============

Every unit of ``rk_rx`` is a Verilog-2005 module with the parameters ``LANE_SAMPLES`` and ``BLOCK_BEATS``. Its ports are given here, together with the signals that pass between units, and the page of rk_upd, rk_demap or rk_ctl adds the ports that only that unit uses. Each unit's page gives its numeric formats and pipeline.

Units and their modules
-----------------------

The units of ``rk_rx`` and the modules inside them are listed below in datapath order. A module named in parentheses is placed inside the module before it.

.. csv-table::
   :header: Unit, Modules

   "rk_rx", "the units below, and rk_tag_flags for the flag ring of the blocks"
   "rk_ingest", "rk_ingest_deskew, rk_ingest_pol (two), rk_ingest_loop, rk_tr_sum8"
   "rk_tr", "rk_tr_farrow (four per interpolant), rk_tr_ted (rk_tr_godard with rk_tr_sum8, rk_tr_norm, rk_tr_acq with rk_tr_norm, rk_tr_pi, rk_tr_report with rk_tr_norm)"
   "rk_cdc", "rk_fft (two), rk_cmul"
   "rk_fft", "rk_fft_outer (rk_fft_bfly4), rk_fft_core (rk_fft_bfly3, rk_fft_bfly4, rk_fft_twiddle), rk_fft_twiddle (rk_fft_cmul), with rk_fft_sat in the butterflies"
   "rk_mimo", "rk_mimo_bank, rk_mimo_bfly (rk_mimo_dot, rk_mimo_csa), rk_fft (two), rk_mimo_rebeat, rk_mimo_trk (rk_mimo_sym, rk_mimo_trk_grad, rk_mimo_trk_leak, rk_mimo_trk_rate with rk_mimo_trk_rows, rk_mimo_csa, rk_mimo_trk_preset with rk_ram, rk_recip, rk_mimo_trk_frame and rk_mimo_trk_turn)"
   "rk_upd", "rk_upd_intake (rk_upd_queue, rk_upd_err), rk_upd_transform (rk_upd_espec with rk_fft, two rk_upd_queue, rk_upd_grad, rk_upd_taps, rk_fft, rk_upd_gstore), rk_upd_write (rk_upd_queue), rk_fft, rk_upd_hest (rk_upd_ring with rk_upd_turn and rk_ram, rk_upd_hest_corr, rk_upd_hest_fit, rk_upd_hest_fwd, rk_upd_hest_comb, rk_upd_hest_advance with rk_ram, rk_sync_cordic)"
   "rk_cdiv", "rk_cdiv_engine (two, each with rk_recip)"
   "rk_sync", "rk_sync_search (three rk_sync_corr with rk_sync_corr_end and rk_sync_count), rk_sync_lock (rk_tag_flags), rk_sync_freq (rk_sync_line with rk_ram, rk_sync_peak (two), rk_sync_fine, rk_sync_cordic (three), rk_sync_word)"
   "rk_cpr", "rk_cpr_derotate, rk_cpr_history, rk_cpr_bps (two, with rk_cpr_rotate, rk_cpr_metric, rk_cpr_window_bank, rk_cpr_window and rk_cpr_argmin), rk_cpr_unwrap (two), rk_cpr_slip (two, with rk_cpr_slip_start), rk_cpr_line (rk_ram, two rk_cpr_line_fix), rk_rebeat"
   "rk_demap", "none"
   "rk_ctl", "rk_ctl_axil, rk_ctl_regs, rk_ctl_tags, rk_ctl_cfg, rk_ctl_tap, rk_ctl_mon (rk_ctl_mon_err, rk_ctl_mon_norm, rk_ctl_mon_scale and rk_recip, two of each), rk_ctl_cd_store, rk_ctl_status (rk_ctl_counter)"

The shared modules rk_mul, rk_cmul, rk_recip, rk_rsat, rk_delay and rk_delay_ctl are used throughout. ``rk_defs.vh`` holds the block sizes, word widths and loop effect points, and ``rk_regs.vh`` and the ``*_tab.vh`` tables are generated. ``rtl/rk_rx.f`` lists every file.

Conventions
-----------

The following symbols are used for widths. ``B`` is ``BLOCK_BEATS`` and ``L`` is ``LANE_SAMPLES``.

.. csv-table::
   :header: Symbol, Value, Meaning

   ``IP``, 160/B, Interpolants per polarization per beat
   ``BF``, 256/B, Forward-transform bins per polarization per beat
   ``BI``, 192/B, Inverse-transform points per polarization per beat
   ``SY``, 120/B, Symbols per polarization per beat
   ``SMP``, 10, ``RK_SMP_W``: rk_ingest output sample
   ``INT``, 12, ``RK_INT_W``: interpolant
   ``SPEC``, 14, ``RK_SPEC_W``: spectrum bin and transform word
   ``COEF``, 14, ``RK_COEF_W``: CD coefficient and equalizer weight (12 fraction bits)
   ``SYM``, 12, ``RK_SYM_W``: equalized symbol
   ``TAG``, 8, ``RK_TAG_W``: block tag

All widths are per real component. Real and imaginary parts travel on separate buses. A bus of ``N`` elements of ``W`` bits holds element ``i`` in bits ``[i*W +: W]``, all signed two's complement unless the table says otherwise.

Time-domain buses (samples, interpolants, symbols) are in time order, earliest in element 0. Beat ``b`` of a block carries indices ``b*N/B`` to ``(b+1)*N/B - 1`` of the block.

Frequency-domain buses carry bin ``k = i*B + b`` in element ``i`` of beat ``b``, where ``k`` is the natural transform index (0 to 255, or 0 to 191 for the inverse). Bin ``k`` is the frequency ``k`` for ``k < N/2`` and ``k - N`` otherwise. Bins ``k`` and ``k+192``, and every fold pair, travel in the same beat.

A block stream has no ready. It carries ``valid``, ``beat`` (0 to B-1) and ``tag``. The beats of one block are presented on consecutive cycles, beat 0 first, and the tag is the same on every beat. Tags count blocks modulo 256 from 0 after the datapath reset, are assigned by rk_tr and never change along the chain.

Every datapath unit takes ``rst_n`` from the datapath reset ``dp_rst_n`` that rk_ctl drives. It is low while the hardware reset is asserted, while ``CTRL.DP_EN`` is 0 and while the soft reset runs. rk_ctl alone takes the hardware reset.

A block-bound configuration value (``cfg_*`` marked *tagged*) is taken by a unit from rk_ctl's active copy when the block whose tag equals ``commit_tag`` reaches the unit's input while ``commit_pend`` is high. Until then the unit keeps its own applied copy. rk_demap reports ``commit_done`` when that block reaches it, which ends the commit. Values not marked *tagged* take effect at the unit's next block or sample group after the commit.

rk_ingest
---------

.. csv-table::
   :header: Port, Dir, Width, Meaning

   ``s_adc_xi``, in, L*8, Lane XI samples (also ``s_adc_xq``, ``s_adc_yi``, ``s_adc_yq``)
   ``cfg_deskew_int``, in, 20, Integer deskew per lane (XI XQ YI YQ from bit 0), 5 bits signed each
   ``cfg_deskew_frac``, in, 16, Fractional deskew per lane in 1/16 sample, 4 bits each
   ``cfg_dc_en`` ``cfg_iq_en`` ``cfg_gain_en``, in, 1, Correction enables
   ``cfg_dc_shift`` ``cfg_iq_shift`` ``cfg_gain_shift``, in, 4, Loop steps
   ``cfg_clip_thresh``, in, 16, Clip status threshold
   ``cfg_clip_win_log2``, in, 4, Clip window in groups
   ``cfg_los_on`` ``cfg_los_off``, in, 12, Loss-of-signal thresholds
   ``cfg_los_blocks``, in, 8, Loss-of-signal persistence in groups
   ``m_valid``, out, 1, Output samples valid
   ``m_group_first``, out, 1, First beat of a group of 160 samples
   ``m_los``, out, 1, Loss-of-signal flag of the group (status decided two groups earlier)
   ``m_x_re`` ``m_x_im`` ``m_y_re`` ``m_y_im``, out, L*SMP, Corrected complex samples
   ``clip_valid``, out, 1, ``clip_count`` holds the counts of the last group
   ``clip_count``, out, 32, Clipped samples per lane in the group, 8 bits each
   ``clip_status``, out, 1, Clip count over the window at or above the threshold
   ``los_status``, out, 1, Loss of signal
   ``los_event``, out, 1, Pulse when ``los_status`` rises

rk_tr
-----

.. csv-table::
   :header: Port, Dir, Width, Meaning

   ``s_valid`` ``s_group_first``, in, 1, From rk_ingest
   ``s_los``, in, 1, Loss-of-signal flag of the beat, from rk_ingest
   ``s_x_re`` ``s_x_im`` ``s_y_re`` ``s_y_im``, in, L*SMP, From rk_ingest
   ``cd_valid`` ``cd_beat`` ``cd_tag``, in, 1/2/TAG, CD spectrum stream from rk_cdc
   ``cd_x_re`` ``cd_x_im`` ``cd_y_re`` ``cd_y_im``, in, BF*SPEC, CD spectrum
   ``cfg_kp_wide`` ``cfg_ki_wide`` ``cfg_kp_narrow`` ``cfg_ki_narrow``, in, 4, Loop gains
   ``cfg_acq_log2``, in, 4, Acquisition average length
   ``cfg_gear_blocks``, in, 8, Blocks in the wide gear
   ``hold``, in, 1, Hold the loop on the CD block, taken with its beat 0 (the block's loss-of-signal flag)
   ``m_valid`` ``m_beat`` ``m_tag``, out, 1/2/TAG, Interpolant block stream
   ``m_los``, out, 1, Loss-of-signal flag of the block
   ``m_search``, out, 1, "Search flag of the block, set from the first block under a timing preset and cleared by a restart of acquisition"
   ``m_x_re`` ``m_x_im`` ``m_y_re`` ``m_y_im``, out, IP*INT, Interpolants
   ``stuff_event`` ``slip_event`` ``block_event`` ``ovf_event``, out, 1, Counter events
   ``restart``, out, 1, Pulse when acquisition restarts after an overflow
   ``repeat_event``, out, 1, Pulse when the loop repeats a preset that missed (``CNT_TR_REPEAT``)
   ``nco_step``, out, 32, NCO step offset for ``TR_NCO``
   ``phase_valid`` ``phase_tag`` ``phase``, out, 1/TAG/20, "Timing phase report of a CD block (``doc/tr.rst``), to rk_upd"

rk_cdc
------

.. csv-table::
   :header: Port, Dir, Width, Meaning

   ``s_valid`` ``s_beat`` ``s_tag``, in, 1/2/TAG, From rk_tr
   ``s_x_re`` ``s_x_im`` ``s_y_re`` ``s_y_im``, in, IP*INT, Interpolants
   ``cfg_fft_scale``, in, 8, Forward scaling (*tagged*)
   ``commit_pend`` ``commit_tag``, in, 1/TAG, Commit from rk_ctl
   ``cd_coef0_re`` ``cd_coef0_im`` ``cd_coef1_re`` ``cd_coef1_im``, in, 256*COEF, Both coefficient banks in natural bin order
   ``cd_bank_sel``, in, 1, Active bank
   ``cd_swap_pend`` ``cd_swap_tag``, in, 1/TAG, Pending swap
   ``cd_swap_done``, out, 1, Pulse when the block with the swap tag takes the other bank
   ``m_valid`` ``m_beat`` ``m_tag``, out, 1/2/TAG, CD spectrum stream
   ``m_x_re`` ``m_x_im`` ``m_y_re`` ``m_y_im``, out, BF*SPEC, CD spectrum

rk_mimo
-------

.. csv-table::
   :header: Port, Dir, Width, Meaning

   ``s_valid`` ``s_beat`` ``s_tag``, in, 1/2/TAG, From rk_cdc
   ``s_x_re`` ``s_x_im`` ``s_y_re`` ``s_y_im``, in, BF*SPEC, CD spectrum
   ``cfg_qam16``, in, 1, Modulation (*tagged*)
   ``cfg_fft_scale``, in, 8, Inverse scaling (*tagged*)
   ``cfg_trk_shift``, in, 4, Tracker step
   ``cfg_eq_lock_thresh``, in, 16, Equalizer lock threshold
   ``commit_pend`` ``commit_tag``, in, 1/TAG, Commit from rk_ctl
   ``freeze``, in, 1, Freeze the tracker
   ``exchange_valid`` ``exchange_tag``, in, 1/TAG, Row exchange of the tracker from rk_sync
   ``det_valid`` ``det_confirm`` ``det_tag``, in, 1/1/TAG, "Detection report from rk_sync, whose first detections capture the tracker matrix of the training block"
   ``det_frame_valid`` ``det_frame_tag`` ``det_frame``, in, 1/TAG/11, "Blind response of a first detection from rk_sync, which sets the frame of the preset"
   ``w_wr_valid`` ``w_wr_entry`` ``w_wr_beat``, in, 1/2/2, Wide shadow write from rk_upd
   ``w_wr_re`` ``w_wr_im``, in, BF*COEF, Shadow weights of one entry for the bins of one beat
   ``w_one_valid`` ``w_one_bin`` ``w_one_entry``, in, 1/8/2, Single shadow write from rk_ctl
   ``w_one_re`` ``w_one_im``, in, COEF, Single weight
   ``w_rd_entry`` ``w_rd_beat``, in, 2/2, Wide read of the active bank for rk_upd
   ``w_rd_re`` ``w_rd_im``, out, BF*COEF, Active weights one cycle later (identity while overridden)
   ``tap_rd_bin`` ``tap_rd_entry``, in, 8/2, Single read of the active bank for rk_ctl
   ``tap_rd_re`` ``tap_rd_im``, out, COEF, Active weight two cycles later
   ``swap_pend`` ``swap_tag``, in, 1/TAG, Pending weight swap from rk_ctl
   ``swap_train``, in, 1, "The pending swap carries training-derived weights, so the tracker is preset or set to identity at the swap tag (``swap_train`` of rk_upd, held in rk_rx until ``swap_done``)"
   ``swap_done``, out, 1, Pulse when the block with the swap tag enters the butterfly
   ``t_valid`` ``t_beat`` ``t_tag``, out, 1/2/TAG, Tracker input stream
   ``t_x_re`` ``t_x_im`` ``t_y_re`` ``t_y_im``, out, SY*SYM, Tracker input symbols
   ``m_valid`` ``m_beat`` ``m_tag``, out, 1/2/TAG, Symbol stream
   ``m_x_re`` ``m_x_im`` ``m_y_re`` ``m_y_im``, out, SY*SYM, Tracker output symbols
   ``m_trk_re`` ``m_trk_im``, out, 4*COEF, Tracker matrix applied to the block (xx xy yx yy)
   ``eq_lock``, out, 1, Equalizer lock
   ``eq_lock_valid`` ``eq_lock_tag``, out, 1/TAG, "Pulse in the first cycle in which ``eq_lock`` shows its value after a block, with the tag of that block"

rk_upd
------

.. csv-table::
   :header: Port, Dir, Width, Meaning

   ``cd_valid`` ``cd_beat`` ``cd_tag``, in, 1/2/TAG, CD spectrum stream from rk_cdc
   ``cd_x_re`` ``cd_x_im`` ``cd_y_re`` ``cd_y_im``, in, BF*SPEC, CD spectrum
   ``t_*``, in, , Tracker input stream from rk_mimo
   ``y_valid`` ``y_beat`` ``y_tag``, in, 1/2/TAG, Tracker output stream from rk_mimo
   ``y_x_re`` ``y_x_im`` ``y_y_re`` ``y_y_im``, in, SY*SYM, Tracker output symbols
   ``y_trk_re`` ``y_trk_im``, in, 4*COEF, Tracker matrix of the block
   ``p_valid`` ``p_beat`` ``p_tag``, in, 1/2/TAG, Phase and decision stream from rk_cpr
   ``p_phase_x`` ``p_phase_y``, in, SY*16, Carrier phase per symbol
   ``p_dec_x`` ``p_dec_y``, in, SY*4, Decisions per symbol
   ``freq_word``, in, 21, Frequency word from rk_sync
   ``frame_lock`` ``frame_sym`` ``frame_ref_tag``, in, 1/7/TAG, Frame values of the ``p_*`` block (``m_frame_*`` of rk_cpr)
   ``cfg_qam16``, in, 1, "Modulation of the block on ``cd_*`` (``upd_qam16`` of rk_ctl)"
   ``cfg_mu_shift``, in, 4, "Step size of the block on ``cd_*`` (``upd_mu_shift`` of rk_ctl)"
   ``cfg_err_mode``, in, 3, "Error mode of the block on ``cd_*`` (``upd_err_mode`` of rk_ctl)"
   ``freeze``, in, 1, Freeze adaptation
   ``mimo_lock_valid`` ``mimo_lock_tag`` ``mimo_lock``, in, 1/TAG/1, "Equalizer lock after each block from rk_mimo (``eq_lock_valid``, ``eq_lock_tag``, ``eq_lock``), which the H path keeps by tag"
   ``report_freeze``, in, 1, "Firmware freeze of the block on ``tr_*`` (``upd_freeze`` of rk_ctl), which gates a detection report of the H path"
   ``w_wr_*``, out, , Wide shadow write to rk_mimo
   ``w_rd_entry`` ``w_rd_beat``, out, 2/2, Wide read request to rk_mimo
   ``w_rd_re`` ``w_rd_im``, in, BF*COEF, Active weights
   ``swap_req``, out, 1, Request a weight swap
   ``swap_pend``, in, 1, A weight swap is pending
   ``busy``, out, 1, An update is writing the shadow bank
   ``update_event``, out, 1, Pulse per update written
   ``singular``, out, 2, Flags of the inversion job as they return from rk_cdiv (to rk_ctl's ``ev_singular``)
   ``h_valid`` ``h_id``, out, 2/16, Two H matrices to rk_cdiv (one per engine)
   ``h_re`` ``h_im``, out, 2*4*COEF, H entries a b c d per engine
   ``hi_valid`` ``hi_id`` ``hi_singular``, in, 2/16/2, Inverses from rk_cdiv
   ``hi_re`` ``hi_im``, in, 2*4*COEF, Inverse entries per engine

The H path adds the detection report and peak of rk_sync (``det_*``), the timing phase report of rk_tr (``tr_phase_*``), ``cfg_hest_en``, ``swap_train`` and ``hest_drop``, which ``doc/upd.rst`` lists.

rk_cdiv
-------

.. csv-table::
   :header: Port, Dir, Width, Meaning

   ``s_valid``, in, 2, One per engine
   ``s_id``, in, 16, 8-bit bin identifier per engine, returned with the result
   ``s_re`` ``s_im``, in, 2*4*COEF, H = [a b; c d] per engine, a in the low element
   ``m_valid``, out, 2, One per engine
   ``m_id``, out, 16, Bin identifier per engine
   ``m_re`` ``m_im``, out, 2*4*COEF, Inverse per engine
   ``m_singular``, out, 2, The det was below the singular threshold or an output entry saturated

rk_sync
-------

.. csv-table::
   :header: Port, Dir, Width, Meaning

   ``s_valid`` ``s_beat`` ``s_tag``, in, 1/2/TAG, From rk_mimo
   ``s_x_re`` ``s_x_im`` ``s_y_re`` ``s_y_im``, in, SY*SYM, Tracker output symbols
   ``cfg_thresh``, in, 16, Detection threshold
   ``cfg_miss_limit``, in, 4, Missed frames before loss
   ``s_restart`` ``s_hold``, in, 1, "Restart and loss-of-signal flags of the block, taken with beat 0"
   ``frame_lock``, out, 1, "Frame lock, set from the first detection"
   ``frame_conf``, out, 1, "Confirmed frame lock, set from the confirming detection"
   ``frame_sym``, out, 7, Symbol of the frame start within its block
   ``frame_ref_tag``, out, TAG, Tag of a block in which a frame starts
   ``frame_event`` ``frame_miss_event`` ``frame_loss_event``, out, 1, Counter and status events
   ``det_valid``, out, 1, Pulse for each detection that the lock search acts on
   ``det_sym``, out, 7, Symbol of training symbol 0 within its block
   ``det_tag``, out, TAG, Tag of the block that holds training symbol 0
   ``det_confirm``, out, 1, With ``det_valid``: the detection confirms an earlier one one frame later
   ``det_drop``, out, 1, Pulse when a pending first detection is withdrawn
   ``exchange_valid``, out, 1, Pulse when a crossed detection is taken as the first detection
   ``exchange_tag``, out, TAG, Block at which rk_mimo exchanges the tracker rows
   ``det_peak_valid``, out, 1, Pulse when the peak of a first detection is presented
   ``det_peak_tag``, out, TAG, ``det_tag`` of the first detection that the peak belongs to
   ``det_peak``, out, 26, "Normalized peak, real part in bits 25 to 13, imaginary part in bits 12 to 0"
   ``det_frame_valid``, out, 1, Pulse when the blind response of a first detection is presented
   ``det_frame_tag``, out, TAG, ``det_tag`` of the first detection that the response belongs to
   ``det_frame``, out, 11, "Blind response, the pairing (1 when crossed) in bit 10 and the angle in bits 9 to 0"
   ``freq_word``, out, 21, Frequency word
   ``freq_tag``, out, TAG, Block at which ``freq_word`` takes effect
   ``freq_upd``, out, 1, Pulse when a new ``freq_word`` and ``freq_tag`` are presented

Units after rk_cpr take the frame values that rk_cpr used for the same block, so a change of lock or position reaches every unit at the same block in both builds. The frame block of a block with tag ``t`` is ``(t - frame_ref_tag) mod 128``. The training starts at symbol ``frame_sym`` of frame block 0 and fills 240 symbols. The pilot of frame block ``j`` (2 to 127) is symbol ``frame_sym`` of that block.

rk_cpr
------

.. csv-table::
   :header: Port, Dir, Width, Meaning

   ``s_valid`` ``s_beat`` ``s_tag``, in, 1/2/TAG, From rk_mimo
   ``s_x_re`` ``s_x_im`` ``s_y_re`` ``s_y_im``, in, SY*SYM, Tracker output symbols
   ``freq_word`` ``freq_tag`` ``freq_upd``, in, 21/TAG/1, From rk_sync
   ``frame_lock`` ``frame_conf`` ``frame_sym`` ``frame_ref_tag``, in, 1/1/7/TAG, From rk_sync
   ``cfg_qam16``, in, 1, Modulation (*tagged*)
   ``cfg_slip_blocks_log2``, in, 4, Pilot sum length
   ``commit_pend`` ``commit_tag``, in, 1/TAG, Commit from rk_ctl
   ``m_valid`` ``m_beat`` ``m_tag``, out, 1/2/TAG, Corrected symbol stream
   ``m_x_re`` ``m_x_im`` ``m_y_re`` ``m_y_im``, out, SY*SYM, Corrected symbols
   ``m_phase_x`` ``m_phase_y``, out, SY*16, Unwrapped phase per symbol
   ``m_dec_x`` ``m_dec_y``, out, SY*4, Decision per symbol (I level in bits 1:0, Q level in bits 3:2)
   ``m_frame_lock`` ``m_frame_conf`` ``m_frame_sym`` ``m_frame_ref_tag``, out, 1/1/7/TAG, Frame values used for the block, aligned with ``m_valid``
   ``slip_event``, out, 2, One pulse per counted slip, per polarization
   ``phase_mon``, out, 16, Unwrapped phase of the last symbol of the last block

rk_demap
--------

.. csv-table::
   :header: Port, Dir, Width, Meaning

   ``s_valid`` ``s_beat`` ``s_tag``, in, 1/2/TAG, From rk_cpr
   ``s_x_re`` ``s_x_im`` ``s_y_re`` ``s_y_im``, in, SY*SYM, Corrected symbols
   ``noise_scale``, in, 16, Inverse noise variance, 8 fraction bits
   ``cfg_qam16``, in, 1, Modulation (*tagged*)
   ``commit_pend`` ``commit_tag``, in, 1/TAG, Commit from rk_ctl
   ``commit_done``, out, 1, Pulse when the commit tag reaches rk_demap
   ``frame_lock`` ``frame_sym`` ``frame_ref_tag``, in, 1/7/TAG, Frame values of the input block (``m_frame_*`` of rk_cpr)
   ``m_llr_valid``, out, 1, LLR beat valid
   ``m_llr_x`` ``m_llr_y``, out, SY*20, Four 5-bit LLRs per symbol
   ``m_llr_sof``, out, 1, A frame starts in this beat
   ``m_llr_sof_pos``, out, 7, Symbol of the frame start within the beat
   ``m_llr_qam16``, out, 1, Modulation of this beat

The noise-scale select, the monitor estimates (``cfg_noise_ovr``, ``mon_scale_*``), ``beat_qam16`` and ``m_llr_block`` are listed in ``doc/demap.rst``.

rk_ctl
------

rk_ctl takes ``clk``, the hardware ``rst_n`` and the AXI4-Lite slave of the top. It drives ``dp_rst_n`` and the active copy of every configuration field of ``doc/registers.inc`` as ``cfg_<register>_<field>`` in lower case. The remaining ports are listed below.

.. csv-table::
   :header: Port, Dir, Width, Meaning

   ``dp_rst_n``, out, 1, Datapath reset
   ``freeze``, out, 1, ``CTRL.UPD_FREEZE`` or loss of signal (``LIVE.FREEZE``)
   ``upd_freeze``, out, 1, "Firmware freeze of the block on ``tr_*``, applied from the tag of each freeze request"
   ``commit_pend`` ``commit_tag``, out, 1/TAG, Pending commit
   ``commit_done``, in, 1, From rk_demap
   ``upd_qam16`` ``upd_mu_shift`` ``upd_err_mode``, out, 1/4/3, "``MODE.QAM16``, ``UPD_CFG.MU_SHIFT`` and ``UPD_CFG.ERR_MODE`` applied at the commit tag on ``cdc_*``, to rk_upd"
   ``tr_valid`` ``tr_beat`` ``tr_tag``, in, 1/2/TAG, rk_tr output stream, for tag allocation
   ``cdc_valid`` ``cdc_beat`` ``cdc_tag``, in, 1/2/TAG, rk_cdc output stream, for tag allocation
   ``cdc_freeze``, in, 1, "Firmware freeze of the block on ``cdc_*``, read back from the flag ring of rk_rx"
   ``cd_coef0_re`` ``cd_coef0_im`` ``cd_coef1_re`` ``cd_coef1_im``, out, 256*COEF, Coefficient banks
   ``cd_bank_sel``, out, 1, Active bank
   ``cd_swap_pend`` ``cd_swap_tag``, out, 1/TAG, Pending CD swap
   ``cd_swap_done``, in, 1, From rk_cdc
   ``mimo_swap_pend`` ``mimo_swap_tag``, out, 1/TAG, Pending weight swap
   ``mimo_swap_done``, in, 1, From rk_mimo
   ``upd_swap_req`` ``upd_swap_train`` ``upd_busy``, in, 1, From rk_upd
   ``w_one_valid`` ``w_one_bin`` ``w_one_entry`` ``w_one_re`` ``w_one_im``, out, , Single shadow write to rk_mimo
   ``tap_rd_bin`` ``tap_rd_entry``, out, 8/2, Tap read request to rk_mimo
   ``tap_rd_re`` ``tap_rd_im``, in, COEF, Tap read data
   ``noise_scale``, out, 16, To rk_demap
   ``mon_scale_valid`` ``mon_scale_tag`` ``mon_scale_x`` ``mon_scale_y``, out, 1/TAG/16/16, Noise estimates of the monitor to rk_demap
   ``ev_*`` ``mon_*`` ``llr_block`` ``eq_*``, in, , "Event, status, monitor and tracker inputs from the units, listed in ``doc/ctl.rst``"
   ``st_frame_lock`` ``st_eq_lock`` ``st_slip`` ``st_clip`` ``st_los`` ``irq``, out, 1, Status port of the top
