// Frequency-domain weight adaptation

`include "rk_defs.vh"

module rk_upd #(
    // The unit is sized by BLOCK_BEATS alone
    /* verilator lint_off UNUSEDPARAM */
    parameter LANE_SAMPLES = 16,
    /* verilator lint_on UNUSEDPARAM */
    parameter BLOCK_BEATS  = 4
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          cd_valid,
    input  wire [                   1:0] cd_beat,
    input  wire [                   7:0] cd_tag,
    input  wire [256/BLOCK_BEATS*14-1:0] cd_x_re,
    input  wire [256/BLOCK_BEATS*14-1:0] cd_x_im,
    input  wire [256/BLOCK_BEATS*14-1:0] cd_y_re,
    input  wire [256/BLOCK_BEATS*14-1:0] cd_y_im,
    /* verilator lint_off UNUSEDSIGNAL */
    // The blind error does not need the tracker input
    input  wire                          t_valid,
    input  wire [                   1:0] t_beat,
    input  wire [                   7:0] t_tag,
    input  wire [120/BLOCK_BEATS*12-1:0] t_x_re,
    input  wire [120/BLOCK_BEATS*12-1:0] t_x_im,
    input  wire [120/BLOCK_BEATS*12-1:0] t_y_re,
    input  wire [120/BLOCK_BEATS*12-1:0] t_y_im,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                          y_valid,
    input  wire [                   1:0] y_beat,
    input  wire [                   7:0] y_tag,
    input  wire [120/BLOCK_BEATS*12-1:0] y_x_re,
    input  wire [120/BLOCK_BEATS*12-1:0] y_x_im,
    input  wire [120/BLOCK_BEATS*12-1:0] y_y_re,
    input  wire [120/BLOCK_BEATS*12-1:0] y_y_im,
    input  wire [              4*14-1:0] y_trk_re,
    input  wire [              4*14-1:0] y_trk_im,
    input  wire                          y_frame_lock,
    input  wire                          c_valid,
    input  wire [                   1:0] c_beat,
    input  wire [                   7:0] c_tag,
    input  wire                          c_frame_lock,
    input  wire                          c_frame_conf,
    input  wire [                   6:0] c_frame_sym,
    input  wire [                   7:0] c_frame_ref_tag,
    input  wire                          c_qam16,
    input  wire [120/BLOCK_BEATS*12-1:0] c_x_re,
    input  wire [120/BLOCK_BEATS*12-1:0] c_x_im,
    input  wire [120/BLOCK_BEATS*12-1:0] c_y_re,
    input  wire [120/BLOCK_BEATS*12-1:0] c_y_im,
    input  wire [120/BLOCK_BEATS*16-1:0] c_phase_x,
    input  wire [120/BLOCK_BEATS*16-1:0] c_phase_y,
    input  wire                          p_valid,
    input  wire [                   1:0] p_beat,
    /* verilator lint_off UNUSEDSIGNAL */
    // Decision-directed and pilot error are not built yet
    input  wire [                   7:0] p_tag,
    input  wire [120/BLOCK_BEATS*16-1:0] p_phase_x,
    input  wire [120/BLOCK_BEATS*16-1:0] p_phase_y,
    input  wire [ 120/BLOCK_BEATS*4-1:0] p_dec_x,
    input  wire [ 120/BLOCK_BEATS*4-1:0] p_dec_y,
    input  wire [                  20:0] freq_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                          frame_lock,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                   6:0] frame_sym,
    input  wire [                   7:0] frame_ref_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                          det_valid,
    input  wire [                   6:0] det_sym,
    input  wire [                   7:0] det_tag,
    /* verilator lint_off UNUSEDSIGNAL */
    // A confirming report needs no action of its own
    input  wire                          det_confirm,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                          det_drop,
    input  wire                          det_peak_valid,
    input  wire [                   7:0] det_peak_tag,
    input  wire [                  25:0] det_peak,
    input  wire                          tr_phase_valid,
    input  wire [                   7:0] tr_phase_tag,
    input  wire [                  19:0] tr_phase,
    input  wire                          mimo_lock_valid,
    input  wire [                   7:0] mimo_lock_tag,
    input  wire                          mimo_lock,
    input  wire                          cfg_hest_en,
    input  wire                          cfg_qam16,
    input  wire [                   3:0] cfg_mu_shift,
    input  wire [                   2:0] cfg_err_mode,
    input  wire                          freeze,
    input  wire                          report_freeze,
    output wire                          w_wr_valid,
    output wire [                   1:0] w_wr_entry,
    output wire [                   1:0] w_wr_beat,
    output wire [256/BLOCK_BEATS*14-1:0] w_wr_re,
    output wire [256/BLOCK_BEATS*14-1:0] w_wr_im,
    output wire [                   1:0] w_rd_entry,
    output wire [                   1:0] w_rd_beat,
    input  wire [256/BLOCK_BEATS*14-1:0] w_rd_re,
    input  wire [256/BLOCK_BEATS*14-1:0] w_rd_im,
    output wire                          swap_req,
    output wire                          swap_train,
    input  wire                          swap_pend,
    output wire                          busy,
    output wire                          update_event,
    output wire                          hest_drop,
    output wire [                   1:0] singular,
    output wire [                   1:0] h_valid,
    output wire [                  15:0] h_id,
    output wire [            2*4*14-1:0] h_re,
    output wire [            2*4*14-1:0] h_im,
    input  wire [                   1:0] hi_valid,
    input  wire [                  15:0] hi_id,
    input  wire [                   1:0] hi_singular,
    input  wire [            2*4*14-1:0] hi_re,
    input  wire [            2*4*14-1:0] hi_im
);

  localparam WORD_W = 14;
  localparam TAG_W = `RK_TAG_W;
  localparam JOB_W = TAG_W - 3;
  localparam BF = 256 / BLOCK_BEATS;
  localparam SY = 120 / BLOCK_BEATS;

  // Intake
  wire [    TAG_W-1:0] last_tag;
  wire                 snap_write;
  wire [          3:0] snap_slot;
  wire [          3:0] job_mu_shift;
  wire                 frame_valid;
  wire [          1:0] frame_beat;
  wire [    JOB_W-1:0] frame_job;
  wire [SY*WORD_W-1:0] err_x_re;
  wire [SY*WORD_W-1:0] err_x_im;
  wire [SY*WORD_W-1:0] err_y_re;
  wire [SY*WORD_W-1:0] err_y_im;

  // Transform sets
  wire                 done_valid;
  wire [    JOB_W-1:0] done_job;
  wire [BF*WORD_W-1:0] step_re;
  wire [BF*WORD_W-1:0] step_im;
  wire [        BF-1:0] step_round_re;
  wire [        BF-1:0] step_round_im;

  // Shadow write
  wire [    JOB_W-1:0] write_head;
  wire [          2:0] write_slot;
  wire [         31:0] carrier_jobs;
  wire [         31:0] cancel_jobs;
  wire [          3:0] lock_results;
  wire [          3:0] step_mu_shift;
  wire                 blind_busy;
  wire                 blind_swap_req;
  wire [          1:0] blind_rd_entry;
  wire [          1:0] blind_rd_beat;
  wire                 blind_wr_valid;
  wire [          1:0] blind_wr_entry;
  wire [          1:0] blind_wr_beat;
  wire [BF*WORD_W-1:0] blind_wr_re;
  wire [BF*WORD_W-1:0] blind_wr_im;

  // H path
  wire                 hest_hold;
  wire                 hest_w_active;
  wire [          1:0] hest_rd_entry;
  wire [          1:0] hest_rd_beat;
  wire                 hest_wr_valid;
  wire [          1:0] hest_wr_entry;
  wire [          1:0] hest_wr_beat;
  wire [BF*WORD_W-1:0] hest_wr_re;
  wire [BF*WORD_W-1:0] hest_wr_im;
  wire                 hest_swap_req;
  wire                 hest_fft_s_valid;
  wire [          1:0] hest_fft_s_beat;
  wire [    TAG_W-1:0] hest_fft_s_tag;
  wire [          7:0] hest_fft_s_scale;
  wire [BF*WORD_W-1:0] hest_fft_s_re;
  wire [BF*WORD_W-1:0] hest_fft_s_im;
  wire                 hest_fft_m_valid;
  wire [          1:0] hest_fft_m_beat;
  wire [    TAG_W-1:0] hest_fft_m_tag;
  wire [BF*WORD_W-1:0] hest_fft_m_re;
  wire [BF*WORD_W-1:0] hest_fft_m_im;

  rk_upd_intake #(
      .BLOCK_BEATS(BLOCK_BEATS)
  ) u_intake (
      .clk         (clk),
      .rst_n       (rst_n),
      .cd_valid    (cd_valid),
      .cd_beat     (cd_beat),
      .cd_tag      (cd_tag),
      .y_valid     (y_valid),
      .y_beat      (y_beat),
      .y_tag       (y_tag),
      .y_x_re      (y_x_re),
      .y_x_im      (y_x_im),
      .y_y_re      (y_y_re),
      .y_y_im      (y_y_im),
      .y_trk_re    (y_trk_re),
      .y_trk_im    (y_trk_im),
      .y_frame_lock(y_frame_lock),
      .c_valid     (c_valid),
      .c_beat      (c_beat),
      .c_tag       (c_tag),
      .c_frame_lock(c_frame_lock),
      .c_frame_conf(c_frame_conf),
      .c_frame_sym (c_frame_sym),
      .c_frame_ref_tag(c_frame_ref_tag),
      .c_qam16     (c_qam16),
      .c_x_re      (c_x_re),
      .c_x_im      (c_x_im),
      .c_y_re      (c_y_re),
      .c_y_im      (c_y_im),
      .c_phase_x   (c_phase_x),
      .c_phase_y   (c_phase_y),
      .carrier_jobs(carrier_jobs),
      .cancel_jobs (cancel_jobs),
      .lock_results(lock_results),
      .cfg_qam16   (cfg_qam16),
      .cfg_mu_shift(cfg_mu_shift),
      .cfg_err_mode(cfg_err_mode),
      .freeze      (freeze),
      .hest_hold   (hest_hold),
      .mu_job      (write_head),
      .mu_shift    (job_mu_shift),
      .last_tag    (last_tag),
      .snap_write  (snap_write),
      .snap_slot   (snap_slot),
      .frame_valid (frame_valid),
      .frame_beat  (frame_beat),
      .frame_job   (frame_job),
      .err_x_re    (err_x_re),
      .err_x_im    (err_x_im),
      .err_y_re    (err_y_re),
      .err_y_im    (err_y_im)
  );

  rk_upd_transform #(
      .BLOCK_BEATS(BLOCK_BEATS)
  ) u_transform (
      .clk          (clk),
      .rst_n        (rst_n),
      .last_tag     (last_tag),
      .snap_write   (snap_write),
      .snap_slot    (snap_slot),
      .cd_beat      (cd_beat),
      .cd_x_re      (cd_x_re),
      .cd_x_im      (cd_x_im),
      .cd_y_re      (cd_y_re),
      .cd_y_im      (cd_y_im),
      .frame_valid  (frame_valid),
      .frame_beat   (frame_beat),
      .frame_job    (frame_job),
      .err_x_re     (err_x_re),
      .err_x_im     (err_x_im),
      .err_y_re     (err_y_re),
      .err_y_im     (err_y_im),
      .done_valid   (done_valid),
      .done_job     (done_job),
      .step_slot    (write_slot),
      .carrier_jobs (carrier_jobs),
      .step_entry   (blind_rd_entry),
      .step_beat    (blind_rd_beat),
      .step_mu_shift(step_mu_shift),
      .step_re      (step_re),
      .step_im      (step_im),
      .step_round_re(step_round_re),
      .step_round_im(step_round_im)
  );

  rk_upd_write #(
      .BLOCK_BEATS(BLOCK_BEATS)
  ) u_write (
      .clk          (clk),
      .rst_n        (rst_n),
      .cd_valid     (cd_valid),
      .cd_beat      (cd_beat),
      .cd_tag       (cd_tag),
      .last_tag     (last_tag),
      .freeze       (freeze),
      .swap_pend    (swap_pend),
      .done_valid   (done_valid),
      .done_job     (done_job),
      .write_head   (write_head),
      .carrier_jobs (carrier_jobs),
      .cancel_jobs  (cancel_jobs),
      .write_slot   (write_slot),
      .mu_shift     (job_mu_shift),
      .step_mu_shift(step_mu_shift),
      .rd_entry     (blind_rd_entry),
      .rd_beat      (blind_rd_beat),
      .step_re      (step_re),
      .step_im      (step_im),
      .step_round_re(step_round_re),
      .step_round_im(step_round_im),
      .w_rd_re      (w_rd_re),
      .w_rd_im      (w_rd_im),
      .wr_valid     (blind_wr_valid),
      .wr_entry     (blind_wr_entry),
      .wr_beat      (blind_wr_beat),
      .wr_re        (blind_wr_re),
      .wr_im        (blind_wr_im),
      .swap_req     (blind_swap_req),
      .busy         (blind_busy),
      .update_event (update_event)
  );

  // Share the weight port with the H path
  assign busy = blind_busy || hest_w_active;
  assign w_wr_valid = blind_wr_valid || hest_wr_valid;
  assign w_wr_entry = hest_w_active ? hest_wr_entry : blind_wr_entry;
  assign w_wr_beat = hest_w_active ? hest_wr_beat : blind_wr_beat;
  assign w_wr_re = hest_w_active ? hest_wr_re : blind_wr_re;
  assign w_wr_im = hest_w_active ? hest_wr_im : blind_wr_im;
  assign w_rd_entry = hest_w_active ? hest_rd_entry : blind_rd_entry;
  assign w_rd_beat = hest_w_active ? hest_rd_beat : blind_rd_beat;
  assign swap_req = blind_swap_req || hest_swap_req;
  assign swap_train = hest_swap_req;

  // Estimate H from the training on its own transform
  rk_upd_hest #(
      .BLOCK_BEATS(BLOCK_BEATS)
  ) u_hest (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_hest_en   (cfg_hest_en),
      .freeze        (freeze),
      .report_freeze (report_freeze),
      .cd_valid      (cd_valid),
      .cd_beat       (cd_beat),
      .cd_tag        (cd_tag),
      .cd_x_re       (cd_x_re),
      .cd_x_im       (cd_x_im),
      .cd_y_re       (cd_y_re),
      .cd_y_im       (cd_y_im),
      .p_valid       (p_valid),
      .p_beat        (p_beat),
      .frame_lock    (frame_lock),
      .lock_results  (lock_results),
      .blk_valid     (y_valid && (y_beat == 2'd0)),
      .blk_tag       (y_tag),
      .blk_conf      (y_frame_lock),
      .lock_valid    (mimo_lock_valid),
      .lock_tag      (mimo_lock_tag),
      .eq_lock       (mimo_lock),
      .det_valid     (det_valid),
      .det_sym       (det_sym),
      .det_tag       (det_tag),
      .det_drop      (det_drop),
      .det_peak_valid(det_peak_valid),
      .det_peak_tag  (det_peak_tag),
      .det_peak      (det_peak),
      .tr_phase_valid(tr_phase_valid),
      .tr_phase_tag  (tr_phase_tag),
      .tr_phase      (tr_phase),
      .fft_req       (),
      .fft_grant     (1'b1),
      .fft_s_valid   (hest_fft_s_valid),
      .fft_s_beat    (hest_fft_s_beat),
      .fft_s_tag     (hest_fft_s_tag),
      .fft_s_scale   (hest_fft_s_scale),
      .fft_s_re      (hest_fft_s_re),
      .fft_s_im      (hest_fft_s_im),
      .fft_m_valid   (hest_fft_m_valid),
      .fft_m_beat    (hest_fft_m_beat),
      .fft_m_tag     (hest_fft_m_tag),
      .fft_m_re      (hest_fft_m_re),
      .fft_m_im      (hest_fft_m_im),
      .h_valid       (h_valid),
      .h_id          (h_id),
      .h_re          (h_re),
      .h_im          (h_im),
      .hi_valid      (hi_valid),
      .hi_id         (hi_id),
      .hi_singular   (hi_singular),
      .hi_re         (hi_re),
      .hi_im         (hi_im),
      .swap_pend     (swap_pend),
      .w_active      (hest_w_active),
      .w_rd_entry    (hest_rd_entry),
      .w_rd_beat     (hest_rd_beat),
      .w_rd_re       (w_rd_re),
      .w_rd_im       (w_rd_im),
      .w_wr_valid    (hest_wr_valid),
      .w_wr_entry    (hest_wr_entry),
      .w_wr_beat     (hest_wr_beat),
      .w_wr_re       (hest_wr_re),
      .w_wr_im       (hest_wr_im),
      .swap_req      (hest_swap_req),
      .swap_train    (),
      .hold          (hest_hold),
      .drop          (hest_drop),
      .singular      (singular)
  );

  rk_fft #(
      .BLOCK_BEATS(BLOCK_BEATS),
      .INVERSE    (0),
      .IN_W       (WORD_W),
      .OUT_W      (WORD_W)
  ) u_hest_fft (
      .clk    (clk),
      .rst_n  (rst_n),
      .scale  (hest_fft_s_scale),
      .s_valid(hest_fft_s_valid),
      .s_beat (hest_fft_s_beat),
      .s_tag  (hest_fft_s_tag),
      .s_re   (hest_fft_s_re),
      .s_im   (hest_fft_s_im),
      .m_valid(hest_fft_m_valid),
      .m_beat (hest_fft_m_beat),
      .m_tag  (hest_fft_m_tag),
      .m_re   (hest_fft_m_re),
      .m_im   (hest_fft_m_im),
      .ovf    ()
  );

endmodule
