// rk_ctl unit test

`timescale 1ns / 1ps

`include "rk_defs.vh"
`include "rk_regs.vh"

module tb_ctl #(
    parameter LANE_SAMPLES = 160,
    parameter BLOCK_BEATS  = 1
);

  localparam W = `RK_COEF_W;
  localparam TAG_W = `RK_TAG_W;
  localparam [1:0] OKAY = 2'b00;
  localparam [1:0] SLVERR = 2'b10;
  localparam WATCHDOG = 500000;
  localparam STREAM_DELAY = 6;
  localparam SWAP_TIMEOUT = 2000;
  localparam HISTORY = 4096;
  localparam SY = 120 / BLOCK_BEATS;
  localparam MON_WORDS = 5 + 6 * 120;
  localparam EQ_WORDS = MON_WORDS + 1;
  localparam EQ_WINDOW = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // AXI4-Lite
  logic                  awvalid = 1'b0;
  wire                   awready;
  logic [          11:0] awaddr = '0;
  logic                  wvalid = 1'b0;
  wire                   wready;
  logic [          31:0] wdata = '0;
  logic [           3:0] wstrb = '0;
  wire                   bvalid;
  logic                  bready = 1'b0;
  wire  [           1:0] bresp;
  logic                  arvalid = 1'b0;
  wire                   arready;
  logic [          11:0] araddr = '0;
  wire                   rvalid;
  logic                  rready = 1'b0;
  wire  [          31:0] rdata;
  wire  [           1:0] rresp;

  // Datapath side
  wire                   dp_rst_n;
  wire                   freeze;
  wire                   upd_freeze;
  logic                  cdc_freeze = 1'b0;
  wire                   commit_pend;
  wire  [     TAG_W-1:0] commit_tag;
  logic                  commit_done = 1'b0;
  logic                  tr_valid = 1'b0;
  logic [           1:0] tr_beat = '0;
  logic [     TAG_W-1:0] tr_tag = '0;
  logic                  cdc_valid = 1'b0;
  logic [           1:0] cdc_beat = '0;
  logic [     TAG_W-1:0] cdc_tag = '0;
  wire  [     256*W-1:0] cd_coef0_re;
  wire  [     256*W-1:0] cd_coef0_im;
  wire  [     256*W-1:0] cd_coef1_re;
  wire  [     256*W-1:0] cd_coef1_im;
  wire                   cd_bank_sel;
  wire                   cd_swap_pend;
  wire  [     TAG_W-1:0] cd_swap_tag;
  logic                  cd_swap_done = 1'b0;
  wire                   mimo_swap_pend;
  wire  [     TAG_W-1:0] mimo_swap_tag;
  logic                  mimo_swap_done = 1'b0;
  logic                  upd_swap_req = 1'b0;
  logic                  upd_busy = 1'b0;
  wire                   w_one_valid;
  wire  [           7:0] w_one_bin;
  wire  [           1:0] w_one_entry;
  wire  [         W-1:0] w_one_re;
  wire  [         W-1:0] w_one_im;
  wire  [           7:0] tap_rd_bin;
  wire  [           1:0] tap_rd_entry;
  logic [         W-1:0] tap_rd_re;
  logic [         W-1:0] tap_rd_im;
  wire  [          15:0] noise_scale;

  // Monitor, tracker and swap source inputs
  logic                  mon_valid = 1'b0;
  logic [           1:0] mon_beat = '0;
  logic [     TAG_W-1:0] mon_tag = '0;
  logic [     SY*12-1:0] mon_x_re = '0;
  logic [     SY*12-1:0] mon_x_im = '0;
  logic [     SY*12-1:0] mon_y_re = '0;
  logic [     SY*12-1:0] mon_y_im = '0;
  logic [      SY*4-1:0] mon_dec_x = '0;
  logic [      SY*4-1:0] mon_dec_y = '0;
  logic                  mon_qam16 = 1'b0;
  logic                  mon_frame_lock = 1'b0;
  logic [           6:0] mon_frame_sym = '0;
  logic [     TAG_W-1:0] mon_frame_ref_tag = '0;
  logic                  llr_block = 1'b0;
  logic                  eq_valid = 1'b0;
  logic [           1:0] eq_beat = '0;
  logic [     TAG_W-1:0] eq_tag = '0;
  logic [       4*W-1:0] eq_trk_re = '0;
  logic [       4*W-1:0] eq_trk_im = '0;
  logic                  upd_swap_train = 1'b0;
  wire                   mon_scale_valid;
  wire  [     TAG_W-1:0] mon_scale_tag;
  wire  [          15:0] mon_scale_x;
  wire  [          15:0] mon_scale_y;

  // Events
  logic                  ev_stuff = 1'b0;
  logic                  ev_tr_slip = 1'b0;
  logic                  ev_block = 1'b0;
  logic                  ev_ovf = 1'b0;
  logic                  ev_tr_repeat = 1'b0;
  logic [          31:0] ev_nco_step = '0;
  logic                  ev_clip_valid = 1'b0;
  logic [          31:0] ev_clip_count = '0;
  logic                  ev_clip_status = 1'b0;
  logic                  ev_los_status = 1'b0;
  logic                  ev_los = 1'b0;
  logic                  ev_frame = 1'b0;
  logic                  ev_frame_miss = 1'b0;
  logic                  ev_frame_loss = 1'b0;
  logic                  ev_frame_lock = 1'b0;
  logic [           6:0] ev_frame_sym = '0;
  logic [     TAG_W-1:0] ev_frame_ref_tag = '0;
  logic [`RK_FREQ_W-1:0] ev_freq_word = '0;
  logic                  ev_eq_lock = 1'b0;
  logic [           1:0] ev_cycle_slip = '0;
  logic [          15:0] ev_phase_mon = '0;
  logic [           1:0] ev_singular = '0;
  logic                  ev_update = 1'b0;
  wire                   st_frame_lock;
  wire                   st_eq_lock;
  wire                   st_slip;
  wire                   st_clip;
  wire                   st_los;
  wire                   irq;

  // Configuration outputs, packed in register layout for checking
  wire                   cfg_mode_qam16;
  wire                   cfg_mode_noise_ovr;
  wire  [          15:0] cfg_noise_scale_value;
  wire  [           7:0] cfg_fft_scale_cd_fwd;
  wire  [           7:0] cfg_fft_scale_mimo_inv;
  wire  [           4:0] cfg_deskew_xi_int;
  wire  [           3:0] cfg_deskew_xi_frac;
  wire  [           4:0] cfg_deskew_xq_int;
  wire  [           3:0] cfg_deskew_xq_frac;
  wire  [           4:0] cfg_deskew_yi_int;
  wire  [           3:0] cfg_deskew_yi_frac;
  wire  [           4:0] cfg_deskew_yq_int;
  wire  [           3:0] cfg_deskew_yq_frac;
  wire                   cfg_ingest_cfg_dc_en;
  wire                   cfg_ingest_cfg_iq_en;
  wire                   cfg_ingest_cfg_gain_en;
  wire  [           3:0] cfg_ingest_cfg_dc_shift;
  wire  [           3:0] cfg_ingest_cfg_iq_shift;
  wire  [           3:0] cfg_ingest_cfg_gain_shift;
  wire  [          15:0] cfg_clip_cfg_thresh;
  wire  [           3:0] cfg_clip_cfg_win_log2;
  wire  [          11:0] cfg_los_cfg_on;
  wire  [          11:0] cfg_los_cfg_off;
  wire  [           7:0] cfg_los_cfg_blocks;
  wire  [           3:0] cfg_tr_cfg_kp_wide;
  wire  [           3:0] cfg_tr_cfg_ki_wide;
  wire  [           3:0] cfg_tr_cfg_kp_narrow;
  wire  [           3:0] cfg_tr_cfg_ki_narrow;
  wire  [           3:0] cfg_tr_cfg_acq_log2;
  wire  [           7:0] cfg_tr_cfg_gear_blocks;
  wire  [          15:0] cfg_sync_cfg_thresh;
  wire  [           3:0] cfg_sync_cfg_miss_limit;
  wire  [           3:0] cfg_cpr_cfg_slip_blocks_log2;
  wire  [           3:0] cfg_upd_cfg_mu_shift;
  wire  [           3:0] cfg_upd_cfg_trk_shift;
  wire  [          15:0] cfg_upd_cfg_eq_lock_thresh;
  wire                   cfg_upd_cfg_hest_en;
  wire  [           2:0] cfg_upd_cfg_err_mode;

  rk_ctl #(
      .LANE_SAMPLES(LANE_SAMPLES),
      .BLOCK_BEATS (BLOCK_BEATS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_awaddr(awaddr),
      .s_axil_awprot(3'b000),
      .s_axil_wvalid(wvalid),
      .s_axil_wready(wready),
      .s_axil_wdata(wdata),
      .s_axil_wstrb(wstrb),
      .s_axil_bvalid(bvalid),
      .s_axil_bready(bready),
      .s_axil_bresp(bresp),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_araddr(araddr),
      .s_axil_arprot(3'b000),
      .s_axil_rvalid(rvalid),
      .s_axil_rready(rready),
      .s_axil_rdata(rdata),
      .s_axil_rresp(rresp),
      .dp_rst_n(dp_rst_n),
      .freeze(freeze),
      .upd_freeze(upd_freeze),
      .cfg_mode_qam16(cfg_mode_qam16),
      .cfg_mode_noise_ovr(cfg_mode_noise_ovr),
      .cfg_noise_scale_value(cfg_noise_scale_value),
      .cfg_fft_scale_cd_fwd(cfg_fft_scale_cd_fwd),
      .cfg_fft_scale_mimo_inv(cfg_fft_scale_mimo_inv),
      .cfg_deskew_xi_int(cfg_deskew_xi_int),
      .cfg_deskew_xi_frac(cfg_deskew_xi_frac),
      .cfg_deskew_xq_int(cfg_deskew_xq_int),
      .cfg_deskew_xq_frac(cfg_deskew_xq_frac),
      .cfg_deskew_yi_int(cfg_deskew_yi_int),
      .cfg_deskew_yi_frac(cfg_deskew_yi_frac),
      .cfg_deskew_yq_int(cfg_deskew_yq_int),
      .cfg_deskew_yq_frac(cfg_deskew_yq_frac),
      .cfg_ingest_cfg_dc_en(cfg_ingest_cfg_dc_en),
      .cfg_ingest_cfg_iq_en(cfg_ingest_cfg_iq_en),
      .cfg_ingest_cfg_gain_en(cfg_ingest_cfg_gain_en),
      .cfg_ingest_cfg_dc_shift(cfg_ingest_cfg_dc_shift),
      .cfg_ingest_cfg_iq_shift(cfg_ingest_cfg_iq_shift),
      .cfg_ingest_cfg_gain_shift(cfg_ingest_cfg_gain_shift),
      .cfg_clip_cfg_thresh(cfg_clip_cfg_thresh),
      .cfg_clip_cfg_win_log2(cfg_clip_cfg_win_log2),
      .cfg_los_cfg_on(cfg_los_cfg_on),
      .cfg_los_cfg_off(cfg_los_cfg_off),
      .cfg_los_cfg_blocks(cfg_los_cfg_blocks),
      .cfg_tr_cfg_kp_wide(cfg_tr_cfg_kp_wide),
      .cfg_tr_cfg_ki_wide(cfg_tr_cfg_ki_wide),
      .cfg_tr_cfg_kp_narrow(cfg_tr_cfg_kp_narrow),
      .cfg_tr_cfg_ki_narrow(cfg_tr_cfg_ki_narrow),
      .cfg_tr_cfg_acq_log2(cfg_tr_cfg_acq_log2),
      .cfg_tr_cfg_gear_blocks(cfg_tr_cfg_gear_blocks),
      .cfg_sync_cfg_thresh(cfg_sync_cfg_thresh),
      .cfg_sync_cfg_miss_limit(cfg_sync_cfg_miss_limit),
      .cfg_cpr_cfg_slip_blocks_log2(cfg_cpr_cfg_slip_blocks_log2),
      .cfg_upd_cfg_mu_shift(cfg_upd_cfg_mu_shift),
      .cfg_upd_cfg_trk_shift(cfg_upd_cfg_trk_shift),
      .cfg_upd_cfg_eq_lock_thresh(cfg_upd_cfg_eq_lock_thresh),
      .cfg_upd_cfg_hest_en(cfg_upd_cfg_hest_en),
      .cfg_upd_cfg_err_mode(cfg_upd_cfg_err_mode),
      .commit_pend(commit_pend),
      .commit_tag(commit_tag),
      .commit_done(commit_done),
      .tr_valid(tr_valid),
      .tr_beat(tr_beat),
      .tr_tag(tr_tag),
      .cdc_valid(cdc_valid),
      .cdc_beat(cdc_beat),
      .cdc_tag(cdc_tag),
      .cdc_freeze(cdc_freeze),
      .cd_coef0_re(cd_coef0_re),
      .cd_coef0_im(cd_coef0_im),
      .cd_coef1_re(cd_coef1_re),
      .cd_coef1_im(cd_coef1_im),
      .cd_bank_sel(cd_bank_sel),
      .cd_swap_pend(cd_swap_pend),
      .cd_swap_tag(cd_swap_tag),
      .cd_swap_done(cd_swap_done),
      .mimo_swap_pend(mimo_swap_pend),
      .mimo_swap_tag(mimo_swap_tag),
      .mimo_swap_done(mimo_swap_done),
      .upd_swap_req(upd_swap_req),
      .upd_swap_train(upd_swap_train),
      .upd_busy(upd_busy),
      .w_one_valid(w_one_valid),
      .w_one_bin(w_one_bin),
      .w_one_entry(w_one_entry),
      .w_one_re(w_one_re),
      .w_one_im(w_one_im),
      .tap_rd_bin(tap_rd_bin),
      .tap_rd_entry(tap_rd_entry),
      .tap_rd_re(tap_rd_re),
      .tap_rd_im(tap_rd_im),
      .noise_scale(noise_scale),
      .mon_scale_valid(mon_scale_valid),
      .mon_scale_tag(mon_scale_tag),
      .mon_scale_x(mon_scale_x),
      .mon_scale_y(mon_scale_y),
      .mon_valid(mon_valid),
      .mon_beat(mon_beat),
      .mon_tag(mon_tag),
      .mon_x_re(mon_x_re),
      .mon_x_im(mon_x_im),
      .mon_y_re(mon_y_re),
      .mon_y_im(mon_y_im),
      .mon_dec_x(mon_dec_x),
      .mon_dec_y(mon_dec_y),
      .mon_qam16(mon_qam16),
      .mon_frame_lock(mon_frame_lock),
      .mon_frame_conf(mon_frame_lock),
      .mon_frame_sym(mon_frame_sym),
      .mon_frame_ref_tag(mon_frame_ref_tag),
      .llr_block(llr_block),
      .eq_valid(eq_valid),
      .eq_beat(eq_beat),
      .eq_tag(eq_tag),
      .eq_trk_re(eq_trk_re),
      .eq_trk_im(eq_trk_im),
      .ev_stuff(ev_stuff),
      .ev_tr_slip(ev_tr_slip),
      .ev_block(ev_block),
      .ev_ovf(ev_ovf),
      .ev_tr_repeat(ev_tr_repeat),
      .ev_nco_step(ev_nco_step),
      .ev_clip_valid(ev_clip_valid),
      .ev_clip_count(ev_clip_count),
      .ev_clip_status(ev_clip_status),
      .ev_los_status(ev_los_status),
      .ev_los(ev_los),
      .ev_frame(ev_frame),
      .ev_frame_miss(ev_frame_miss),
      .ev_frame_loss(ev_frame_loss),
      .ev_frame_lock(ev_frame_lock),
      .ev_frame_sym(ev_frame_sym),
      .ev_frame_ref_tag(ev_frame_ref_tag),
      .ev_freq_word(ev_freq_word),
      .ev_eq_lock(ev_eq_lock),
      .ev_cycle_slip(ev_cycle_slip),
      .ev_phase_mon(ev_phase_mon),
      .ev_singular(ev_singular),
      .ev_update(ev_update),
      .st_frame_lock(st_frame_lock),
      .st_eq_lock(st_eq_lock),
      .st_slip(st_slip),
      .st_clip(st_clip),
      .st_los(st_los),
      .irq(irq)
  );

  // Active configuration in register layout
  function automatic logic [31:0] active_of(input int index);
    logic [31:0] value = '0;
    case (index)
      0: value = {30'd0, cfg_mode_noise_ovr, cfg_mode_qam16};
      1: value = {16'd0, cfg_noise_scale_value};
      2: value = {16'd0, cfg_fft_scale_mimo_inv, cfg_fft_scale_cd_fwd};
      3: value = {20'd0, cfg_deskew_xi_frac, 3'd0, cfg_deskew_xi_int};
      4: value = {20'd0, cfg_deskew_xq_frac, 3'd0, cfg_deskew_xq_int};
      5: value = {20'd0, cfg_deskew_yi_frac, 3'd0, cfg_deskew_yi_int};
      6: value = {20'd0, cfg_deskew_yq_frac, 3'd0, cfg_deskew_yq_int};
      7:
      value = {
        16'd0,
        cfg_ingest_cfg_gain_shift,
        cfg_ingest_cfg_iq_shift,
        cfg_ingest_cfg_dc_shift,
        1'b0,
        cfg_ingest_cfg_gain_en,
        cfg_ingest_cfg_iq_en,
        cfg_ingest_cfg_dc_en
      };
      8: value = {12'd0, cfg_clip_cfg_win_log2, cfg_clip_cfg_thresh};
      9: value = {cfg_los_cfg_blocks, cfg_los_cfg_off, cfg_los_cfg_on};
      10:
      value = {
        cfg_tr_cfg_gear_blocks,
        4'd0,
        cfg_tr_cfg_acq_log2,
        cfg_tr_cfg_ki_narrow,
        cfg_tr_cfg_kp_narrow,
        cfg_tr_cfg_ki_wide,
        cfg_tr_cfg_kp_wide
      };
      11: value = {12'd0, cfg_sync_cfg_miss_limit, cfg_sync_cfg_thresh};
      12: value = {28'd0, cfg_cpr_cfg_slip_blocks_log2};
      default:
      value = {
        4'd0,
        cfg_upd_cfg_err_mode,
        cfg_upd_cfg_hest_en,
        cfg_upd_cfg_eq_lock_thresh,
        cfg_upd_cfg_trk_shift,
        cfg_upd_cfg_mu_shift
      };
    endcase
    return value;
  endfunction

  // Shadowed registers as documented: address, reset, field mask
  logic [11:0] shadow_addr[14] = '{
      12'h020,
      12'h024,
      12'h028,
      12'h030,
      12'h034,
      12'h038,
      12'h03C,
      12'h040,
      12'h044,
      12'h048,
      12'h050,
      12'h060,
      12'h070,
      12'h080
  };
  logic [31:0] shadow_reset[14] = '{
      32'h00000002,
      32'h00000100,
      32'h00005555,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h00008867,
      32'h00040010,
      32'h08020010,
      32'h0005F8D8,
      32'h00030300,
      32'h00000003,
      32'h0018006A
  };
  logic [31:0] shadow_mask[14] = '{
      32'h00000003,
      32'h0000FFFF,
      32'h0000FFFF,
      32'h00000F1F,
      32'h00000F1F,
      32'h00000F1F,
      32'h00000F1F,
      32'h0000FFF7,
      32'h000FFFFF,
      32'hFFFFFFFF,
      32'hFF0FFFFF,
      32'h000FFFFF,
      32'h0000000F,
      32'h0FFFFFFF
  };
  logic [31:0] shadow_model[14];

  // Bookkeeping
  int unsigned cycle = 0;
  int unsigned checks = 0;
  bit stream_enable = 1'b0;
  bit units_enable = 1'b1;
  logic [TAG_W-1:0] exp_tr_next[HISTORY];
  logic [TAG_W-1:0] exp_cdc_next[HISTORY];
  bit tr_seen = 1'b0;
  bit cdc_seen = 1'b0;
  logic [TAG_W-1:0] tr_last = '0;
  logic [TAG_W-1:0] cdc_last = '0;
  bit bvalid_prev = 1'b0;
  int unsigned bvalid_rise = 0;
  bit weight_bank = 1'b0;
  string out_dir;
  int unsigned w_one_count = 0;
  int unsigned w_one_last_cycle = 0;
  int unsigned slip_pulses = 0;
  bit dp_prev = 1'b0;
  int unsigned upd_request_cycle = 0;
  bit tr_freeze_last = 1'b0;
  bit tr_freeze_prev = 1'b0;
  logic [TAG_W-1:0] tr_freeze_tag = '0;
  int unsigned frozen_blocks = 0;
  int unsigned dp_rise = 0;

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) $fatal(1, "cycle %0d: %s", cycle, message);
  endtask

  // Monitor: expected next tags, response timing, weight pulses
  always @(posedge clk) begin
    if (dp_rst_n && dut.upd_frozen != (dut.ctrl_upd_freeze && frozen_blocks >= 8))
      $fatal(1, "cycle %0d: UPD_FROZEN %0d after %0d frozen blocks", cycle, dut.upd_frozen,
             frozen_blocks);
    if (!dp_rst_n) begin
      tr_seen  = 1'b0;
      cdc_seen = 1'b0;
    end
    if (tr_valid && tr_beat == 0) begin
      tr_last = tr_tag;
      tr_seen = 1'b1;
      tr_freeze_prev = tr_freeze_last;
      tr_freeze_last = upd_freeze;
      tr_freeze_tag = tr_tag;
    end
    if (cdc_valid && cdc_beat == 0) begin
      cdc_last = cdc_tag;
      cdc_seen = 1'b1;
      frozen_blocks = cdc_freeze ? frozen_blocks + 1 : 0;
    end
    if (!dp_rst_n) frozen_blocks = 0;
    exp_tr_next[cycle%HISTORY]  = tr_seen ? tr_last + 1'b1 : '0;
    exp_cdc_next[cycle%HISTORY] = cdc_seen ? cdc_last + 1'b1 : '0;
    if (bvalid && !bvalid_prev) bvalid_rise = cycle;
    bvalid_prev = bvalid;
    if (w_one_valid) begin
      w_one_count++;
      w_one_last_cycle = cycle;
    end
    if (st_slip) slip_pulses++;
    if (upd_swap_req) upd_request_cycle = cycle;
    if (dp_rst_n && !dp_prev) dp_rise = cycle;
    dp_prev = dp_rst_n;
    cycle++;
  end

  // Weight store model: tap reads answer two cycles later
  logic [10:0] tap_stage1;
  logic [10:0] tap_stage2;

  function automatic logic [W-1:0] tap_value(input logic [10:0] request);
    return {request[10], request[9:8], request[7:0], 3'b101};
  endfunction

  always @(posedge clk) begin
    tap_stage1 <= {weight_bank, tap_rd_entry, tap_rd_bin};
    tap_stage2 <= tap_stage1;
  end

  assign tap_rd_re = tap_value(tap_stage2);
  assign tap_rd_im = ~tap_value(tap_stage2);

  // Block streams: cdc follows tr by a fixed delay
  logic [TAG_W-1:0] stream_tag = '0;
  logic [1:0] stream_beat = '0;
  logic [TAG_W+3:0] cdc_pipe[STREAM_DELAY];

  always @(negedge clk) begin
    if (!dp_rst_n) begin
      tr_valid <= 1'b0;
      stream_tag  = '0;
      stream_beat = '0;
    end else if (stream_beat != 0 || (stream_enable && $urandom_range(0, 3) != 0)) begin
      tr_valid <= 1'b1;
      tr_beat  <= stream_beat;
      tr_tag   <= stream_tag;
      if (stream_beat == BLOCK_BEATS - 1) begin
        stream_beat = '0;
        stream_tag++;
      end else begin
        stream_beat++;
      end
    end else begin
      tr_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    cdc_pipe[0] <= dp_rst_n ? {upd_freeze, tr_valid, tr_beat, tr_tag} : '0;
    for (int stage = 1; stage < STREAM_DELAY; stage++) cdc_pipe[stage] <= cdc_pipe[stage-1];
  end

  always @(negedge clk) begin
    {cdc_freeze, cdc_valid, cdc_beat, cdc_tag} <= dp_rst_n ? cdc_pipe[STREAM_DELAY-1] : '0;
  end

  // Unit models: each pending request completes when its tag arrives
  always @(negedge clk) begin
    cd_swap_done <= units_enable && cd_swap_pend && tr_valid && tr_beat == 0 &&
        tr_tag == cd_swap_tag;
    mimo_swap_done <= units_enable && mimo_swap_pend && cdc_valid && cdc_beat == 0 &&
        cdc_tag == mimo_swap_tag;
    commit_done <= units_enable && commit_pend && cdc_valid && cdc_beat == 0 &&
        cdc_tag == commit_tag;
  end

  always @(posedge clk) begin
    if (mimo_swap_done) weight_bank <= ~weight_bank;
  end

  // Weight swaps since the datapath reset, and the estimates the monitor sends
  int swaps_since_dp = 0;
  int scales_seen[$];

  always @(posedge clk) begin
    if (!dp_rst_n) swaps_since_dp <= 0;
    else if (mimo_swap_done) swaps_since_dp <= swaps_since_dp + 1;
    if (mon_scale_valid) begin
      scales_seen.push_back(int'(mon_scale_tag));
      scales_seen.push_back(int'(mon_scale_x));
      scales_seen.push_back(int'(mon_scale_y));
    end
  end

  // AXI4-Lite master with random order and backpressure
  task automatic axi_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp);
    int order = $urandom_range(0, 2);
    int delay_aw = (order == 1) ? $urandom_range(1, 3) : 0;
    int delay_w = (order == 2) ? $urandom_range(1, 3) : 0;
    fork
      begin
        @(negedge clk);
        repeat (delay_aw) @(negedge clk);
        awvalid <= 1'b1;
        awaddr  <= addr;
        do @(posedge clk); while (!awready);
        @(negedge clk);
        awvalid <= 1'b0;
      end
      begin
        @(negedge clk);
        repeat (delay_w) @(negedge clk);
        wvalid <= 1'b1;
        wdata  <= data;
        wstrb  <= strb;
        do @(posedge clk); while (!wready);
        @(negedge clk);
        wvalid <= 1'b0;
      end
    join
    forever begin
      @(negedge clk);
      bready <= ($urandom_range(0, 2) != 0);
      @(posedge clk);
      if (bvalid && bready) begin
        resp = bresp;
        break;
      end
    end
    @(negedge clk);
    bready <= 1'b0;
  endtask

  task automatic axi_read(input logic [11:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    @(negedge clk);
    repeat ($urandom_range(0, 2)) @(negedge clk);
    arvalid <= 1'b1;
    araddr  <= addr;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid <= 1'b0;
    forever begin
      @(negedge clk);
      rready <= ($urandom_range(0, 2) != 0);
      @(posedge clk);
      if (rvalid && rready) begin
        data = rdata;
        resp = rresp;
        break;
      end
    end
    @(negedge clk);
    rready <= 1'b0;
  endtask

  task automatic write_ok(input logic [11:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    axi_write(addr, data, 4'hF, resp);
    check(resp == OKAY, $sformatf("write %03h: response %0d", addr, resp));
  endtask

  task automatic write_err(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb);
    logic [1:0] resp;
    axi_write(addr, data, strb, resp);
    check(resp == SLVERR, $sformatf("write %03h: expected SLVERR", addr));
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] expected,
                             input logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    check(resp == OKAY, $sformatf("read %03h: response %0d", addr, resp));
    check((data & mask) == (expected & mask), $sformatf(
          "read %03h: %08h, expected %08h", addr, data, expected));
  endtask

  function automatic logic [31:0] read_value_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Test: nothing accepted during rst_n, access in the first cycle after
  task automatic test_hw_reset();
    logic [1:0] resp;
    $display("tb_ctl: hardware reset and first-cycle access");
    @(negedge clk);
    rst_n   <= 1'b0;
    awvalid <= 1'b1;
    awaddr  <= `RK_REG_IRQ_EN;
    wvalid  <= 1'b1;
    wdata   <= 32'h0000_005A;
    wstrb   <= 4'hF;
    arvalid <= 1'b1;
    araddr  <= `RK_REG_ID;
    repeat (12) begin
      @(posedge clk);
      check(!awready && !wready && !arready, "ready during rst_n");
    end
    @(negedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    check(awready && wready && arready, "ready in the first cycle after rst_n");
    @(negedge clk);
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    bready  <= 1'b1;
    rready  <= 1'b1;
    do @(posedge clk); while (!bvalid);
    check(bresp == OKAY, "first write response");
    do @(posedge clk); while (!rvalid);
    check(rdata == `RK_REG_ID_RESET && rresp == OKAY, "first read");
    @(negedge clk);
    bready <= 1'b0;
    rready <= 1'b0;
    read_expect(`RK_REG_IRQ_EN, 32'h5A);
    write_ok(`RK_REG_IRQ_EN, 32'h0);
  endtask

  // Test: reset value of every register
  task automatic test_reset_values();
    logic [31:0] build;
    $display("tb_ctl: reset values");
    build = {20'd0, 4'(BLOCK_BEATS), 8'(LANE_SAMPLES)};
    read_expect(`RK_REG_ID, 32'h524B0100);
    read_expect(`RK_REG_BUILD, build);
    read_expect(`RK_REG_CTRL, 32'h0);
    read_expect(`RK_REG_CMD, 32'h0);
    read_expect(`RK_REG_STATUS, 32'h0);
    read_expect(`RK_REG_IRQ_EN, 32'h0);
    read_expect(`RK_REG_LIVE, 32'h0);
    read_expect(`RK_REG_CMD_TAG, 32'h0);
    for (int index = 0; index < 14; index++) begin
      read_expect(shadow_addr[index], shadow_reset[index]);
      check(active_of(index) == shadow_reset[index], $sformatf(
            "active reset of %03h: %08h", shadow_addr[index], active_of(index)));
      shadow_model[index] = shadow_reset[index];
    end
    check(noise_scale == 16'h100, "noise_scale reset");
    read_expect(`RK_REG_TR_NCO, 32'h0);
    read_expect(`RK_REG_FREQ, 32'h0);
    read_expect(`RK_REG_FRAME_POS, 32'h0);
    read_expect(`RK_REG_CPR_PHASE, 32'h0);
    read_expect(`RK_REG_CD_ADDR, 32'h0);
    read_expect(`RK_REG_W_ADDR, 32'h0);
    for (logic [11:0] addr = 12'h100; addr <= 12'h158; addr += 4) read_expect(addr, 32'h0);
    for (logic [11:0] addr = 12'h0C0; addr <= 12'h0DC; addr += 4) read_expect(addr, 32'h0);
    read_expect(`RK_REG_TAP_ADDR, 32'h0);
    read_expect(`RK_REG_TAP_STAT, 32'h0);
    check(!mon_scale_valid, "no monitor estimate after reset");
    check(!dp_rst_n && !commit_pend && !cd_swap_pend && !mimo_swap_pend && !cd_bank_sel,
          "control outputs after reset");
    check(!irq && !st_frame_lock && !st_eq_lock && !st_slip && !st_clip && !st_los && !freeze,
          "status outputs after reset");
  endtask

  // Test: access of every register, strobes, errors
  task automatic test_access();
    logic [31:0] data;
    logic [3:0] strb;
    logic [1:0] resp;
    logic [31:0] previous;
    logic [11:0] unmapped[12] = '{
        12'h02C,
        12'h04C,
        12'h058,
        12'h05C,
        12'h06C,
        12'h078,
        12'h084,
        12'h098,
        12'h0A8,
        12'h160,
        12'hFFC,
        12'h022
    };
    logic [11:0] read_only[11] = '{
        12'h0C0,
        12'h0DC,
        12'h000,
        12'h004,
        12'h018,
        12'h01C,
        12'h054,
        12'h064,
        12'h068,
        12'h074,
        12'h11C
    };
    $display("tb_ctl: register access and errors");

    // Shadow registers with random strobes, active copy unchanged
    repeat (3) begin
      for (int index = 0; index < 14; index++) begin
        data = $urandom();
        strb = 4'($urandom_range(1, 15));
        axi_write(shadow_addr[index], data, strb, resp);
        check(resp == OKAY, "shadow write response");
        shadow_model[index] = ((shadow_model[index] & ~read_value_mask(strb)) |
                               (data & read_value_mask(strb))) & shadow_mask[index];
        read_expect(shadow_addr[index], shadow_model[index]);
        check(active_of(index) == shadow_reset[index], "active copy changed without commit");
      end
    end

    // Plain read-write registers
    axi_write(`RK_REG_IRQ_EN, 32'hFFFF_FFA5, 4'h1, resp);
    read_expect(`RK_REG_IRQ_EN, 32'hA5);
    axi_write(`RK_REG_IRQ_EN, 32'h0000_0000, 4'h2, resp);
    read_expect(`RK_REG_IRQ_EN, 32'hA5);
    write_ok(`RK_REG_IRQ_EN, 32'h0);
    write_ok(`RK_REG_W_ADDR, 32'hFFFF_FFFF);
    read_expect(`RK_REG_W_ADDR, 32'h3FF);
    axi_write(`RK_REG_W_ADDR, 32'h0000_0012, 4'h1, resp);
    read_expect(`RK_REG_W_ADDR, 32'h312);
    write_ok(`RK_REG_W_ADDR, 32'h0);
    write_ok(`RK_REG_CD_ADDR, 32'h1234_5677);
    read_expect(`RK_REG_CD_ADDR, 32'h77);
    write_ok(`RK_REG_CD_ADDR, 32'h0);

    // Read-only registers refuse writes
    ev_nco_step  <= 32'hDEAD_BEEF;
    ev_freq_word <= 21'h1A_BCDE;
    ev_phase_mon <= 16'h8001;
    ev_frame_sym <= 7'd93;
    foreach (read_only[i]) begin
      axi_read(read_only[i], previous, resp);
      write_err(read_only[i], ~previous, 4'hF);
      read_expect(read_only[i], previous);
    end
    read_expect(`RK_REG_TR_NCO, 32'hDEAD_BEEF);
    read_expect(`RK_REG_FREQ, 32'h001A_BCDE);
    read_expect(`RK_REG_CPR_PHASE, 32'h8001);
    read_expect(`RK_REG_FRAME_POS, 32'd93, 32'h7F);

    // Unmapped addresses
    foreach (unmapped[i]) begin
      write_err(unmapped[i], 32'hFFFF_FFFF, 4'hF);
      axi_read(unmapped[i], data, resp);
      check(resp == SLVERR && data == 0, $sformatf("unmapped read %03h", unmapped[i]));
    end

    // Partial strobes on command and data ports
    write_err(`RK_REG_CMD, 32'h8, 4'h7);
    write_err(`RK_REG_CD_DATA, 32'h1, 4'hE);
    write_err(`RK_REG_W_DATA, 32'h1, 4'h1);
    read_expect(`RK_REG_CD_ADDR, 32'h0);
    read_expect(`RK_REG_LIVE, 32'h0);
  endtask

  // Test: datapath leaves reset in the first bvalid cycle of the CTRL write
  task automatic test_dp_enable();
    logic [1:0] resp;
    $display("tb_ctl: datapath enable timing");
    axi_write(`RK_REG_CTRL, 32'h1, 4'h1, resp);
    check(dp_rise == bvalid_rise, $sformatf(
          "dp_rst_n rose in cycle %0d, bvalid in cycle %0d", dp_rise, bvalid_rise));
    check(resp == OKAY, "CTRL write");
    read_expect(`RK_REG_CTRL, 32'h1);
    stream_enable = 1'b1;
    wait_cycles(40);
  endtask

  // Wait for a pending flag to clear, bounded
  task automatic wait_clear(input string name);
    int count = 0;
    while ((name == "cd" && cd_swap_pend) || (name == "mimo" && mimo_swap_pend) ||
           (name == "commit" && commit_pend)) begin
      @(posedge clk);
      count++;
      check(count < SWAP_TIMEOUT, {name, " request never completed"});
    end
  endtask

  // Wait for the block of a tag on tr_*, then let the monitor take it
  task automatic wait_tr_block(input logic [TAG_W-1:0] tag);
    int count = 0;
    do begin
      @(posedge clk);
      count++;
      check(count < SWAP_TIMEOUT, $sformatf("block %0d never came on tr_*", tag));
    end while (!(tr_valid && tr_beat == 0 && tr_tag == tag));
    @(negedge clk);
  endtask

  // Wait until a firmware weight swap is taken
  task automatic wait_frozen();
    logic [31:0] live;
    logic [ 1:0] resp;
    int count = 0;
    do begin
      axi_read(`RK_REG_LIVE, live, resp);
      count++;
      check(count < SWAP_TIMEOUT, "LIVE.UPD_FROZEN never set");
    end while (!live[`RK_LIVE_UPD_FROZEN_LSB]);
    check(frozen_blocks >= 8, $sformatf("UPD_FROZEN after %0d frozen blocks", frozen_blocks));
  endtask

  // Test: freeze requests on tr tags, and firmware swaps only on frozen blocks
  task automatic test_freeze();
    logic [TAG_W-1:0] expected;
    $display("tb_ctl: firmware freeze by tag");

    // Refuse a firmware swap while adaptation runs
    write_err(`RK_REG_CMD, 32'h4, 4'hF);
    check(!mimo_swap_pend, "refused swap left nothing pending");

    // Freeze from the next tr tag, with the stream held so that no block is frozen yet
    stream_enable = 1'b0;
    wait_cycles(20);
    write_ok(`RK_REG_CTRL, 32'h5);
    expected = exp_tr_next[(bvalid_rise-1)%HISTORY];
    read_expect(`RK_REG_CMD_TAG, {expected, 24'd0}, 32'hFF00_0000);
    check(!upd_freeze, "freeze waits for its block");
    write_err(`RK_REG_CMD, 32'h4, 4'hF);
    read_expect(`RK_REG_LIVE, 32'h1 << `RK_LIVE_FREEZE_LSB,
                (32'h1 << `RK_LIVE_FREEZE_LSB) | (32'h1 << `RK_LIVE_UPD_FROZEN_LSB));
    stream_enable = 1'b1;
    wait_tr_block(expected);
    check(tr_freeze_last && !tr_freeze_prev, $sformatf(
          "freeze from tag %0d: blocks %0d and before read %0d and %0d",
          expected,
          tr_freeze_tag,
          tr_freeze_last,
          tr_freeze_prev
          ));
    wait_frozen();
    write_ok(`RK_REG_CMD, 32'h4);
    check(mimo_swap_pend && mimo_swap_tag == exp_cdc_next[(bvalid_rise-1)%HISTORY],
          "firmware swap on frozen blocks");
    wait_clear("mimo");

    // Unfreeze with a swap request of the adaptation in the same cycle, which shares the tr tag
    stream_enable = 1'b0;
    wait_cycles(20);
    fork
      write_ok(`RK_REG_CTRL, 32'h1);
      begin
        @(negedge clk iff dut.write_fire);
        upd_swap_req <= 1'b1;
        @(negedge clk);
        upd_swap_req <= 1'b0;
      end
    join
    expected = exp_tr_next[(bvalid_rise-1)%HISTORY];
    read_expect(`RK_REG_CMD_TAG, {expected, 8'd0, expected, 8'd0}, 32'hFF00_FF00);
    read_expect(`RK_REG_LIVE, 32'h0,
                (32'h1 << `RK_LIVE_FREEZE_LSB) | (32'h1 << `RK_LIVE_UPD_FROZEN_LSB));
    stream_enable = 1'b1;
    wait_tr_block(expected);
    check(!tr_freeze_last && tr_freeze_prev, $sformatf("unfreeze from tag %0d", expected));
    wait_clear("mimo");
    write_err(`RK_REG_CMD, 32'h4, 4'hF);

    // A freeze written during the datapath reset takes tag 0
    write_ok(`RK_REG_CTRL, 32'h0);
    write_ok(`RK_REG_CTRL, 32'h4);
    read_expect(`RK_REG_CMD_TAG, 32'h0, 32'hFF00_0000);
    write_ok(`RK_REG_CTRL, 32'h5);
    wait_tr_block(8'd0);
    check(tr_freeze_last, "freeze from block 0 after the datapath reset");
    wait_frozen();
  endtask

  // Test: commit copies shadows, tags of commands
  task automatic test_commit_and_tags();
    logic [1:0] resp;
    logic [TAG_W-1:0] expected;
    logic [3:0] bits;
    bit with_upd;
    $display("tb_ctl: commit and tag allocation");

    // Commit with one refused while pending
    units_enable = 1'b0;
    write_ok(`RK_REG_CMD, 32'h1);
    expected = exp_tr_next[(bvalid_rise-1)%HISTORY];
    check(commit_pend && commit_tag == expected, $sformatf(
          "commit tag %0d, expected %0d", commit_tag, expected));
    for (int index = 0; index < 14; index++) begin
      check(active_of(index) == shadow_model[index], $sformatf(
            "active %03h: %08h, expected %08h",
            shadow_addr[index],
            active_of(
                index
            ),
            shadow_model[index]
            ));
    end
    check(noise_scale == shadow_model[1][15:0], "noise_scale follows the active copy");
    write_err(`RK_REG_CMD, 32'h9, 4'hF);
    read_expect(`RK_REG_LIVE, 32'h40, 32'h70);
    read_expect(`RK_REG_CMD_TAG, {8'd0, expected, 16'd0}, 32'h00FF_0000);
    units_enable = 1'b1;
    wait_clear("commit");

    // Random command mixes, some with a swap request of the adaptation
    repeat (40) begin
      bits = 4'($urandom_range(1, 7));
      with_upd = ($urandom_range(0, 2) == 0);
      wait_cycles($urandom_range(0, 7));
      fork
        write_ok(`RK_REG_CMD, {28'd0, bits});
        if (with_upd) begin
          @(negedge clk iff dut.write_fire);
          upd_swap_req <= 1'b1;
          @(negedge clk);
          upd_swap_req <= 1'b0;
        end
      join
      expected = (bits[1] || bits[0]) ? exp_tr_next[(bvalid_rise-1)%HISTORY] :
          exp_cdc_next[(bvalid_rise-1)%HISTORY];
      if (bits[0]) check(commit_tag == expected, "commit tag of a mixed command");
      if (bits[1])
        check(cd_swap_tag == expected, $sformatf(
              "cd swap tag %0d, expected %0d", cd_swap_tag, expected));
      if (bits[2] || with_upd)
        check(mimo_swap_tag == expected, $sformatf(
              "weight swap tag %0d, expected %0d (cmd %0h, upd %0d)",
              mimo_swap_tag,
              expected,
              bits,
              with_upd
              ));
      wait_clear("cd");
      wait_clear("mimo");
      wait_clear("commit");
    end

    // Adaptation request alone takes the next cdc tag
    repeat (5) begin
      wait_cycles($urandom_range(1, 9));
      @(negedge clk);
      upd_swap_req <= 1'b1;
      @(negedge clk);
      upd_swap_req <= 1'b0;
      expected = exp_cdc_next[upd_request_cycle%HISTORY];
      check(mimo_swap_pend && mimo_swap_tag == expected, "adaptation swap tag");
      wait_clear("mimo");
    end
    read_expect(`RK_REG_CMD_TAG, {8'd0, commit_tag, mimo_swap_tag, cd_swap_tag});
    write_ok(`RK_REG_CTRL, 32'h1);
  endtask

  // Test: CD store, bank swap, collisions with a pending swap
  task automatic test_cd_store();
    logic [13:0] store_re[256];
    logic [13:0] store_im[256];
    logic [31:0] data;
    logic [1:0] resp;
    bit inactive;
    $display("tb_ctl: CD coefficient store");
    inactive = ~cd_bank_sel;
    write_ok(`RK_REG_CD_ADDR, 32'h0);
    for (int bin = 0; bin < 256; bin++) begin
      store_re[bin] = 14'($urandom());
      store_im[bin] = 14'($urandom());
      write_ok(`RK_REG_CD_DATA, {2'b00, store_im[bin], 2'b00, store_re[bin]});
    end
    read_expect(`RK_REG_CD_ADDR, 32'h0);
    for (int bin = 0; bin < 256; bin++) begin
      check(
          (inactive ? cd_coef1_re[bin*W+:W] : cd_coef0_re[bin*W+:W]) == store_re[bin] &&
            (inactive ? cd_coef1_im[bin*W+:W] : cd_coef0_im[bin*W+:W]) == store_im[bin],
          $sformatf("store bin %0d", bin));
    end
    write_ok(`RK_REG_CD_ADDR, 32'hFE);
    read_expect(`RK_REG_CD_DATA, {2'b00, store_im[254], 2'b00, store_re[254]});
    read_expect(`RK_REG_CD_DATA, {2'b00, store_im[255], 2'b00, store_re[255]});
    read_expect(`RK_REG_CD_DATA, {2'b00, store_im[0], 2'b00, store_re[0]});
    read_expect(`RK_REG_CD_ADDR, 32'h1);

    // Pending swap refuses coefficient writes, reads see the inactive bank
    units_enable = 1'b0;
    write_ok(`RK_REG_CMD, 32'h2);
    check(cd_swap_pend, "cd swap pending");
    write_err(`RK_REG_CD_DATA, 32'h0, 4'hF);
    read_expect(`RK_REG_CD_ADDR, 32'h1);
    read_expect(`RK_REG_CD_DATA, {2'b00, store_im[1], 2'b00, store_re[1]});
    write_err(`RK_REG_CMD, 32'h2, 4'hF);
    check(cd_bank_sel == ~inactive, "bank held while pending");
    units_enable = 1'b1;
    wait_clear("cd");
    check(cd_bank_sel == inactive, "bank flipped by the swap");
    read_expect(`RK_REG_LIVE, {23'd0, inactive, 8'd0}, 32'h0000_0110);
    for (int bin = 0; bin < 256; bin += 17) begin
      check((inactive ? cd_coef1_re[bin*W+:W] : cd_coef0_re[bin*W+:W]) == store_re[bin],
            "active bank after swap");
    end
  endtask

  // Test: weight writes and tap reads
  task automatic test_weights();
    logic [31:0] data;
    logic [1:0] resp;
    int count;
    $display("tb_ctl: weight access");
    write_ok(`RK_REG_W_ADDR, 32'h2FA);
    write_err(`RK_REG_W_DATA, 32'h1234_5678, 4'hF);
    write_ok(`RK_REG_CTRL, 32'h5);
    check(freeze, "freeze from UPD_FREEZE");

    // Refuse weights until the freeze has covered 8 blocks on cdc_*
    count = w_one_count;
    write_err(`RK_REG_W_DATA, 32'h0, 4'hF);
    check(w_one_count == count, "no weight pulse before UPD_FROZEN");
    read_expect(`RK_REG_W_ADDR, 32'h2FA);
    wait_frozen();
    count = w_one_count;
    for (int step = 0; step < 8; step++) begin
      data = {2'b00, 14'($urandom()), 2'b00, 14'($urandom())};
      write_ok(`RK_REG_W_DATA, data);
      check(w_one_count == count + step + 1, "one weight pulse per write");
      check(
          w_one_bin == 8'(250 + step) && w_one_entry == 2'd2 &&
            w_one_re == data[13:0] && w_one_im == data[29:16],
          "weight write fields");
      check(w_one_last_cycle == bvalid_rise, "weight pulse in the bvalid cycle");
    end
    read_expect(`RK_REG_W_ADDR, 32'h202);

    // Refusals
    upd_busy <= 1'b1;
    write_err(`RK_REG_W_DATA, 32'h0, 4'hF);
    upd_busy <= 1'b0;
    wait_frozen();
    units_enable = 1'b0;
    write_ok(`RK_REG_CMD, 32'h4);
    write_err(`RK_REG_W_DATA, 32'h0, 4'hF);
    units_enable = 1'b1;
    wait_clear("mimo");
    read_expect(`RK_REG_W_ADDR, 32'h202);
    write_ok(`RK_REG_CTRL, 32'h1);
    ev_los_status <= 1'b1;
    wait_cycles(3);
    check(freeze, "freeze from loss of signal");
    read_expect(`RK_REG_LIVE, 32'h208, 32'h208);
    write_err(`RK_REG_W_DATA, 32'h0, 4'hF);
    ev_los_status <= 1'b0;
    wait_cycles(3);
    write_err(`RK_REG_W_DATA, 32'h0, 4'hF);

    // Tap reads
    write_ok(`RK_REG_W_ADDR, 32'h1FE);
    for (int step = 0; step < 4; step++) begin
      logic [10:0] request = {weight_bank, 2'd1, 8'(254 + step)};
      read_expect(`RK_REG_W_DATA, {2'b00, ~tap_value(request), 2'b00, tap_value(request)});
    end
    read_expect(`RK_REG_W_ADDR, 32'h102);

    // Tap read against a swap: either bank
    repeat (8) begin
      logic [10:0] old_request;
      logic [10:0] new_request;
      logic [ 7:0] bin;
      bin = tap_rd_bin;
      old_request = {weight_bank, 2'd1, bin};
      new_request = {~weight_bank, 2'd1, bin};
      fork
        axi_read(`RK_REG_W_DATA, data, resp);
        begin
          wait_cycles($urandom_range(0, 6));
          @(negedge clk);
          force mimo_swap_done = 1'b1;
          @(negedge clk);
          release mimo_swap_done;
        end
      join
      check(resp == OKAY && (data == {2'b00, ~tap_value(old_request), 2'b00, tap_value(old_request
            )} || data == {2'b00, ~tap_value(new_request), 2'b00, tap_value(new_request)}),
            "tap read against a swap");
    end
  endtask

  // Test: sticky status, W1C, interrupt, collisions
  task automatic test_status();
    $display("tb_ctl: status and interrupt");
    write_ok(`RK_REG_STATUS, 32'hFF);
    read_expect(`RK_REG_STATUS, 32'h0);
    write_ok(`RK_REG_IRQ_EN, 32'h04);
    @(negedge clk);
    ev_frame_lock <= 1'b1;
    ev_eq_lock <= 1'b1;
    ev_clip_status <= 1'b1;
    ev_ovf <= 1'b1;
    @(negedge clk);
    ev_ovf <= 1'b0;
    wait_cycles(3);
    check(st_frame_lock && st_eq_lock && st_clip, "live status outputs");
    check(!irq, "irq masked");
    read_expect(`RK_REG_STATUS, 32'h2B);
    write_ok(`RK_REG_STATUS, 32'h0B);
    read_expect(`RK_REG_STATUS, 32'h20);
    check(!irq, "irq still masked");
    write_ok(`RK_REG_IRQ_EN, 32'h20);
    wait_cycles(2);
    check(irq, "irq from ELASTIC_OVF");
    write_ok(`RK_REG_STATUS, 32'h20);
    wait_cycles(2);
    check(!irq, "irq cleared");
    @(negedge clk);
    ev_frame_lock <= 1'b0;
    ev_eq_lock <= 1'b0;
    ev_clip_status <= 1'b0;
    @(negedge clk);
    ev_frame_loss <= 1'b1;
    ev_los <= 1'b1;
    ev_singular <= 2'b10;
    ev_cycle_slip <= 2'b11;
    @(negedge clk);
    ev_frame_loss <= 1'b0;
    ev_los <= 1'b0;
    ev_singular <= 2'b00;
    ev_cycle_slip <= 2'b00;
    read_expect(`RK_REG_STATUS, 32'hD4);
    write_ok(`RK_REG_IRQ_EN, 32'h00);
    wait_cycles(2);
    check(!irq, "irq masked for other bits");
    write_ok(`RK_REG_IRQ_EN, 32'h80);
    wait_cycles(2);
    check(irq, "irq from FRAME_LOSS");

    // Clear and set of the same bit in one cycle: set wins
    fork
      write_ok(`RK_REG_STATUS, 32'hFF);
      begin
        @(negedge clk iff dut.write_fire);
        ev_frame_loss <= 1'b1;
        @(negedge clk);
        ev_frame_loss <= 1'b0;
      end
    join
    read_expect(`RK_REG_STATUS, 32'h80);
    write_ok(`RK_REG_STATUS, 32'h80);
    read_expect(`RK_REG_STATUS, 32'h0);
    write_ok(`RK_REG_IRQ_EN, 32'h0);
  endtask

  // Test: counters, clear against increment, slip pulses
  task automatic test_counters();
    int pulses;
    logic [1:0] resp;
    logic [31:0] data;
    $display("tb_ctl: event counters");
    write_ok(`RK_REG_CMD, 32'h8);
    for (logic [11:0] addr = 12'h100; addr <= 12'h15C; addr += 4) begin
      if (addr != `RK_REG_CNT_CD_SWAP && addr != `RK_REG_CNT_MIMO_SWAP &&
          addr != `RK_REG_CNT_SWAP_BLIND && addr != `RK_REG_CNT_SWAP_TRAIN)
        read_expect(addr, 32'h0);
    end
    pulses = slip_pulses;
    for (int step = 0; step < 5; step++) begin
      @(negedge clk);
      ev_stuff <= 1'b1;
      ev_tr_slip <= (step < 2);
      ev_block <= 1'b1;
      ev_frame <= (step == 0);
      ev_frame_miss <= (step < 3);
      ev_update <= 1'b1;
      ev_cycle_slip <= 2'b11;
      ev_singular <= 2'b01;
      ev_clip_valid <= 1'b1;
      ev_clip_count <= {8'd255, 8'd4, 8'd3, 8'(step)};
      ev_frame_loss <= (step < 4);
      ev_tr_repeat <= (step > 1);
      ev_eq_lock <= 1'b1;
      llr_block <= 1'b1;
      @(negedge clk);
      ev_frame_loss <= 1'b0;
      ev_tr_repeat <= 1'b0;
      ev_eq_lock <= (step == 4);
      llr_block <= 1'b0;
      {ev_stuff, ev_tr_slip, ev_block, ev_frame, ev_frame_miss, ev_update} <= '0;
      ev_cycle_slip <= '0;
      ev_singular <= '0;
      ev_clip_valid <= 1'b0;
      ev_clip_count <= 32'hFFFF_FFFF;
    end
    wait_cycles(12);
    check(slip_pulses - pulses == 10, $sformatf("st_slip pulses %0d", slip_pulses - pulses));
    read_expect(`RK_REG_CNT_STUFF, 5);
    read_expect(`RK_REG_CNT_TR_SLIP, 2);
    read_expect(`RK_REG_CNT_BLOCK, 5);
    read_expect(`RK_REG_CNT_CYCLE_SLIP, 10);
    read_expect(`RK_REG_CNT_CLIP_XI, 10);
    read_expect(`RK_REG_CNT_CLIP_XQ, 15);
    read_expect(`RK_REG_CNT_CLIP_YI, 20);
    read_expect(`RK_REG_CNT_CLIP_YQ, 1275);
    read_expect(`RK_REG_CNT_SINGULAR, 5);
    read_expect(`RK_REG_CNT_FRAME, 1);
    read_expect(`RK_REG_CNT_FRAME_MISS, 3);
    read_expect(`RK_REG_CNT_UPDATE, 5);
    read_expect(`RK_REG_CNT_FRAME_LOSS, 4);
    read_expect(`RK_REG_CNT_EQ_LOSS, 4);
    read_expect(`RK_REG_CNT_LLR_BLOCK, 5);
    read_expect(`RK_REG_CNT_TR_REPEAT, 3);
    ev_eq_lock <= 1'b0;
    wait_cycles(2);
    read_expect(`RK_REG_CNT_EQ_LOSS, 5);

    // Clear against an event in the same cycle
    fork
      write_ok(`RK_REG_CMD, 32'h8);
      begin
        @(negedge clk iff dut.write_fire);
        ev_stuff <= 1'b1;
        ev_clip_valid <= 1'b1;
        ev_clip_count <= 32'h0000_0007;
        ev_frame_loss <= 1'b1;
        ev_tr_repeat <= 1'b1;
        llr_block <= 1'b1;
        @(negedge clk);
        ev_stuff <= 1'b0;
        ev_clip_valid <= 1'b0;
        ev_frame_loss <= 1'b0;
        ev_tr_repeat <= 1'b0;
        llr_block <= 1'b0;
      end
    join
    read_expect(`RK_REG_CNT_FRAME_LOSS, 1);
    read_expect(`RK_REG_CNT_TR_REPEAT, 1);
    read_expect(`RK_REG_CNT_LLR_BLOCK, 1);
    read_expect(`RK_REG_CNT_EQ_LOSS, 0);
    read_expect(`RK_REG_CNT_STUFF, 1);
    read_expect(`RK_REG_CNT_CLIP_XI, 7);
    read_expect(`RK_REG_CNT_BLOCK, 0);

    // Saturation, from a value loaded near the top
    @(negedge clk);
    force dut.u_status.u_count_clip_yq.count = 32'hFFFF_FF00;
    @(negedge clk);
    release dut.u_status.u_count_clip_yq.count;
    repeat (3) begin
      @(negedge clk);
      ev_clip_valid <= 1'b1;
      ev_clip_count <= 32'hFF00_0000;
      @(negedge clk);
      ev_clip_valid <= 1'b0;
    end
    read_expect(`RK_REG_CNT_CLIP_YQ, 32'hFFFF_FFFF);
    @(negedge clk);
    force dut.u_status.u_count_pilot_x.count = 32'hFFFF_FFFE;
    @(negedge clk);
    release dut.u_status.u_count_pilot_x.count;
    force dut.pilot_errors_x = 2'd3;
    repeat (2) @(negedge clk);
    release dut.pilot_errors_x;
    read_expect(`RK_REG_CNT_PILOT_ERR_X, 32'hFFFF_FFFF);
  endtask

  // Test: monitor windows, estimates, pilot errors and CPR lock against the model
  task automatic test_monitor();
    int fd;
    int code;
    int blocks;
    int words[MON_WORDS];
    int expected_scales[$];
    string kind;
    string name;
    int value;
    int live;
    int sticky;
    $display("tb_ctl: performance monitor");
    write_ok(`RK_REG_CTRL, 32'h0);
    write_ok(`RK_REG_CTRL, 32'h1);
    write_ok(`RK_REG_CMD, 32'h8);
    write_ok(`RK_REG_STATUS, 32'h1FF);
    scales_seen.delete();
    fd = $fopen({out_dir, "/mon_stim.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/mon_stim.txt", out_dir);
    code = $fscanf(fd, "%d", blocks);
    for (int block = 0; block < blocks; block++) begin
      foreach (words[i]) begin
        code = $fscanf(fd, "%d", words[i]);
        if (code != 1) $fatal(1, "mon_stim.txt block %0d word %0d unreadable", block, i);
      end
      for (int beat = 0; beat < BLOCK_BEATS; beat++) begin
        @(negedge clk);
        mon_valid <= 1'b1;
        mon_beat <= 2'(beat);
        mon_tag <= TAG_W'(words[0]);
        mon_frame_lock <= words[1][0];
        mon_frame_sym <= 7'(words[2]);
        mon_frame_ref_tag <= TAG_W'(words[3]);
        mon_qam16 <= words[4][0];
        // Write the symbols with blocking assignments, because nonblocking part-select writes in
        // this loop were lost at full width
        for (int sym = 0; sym < SY; sym++) begin
          mon_x_re[sym*12+:12] = 12'(words[5+0*120+beat*SY+sym]);
          mon_x_im[sym*12+:12] = 12'(words[5+1*120+beat*SY+sym]);
          mon_y_re[sym*12+:12] = 12'(words[5+2*120+beat*SY+sym]);
          mon_y_im[sym*12+:12] = 12'(words[5+3*120+beat*SY+sym]);
          mon_dec_x[sym*4+:4] = 4'(words[5+4*120+beat*SY+sym]);
          mon_dec_y[sym*4+:4] = 4'(words[5+5*120+beat*SY+sym]);
        end
        if ($urandom_range(0, 3) == 0) begin
          @(negedge clk);
          mon_valid <= 1'b0;
        end
      end
      @(negedge clk);
      mon_valid <= 1'b0;
      if (block % 64 == 63) $display("tb_ctl: %0d monitor blocks sent", block + 1);
    end
    $fclose(fd);
    wait_cycles(40);

    fd = $fopen({out_dir, "/mon_expect.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/mon_expect.txt", out_dir);
    while ($fscanf(
        fd, "%s", kind
    ) == 1) begin
      if (kind == "scale") begin
        for (int i = 0; i < 3; i++) begin
          code = $fscanf(fd, "%d", value);
          expected_scales.push_back(value);
        end
      end else if (kind == "reg" || kind == "count") begin
        code = $fscanf(fd, "%s %d", name, value);
        case (name)
          "MON_SNR_X": read_expect(`RK_REG_MON_SNR_X, value);
          "MON_SNR_Y": read_expect(`RK_REG_MON_SNR_Y, value);
          "MON_NOISE_X": read_expect(`RK_REG_MON_NOISE_X, value);
          "MON_NOISE_Y": read_expect(`RK_REG_MON_NOISE_Y, value);
          "MON_SCALE": read_expect(`RK_REG_MON_SCALE, value);
          "MON_PILOT_X": read_expect(`RK_REG_MON_PILOT_X, value);
          "MON_PILOT_Y": read_expect(`RK_REG_MON_PILOT_Y, value);
          "MON_WIN": read_expect(`RK_REG_MON_WIN, value);
          "CNT_PILOT_ERR_X": read_expect(`RK_REG_CNT_PILOT_ERR_X, value);
          "CNT_PILOT_ERR_Y": read_expect(`RK_REG_CNT_PILOT_ERR_Y, value);
          default: $fatal(1, "mon_expect.txt: unknown register %s", name);
        endcase
      end else if (kind == "lock") begin
        code = $fscanf(fd, "%d %d", live, sticky);
        read_expect(`RK_REG_LIVE, 32'(live) << `RK_LIVE_CPR_LOCK_LSB,
                    32'h1 << `RK_LIVE_CPR_LOCK_LSB);
        read_expect(`RK_REG_STATUS, 32'(sticky) << `RK_STATUS_CPR_LOCK_LSB,
                    32'h1 << `RK_STATUS_CPR_LOCK_LSB);
      end else begin
        $fatal(1, "mon_expect.txt: unknown line %s", kind);
      end
    end
    $fclose(fd);
    check(scales_seen.size() == expected_scales.size(), $sformatf(
          "%0d estimate words, %0d expected", scales_seen.size(), expected_scales.size()));
    foreach (expected_scales[i])
      check(scales_seen[i] == expected_scales[i], $sformatf(
            "estimate word %0d: %0d, model %0d", i, scales_seen[i], expected_scales[i]));

    // Registers keep their values through a datapath reset, the CPR lock does not
    write_ok(`RK_REG_CTRL, 32'h0);
    read_expect(`RK_REG_LIVE, 32'h0, 32'h1 << `RK_LIVE_CPR_LOCK_LSB);
    read_expect(`RK_REG_MON_WIN, 32'h0001_0004);
    write_ok(`RK_REG_CTRL, 32'h1);
  endtask

  // Send one block on mon_*, from words laid out as in mon_stim.txt
  task automatic send_block(input int words[EQ_WORDS]);
    for (int beat = 0; beat < BLOCK_BEATS; beat++) begin
      @(negedge clk);
      mon_valid <= 1'b1;
      mon_beat <= 2'(beat);
      mon_tag <= TAG_W'(words[0]);
      mon_frame_lock <= words[1][0];
      mon_frame_sym <= 7'(words[2]);
      mon_frame_ref_tag <= TAG_W'(words[3]);
      mon_qam16 <= words[4][0];
      for (int sym = 0; sym < SY; sym++) begin
        mon_x_re[sym*12+:12] = 12'(words[6+0*120+beat*SY+sym]);
        mon_x_im[sym*12+:12] = 12'(words[6+1*120+beat*SY+sym]);
        mon_y_re[sym*12+:12] = 12'(words[6+2*120+beat*SY+sym]);
        mon_y_im[sym*12+:12] = 12'(words[6+3*120+beat*SY+sym]);
        mon_dec_x[sym*4+:4] = 4'(words[6+4*120+beat*SY+sym]);
        mon_dec_y[sym*4+:4] = 4'(words[6+5*120+beat*SY+sym]);
      end
      if ($urandom_range(0, 3) == 0) begin
        @(negedge clk);
        mon_valid <= 1'b0;
      end
    end
    @(negedge clk);
    mon_valid <= 1'b0;
  endtask

  // Test: equalizer lock from the output power, against the model
  task automatic test_eq_lock();
    int fd;
    int code;
    int blocks;
    int words[EQ_WORDS];
    int expected[$];
    int losses;
    int sticky;
    int window;
    int value;
    string kind;
    $display("tb_ctl: equalizer lock from the output power");

    // Read the expected lock of each window
    fd = $fopen({out_dir, "/eqlock_expect.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/eqlock_expect.txt", out_dir);
    losses = -1;
    sticky = -1;
    while ($fscanf(
        fd, "%s", kind
    ) == 1) begin
      if (kind == "window") begin
        code = $fscanf(fd, "%d %d", window, value);
        expected.push_back(value);
      end else if (kind == "count") begin
        code = $fscanf(fd, "%s %d", kind, losses);
      end else if (kind == "sticky") begin
        code = $fscanf(fd, "%d", sticky);
      end else begin
        $fatal(1, "eqlock_expect.txt: unknown line %s", kind);
      end
    end
    $fclose(fd);
    if (losses < 0 || sticky < 0) $fatal(1, "eqlock_expect.txt lacks the loss count or the sticky bit");

    // Restart the windows at tag 0 with clear counters and status
    write_ok(`RK_REG_CTRL, 32'h0);
    write_ok(`RK_REG_CTRL, 32'h1);
    write_ok(`RK_REG_CMD, 32'h8);
    write_ok(`RK_REG_STATUS, 32'h1FF);

    // Send the windows and compare the live lock after each
    fd = $fopen({out_dir, "/eqlock_stim.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/eqlock_stim.txt", out_dir);
    code = $fscanf(fd, "%d", blocks);
    check(blocks == expected.size() * EQ_WINDOW, $sformatf(
          "%0d equalizer lock blocks for %0d windows", blocks, expected.size()));
    for (int block = 0; block < blocks; block++) begin
      foreach (words[i]) begin
        code = $fscanf(fd, "%d", words[i]);
        if (code != 1) $fatal(1, "eqlock_stim.txt block %0d word %0d unreadable", block, i);
      end

      // Change rk_mimo's lock only between windows, while the block mode hides it
      if (block % EQ_WINDOW == 0) begin
        @(negedge clk);
        ev_eq_lock <= words[5][0];
      end
      send_block(words);
      if (block % EQ_WINDOW == EQ_WINDOW - 1) begin
        wait_cycles(32);
        window = block / EQ_WINDOW;
        check(st_eq_lock == expected[window][0], $sformatf(
              "equalizer lock after window %0d: %0d, model %0d", window, st_eq_lock, expected[window]));
      end
    end
    $fclose(fd);
    read_expect(`RK_REG_CNT_EQ_LOSS, losses);
    read_expect(`RK_REG_STATUS, 32'(sticky) << `RK_STATUS_EQ_LOCK_LSB, 32'h1 << `RK_STATUS_EQ_LOCK_LSB);
    read_expect(`RK_REG_LIVE, 32'(expected[$]) << `RK_LIVE_EQ_LOCK_LSB, 32'h1 << `RK_LIVE_EQ_LOCK_LSB);

    // A datapath reset clears the power lock, and the active mode picks the source meanwhile
    check(ev_eq_lock && st_eq_lock, "equalizer lock held before the datapath reset");
    write_ok(`RK_REG_MODE, 32'h1 << `RK_MODE_QAM16_LSB);
    write_ok(`RK_REG_CMD, 32'h1);
    write_ok(`RK_REG_CTRL, 32'h0);
    wait_cycles(4);
    check(!st_eq_lock, "no equalizer lock in DP-16QAM during the datapath reset");
    read_expect(`RK_REG_CNT_EQ_LOSS, losses + 1);
    write_ok(`RK_REG_MODE, 32'h0);
    write_ok(`RK_REG_CMD, 32'h1);
    wait_cycles(4);
    check(st_eq_lock, "rk_mimo's equalizer lock in DP-QPSK during the datapath reset");
    @(negedge clk);
    ev_eq_lock <= 1'b0;
    write_ok(`RK_REG_CTRL, 32'h1);
    write_ok(`RK_REG_CTRL, 32'h0);
    write_ok(`RK_REG_CTRL, 32'h1);
    wait_cycles(4);
    check(!st_eq_lock, "no equalizer lock after the datapath reset");
  endtask

  // Test: tap readout of the CD banks, weights and tracker, and refusal during the datapath reset
  task automatic test_tap();
    logic [31:0] data;
    logic [31:0] live;
    logic [1:0] resp;
    logic [4*W-1:0] first_re;
    logic [4*W-1:0] first_im;
    int bank;
    $display("tb_ctl: tap readout");

    // Both CD banks
    read_expect(`RK_REG_LIVE, 32'h0, 32'h1 << `RK_LIVE_CD_SWAP_PEND_LSB);
    axi_read(`RK_REG_LIVE, live, resp);
    bank = live[`RK_LIVE_CD_BANK_LSB] ? 0 : 1;
    write_ok(`RK_REG_CD_ADDR, 32'd250);
    for (int bin = 250; bin < 256; bin++)
      write_ok(`RK_REG_CD_DATA, {2'b0, 14'(bin * 7), 2'b0, 14'(bin)});
    write_ok(`RK_REG_TAP_ADDR, (32'(bank + 1) << 12) | 32'd250);
    for (int bin = 250; bin < 256; bin++)
      read_expect(`RK_REG_TAP_DATA, {2'b0, 14'(bin * 7), 2'b0, 14'(bin)});
    read_expect(`RK_REG_TAP_ADDR, 32'(bank + 1) << 12);
    write_ok(`RK_REG_CMD, 32'h2);
    wait_clear("cd");
    write_ok(`RK_REG_TAP_ADDR, (32'(bank + 1) << 12) | 32'd251);
    read_expect(`RK_REG_TAP_DATA, {2'b0, 14'(251 * 7), 2'b0, 14'(251)});

    // Weights from one bank, then a readout that meets a swap
    write_ok(`RK_REG_TAP_ADDR, 32'h0000_03FE);
    for (int step = 0; step < 3; step++) begin
      logic [10:0] request = (step < 2) ? {weight_bank, 2'd3, 8'(254 + step)} : {weight_bank, 10'd0};
      read_expect(`RK_REG_TAP_DATA, {2'b00, ~tap_value(request), 2'b00, tap_value(request)});
    end
    read_expect(`RK_REG_TAP_ADDR, 32'h1);
    read_expect(`RK_REG_TAP_STAT, 32'(swaps_since_dp % 256), 32'h1_00FF);
    write_ok(`RK_REG_CTRL, 32'h5);
    wait_frozen();
    write_ok(`RK_REG_CMD, 32'h4);
    wait_clear("mimo");
    begin
      logic [10:0] request = {weight_bank, 2'd0, 8'd1};
      read_expect(`RK_REG_TAP_DATA, {2'b00, ~tap_value(request), 2'b00, tap_value(request)});
    end
    read_expect(`RK_REG_TAP_STAT, 32'h1_0000 | 32'(swaps_since_dp % 256), 32'h1_00FF);
    write_ok(`RK_REG_TAP_ADDR, 32'h0);
    read_expect(`RK_REG_TAP_STAT, 32'h0, 32'h1_0000);

    // Swap counts by source
    read_expect(`RK_REG_CNT_SWAP_BLIND, 0);
    read_expect(`RK_REG_CNT_SWAP_TRAIN, 0);
    for (int train = 0; train < 2; train++) begin
      @(negedge clk);
      upd_swap_req   <= 1'b1;
      upd_swap_train <= train[0];
      @(negedge clk);
      upd_swap_req   <= 1'b0;
      upd_swap_train <= 1'b0;
      wait_clear("mimo");
    end
    read_expect(`RK_REG_CNT_SWAP_BLIND, 1);
    read_expect(`RK_REG_CNT_SWAP_TRAIN, 1);

    // Tracker matrix captured on entry 0
    for (int entry = 0; entry < 4; entry++) begin
      first_re[entry*W+:W] = W'($urandom());
      first_im[entry*W+:W] = W'($urandom());
    end
    @(negedge clk);
    eq_valid <= 1'b1;
    eq_beat <= '0;
    eq_tag <= 8'h5A;
    eq_trk_re <= first_re;
    eq_trk_im <= first_im;
    @(negedge clk);
    eq_valid <= 1'b0;
    write_ok(`RK_REG_TAP_ADDR, 32'h3000);
    read_expect(`RK_REG_TAP_DATA, {2'b00, first_im[0+:W], 2'b00, first_re[0+:W]});
    @(negedge clk);
    eq_valid <= 1'b1;
    eq_tag <= 8'h5B;
    eq_trk_re <= ~first_re;
    eq_trk_im <= ~first_im;
    @(negedge clk);
    eq_valid <= 1'b0;
    for (int entry = 1; entry < 4; entry++)
      read_expect(`RK_REG_TAP_DATA, {2'b00, first_im[entry*W+:W], 2'b00, first_re[entry*W+:W]});
    read_expect(`RK_REG_TAP_STAT, 32'h5A00, 32'hFF00);
    read_expect(`RK_REG_TAP_ADDR, 32'h3000);
    read_expect(`RK_REG_TAP_DATA, {2'b00, ~first_im[0+:W], 2'b00, ~first_re[0+:W]});
    read_expect(`RK_REG_TAP_STAT, 32'h5B00, 32'hFF00);

    // Weight and tracker reads are refused during the datapath reset, CD reads are not
    write_ok(`RK_REG_CTRL, 32'h0);
    for (int space = 0; space < 4; space++) begin
      write_ok(`RK_REG_TAP_ADDR, 32'(space) << 12);
      axi_read(`RK_REG_TAP_DATA, data, resp);
      check((space == 0 || space == 3) ? (resp == SLVERR && data == 0) : resp == OKAY, $sformatf(
            "TAP_DATA read of space %0d during the datapath reset", space));
      read_expect(`RK_REG_TAP_ADDR, (32'(space) << 12) | ((space == 0 || space == 3) ? 0 : 1));
    end
    write_ok(`RK_REG_CTRL, 32'h1);
  endtask

  // Test: soft reset with a weight write waiting across it
  task automatic test_soft_reset();
    logic [1:0] resp;
    logic [1:0] w_resp;
    int unsigned start;
    int unsigned low_cycles;
    int unsigned w_done;
    int unsigned w_pulses;
    logic bank;
    $display("tb_ctl: soft reset");
    write_ok(`RK_REG_CTRL, 32'h5);
    units_enable = 1'b0;
    write_ok(`RK_REG_CMD, 32'h2);
    check(cd_swap_pend, "swap pending previous the soft reset");
    w_pulses = w_one_count;
    low_cycles = 0;
    fork
      begin
        @(posedge clk iff (bvalid && !bvalid_prev));
        while (!dp_rst_n) begin
          low_cycles++;
          @(posedge clk);
        end
      end
      begin
        axi_write(`RK_REG_CTRL, 32'h7, 4'h1, resp);
        start = bvalid_rise;
        write_ok(`RK_REG_CMD, 32'h1);
        check(commit_pend && commit_tag == 0, "command during the reset takes tag 0");
        units_enable = 1'b1;
        fork
          begin
            axi_write(`RK_REG_W_DATA, 32'h0011_0022, 4'hF, w_resp);
            w_done = cycle;
          end
          begin
            read_expect(`RK_REG_CTRL, 32'h7);
            read_expect(`RK_REG_LIVE, 32'h80, 32'h80);
            check(!dp_rst_n, "reads served during the soft reset");
          end
        join
      end
    join
    check(resp == OKAY, "soft reset write");
    check(low_cycles == `RK_SOFT_RST_LEN, $sformatf("dp_rst_n low for %0d cycles", low_cycles));
    check(w_resp == SLVERR, "weight write across the soft reset refused without 8 frozen blocks");
    check(w_one_count == w_pulses, "no weight pulse after the soft reset");
    check(w_done > start + `RK_SOFT_RST_LEN, "weight write answered after the soft reset");
    check(!cd_swap_pend, "pending swap cancelled by the datapath reset");

    // Check that a late swap done after the cancel leaves the bank alone
    bank = cd_bank_sel;
    @(negedge clk);
    force cd_swap_done = 1'b1;
    @(negedge clk);
    release cd_swap_done;
    @(negedge clk);
    check(cd_bank_sel == bank, "late swap done after the cancel");
    read_expect(`RK_REG_CTRL, 32'h5);
    wait_clear("commit");

    // Access in the first cycle after the datapath reset
    fork
      axi_write(`RK_REG_CTRL, 32'h3, 4'h1, resp);
      begin
        @(posedge clk iff (bvalid && !bvalid_prev));
        @(posedge clk iff dp_rst_n);
        @(negedge clk);
        awvalid <= 1'b1;
        awaddr  <= `RK_REG_IRQ_EN;
        wvalid  <= 1'b1;
        wdata   <= 32'h3C;
        wstrb   <= 4'hF;
      end
    join
    @(posedge clk);
    check(awready && wready, "ready in the first cycle after the datapath reset");
    @(negedge clk);
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b1;
    do @(posedge clk); while (!bvalid);
    check(bresp == OKAY, "first write after the datapath reset");
    @(negedge clk);
    bready <= 1'b0;
    read_expect(`RK_REG_IRQ_EN, 32'h3C);
    write_ok(`RK_REG_IRQ_EN, 32'h0);

    // Weight write while DP_EN is 0 is refused
    write_ok(`RK_REG_CTRL, 32'h4);
    write_err(`RK_REG_W_DATA, 32'h0, 4'hF);
    write_ok(`RK_REG_CTRL, 32'h1);
  endtask

  // Test: a second soft reset write restarts the count
  task automatic test_soft_restart();
    logic [1:0] resp;
    int unsigned first;
    int unsigned low_cycles;
    $display("tb_ctl: soft reset restarted");
    axi_write(`RK_REG_CTRL, 32'h0, 4'h0, resp);
    check(resp == OKAY, "CTRL write without strobes");
    read_expect(`RK_REG_CTRL, 32'h1);
    low_cycles = 0;
    fork
      begin
        axi_write(`RK_REG_CTRL, 32'h3, 4'h1, resp);
        first = bvalid_rise;
        wait_cycles(20);
        axi_write(`RK_REG_CTRL, 32'h3, 4'h1, resp);
      end
      begin
        @(posedge clk iff (bvalid && !bvalid_prev));
        while (!dp_rst_n) begin
          low_cycles++;
          @(posedge clk);
        end
      end
    join
    check(low_cycles == bvalid_rise - first + `RK_SOFT_RST_LEN, $sformatf(
          "dp_rst_n low for %0d cycles, second write %0d cycles after the first",
          low_cycles,
          bvalid_rise - first
          ));
    read_expect(`RK_REG_CTRL, 32'h1);
  endtask

  // Test: write and read in the same cycle, write first
  task automatic test_same_cycle();
    $display("tb_ctl: write and read in one cycle");
    repeat (4) begin
      logic [7:0] value = 8'($urandom());
      @(negedge clk);
      awvalid <= 1'b1;
      awaddr  <= `RK_REG_CD_ADDR;
      wvalid  <= 1'b1;
      wdata   <= {24'd0, value};
      wstrb   <= 4'hF;
      arvalid <= 1'b1;
      araddr  <= `RK_REG_CD_ADDR;
      @(posedge clk);
      check(awready && wready && arready, "all channels ready");
      @(negedge clk);
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      arvalid <= 1'b0;
      bready  <= 1'b1;
      rready  <= 1'b1;
      do @(posedge clk); while (!rvalid);
      check(rdata == {24'd0, value}, "read after a write of the same cycle");
      @(negedge clk);
      bready <= 1'b0;
      rready <= 1'b0;
    end
  endtask

  // Test: a second access taken while the first one runs or waits for its response
  task automatic post_two_reads(input bit hold_ready);
    logic [31:0] expected[2];
    int unsigned taken;
    int unsigned answered;
    expected[0] = `RK_REG_ID_RESET;
    expected[1] = 32'h5A;
    @(negedge clk);
    rready  <= !hold_ready;
    arvalid <= 1'b1;
    araddr  <= `RK_REG_ID;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    araddr <= `RK_REG_IRQ_EN;
    do @(posedge clk); while (!arready);
    taken = cycle;
    @(negedge clk);
    arvalid <= 1'b0;
    if (hold_ready) begin
      repeat (4) @(negedge clk);
      rready <= 1'b1;
    end
    for (int index = 0; index < 2; index++) begin
      do @(posedge clk); while (!rvalid);
      if (index == 0) answered = cycle;
      check(rresp == OKAY && rdata == expected[index], $sformatf(
            "read %0d in flight: %08h, expected %08h", index, rdata, expected[index]));
    end
    check(taken < answered, "second read taken before the first response");
    @(negedge clk);
    rready <= 1'b0;
  endtask

  task automatic test_in_flight();
    $display("tb_ctl: two accesses in flight");
    write_ok(`RK_REG_IRQ_EN, 32'h5A);

    // Post two reads back to back, with rready high and then held low
    post_two_reads(1'b0);
    post_two_reads(1'b1);

    // Take a second write while the first response waits
    @(negedge clk);
    awvalid <= 1'b1;
    awaddr  <= `RK_REG_IRQ_EN;
    wvalid  <= 1'b1;
    wdata   <= 32'h33;
    wstrb   <= 4'hF;
    do @(posedge clk); while (!(awready && wready));
    @(negedge clk);
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    do @(posedge clk); while (!bvalid);
    @(negedge clk);
    awvalid <= 1'b1;
    awaddr  <= `RK_REG_CD_ADDR;
    wvalid  <= 1'b1;
    wdata   <= 32'h44;
    do @(posedge clk); while (!(awready && wready));
    check(bvalid, "second write taken while the first response waits");
    @(negedge clk);
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    repeat (4) @(negedge clk);
    bready <= 1'b1;
    for (int index = 0; index < 2; index++) begin
      do @(posedge clk); while (!bvalid);
      check(bresp == OKAY, $sformatf("write %0d in flight: response %0d", index, bresp));
    end
    @(negedge clk);
    bready <= 1'b0;
    read_expect(`RK_REG_IRQ_EN, 32'h33);
    read_expect(`RK_REG_CD_ADDR, 32'h44);
    write_ok(`RK_REG_IRQ_EN, 32'h0);
  endtask

  // Test: W_DATA reads refused while the datapath is in reset
  task automatic test_weight_read_reset();
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [10:0] request;
    $display("tb_ctl: weight reads in the datapath reset");
    read_expect(`RK_REG_CTRL, 32'h0);
    write_ok(`RK_REG_W_ADDR, 32'h105);
    axi_read(`RK_REG_W_DATA, data, resp);
    check(resp == SLVERR && data == 0, $sformatf(
          "W_DATA read with DP_EN 0: %08h, response %0d", data, resp));
    read_expect(`RK_REG_W_ADDR, 32'h105);

    // Read once with the datapath running
    write_ok(`RK_REG_CTRL, 32'h1);
    request = {weight_bank, 2'd1, 8'd5};
    read_expect(`RK_REG_W_DATA, {2'b00, ~tap_value(request), 2'b00, tap_value(request)});
    read_expect(`RK_REG_W_ADDR, 32'h106);

    // Read during a soft reset
    write_ok(`RK_REG_CTRL, 32'h3);
    axi_read(`RK_REG_W_DATA, data, resp);
    check(!dp_rst_n, "W_DATA read answered within the soft reset");
    check(resp == SLVERR && data == 0, $sformatf(
          "W_DATA read in the soft reset: %08h, response %0d", data, resp));
    read_expect(`RK_REG_W_ADDR, 32'h106);
    wait_cycles(`RK_SOFT_RST_LEN);
    read_expect(`RK_REG_CTRL, 32'h1);
  endtask

  task automatic run_all();
    test_hw_reset();
    test_reset_values();
    test_access();
    test_dp_enable();
    test_freeze();
    test_commit_and_tags();
    test_cd_store();
    test_weights();
    test_status();
    test_counters();
    test_monitor();
    test_eq_lock();
    test_tap();
    test_soft_reset();
    test_soft_restart();
    test_same_cycle();
    test_in_flight();
    $display("tb_ctl: hardware reset in traffic");
    test_hw_reset();
    test_weight_read_reset();
  endtask

  initial begin
    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "missing +out=DIR");
    $display("tb_ctl: LANE_SAMPLES=%0d BLOCK_BEATS=%0d", LANE_SAMPLES, BLOCK_BEATS);
    run_all();
    $display("PASS tb_ctl: %0d checks", checks);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

endmodule
