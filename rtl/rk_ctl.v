// Control unit

`include "rk_defs.vh"
`include "rk_regs.vh"

module rk_ctl #(
    parameter LANE_SAMPLES = 160,
    parameter BLOCK_BEATS  = 1
) (
    input wire clk,
    input wire rst_n,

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

    // Datapath reset and adaptation
    output wire dp_rst_n,
    output wire freeze,
    output wire upd_freeze,

    // Active configuration
    output wire        cfg_mode_qam16,
    output wire        cfg_mode_noise_ovr,
    output wire [15:0] cfg_noise_scale_value,
    output wire [ 7:0] cfg_fft_scale_cd_fwd,
    output wire [ 7:0] cfg_fft_scale_mimo_inv,
    output wire [ 4:0] cfg_deskew_xi_int,
    output wire [ 3:0] cfg_deskew_xi_frac,
    output wire [ 4:0] cfg_deskew_xq_int,
    output wire [ 3:0] cfg_deskew_xq_frac,
    output wire [ 4:0] cfg_deskew_yi_int,
    output wire [ 3:0] cfg_deskew_yi_frac,
    output wire [ 4:0] cfg_deskew_yq_int,
    output wire [ 3:0] cfg_deskew_yq_frac,
    output wire        cfg_ingest_cfg_dc_en,
    output wire        cfg_ingest_cfg_iq_en,
    output wire        cfg_ingest_cfg_gain_en,
    output wire [ 3:0] cfg_ingest_cfg_dc_shift,
    output wire [ 3:0] cfg_ingest_cfg_iq_shift,
    output wire [ 3:0] cfg_ingest_cfg_gain_shift,
    output wire [15:0] cfg_clip_cfg_thresh,
    output wire [ 3:0] cfg_clip_cfg_win_log2,
    output wire [11:0] cfg_los_cfg_on,
    output wire [11:0] cfg_los_cfg_off,
    output wire [ 7:0] cfg_los_cfg_blocks,
    output wire [ 3:0] cfg_tr_cfg_kp_wide,
    output wire [ 3:0] cfg_tr_cfg_ki_wide,
    output wire [ 3:0] cfg_tr_cfg_kp_narrow,
    output wire [ 3:0] cfg_tr_cfg_ki_narrow,
    output wire [ 3:0] cfg_tr_cfg_acq_log2,
    output wire [ 7:0] cfg_tr_cfg_gear_blocks,
    output wire [15:0] cfg_sync_cfg_thresh,
    output wire [ 3:0] cfg_sync_cfg_miss_limit,
    output wire [ 3:0] cfg_cpr_cfg_slip_blocks_log2,
    output wire [ 3:0] cfg_upd_cfg_mu_shift,
    output wire [ 3:0] cfg_upd_cfg_trk_shift,
    output wire [15:0] cfg_upd_cfg_eq_lock_thresh,
    output wire        cfg_upd_cfg_hest_en,
    output wire [ 2:0] cfg_upd_cfg_err_mode,

    // Commit
    output wire                 commit_pend,
    output wire [`RK_TAG_W-1:0] commit_tag,
    input  wire                 commit_done,

    // Mode and step applied to the block on cdc_*
    output wire       upd_qam16,
    output wire [3:0] upd_mu_shift,
    output wire [2:0] upd_err_mode,

    // Streams watched for tag allocation
    input wire                  tr_valid,
    input wire [`RK_BEAT_W-1:0] tr_beat,
    input wire [ `RK_TAG_W-1:0] tr_tag,
    input wire                  cdc_valid,
    input wire [`RK_BEAT_W-1:0] cdc_beat,
    input wire [ `RK_TAG_W-1:0] cdc_tag,
    input wire                  cdc_freeze,

    // CD coefficient store
    output wire [256*`RK_COEF_W-1:0] cd_coef0_re,
    output wire [256*`RK_COEF_W-1:0] cd_coef0_im,
    output wire [256*`RK_COEF_W-1:0] cd_coef1_re,
    output wire [256*`RK_COEF_W-1:0] cd_coef1_im,
    output wire                      cd_bank_sel,
    output wire                      cd_swap_pend,
    output wire [     `RK_TAG_W-1:0] cd_swap_tag,
    input  wire                      cd_swap_done,

    // Weight swap
    output wire                 mimo_swap_pend,
    output wire [`RK_TAG_W-1:0] mimo_swap_tag,
    input  wire                 mimo_swap_done,
    input  wire                 upd_swap_req,
    input  wire                 upd_swap_train,
    input  wire                 upd_busy,

    // Single weight access
    output wire                  w_one_valid,
    output wire [           7:0] w_one_bin,
    output wire [           1:0] w_one_entry,
    output wire [`RK_COEF_W-1:0] w_one_re,
    output wire [`RK_COEF_W-1:0] w_one_im,
    output wire [           7:0] tap_rd_bin,
    output wire [           1:0] tap_rd_entry,
    input  wire [`RK_COEF_W-1:0] tap_rd_re,
    input  wire [`RK_COEF_W-1:0] tap_rd_im,

    // Demapper scale
    output wire [         15:0] noise_scale,
    output wire                 mon_scale_valid,
    output wire [`RK_TAG_W-1:0] mon_scale_tag,
    output wire [         15:0] mon_scale_x,
    output wire [         15:0] mon_scale_y,

    // Monitor inputs from rk_cpr and rk_demap
    input wire                                               mon_valid,
    input wire [                             `RK_BEAT_W-1:0] mon_beat,
    input wire [                              `RK_TAG_W-1:0] mon_tag,
    input wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] mon_x_re,
    input wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] mon_x_im,
    input wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] mon_y_re,
    input wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] mon_y_im,
    input wire [        `RK_BLOCK_SYMBOLS/BLOCK_BEATS*4-1:0] mon_dec_x,
    input wire [        `RK_BLOCK_SYMBOLS/BLOCK_BEATS*4-1:0] mon_dec_y,
    input wire                                               mon_qam16,
    input wire                                               mon_frame_lock,
    input wire                                               mon_frame_conf,
    input wire [                                        6:0] mon_frame_sym,
    input wire [                              `RK_TAG_W-1:0] mon_frame_ref_tag,
    input wire                                               llr_block,

    // Tracker matrix with the rk_mimo output stream
    input wire                    eq_valid,
    input wire [  `RK_BEAT_W-1:0] eq_beat,
    input wire [   `RK_TAG_W-1:0] eq_tag,
    input wire [4*`RK_COEF_W-1:0] eq_trk_re,
    input wire [4*`RK_COEF_W-1:0] eq_trk_im,

    // Events and status from the units
    input wire                  ev_stuff,
    input wire                  ev_tr_slip,
    input wire                  ev_block,
    input wire                  ev_ovf,
    input wire                  ev_tr_repeat,
    input wire [          31:0] ev_nco_step,
    input wire                  ev_clip_valid,
    input wire [          31:0] ev_clip_count,
    input wire                  ev_clip_status,
    input wire                  ev_los_status,
    input wire                  ev_los,
    input wire                  ev_frame,
    input wire                  ev_frame_miss,
    input wire                  ev_frame_loss,
    input wire                  ev_frame_lock,
    input wire [           6:0] ev_frame_sym,
    input wire [ `RK_TAG_W-1:0] ev_frame_ref_tag,
    input wire [`RK_FREQ_W-1:0] ev_freq_word,
    input wire                  ev_eq_lock,
    input wire [           1:0] ev_cycle_slip,
    input wire [          15:0] ev_phase_mon,
    input wire [           1:0] ev_singular,
    input wire                  ev_update,

    // Status port
    output wire st_frame_lock,
    output wire st_eq_lock,
    output wire st_slip,
    output wire st_clip,
    output wire st_los,
    output wire irq
);

  localparam TAG_W = `RK_TAG_W;
  localparam W = `RK_COEF_W;
  localparam SHADOWS = 14;
  localparam STATUS_W = 9;
  localparam COUNTERS = 24;
  localparam FRAME_W = 7;

  genvar index;

  // Slave and register map
  wire write_fire;
  wire write_wait;
  wire [11:0] write_addr;
  wire [31:0] write_data;
  wire [3:0] write_strobe;
  wire [31:0] byte_mask;
  wire full_strobe;
  wire [1:0] write_resp;
  wire read_fire;
  wire [11:0] read_addr;
  wire [1:0] read_kind;
  wire [31:0] read_value;
  wire [1:0] read_resp;
  wire [STATUS_W-1:0] irq_en;
  wire [7:0] cd_addr;
  wire tap_addr_write;

  // Configuration
  wire [SHADOWS*32-1:0] shadow_words;
  wire [SHADOWS*32-1:0] active_words;
  wire [31:0] active_word[0:SHADOWS-1];
  wire ctrl_dp_en;
  wire ctrl_upd_freeze;
  wire soft_busy;

  // Commands and tags
  wire cmd_write;
  wire cmd_refused;
  wire commit_request;
  wire count_clear;
  wire upd_frozen;
  wire [TAG_W-1:0] freeze_tag;
  wire [FRAME_W-1:0] cdc_last;
  wire [FRAME_W-1:0] frame_block;

  // Resets
  wire ctrl_write;
  wire dp_enabled;
  wire dp_reset_start;

  // Status
  wire [STATUS_W-1:0] status_value;
  wire [STATUS_W-1:0] status_clear;

  // Coefficient access
  wire cd_data_ok;
  wire [W-1:0] cd_rd_re;
  wire [W-1:0] cd_rd_im;

  // Counters in map order from CNT_STUFF
  wire [COUNTERS*32-1:0] counts;

  // Monitor and tap readout
  wire mon_cpr_lock;
  wire mon_eq_lock_qam16;
  wire mon_eq_lock;
  wire [31:0] mon_snr_x;
  wire [31:0] mon_snr_y;
  wire [31:0] mon_noise_x;
  wire [31:0] mon_noise_y;
  wire [15:0] mon_est_x;
  wire [15:0] mon_est_y;
  wire [9:0] mon_errors_x;
  wire [9:0] mon_bits_x;
  wire [9:0] mon_errors_y;
  wire [9:0] mon_bits_y;
  wire [15:0] mon_snr_windows;
  wire [15:0] mon_pilot_windows;
  wire [1:0] pilot_errors_x;
  wire [1:0] pilot_errors_y;
  wire tap_read;
  wire [9:0] tap_index;
  wire [1:0] tap_space;
  wire [7:0] tap_gen;
  wire [7:0] tap_trk_tag;
  wire tap_met;
  wire [W-1:0] tap_trk_re;
  wire [W-1:0] tap_trk_im;
  wire cd_rd_bank;
  wire [7:0] cd_rd_bin;
  wire swap_blind_done;
  wire swap_train_done;

  // A frame is 128 blocks
  wire unused_inputs = ev_frame_ref_tag[TAG_W-1];

  // Hold the AXI channels
  rk_ctl_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .write_wait    (write_wait),
      .write_resp    (write_resp),
      .write_fire    (write_fire),
      .write_addr    (write_addr),
      .write_data    (write_data),
      .write_strobe  (write_strobe),
      .read_fire     (read_fire),
      .read_addr     (read_addr),
      .read_kind     (read_kind),
      .read_value    (read_value),
      .read_resp     (read_resp),
      .cd_rd_re      (cd_rd_re),
      .cd_rd_im      (cd_rd_im),
      .tap_rd_re     (tap_rd_re),
      .tap_rd_im     (tap_rd_im),
      .trk_rd_re     (tap_trk_re),
      .trk_rd_im     (tap_trk_im)
  );

  // Decode the register map
  assign frame_block = cdc_last - ev_frame_ref_tag[FRAME_W-1:0];

  rk_ctl_regs #(
      .LANE_SAMPLES(LANE_SAMPLES),
      .BLOCK_BEATS (BLOCK_BEATS),
      .SHADOWS     (SHADOWS),
      .STATUS_W    (STATUS_W),
      .COUNTERS    (COUNTERS)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .write_fire       (write_fire),
      .write_addr       (write_addr),
      .write_data       (write_data),
      .write_strobe     (write_strobe),
      .write_wait       (write_wait),
      .write_resp       (write_resp),
      .read_fire        (read_fire),
      .read_addr        (read_addr),
      .read_kind        (read_kind),
      .read_value       (read_value),
      .read_resp        (read_resp),
      .full_strobe      (full_strobe),
      .byte_mask        (byte_mask),
      .cmd_write        (cmd_write),
      .ctrl_write       (ctrl_write),
      .status_clear     (status_clear),
      .irq_en           (irq_en),
      .cd_data_ok       (cd_data_ok),
      .tap_addr_write   (tap_addr_write),
      .w_one_valid      (w_one_valid),
      .w_one_bin        (w_one_bin),
      .w_one_entry      (w_one_entry),
      .w_one_re         (w_one_re),
      .w_one_im         (w_one_im),
      .tap_rd_bin       (tap_rd_bin),
      .tap_rd_entry     (tap_rd_entry),
      .cd_addr          (cd_addr),
      .cd_rd_bank       (cd_rd_bank),
      .cd_rd_bin        (cd_rd_bin),
      .tap_read         (tap_read),
      .tap_index        (tap_index),
      .tap_space        (tap_space),
      .tap_gen          (tap_gen),
      .tap_trk_tag      (tap_trk_tag),
      .tap_met          (tap_met),
      .ctrl_dp_en       (ctrl_dp_en),
      .ctrl_upd_freeze  (ctrl_upd_freeze),
      .soft_busy        (soft_busy),
      .dp_enabled       (dp_enabled),
      .freeze           (freeze),
      .upd_busy         (upd_busy),
      .cmd_refused      (cmd_refused),
      .cd_bank_sel      (cd_bank_sel),
      .cd_swap_pend     (cd_swap_pend),
      .cd_swap_tag      (cd_swap_tag),
      .mimo_swap_pend   (mimo_swap_pend),
      .mimo_swap_tag    (mimo_swap_tag),
      .commit_pend      (commit_pend),
      .commit_tag       (commit_tag),
      .freeze_tag       (freeze_tag),
      .upd_frozen       (upd_frozen),
      .shadow_words     (shadow_words),
      .status_value     (status_value),
      .counts           (counts),
      .st_frame_lock    (st_frame_lock),
      .st_eq_lock       (st_eq_lock),
      .st_clip          (st_clip),
      .st_los           (st_los),
      .ev_nco_step      (ev_nco_step),
      .ev_freq_word     (ev_freq_word),
      .ev_frame_sym     (ev_frame_sym),
      .frame_block      (frame_block),
      .ev_phase_mon     (ev_phase_mon),
      .mon_cpr_lock     (mon_cpr_lock),
      .mon_snr_x        (mon_snr_x),
      .mon_snr_y        (mon_snr_y),
      .mon_noise_x      (mon_noise_x),
      .mon_noise_y      (mon_noise_y),
      .mon_est_x        (mon_est_x),
      .mon_est_y        (mon_est_y),
      .mon_errors_x     (mon_errors_x),
      .mon_bits_x       (mon_bits_x),
      .mon_errors_y     (mon_errors_y),
      .mon_bits_y       (mon_bits_y),
      .mon_snr_windows  (mon_snr_windows),
      .mon_pilot_windows(mon_pilot_windows)
  );

  // Allocate tags and hold the pending requests
  rk_ctl_tags u_tags (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dp_rst_n            (dp_rst_n),
      .dp_enabled          (dp_enabled),
      .dp_reset_start      (dp_reset_start),
      .tr_valid            (tr_valid),
      .tr_beat             (tr_beat),
      .tr_tag              (tr_tag),
      .cdc_valid           (cdc_valid),
      .cdc_beat            (cdc_beat),
      .cdc_tag             (cdc_tag),
      .cmd_write           (cmd_write),
      .cmd_data            (write_data),
      .full_strobe         (full_strobe),
      .cmd_refused         (cmd_refused),
      .upd_frozen          (upd_frozen),
      .commit_request      (commit_request),
      .count_clear         (count_clear),
      .upd_swap_req        (upd_swap_req),
      .upd_swap_train      (upd_swap_train),
      .commit_done         (commit_done),
      .cd_swap_done        (cd_swap_done),
      .mimo_swap_done      (mimo_swap_done),
      .commit_pend         (commit_pend),
      .commit_tag          (commit_tag),
      .cd_swap_pend        (cd_swap_pend),
      .cd_swap_tag         (cd_swap_tag),
      .mimo_swap_pend      (mimo_swap_pend),
      .mimo_swap_tag       (mimo_swap_tag),
      .cd_bank_sel         (cd_bank_sel),
      .cdc_last            (cdc_last),
      .swap_blind_done     (swap_blind_done),
      .swap_train_done     (swap_train_done),
      .ctrl_write          (ctrl_write),
      .ctrl_freeze_data    (write_data[`RK_CTRL_UPD_FREEZE_LSB]),
      .ctrl_upd_freeze     (ctrl_upd_freeze),
      .cdc_freeze          (cdc_freeze),
      .freeze_tag          (freeze_tag),
      .upd_freeze          (upd_freeze),
      .cfg_mode_qam16      (cfg_mode_qam16),
      .cfg_upd_cfg_mu_shift(cfg_upd_cfg_mu_shift),
      .cfg_upd_cfg_err_mode(cfg_upd_cfg_err_mode),
      .upd_qam16           (upd_qam16),
      .upd_mu_shift        (upd_mu_shift),
      .upd_err_mode        (upd_err_mode)
  );

  // Keep the configuration and drive the datapath reset
  rk_ctl_cfg #(
      .SHADOWS(SHADOWS)
  ) u_cfg (
      .clk            (clk),
      .rst_n          (rst_n),
      .write_fire     (write_fire),
      .write_addr     (write_addr),
      .write_data     (write_data),
      .byte_mask      (byte_mask),
      .ctrl_write     (ctrl_write),
      .commit         (commit_request),
      .ev_los_status  (ev_los_status),
      .shadow_words   (shadow_words),
      .active_words   (active_words),
      .ctrl_dp_en     (ctrl_dp_en),
      .ctrl_upd_freeze(ctrl_upd_freeze),
      .soft_busy      (soft_busy),
      .dp_enabled     (dp_enabled),
      .dp_reset_start (dp_reset_start),
      .freeze         (freeze)
  );

  generate
    for (index = 0; index < SHADOWS; index = index + 1) begin : g_word
      assign active_word[index] = active_words[index*32+:32];
    end
  endgenerate

  // Read taps, CD banks and the tracker
  rk_ctl_tap u_tap (
      .clk         (clk),
      .rst_n       (rst_n),
      .dp_rst_n    (dp_rst_n),
      .addr_write  (tap_addr_write),
      .addr_index  (write_data[`RK_TAP_ADDR_INDEX_MSB:`RK_TAP_ADDR_INDEX_LSB]),
      .addr_space  (write_data[`RK_TAP_ADDR_SPACE_MSB:`RK_TAP_ADDR_SPACE_LSB]),
      .addr_strobe (write_strobe[1:0]),
      .read_ok     (tap_read),
      .index       (tap_index),
      .space       (tap_space),
      .stat_gen    (tap_gen),
      .stat_trk_tag(tap_trk_tag),
      .stat_met    (tap_met),
      .trk_re      (tap_trk_re),
      .trk_im      (tap_trk_im),
      .swap_done   (mimo_swap_done),
      .eq_valid    (eq_valid),
      .eq_beat     (eq_beat),
      .eq_tag      (eq_tag),
      .eq_trk_re   (eq_trk_re),
      .eq_trk_im   (eq_trk_im)
  );

  // Measure SNR, noise and pilot errors
  rk_ctl_mon #(
      .LANE_SAMPLES(LANE_SAMPLES),
      .BLOCK_BEATS (BLOCK_BEATS)
  ) u_mon (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_rst_n       (dp_rst_n),
      .cfg_qam16      (cfg_mode_qam16),
      .s_valid        (mon_valid),
      .s_beat         (mon_beat),
      .s_tag          (mon_tag),
      .s_x_re         (mon_x_re),
      .s_x_im         (mon_x_im),
      .s_y_re         (mon_y_re),
      .s_y_im         (mon_y_im),
      .s_dec_x        (mon_dec_x),
      .s_dec_y        (mon_dec_y),
      .s_qam16        (mon_qam16),
      .s_frame_lock   (mon_frame_lock),
      .s_frame_conf   (mon_frame_conf),
      .s_frame_sym    (mon_frame_sym),
      .s_frame_ref_tag(mon_frame_ref_tag),
      .scale_valid    (mon_scale_valid),
      .scale_tag      (mon_scale_tag),
      .scale_x        (mon_scale_x),
      .scale_y        (mon_scale_y),
      .pilot_errors_x (pilot_errors_x),
      .pilot_errors_y (pilot_errors_y),
      .eq_lock_qam16  (mon_eq_lock_qam16),
      .eq_lock        (mon_eq_lock),
      .cpr_lock       (mon_cpr_lock),
      .snr_x          (mon_snr_x),
      .snr_y          (mon_snr_y),
      .noise_x        (mon_noise_x),
      .noise_y        (mon_noise_y),
      .est_x          (mon_est_x),
      .est_y          (mon_est_y),
      .window_errors_x(mon_errors_x),
      .window_bits_x  (mon_bits_x),
      .window_errors_y(mon_errors_y),
      .window_bits_y  (mon_bits_y),
      .snr_windows    (mon_snr_windows),
      .pilot_windows  (mon_pilot_windows)
  );

  // Store CD coefficients
  rk_ctl_cd_store u_cd_store (
      .clk     (clk),
      .wr_en   (cd_data_ok),
      .wr_bank (~cd_bank_sel),
      .wr_bin  (cd_addr),
      .wr_re   (write_data[`RK_CD_DATA_RE_MSB:`RK_CD_DATA_RE_LSB]),
      .wr_im   (write_data[`RK_CD_DATA_IM_MSB:`RK_CD_DATA_IM_LSB]),
      .rd_bank (cd_rd_bank),
      .rd_bin  (cd_rd_bin),
      .rd_re   (cd_rd_re),
      .rd_im   (cd_rd_im),
      .coef0_re(cd_coef0_re),
      .coef0_im(cd_coef0_im),
      .coef1_re(cd_coef1_re),
      .coef1_im(cd_coef1_im)
  );

  // Collect status and counts
  rk_ctl_status #(
      .BLOCK_BEATS(BLOCK_BEATS)
  ) u_status (
      .clk             (clk),
      .rst_n           (rst_n),
      .dp_rst_n        (dp_rst_n),
      .power_lock_qam16(mon_eq_lock_qam16),
      .power_lock      (mon_eq_lock),
      .cfg_qam16       (cfg_mode_qam16),
      .commit_pend     (commit_pend),
      .commit_tag      (commit_tag),
      .eq_valid        (eq_valid),
      .eq_beat         (eq_beat),
      .eq_tag          (eq_tag),
      .count_clear   (count_clear),
      .status_clear  (status_clear),
      .irq_en        (irq_en),
      .status        (status_value),
      .counts        (counts),
      .ev_stuff      (ev_stuff),
      .ev_tr_slip    (ev_tr_slip),
      .ev_block      (ev_block),
      .ev_ovf        (ev_ovf),
      .ev_tr_repeat  (ev_tr_repeat),
      .ev_clip_valid (ev_clip_valid),
      .ev_clip_count (ev_clip_count),
      .ev_clip_status(ev_clip_status),
      .ev_los_status (ev_los_status),
      .ev_los        (ev_los),
      .ev_frame      (ev_frame),
      .ev_frame_miss (ev_frame_miss),
      .ev_frame_loss (ev_frame_loss),
      .ev_frame_lock (ev_frame_lock),
      .ev_eq_lock    (ev_eq_lock),
      .ev_cycle_slip (ev_cycle_slip),
      .ev_singular   (ev_singular),
      .ev_update     (ev_update),
      .ev_cpr_lock   (mon_cpr_lock),
      .ev_pilot_x    (pilot_errors_x),
      .ev_pilot_y    (pilot_errors_y),
      .ev_swap_blind (swap_blind_done),
      .ev_swap_train (swap_train_done),
      .ev_llr_block  (llr_block),
      .cd_swap_done  (cd_swap_done),
      .mimo_swap_done(mimo_swap_done),
      .st_frame_lock (st_frame_lock),
      .st_eq_lock    (st_eq_lock),
      .st_slip       (st_slip),
      .st_clip       (st_clip),
      .st_los        (st_los),
      .irq           (irq)
  );

  // Drive outputs
  // Hold the datapath in reset from the first cycle of rst_n, before the register is reset
  assign dp_rst_n = dp_enabled & rst_n;
  assign noise_scale = active_word[1][`RK_NOISE_SCALE_VALUE_MSB:`RK_NOISE_SCALE_VALUE_LSB];

  assign cfg_mode_qam16 = active_word[0][`RK_MODE_QAM16_LSB];
  assign cfg_mode_noise_ovr = active_word[0][`RK_MODE_NOISE_OVR_LSB];
  assign cfg_noise_scale_value = active_word[1][`RK_NOISE_SCALE_VALUE_MSB:`RK_NOISE_SCALE_VALUE_LSB];
  assign cfg_fft_scale_cd_fwd = active_word[2][`RK_FFT_SCALE_CD_FWD_MSB:`RK_FFT_SCALE_CD_FWD_LSB];
  assign cfg_fft_scale_mimo_inv = active_word[2][`RK_FFT_SCALE_MIMO_INV_MSB:`RK_FFT_SCALE_MIMO_INV_LSB];
  assign cfg_deskew_xi_int = active_word[3][`RK_DESKEW_XI_INT_MSB:`RK_DESKEW_XI_INT_LSB];
  assign cfg_deskew_xi_frac = active_word[3][`RK_DESKEW_XI_FRAC_MSB:`RK_DESKEW_XI_FRAC_LSB];
  assign cfg_deskew_xq_int = active_word[4][`RK_DESKEW_XQ_INT_MSB:`RK_DESKEW_XQ_INT_LSB];
  assign cfg_deskew_xq_frac = active_word[4][`RK_DESKEW_XQ_FRAC_MSB:`RK_DESKEW_XQ_FRAC_LSB];
  assign cfg_deskew_yi_int = active_word[5][`RK_DESKEW_YI_INT_MSB:`RK_DESKEW_YI_INT_LSB];
  assign cfg_deskew_yi_frac = active_word[5][`RK_DESKEW_YI_FRAC_MSB:`RK_DESKEW_YI_FRAC_LSB];
  assign cfg_deskew_yq_int = active_word[6][`RK_DESKEW_YQ_INT_MSB:`RK_DESKEW_YQ_INT_LSB];
  assign cfg_deskew_yq_frac = active_word[6][`RK_DESKEW_YQ_FRAC_MSB:`RK_DESKEW_YQ_FRAC_LSB];
  assign cfg_ingest_cfg_dc_en = active_word[7][`RK_INGEST_CFG_DC_EN_LSB];
  assign cfg_ingest_cfg_iq_en = active_word[7][`RK_INGEST_CFG_IQ_EN_LSB];
  assign cfg_ingest_cfg_gain_en = active_word[7][`RK_INGEST_CFG_GAIN_EN_LSB];
  assign cfg_ingest_cfg_dc_shift = active_word[7][`RK_INGEST_CFG_DC_SHIFT_MSB:`RK_INGEST_CFG_DC_SHIFT_LSB];
  assign cfg_ingest_cfg_iq_shift = active_word[7][`RK_INGEST_CFG_IQ_SHIFT_MSB:`RK_INGEST_CFG_IQ_SHIFT_LSB];
  assign cfg_ingest_cfg_gain_shift =
      active_word[7][`RK_INGEST_CFG_GAIN_SHIFT_MSB:`RK_INGEST_CFG_GAIN_SHIFT_LSB];
  assign cfg_clip_cfg_thresh = active_word[8][`RK_CLIP_CFG_THRESH_MSB:`RK_CLIP_CFG_THRESH_LSB];
  assign cfg_clip_cfg_win_log2 = active_word[8][`RK_CLIP_CFG_WIN_LOG2_MSB:`RK_CLIP_CFG_WIN_LOG2_LSB];
  assign cfg_los_cfg_on = active_word[9][`RK_LOS_CFG_ON_MSB:`RK_LOS_CFG_ON_LSB];
  assign cfg_los_cfg_off = active_word[9][`RK_LOS_CFG_OFF_MSB:`RK_LOS_CFG_OFF_LSB];
  assign cfg_los_cfg_blocks = active_word[9][`RK_LOS_CFG_BLOCKS_MSB:`RK_LOS_CFG_BLOCKS_LSB];
  assign cfg_tr_cfg_kp_wide = active_word[10][`RK_TR_CFG_KP_WIDE_MSB:`RK_TR_CFG_KP_WIDE_LSB];
  assign cfg_tr_cfg_ki_wide = active_word[10][`RK_TR_CFG_KI_WIDE_MSB:`RK_TR_CFG_KI_WIDE_LSB];
  assign cfg_tr_cfg_kp_narrow = active_word[10][`RK_TR_CFG_KP_NARROW_MSB:`RK_TR_CFG_KP_NARROW_LSB];
  assign cfg_tr_cfg_ki_narrow = active_word[10][`RK_TR_CFG_KI_NARROW_MSB:`RK_TR_CFG_KI_NARROW_LSB];
  assign cfg_tr_cfg_acq_log2 = active_word[10][`RK_TR_CFG_ACQ_LOG2_MSB:`RK_TR_CFG_ACQ_LOG2_LSB];
  assign cfg_tr_cfg_gear_blocks = active_word[10][`RK_TR_CFG_GEAR_BLOCKS_MSB:`RK_TR_CFG_GEAR_BLOCKS_LSB];
  assign cfg_sync_cfg_thresh = active_word[11][`RK_SYNC_CFG_THRESH_MSB:`RK_SYNC_CFG_THRESH_LSB];
  assign cfg_sync_cfg_miss_limit =
      active_word[11][`RK_SYNC_CFG_MISS_LIMIT_MSB:`RK_SYNC_CFG_MISS_LIMIT_LSB];
  assign cfg_cpr_cfg_slip_blocks_log2 =
      active_word[12][`RK_CPR_CFG_SLIP_BLOCKS_LOG2_MSB:`RK_CPR_CFG_SLIP_BLOCKS_LOG2_LSB];
  assign cfg_upd_cfg_mu_shift = active_word[13][`RK_UPD_CFG_MU_SHIFT_MSB:`RK_UPD_CFG_MU_SHIFT_LSB];
  assign cfg_upd_cfg_trk_shift = active_word[13][`RK_UPD_CFG_TRK_SHIFT_MSB:`RK_UPD_CFG_TRK_SHIFT_LSB];
  assign cfg_upd_cfg_eq_lock_thresh =
      active_word[13][`RK_UPD_CFG_EQ_LOCK_THRESH_MSB:`RK_UPD_CFG_EQ_LOCK_THRESH_LSB];
  assign cfg_upd_cfg_hest_en = active_word[13][`RK_UPD_CFG_HEST_EN_LSB];
  assign cfg_upd_cfg_err_mode = active_word[13][`RK_UPD_CFG_ERR_MODE_MSB:`RK_UPD_CFG_ERR_MODE_LSB];

endmodule
