// Rockford-DSP coherent receiver

`include "rk_defs.vh"

module rk_rx #(
    parameter LANE_SAMPLES = 16,
    parameter BLOCK_BEATS  = 4
) (
    input wire clk,
    input wire rst_n,

    // ADC lanes
    input wire [LANE_SAMPLES*`RK_ADC_W-1:0] s_adc_xi,
    input wire [LANE_SAMPLES*`RK_ADC_W-1:0] s_adc_xq,
    input wire [LANE_SAMPLES*`RK_ADC_W-1:0] s_adc_yi,
    input wire [LANE_SAMPLES*`RK_ADC_W-1:0] s_adc_yq,

    // AXI4-Lite slave
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [11:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [11:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    // LLR stream
    output wire                                                 m_llr_valid,
    output wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*4*`RK_LLR_W-1:0] m_llr_x,
    output wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*4*`RK_LLR_W-1:0] m_llr_y,
    output wire                                                 m_llr_sof,
    output wire [                                          6:0] m_llr_sof_pos,
    output wire                                                 m_llr_qam16,

    // Status
    output wire st_frame_lock,
    output wire st_eq_lock,
    output wire st_slip,
    output wire st_clip,
    output wire st_los,
    output wire irq
);

  localparam IP = `RK_BLOCK_SAMPLES / BLOCK_BEATS;
  localparam BF = `RK_FWD_POINTS / BLOCK_BEATS;
  localparam SY = `RK_BLOCK_SYMBOLS / BLOCK_BEATS;
  localparam TAG_W = `RK_TAG_W;
  localparam BEAT_W = `RK_BEAT_W;
  localparam COEF_W = `RK_COEF_W;
  localparam H_W = 4 * COEF_W;
  localparam FLAG_RING_LOG2 = 6;
  localparam REPORT_RING_LOG2 = 7;

  // Reject any build but the two shipped ones
  generate
    if (!((LANE_SAMPLES == 160 && BLOCK_BEATS == 1) || (LANE_SAMPLES == 16 && BLOCK_BEATS == 4))) begin : g_illegal_build
      rk_rx_illegal_build_parameters u_illegal ();
    end
  endgenerate

  // Control outputs
  wire                              dp_rst_n;
  wire                              upd_freeze;
  wire                              report_freeze;
  wire                              cfg_mode_qam16;
  wire [                       7:0] cfg_fft_scale_cd_fwd;
  wire [                       7:0] cfg_fft_scale_mimo_inv;
  wire [                       4:0] cfg_deskew_xi_int;
  wire [                       3:0] cfg_deskew_xi_frac;
  wire [                       4:0] cfg_deskew_xq_int;
  wire [                       3:0] cfg_deskew_xq_frac;
  wire [                       4:0] cfg_deskew_yi_int;
  wire [                       3:0] cfg_deskew_yi_frac;
  wire [                       4:0] cfg_deskew_yq_int;
  wire [                       3:0] cfg_deskew_yq_frac;
  wire                              cfg_ingest_cfg_dc_en;
  wire                              cfg_ingest_cfg_iq_en;
  wire                              cfg_ingest_cfg_gain_en;
  wire [                       3:0] cfg_ingest_cfg_dc_shift;
  wire [                       3:0] cfg_ingest_cfg_iq_shift;
  wire [                       3:0] cfg_ingest_cfg_gain_shift;
  wire [                      15:0] cfg_clip_cfg_thresh;
  wire [                       3:0] cfg_clip_cfg_win_log2;
  wire [                      11:0] cfg_los_cfg_on;
  wire [                      11:0] cfg_los_cfg_off;
  wire [                       7:0] cfg_los_cfg_blocks;
  wire [                       3:0] cfg_tr_cfg_kp_wide;
  wire [                       3:0] cfg_tr_cfg_ki_wide;
  wire [                       3:0] cfg_tr_cfg_kp_narrow;
  wire [                       3:0] cfg_tr_cfg_ki_narrow;
  wire [                       3:0] cfg_tr_cfg_acq_log2;
  wire [                       7:0] cfg_tr_cfg_gear_blocks;
  wire [                      15:0] cfg_sync_cfg_thresh;
  wire [                       3:0] cfg_sync_cfg_miss_limit;
  wire [                       3:0] cfg_cpr_cfg_slip_blocks_log2;
  wire [                       3:0] cfg_upd_cfg_trk_shift;
  wire [                      15:0] cfg_upd_cfg_eq_lock_thresh;
  wire                              commit_pend;
  wire [                 TAG_W-1:0] commit_tag;
  wire                              commit_done;
  wire                              upd_qam16;
  wire [                       3:0] upd_mu_shift;
  wire [                       2:0] upd_err_mode;
  wire [            256*COEF_W-1:0] cd_coef0_re;
  wire [            256*COEF_W-1:0] cd_coef0_im;
  wire [            256*COEF_W-1:0] cd_coef1_re;
  wire [            256*COEF_W-1:0] cd_coef1_im;
  wire                              cd_bank_sel;
  wire                              cd_swap_pend;
  wire [                 TAG_W-1:0] cd_swap_tag;
  wire                              cd_swap_done;
  wire                              mimo_swap_pend;
  wire [                 TAG_W-1:0] mimo_swap_tag;
  wire                              mimo_swap_done;
  wire                              w_one_valid;
  wire [                       7:0] w_one_bin;
  wire [                       1:0] w_one_entry;
  wire [                COEF_W-1:0] w_one_re;
  wire [                COEF_W-1:0] w_one_im;
  wire [                       7:0] tap_rd_bin;
  wire [                       1:0] tap_rd_entry;
  wire [                COEF_W-1:0] tap_rd_re;
  wire [                COEF_W-1:0] tap_rd_im;
  wire [                      15:0] noise_scale;
  wire                              cfg_mode_noise_ovr;
  wire                              mon_scale_valid;
  wire [                 TAG_W-1:0] mon_scale_tag;
  wire [                      15:0] mon_scale_x;
  wire [                      15:0] mon_scale_y;
  wire                              demap_qam16;
  wire                              llr_block;

  // rk_ingest outputs
  wire                              ing_valid;
  wire                              ing_group_first;
  wire [LANE_SAMPLES*`RK_SMP_W-1:0] ing_x_re;
  wire [LANE_SAMPLES*`RK_SMP_W-1:0] ing_x_im;
  wire [LANE_SAMPLES*`RK_SMP_W-1:0] ing_y_re;
  wire [LANE_SAMPLES*`RK_SMP_W-1:0] ing_y_im;
  wire                              ing_clip_valid;
  wire [                      31:0] ing_clip_count;
  wire                              ing_clip_status;
  wire                              ing_los_status;
  wire                              ing_los_event;
  wire                              ing_los;

  // rk_tr outputs
  wire                              tr_valid;
  wire [                BEAT_W-1:0] tr_beat;
  wire [                 TAG_W-1:0] tr_tag;
  wire [          IP*`RK_INT_W-1:0] tr_x_re;
  wire [          IP*`RK_INT_W-1:0] tr_x_im;
  wire [          IP*`RK_INT_W-1:0] tr_y_re;
  wire [          IP*`RK_INT_W-1:0] tr_y_im;
  wire                              tr_stuff_event;
  wire                              tr_slip_event;
  wire                              tr_block_event;
  wire                              tr_ovf_event;
  wire                              tr_repeat_event;
  wire                              tr_restart;
  wire                              tr_los;
  wire                              tr_search;
  wire                              eq_search;
  wire [                      31:0] tr_nco_step;
  wire                              tr_phase_valid;
  wire [                 TAG_W-1:0] tr_phase_tag;
  wire [                      19:0] tr_phase;

  // Block flags by tag: loss of signal, restart (read by rk_sync only) and firmware freeze
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                       2:0] cd_flags;
  wire [                       2:0] trk_flags;
  wire [                       2:0] eq_flags;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                              cd_freeze;
  wire                              trk_freeze;

  // rk_cdc outputs
  wire                              cdc_valid;
  wire [                BEAT_W-1:0] cdc_beat;
  wire [                 TAG_W-1:0] cdc_tag;
  wire [         BF*`RK_SPEC_W-1:0] cdc_x_re;
  wire [         BF*`RK_SPEC_W-1:0] cdc_x_im;
  wire [         BF*`RK_SPEC_W-1:0] cdc_y_re;
  wire [         BF*`RK_SPEC_W-1:0] cdc_y_im;

  // rk_mimo outputs
  wire [             BF*COEF_W-1:0] mimo_w_rd_re;
  wire [             BF*COEF_W-1:0] mimo_w_rd_im;
  wire                              trk_in_valid;
  wire [                BEAT_W-1:0] trk_in_beat;
  wire [                 TAG_W-1:0] trk_in_tag;
  wire [          SY*`RK_SYM_W-1:0] trk_in_x_re;
  wire [          SY*`RK_SYM_W-1:0] trk_in_x_im;
  wire [          SY*`RK_SYM_W-1:0] trk_in_y_re;
  wire [          SY*`RK_SYM_W-1:0] trk_in_y_im;
  wire                              eq_valid;
  wire [                BEAT_W-1:0] eq_beat;
  wire [                 TAG_W-1:0] eq_tag;
  wire [          SY*`RK_SYM_W-1:0] eq_x_re;
  wire [          SY*`RK_SYM_W-1:0] eq_x_im;
  wire [          SY*`RK_SYM_W-1:0] eq_y_re;
  wire [          SY*`RK_SYM_W-1:0] eq_y_im;
  wire [                   H_W-1:0] eq_trk_re;
  wire [                   H_W-1:0] eq_trk_im;
  wire                              eq_lock;
  wire                              eq_lock_valid;
  wire [                 TAG_W-1:0] eq_lock_tag;

  // rk_sync outputs
  wire                              sync_frame_lock;
  wire                              sync_frame_conf;
  wire [                       6:0] sync_frame_sym;
  wire [                 TAG_W-1:0] sync_frame_ref_tag;
  wire                              sync_frame_event;
  wire                              sync_frame_miss_event;
  wire                              sync_frame_loss_event;
  wire [            `RK_FREQ_W-1:0] sync_freq_word;
  wire [                 TAG_W-1:0] sync_freq_tag;
  wire                              sync_freq_upd;

  // rk_cpr outputs
  wire                              cpr_valid;
  wire [                BEAT_W-1:0] cpr_beat;
  wire [                 TAG_W-1:0] cpr_tag;
  wire [          SY*`RK_SYM_W-1:0] cpr_x_re;
  wire [          SY*`RK_SYM_W-1:0] cpr_x_im;
  wire [          SY*`RK_SYM_W-1:0] cpr_y_re;
  wire [          SY*`RK_SYM_W-1:0] cpr_y_im;
  wire [        SY*`RK_PHASE_W-1:0] cpr_phase_x;
  wire [        SY*`RK_PHASE_W-1:0] cpr_phase_y;
  wire [                  SY*4-1:0] cpr_dec_x;
  wire [                  SY*4-1:0] cpr_dec_y;
  wire                              cpr_frame_lock;
  wire                              cpr_frame_conf;
  wire [                       6:0] cpr_frame_sym;
  wire [                 TAG_W-1:0] cpr_frame_ref_tag;
  wire [                       1:0] cpr_slip_event;
  wire [           `RK_PHASE_W-1:0] cpr_phase_mon;
  wire                              cpr_c_valid;
  wire [                BEAT_W-1:0] cpr_c_beat;
  wire [                 TAG_W-1:0] cpr_c_tag;
  wire                              cpr_c_frame_lock;
  wire                              cpr_c_frame_conf;
  wire [                       6:0] cpr_c_frame_sym;
  wire [                 TAG_W-1:0] cpr_c_frame_ref_tag;
  wire                              cpr_c_qam16;
  wire [        SY*`RK_SYM_W-1:0] cpr_c_x_re;
  wire [        SY*`RK_SYM_W-1:0] cpr_c_x_im;
  wire [        SY*`RK_SYM_W-1:0] cpr_c_y_re;
  wire [        SY*`RK_SYM_W-1:0] cpr_c_y_im;
  wire [      SY*`RK_PHASE_W-1:0] cpr_c_phase_x;
  wire [      SY*`RK_PHASE_W-1:0] cpr_c_phase_y;

  // rk_upd and rk_cdiv outputs
  wire                              upd_w_wr_valid;
  wire [                       1:0] upd_w_wr_entry;
  wire [                BEAT_W-1:0] upd_w_wr_beat;
  wire [             BF*COEF_W-1:0] upd_w_wr_re;
  wire [             BF*COEF_W-1:0] upd_w_wr_im;
  wire [                       1:0] upd_w_rd_entry;
  wire [                BEAT_W-1:0] upd_w_rd_beat;
  wire                              upd_swap_req;
  wire                              upd_swap_train;
  wire [                       1:0] upd_singular;
  reg                               mimo_swap_train_reg;
  wire                              cfg_upd_cfg_hest_en;
  wire                              sync_det_valid;
  wire [                       6:0] sync_det_sym;
  wire [                 TAG_W-1:0] sync_det_tag;
  wire                              sync_det_confirm;
  wire                              sync_det_drop;
  wire                              sync_exchange_valid;
  wire [                 TAG_W-1:0] sync_exchange_tag;
  wire                              sync_det_peak_valid;
  wire [                 TAG_W-1:0] sync_det_peak_tag;
  wire [                      25:0] sync_det_peak;
  wire                              sync_det_frame_valid;
  wire [                 TAG_W-1:0] sync_det_frame_tag;
  wire [                      10:0] sync_det_frame;
  wire                              upd_busy;
  wire                              upd_update_event;
  wire [                       1:0] upd_h_valid;
  wire [                      15:0] upd_h_id;
  wire [                 2*H_W-1:0] upd_h_re;
  wire [                 2*H_W-1:0] upd_h_im;
  wire [                       1:0] cdiv_valid;
  wire [                      15:0] cdiv_id;
  wire [                 2*H_W-1:0] cdiv_re;
  wire [                 2*H_W-1:0] cdiv_im;
  wire [                       1:0] cdiv_singular;

  // Registers, CD store, status and tags
  rk_ctl #(
      .LANE_SAMPLES(LANE_SAMPLES),
      .BLOCK_BEATS (BLOCK_BEATS)
  ) u_ctl (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .s_axil_awvalid              (s_axil_awvalid),
      .s_axil_awready              (s_axil_awready),
      .s_axil_awaddr               (s_axil_awaddr),
      .s_axil_awprot               (s_axil_awprot),
      .s_axil_wvalid               (s_axil_wvalid),
      .s_axil_wready               (s_axil_wready),
      .s_axil_wdata                (s_axil_wdata),
      .s_axil_wstrb                (s_axil_wstrb),
      .s_axil_bvalid               (s_axil_bvalid),
      .s_axil_bready               (s_axil_bready),
      .s_axil_bresp                (s_axil_bresp),
      .s_axil_arvalid              (s_axil_arvalid),
      .s_axil_arready              (s_axil_arready),
      .s_axil_araddr               (s_axil_araddr),
      .s_axil_arprot               (s_axil_arprot),
      .s_axil_rvalid               (s_axil_rvalid),
      .s_axil_rready               (s_axil_rready),
      .s_axil_rdata                (s_axil_rdata),
      .s_axil_rresp                (s_axil_rresp),
      .dp_rst_n                    (dp_rst_n),
      .freeze                      (),
      .upd_freeze                  (upd_freeze),
      .cfg_mode_qam16              (cfg_mode_qam16),
      .cfg_mode_noise_ovr          (cfg_mode_noise_ovr),
      .cfg_noise_scale_value       (),
      .cfg_fft_scale_cd_fwd        (cfg_fft_scale_cd_fwd),
      .cfg_fft_scale_mimo_inv      (cfg_fft_scale_mimo_inv),
      .cfg_deskew_xi_int           (cfg_deskew_xi_int),
      .cfg_deskew_xi_frac          (cfg_deskew_xi_frac),
      .cfg_deskew_xq_int           (cfg_deskew_xq_int),
      .cfg_deskew_xq_frac          (cfg_deskew_xq_frac),
      .cfg_deskew_yi_int           (cfg_deskew_yi_int),
      .cfg_deskew_yi_frac          (cfg_deskew_yi_frac),
      .cfg_deskew_yq_int           (cfg_deskew_yq_int),
      .cfg_deskew_yq_frac          (cfg_deskew_yq_frac),
      .cfg_ingest_cfg_dc_en        (cfg_ingest_cfg_dc_en),
      .cfg_ingest_cfg_iq_en        (cfg_ingest_cfg_iq_en),
      .cfg_ingest_cfg_gain_en      (cfg_ingest_cfg_gain_en),
      .cfg_ingest_cfg_dc_shift     (cfg_ingest_cfg_dc_shift),
      .cfg_ingest_cfg_iq_shift     (cfg_ingest_cfg_iq_shift),
      .cfg_ingest_cfg_gain_shift   (cfg_ingest_cfg_gain_shift),
      .cfg_clip_cfg_thresh         (cfg_clip_cfg_thresh),
      .cfg_clip_cfg_win_log2       (cfg_clip_cfg_win_log2),
      .cfg_los_cfg_on              (cfg_los_cfg_on),
      .cfg_los_cfg_off             (cfg_los_cfg_off),
      .cfg_los_cfg_blocks          (cfg_los_cfg_blocks),
      .cfg_tr_cfg_kp_wide          (cfg_tr_cfg_kp_wide),
      .cfg_tr_cfg_ki_wide          (cfg_tr_cfg_ki_wide),
      .cfg_tr_cfg_kp_narrow        (cfg_tr_cfg_kp_narrow),
      .cfg_tr_cfg_ki_narrow        (cfg_tr_cfg_ki_narrow),
      .cfg_tr_cfg_acq_log2         (cfg_tr_cfg_acq_log2),
      .cfg_tr_cfg_gear_blocks      (cfg_tr_cfg_gear_blocks),
      .cfg_sync_cfg_thresh         (cfg_sync_cfg_thresh),
      .cfg_sync_cfg_miss_limit     (cfg_sync_cfg_miss_limit),
      .cfg_cpr_cfg_slip_blocks_log2(cfg_cpr_cfg_slip_blocks_log2),
      .cfg_upd_cfg_mu_shift        (),
      .cfg_upd_cfg_trk_shift       (cfg_upd_cfg_trk_shift),
      .cfg_upd_cfg_eq_lock_thresh  (cfg_upd_cfg_eq_lock_thresh),
      .cfg_upd_cfg_hest_en         (cfg_upd_cfg_hest_en),
      .cfg_upd_cfg_err_mode        (),
      .commit_pend                 (commit_pend),
      .commit_tag                  (commit_tag),
      .commit_done                 (commit_done),
      .upd_qam16                   (upd_qam16),
      .upd_mu_shift                (upd_mu_shift),
      .upd_err_mode                (upd_err_mode),
      .tr_valid                    (tr_valid),
      .tr_beat                     (tr_beat),
      .tr_tag                      (tr_tag),
      .cdc_valid                   (cdc_valid),
      .cdc_beat                    (cdc_beat),
      .cdc_tag                     (cdc_tag),
      .cdc_freeze                  (cd_flags[2]),
      .cd_coef0_re                 (cd_coef0_re),
      .cd_coef0_im                 (cd_coef0_im),
      .cd_coef1_re                 (cd_coef1_re),
      .cd_coef1_im                 (cd_coef1_im),
      .cd_bank_sel                 (cd_bank_sel),
      .cd_swap_pend                (cd_swap_pend),
      .cd_swap_tag                 (cd_swap_tag),
      .cd_swap_done                (cd_swap_done),
      .mimo_swap_pend              (mimo_swap_pend),
      .mimo_swap_tag               (mimo_swap_tag),
      .mimo_swap_done              (mimo_swap_done),
      .upd_swap_req                (upd_swap_req),
      .upd_swap_train              (upd_swap_train),
      .upd_busy                    (upd_busy),
      .w_one_valid                 (w_one_valid),
      .w_one_bin                   (w_one_bin),
      .w_one_entry                 (w_one_entry),
      .w_one_re                    (w_one_re),
      .w_one_im                    (w_one_im),
      .tap_rd_bin                  (tap_rd_bin),
      .tap_rd_entry                (tap_rd_entry),
      .tap_rd_re                   (tap_rd_re),
      .tap_rd_im                   (tap_rd_im),
      .noise_scale                 (noise_scale),
      .mon_scale_valid             (mon_scale_valid),
      .mon_scale_tag               (mon_scale_tag),
      .mon_scale_x                 (mon_scale_x),
      .mon_scale_y                 (mon_scale_y),
      .mon_valid                   (cpr_valid),
      .mon_beat                    (cpr_beat),
      .mon_tag                     (cpr_tag),
      .mon_x_re                    (cpr_x_re),
      .mon_x_im                    (cpr_x_im),
      .mon_y_re                    (cpr_y_re),
      .mon_y_im                    (cpr_y_im),
      .mon_dec_x                   (cpr_dec_x),
      .mon_dec_y                   (cpr_dec_y),
      .mon_qam16                   (demap_qam16),
      .mon_frame_lock              (cpr_frame_lock),
      .mon_frame_conf              (cpr_frame_conf),
      .mon_frame_sym               (cpr_frame_sym),
      .mon_frame_ref_tag           (cpr_frame_ref_tag),
      .llr_block                   (llr_block),
      .eq_valid                    (eq_valid),
      .eq_beat                     (eq_beat),
      .eq_tag                      (eq_tag),
      .eq_trk_re                   (eq_trk_re),
      .eq_trk_im                   (eq_trk_im),
      .ev_stuff                    (tr_stuff_event),
      .ev_tr_slip                  (tr_slip_event),
      .ev_block                    (tr_block_event),
      .ev_ovf                      (tr_ovf_event),
      .ev_tr_repeat                (tr_repeat_event),
      .ev_nco_step                 (tr_nco_step),
      .ev_clip_valid               (ing_clip_valid),
      .ev_clip_count               (ing_clip_count),
      .ev_clip_status              (ing_clip_status),
      .ev_los_status               (ing_los_status),
      .ev_los                      (ing_los_event),
      .ev_frame                    (sync_frame_event),
      .ev_frame_miss               (sync_frame_miss_event),
      .ev_frame_loss               (sync_frame_loss_event),
      .ev_frame_lock               (sync_frame_lock),
      .ev_frame_sym                (sync_frame_sym),
      .ev_frame_ref_tag            (sync_frame_ref_tag),
      .ev_freq_word                (sync_freq_word),
      .ev_eq_lock                  (eq_lock),
      .ev_cycle_slip               (cpr_slip_event),
      .ev_phase_mon                (cpr_phase_mon),
      .ev_singular                 (upd_singular),
      .ev_update                   (upd_update_event),
      .st_frame_lock               (st_frame_lock),
      .st_eq_lock                  (st_eq_lock),
      .st_slip                     (st_slip),
      .st_clip                     (st_clip),
      .st_los                      (st_los),
      .irq                         (irq)
  );

  // Deskew, DC, IQ and gain correction
  rk_ingest #(
      .LANE_SAMPLES(LANE_SAMPLES),
      .BLOCK_BEATS (BLOCK_BEATS)
  ) u_ingest (
      .clk(clk),
      .rst_n(dp_rst_n),
      .s_adc_xi(s_adc_xi),
      .s_adc_xq(s_adc_xq),
      .s_adc_yi(s_adc_yi),
      .s_adc_yq(s_adc_yq),
      .cfg_deskew_int({cfg_deskew_yq_int, cfg_deskew_yi_int, cfg_deskew_xq_int, cfg_deskew_xi_int}),
      .cfg_deskew_frac({
        cfg_deskew_yq_frac, cfg_deskew_yi_frac, cfg_deskew_xq_frac, cfg_deskew_xi_frac
      }),
      .cfg_dc_en(cfg_ingest_cfg_dc_en),
      .cfg_iq_en(cfg_ingest_cfg_iq_en),
      .cfg_gain_en(cfg_ingest_cfg_gain_en),
      .cfg_dc_shift(cfg_ingest_cfg_dc_shift),
      .cfg_iq_shift(cfg_ingest_cfg_iq_shift),
      .cfg_gain_shift(cfg_ingest_cfg_gain_shift),
      .cfg_clip_thresh(cfg_clip_cfg_thresh),
      .cfg_clip_win_log2(cfg_clip_cfg_win_log2),
      .cfg_los_on(cfg_los_cfg_on),
      .cfg_los_off(cfg_los_cfg_off),
      .cfg_los_blocks(cfg_los_cfg_blocks),
      .m_valid(ing_valid),
      .m_group_first(ing_group_first),
      .m_los(ing_los),
      .m_x_re(ing_x_re),
      .m_x_im(ing_x_im),
      .m_y_re(ing_y_re),
      .m_y_im(ing_y_im),
      .clip_valid(ing_clip_valid),
      .clip_count(ing_clip_count),
      .clip_status(ing_clip_status),
      .los_status(ing_los_status),
      .los_event(ing_los_event)
  );

  // Timing recovery
  rk_tr #(
      .LANE_SAMPLES(LANE_SAMPLES),
      .BLOCK_BEATS (BLOCK_BEATS)
  ) u_tr (
      .clk            (clk),
      .rst_n          (dp_rst_n),
      .s_valid        (ing_valid),
      .s_group_first  (ing_group_first),
      .s_los          (ing_los),
      .s_x_re         (ing_x_re),
      .s_x_im         (ing_x_im),
      .s_y_re         (ing_y_re),
      .s_y_im         (ing_y_im),
      .cd_valid       (cdc_valid),
      .cd_beat        (cdc_beat),
      .cd_tag         (cdc_tag),
      .cd_x_re        (cdc_x_re),
      .cd_x_im        (cdc_x_im),
      .cd_y_re        (cdc_y_re),
      .cd_y_im        (cdc_y_im),
      .cfg_kp_wide    (cfg_tr_cfg_kp_wide),
      .cfg_ki_wide    (cfg_tr_cfg_ki_wide),
      .cfg_kp_narrow  (cfg_tr_cfg_kp_narrow),
      .cfg_ki_narrow  (cfg_tr_cfg_ki_narrow),
      .cfg_acq_log2   (cfg_tr_cfg_acq_log2),
      .cfg_gear_blocks(cfg_tr_cfg_gear_blocks),
      .hold           (cd_flags[0]),
      .m_valid        (tr_valid),
      .m_beat         (tr_beat),
      .m_tag          (tr_tag),
      .m_los          (tr_los),
      .m_search       (tr_search),
      .m_x_re         (tr_x_re),
      .m_x_im         (tr_x_im),
      .m_y_re         (tr_y_re),
      .m_y_im         (tr_y_im),
      .stuff_event    (tr_stuff_event),
      .slip_event     (tr_slip_event),
      .block_event    (tr_block_event),
      .ovf_event      (tr_ovf_event),
      .repeat_event   (tr_repeat_event),
      .restart        (tr_restart),
      .nco_step       (tr_nco_step),
      .phase_valid    (tr_phase_valid),
      .phase_tag      (tr_phase_tag),
      .phase          (tr_phase)
  );

  // Loss-of-signal, restart and firmware freeze flags of each block, looked up by tag
  rk_tag_flags #(
      .WIDTH     (3),
      .DEPTH_LOG2(FLAG_RING_LOG2),
      .READS     (3)
  ) u_flags (
      .clk     (clk),
      .rst_n   (dp_rst_n),
      .wr_valid(tr_valid && tr_beat == {BEAT_W{1'b0}}),
      .wr_tag  (tr_tag),
      .wr_flags({upd_freeze, tr_restart, tr_los}),
      .rd_tag  ({eq_tag, trk_in_tag, cdc_tag}),
      .rd_flags({eq_flags, trk_flags, cd_flags})
  );

  // Keep the search flag of each block for rk_sync
  rk_tag_flags #(
      .WIDTH     (1),
      .DEPTH_LOG2(FLAG_RING_LOG2),
      .READS     (1)
  ) u_search_flags (
      .clk     (clk),
      .rst_n   (dp_rst_n),
      .wr_valid(tr_valid && tr_beat == {BEAT_W{1'b0}}),
      .wr_tag  (tr_tag),
      .wr_flags(tr_search),
      .rd_tag  (eq_tag),
      .rd_flags(eq_search)
  );

  // Look up the firmware freeze of each reported training block
  // A report names a block about 72 blocks behind tr_* at full width, beyond the 64 blocks of the
  // flag ring, so the freeze bit has a deeper ring of its own.
  rk_tag_flags #(
      .WIDTH     (1),
      .DEPTH_LOG2(REPORT_RING_LOG2),
      .READS     (1)
  ) u_report_flags (
      .clk     (clk),
      .rst_n   (dp_rst_n),
      .wr_valid(tr_valid && tr_beat == {BEAT_W{1'b0}}),
      .wr_tag  (tr_tag),
      .wr_flags(upd_freeze),
      .rd_tag  (sync_det_tag),
      .rd_flags(report_freeze)
  );

  // Freeze adaptation on the blocks of a firmware freeze or a loss of signal
  assign cd_freeze  = cd_flags[2] | cd_flags[0];
  assign trk_freeze = trk_flags[2] | trk_flags[0];

  // Chromatic dispersion compensation
  rk_cdc #(
      .LANE_SAMPLES(LANE_SAMPLES),
      .BLOCK_BEATS (BLOCK_BEATS)
  ) u_cdc (
      .clk          (clk),
      .rst_n        (dp_rst_n),
      .s_valid      (tr_valid),
      .s_beat       (tr_beat),
      .s_tag        (tr_tag),
      .s_x_re       (tr_x_re),
      .s_x_im       (tr_x_im),
      .s_y_re       (tr_y_re),
      .s_y_im       (tr_y_im),
      .cfg_fft_scale(cfg_fft_scale_cd_fwd),
      .commit_pend  (commit_pend),
      .commit_tag   (commit_tag),
      .cd_coef0_re  (cd_coef0_re),
      .cd_coef0_im  (cd_coef0_im),
      .cd_coef1_re  (cd_coef1_re),
      .cd_coef1_im  (cd_coef1_im),
      .cd_bank_sel  (cd_bank_sel),
      .cd_swap_pend (cd_swap_pend),
      .cd_swap_tag  (cd_swap_tag),
      .cd_swap_done (cd_swap_done),
      .m_valid      (cdc_valid),
      .m_beat       (cdc_beat),
      .m_tag        (cdc_tag),
      .m_x_re       (cdc_x_re),
      .m_x_im       (cdc_x_im),
      .m_y_re       (cdc_y_re),
      .m_y_im       (cdc_y_im)
  );

  // Frequency-domain equalizer and polarization tracker
  rk_mimo #(
      .LANE_SAMPLES(LANE_SAMPLES),
      .BLOCK_BEATS (BLOCK_BEATS)
  ) u_mimo (
      .clk               (clk),
      .rst_n             (dp_rst_n),
      .s_valid           (cdc_valid),
      .s_beat            (cdc_beat),
      .s_tag             (cdc_tag),
      .s_x_re            (cdc_x_re),
      .s_x_im            (cdc_x_im),
      .s_y_re            (cdc_y_re),
      .s_y_im            (cdc_y_im),
      .cfg_qam16         (cfg_mode_qam16),
      .cfg_fft_scale     (cfg_fft_scale_mimo_inv),
      .cfg_trk_shift     (cfg_upd_cfg_trk_shift),
      .cfg_eq_lock_thresh(cfg_upd_cfg_eq_lock_thresh),
      .commit_pend       (commit_pend),
      .commit_tag        (commit_tag),
      .freeze            (trk_freeze),
      .exchange_valid    (sync_exchange_valid),
      .exchange_tag      (sync_exchange_tag),
      .det_valid         (sync_det_valid),
      .det_confirm       (sync_det_confirm),
      .det_tag           (sync_det_tag),
      .det_frame_valid   (sync_det_frame_valid),
      .det_frame_tag     (sync_det_frame_tag),
      .det_frame         (sync_det_frame),
      .w_wr_valid        (upd_w_wr_valid),
      .w_wr_entry        (upd_w_wr_entry),
      .w_wr_beat         (upd_w_wr_beat),
      .w_wr_re           (upd_w_wr_re),
      .w_wr_im           (upd_w_wr_im),
      .w_one_valid       (w_one_valid),
      .w_one_bin         (w_one_bin),
      .w_one_entry       (w_one_entry),
      .w_one_re          (w_one_re),
      .w_one_im          (w_one_im),
      .w_rd_entry        (upd_w_rd_entry),
      .w_rd_beat         (upd_w_rd_beat),
      .w_rd_re           (mimo_w_rd_re),
      .w_rd_im           (mimo_w_rd_im),
      .tap_rd_bin        (tap_rd_bin),
      .tap_rd_entry      (tap_rd_entry),
      .tap_rd_re         (tap_rd_re),
      .tap_rd_im         (tap_rd_im),
      .swap_pend         (mimo_swap_pend),
      .swap_tag          (mimo_swap_tag),
      .swap_train        (mimo_swap_train_reg),
      .swap_done         (mimo_swap_done),
      .t_valid           (trk_in_valid),
      .t_beat            (trk_in_beat),
      .t_tag             (trk_in_tag),
      .t_x_re            (trk_in_x_re),
      .t_x_im            (trk_in_x_im),
      .t_y_re            (trk_in_y_re),
      .t_y_im            (trk_in_y_im),
      .m_valid           (eq_valid),
      .m_beat            (eq_beat),
      .m_tag             (eq_tag),
      .m_x_re            (eq_x_re),
      .m_x_im            (eq_x_im),
      .m_y_re            (eq_y_re),
      .m_y_im            (eq_y_im),
      .m_trk_re          (eq_trk_re),
      .m_trk_im          (eq_trk_im),
      .eq_lock           (eq_lock),
      .eq_lock_valid     (eq_lock_valid),
      .eq_lock_tag       (eq_lock_tag)
  );

  // Frame search and frequency offset
  rk_sync #(
      .LANE_SAMPLES(LANE_SAMPLES),
      .BLOCK_BEATS (BLOCK_BEATS)
  ) u_sync (
      .clk             (clk),
      .rst_n           (dp_rst_n),
      .s_valid         (eq_valid),
      .s_beat          (eq_beat),
      .s_tag           (eq_tag),
      .s_x_re          (eq_x_re),
      .s_x_im          (eq_x_im),
      .s_y_re          (eq_y_re),
      .s_y_im          (eq_y_im),
      .cfg_thresh      (cfg_sync_cfg_thresh),
      .cfg_miss_limit  (cfg_sync_cfg_miss_limit),
      .s_restart       (eq_flags[1]),
      .s_hold          (eq_flags[0] | ~eq_search),
      .frame_lock      (sync_frame_lock),
      .frame_conf      (sync_frame_conf),
      .frame_sym       (sync_frame_sym),
      .frame_ref_tag   (sync_frame_ref_tag),
      .frame_event     (sync_frame_event),
      .frame_miss_event(sync_frame_miss_event),
      .frame_loss_event(sync_frame_loss_event),
      .det_valid       (sync_det_valid),
      .det_sym         (sync_det_sym),
      .det_tag         (sync_det_tag),
      .det_confirm     (sync_det_confirm),
      .det_drop        (sync_det_drop),
      .exchange_valid  (sync_exchange_valid),
      .exchange_tag    (sync_exchange_tag),
      .det_peak_valid  (sync_det_peak_valid),
      .det_peak_tag    (sync_det_peak_tag),
      .det_peak        (sync_det_peak),
      .det_frame_valid (sync_det_frame_valid),
      .det_frame_tag   (sync_det_frame_tag),
      .det_frame       (sync_det_frame),
      .freq_word       (sync_freq_word),
      .freq_tag        (sync_freq_tag),
      .freq_upd        (sync_freq_upd)
  );

  // Carrier phase recovery
  rk_cpr #(
      .LANE_SAMPLES(LANE_SAMPLES),
      .BLOCK_BEATS (BLOCK_BEATS)
  ) u_cpr (
      .clk                 (clk),
      .rst_n               (dp_rst_n),
      .s_valid             (eq_valid),
      .s_beat              (eq_beat),
      .s_tag               (eq_tag),
      .s_x_re              (eq_x_re),
      .s_x_im              (eq_x_im),
      .s_y_re              (eq_y_re),
      .s_y_im              (eq_y_im),
      .freq_word           (sync_freq_word),
      .freq_tag            (sync_freq_tag),
      .freq_upd            (sync_freq_upd),
      .frame_lock          (sync_frame_lock),
      .frame_conf          (sync_frame_conf),
      .frame_sym           (sync_frame_sym),
      .frame_ref_tag       (sync_frame_ref_tag),
      .cfg_qam16           (cfg_mode_qam16),
      .cfg_slip_blocks_log2(cfg_cpr_cfg_slip_blocks_log2),
      .commit_pend         (commit_pend),
      .commit_tag          (commit_tag),
      .m_valid             (cpr_valid),
      .m_beat              (cpr_beat),
      .m_tag               (cpr_tag),
      .m_x_re              (cpr_x_re),
      .m_x_im              (cpr_x_im),
      .m_y_re              (cpr_y_re),
      .m_y_im              (cpr_y_im),
      .m_phase_x           (cpr_phase_x),
      .m_phase_y           (cpr_phase_y),
      .m_dec_x             (cpr_dec_x),
      .m_dec_y             (cpr_dec_y),
      .m_frame_lock        (cpr_frame_lock),
      .m_frame_conf        (cpr_frame_conf),
      .m_frame_sym         (cpr_frame_sym),
      .m_frame_ref_tag     (cpr_frame_ref_tag),
      .slip_event          (cpr_slip_event),
      .phase_mon           (cpr_phase_mon),
      .c_valid             (cpr_c_valid),
      .c_beat              (cpr_c_beat),
      .c_tag               (cpr_c_tag),
      .c_frame_lock        (cpr_c_frame_lock),
      .c_frame_conf        (cpr_c_frame_conf),
      .c_frame_sym         (cpr_c_frame_sym),
      .c_frame_ref_tag     (cpr_c_frame_ref_tag),
      .c_qam16             (cpr_c_qam16),
      .c_x_re              (cpr_c_x_re),
      .c_x_im              (cpr_c_x_im),
      .c_y_re              (cpr_c_y_re),
      .c_y_im              (cpr_c_y_im),
      .c_phase_x           (cpr_c_phase_x),
      .c_phase_y           (cpr_c_phase_y)
  );

  // Max-log demapper
  rk_demap #(
      .LANE_SAMPLES(LANE_SAMPLES),
      .BLOCK_BEATS (BLOCK_BEATS)
  ) u_demap (
      .clk            (clk),
      .rst_n          (dp_rst_n),
      .s_valid        (cpr_valid),
      .s_beat         (cpr_beat),
      .s_tag          (cpr_tag),
      .s_x_re         (cpr_x_re),
      .s_x_im         (cpr_x_im),
      .s_y_re         (cpr_y_re),
      .s_y_im         (cpr_y_im),
      .noise_scale    (noise_scale),
      .cfg_noise_ovr  (cfg_mode_noise_ovr),
      .mon_scale_valid(mon_scale_valid),
      .mon_scale_tag  (mon_scale_tag),
      .mon_scale_x    (mon_scale_x),
      .mon_scale_y    (mon_scale_y),
      .cfg_qam16      (cfg_mode_qam16),
      .beat_qam16     (demap_qam16),
      .commit_pend    (commit_pend),
      .commit_tag     (commit_tag),
      .commit_done    (commit_done),
      .frame_lock     (cpr_frame_lock),
      .frame_sym      (cpr_frame_sym),
      .frame_ref_tag  (cpr_frame_ref_tag),
      .m_llr_valid    (m_llr_valid),
      .m_llr_x        (m_llr_x),
      .m_llr_y        (m_llr_y),
      .m_llr_sof      (m_llr_sof),
      .m_llr_sof_pos  (m_llr_sof_pos),
      .m_llr_qam16    (m_llr_qam16),
      .m_llr_block    (llr_block)
  );

  // Mark a pending weight swap that carries training-derived weights
  always @(posedge clk) begin
    if (!dp_rst_n) begin
      mimo_swap_train_reg <= 1'b0;
    end else if (upd_swap_req && !mimo_swap_pend) begin
      mimo_swap_train_reg <= upd_swap_train;
    end else if (mimo_swap_done) begin
      mimo_swap_train_reg <= 1'b0;
    end
  end

  // Adaptation engine
  rk_upd #(
      .LANE_SAMPLES(LANE_SAMPLES),
      .BLOCK_BEATS (BLOCK_BEATS)
  ) u_upd (
      .clk           (clk),
      .rst_n         (dp_rst_n),
      .cd_valid      (cdc_valid),
      .cd_beat       (cdc_beat),
      .cd_tag        (cdc_tag),
      .cd_x_re       (cdc_x_re),
      .cd_x_im       (cdc_x_im),
      .cd_y_re       (cdc_y_re),
      .cd_y_im       (cdc_y_im),
      .t_valid       (trk_in_valid),
      .t_beat        (trk_in_beat),
      .t_tag         (trk_in_tag),
      .t_x_re        (trk_in_x_re),
      .t_x_im        (trk_in_x_im),
      .t_y_re        (trk_in_y_re),
      .t_y_im        (trk_in_y_im),
      .y_valid       (eq_valid),
      .y_beat        (eq_beat),
      .y_tag         (eq_tag),
      .y_x_re        (eq_x_re),
      .y_x_im        (eq_x_im),
      .y_y_re        (eq_y_re),
      .y_y_im        (eq_y_im),
      .y_trk_re      (eq_trk_re),
      .y_trk_im      (eq_trk_im),
      // The route keys on the confirmed frame lock, so a lock that is withdrawn never feeds the known-symbol error
      .y_frame_lock  (sync_frame_conf),
      .c_valid       (cpr_c_valid),
      .c_beat        (cpr_c_beat),
      .c_tag         (cpr_c_tag),
      .c_frame_lock  (cpr_c_frame_lock),
      .c_frame_conf  (cpr_c_frame_conf),
      .c_frame_sym   (cpr_c_frame_sym),
      .c_frame_ref_tag(cpr_c_frame_ref_tag),
      .c_qam16       (cpr_c_qam16),
      .c_x_re        (cpr_c_x_re),
      .c_x_im        (cpr_c_x_im),
      .c_y_re        (cpr_c_y_re),
      .c_y_im        (cpr_c_y_im),
      .c_phase_x     (cpr_c_phase_x),
      .c_phase_y     (cpr_c_phase_y),
      .p_valid       (cpr_valid),
      .p_beat        (cpr_beat),
      .p_tag         (cpr_tag),
      .p_phase_x     (cpr_phase_x),
      .p_phase_y     (cpr_phase_y),
      .p_dec_x       (cpr_dec_x),
      .p_dec_y       (cpr_dec_y),
      .freq_word     (sync_freq_word),
      .frame_lock    (cpr_frame_lock),
      .frame_sym     (cpr_frame_sym),
      .frame_ref_tag (cpr_frame_ref_tag),
      .det_valid     (sync_det_valid),
      .det_sym       (sync_det_sym),
      .det_tag       (sync_det_tag),
      .det_confirm   (sync_det_confirm),
      .det_drop      (sync_det_drop),
      .det_peak_valid(sync_det_peak_valid),
      .det_peak_tag  (sync_det_peak_tag),
      .det_peak      (sync_det_peak),
      .tr_phase_valid(tr_phase_valid),
      .tr_phase_tag  (tr_phase_tag),
      .tr_phase      (tr_phase),
      .mimo_lock_valid(eq_lock_valid),
      .mimo_lock_tag (eq_lock_tag),
      .mimo_lock     (eq_lock),
      .cfg_hest_en   (cfg_upd_cfg_hest_en),
      .cfg_qam16     (upd_qam16),
      .cfg_mu_shift  (upd_mu_shift),
      .cfg_err_mode  (upd_err_mode),
      .freeze        (cd_freeze),
      .report_freeze (report_freeze),
      .w_wr_valid    (upd_w_wr_valid),
      .w_wr_entry    (upd_w_wr_entry),
      .w_wr_beat     (upd_w_wr_beat),
      .w_wr_re       (upd_w_wr_re),
      .w_wr_im       (upd_w_wr_im),
      .w_rd_entry    (upd_w_rd_entry),
      .w_rd_beat     (upd_w_rd_beat),
      .w_rd_re       (mimo_w_rd_re),
      .w_rd_im       (mimo_w_rd_im),
      .swap_req      (upd_swap_req),
      .swap_train    (upd_swap_train),
      .swap_pend     (mimo_swap_pend),
      .busy          (upd_busy),
      .update_event  (upd_update_event),
      .hest_drop     (),
      .singular      (upd_singular),
      .h_valid       (upd_h_valid),
      .h_id          (upd_h_id),
      .h_re          (upd_h_re),
      .h_im          (upd_h_im),
      .hi_valid      (cdiv_valid),
      .hi_id         (cdiv_id),
      .hi_singular   (cdiv_singular),
      .hi_re         (cdiv_re),
      .hi_im         (cdiv_im)
  );

  // Channel inversion engines
  rk_cdiv #(
      .LANE_SAMPLES(LANE_SAMPLES),
      .BLOCK_BEATS (BLOCK_BEATS)
  ) u_cdiv (
      .clk       (clk),
      .rst_n     (dp_rst_n),
      .s_valid   (upd_h_valid),
      .s_id      (upd_h_id),
      .s_re      (upd_h_re),
      .s_im      (upd_h_im),
      .m_valid   (cdiv_valid),
      .m_id      (cdiv_id),
      .m_re      (cdiv_re),
      .m_im      (cdiv_im),
      .m_singular(cdiv_singular)
  );

endmodule
