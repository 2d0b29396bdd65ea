// Frequency-domain equalizer

`include "rk_defs.vh"

module rk_mimo #(
    parameter LANE_SAMPLES = 16,
    parameter BLOCK_BEATS  = 4
) (
    input  wire                                               clk,
    input  wire                                               rst_n,
    input  wire                                               s_valid,
    input  wire [                             `RK_BEAT_W-1:0] s_beat,
    input  wire [                              `RK_TAG_W-1:0] s_tag,
    input  wire [  `RK_FWD_POINTS/BLOCK_BEATS*`RK_SPEC_W-1:0] s_x_re,
    input  wire [  `RK_FWD_POINTS/BLOCK_BEATS*`RK_SPEC_W-1:0] s_x_im,
    input  wire [  `RK_FWD_POINTS/BLOCK_BEATS*`RK_SPEC_W-1:0] s_y_re,
    input  wire [  `RK_FWD_POINTS/BLOCK_BEATS*`RK_SPEC_W-1:0] s_y_im,
    input  wire                                               cfg_qam16,
    input  wire [                                        7:0] cfg_fft_scale,
    input  wire [                                        3:0] cfg_trk_shift,
    input  wire [                                       15:0] cfg_eq_lock_thresh,
    input  wire                                               commit_pend,
    input  wire [                              `RK_TAG_W-1:0] commit_tag,
    input  wire                                               freeze,
    input  wire                                               exchange_valid,
    input  wire [                              `RK_TAG_W-1:0] exchange_tag,
    input  wire                                               det_valid,
    input  wire                                               det_confirm,
    input  wire [                              `RK_TAG_W-1:0] det_tag,
    input  wire                                               det_frame_valid,
    input  wire [                              `RK_TAG_W-1:0] det_frame_tag,
    input  wire [                                       10:0] det_frame,
    input  wire                                               w_wr_valid,
    input  wire [                                        1:0] w_wr_entry,
    input  wire [                             `RK_BEAT_W-1:0] w_wr_beat,
    input  wire [  `RK_FWD_POINTS/BLOCK_BEATS*`RK_COEF_W-1:0] w_wr_re,
    input  wire [  `RK_FWD_POINTS/BLOCK_BEATS*`RK_COEF_W-1:0] w_wr_im,
    input  wire                                               w_one_valid,
    input  wire [                                        7:0] w_one_bin,
    input  wire [                                        1:0] w_one_entry,
    input  wire [                             `RK_COEF_W-1:0] w_one_re,
    input  wire [                             `RK_COEF_W-1:0] w_one_im,
    input  wire [                                        1:0] w_rd_entry,
    input  wire [                             `RK_BEAT_W-1:0] w_rd_beat,
    output wire [  `RK_FWD_POINTS/BLOCK_BEATS*`RK_COEF_W-1:0] w_rd_re,
    output wire [  `RK_FWD_POINTS/BLOCK_BEATS*`RK_COEF_W-1:0] w_rd_im,
    input  wire [                                        7:0] tap_rd_bin,
    input  wire [                                        1:0] tap_rd_entry,
    output wire [                             `RK_COEF_W-1:0] tap_rd_re,
    output wire [                             `RK_COEF_W-1:0] tap_rd_im,
    input  wire                                               swap_pend,
    input  wire [                              `RK_TAG_W-1:0] swap_tag,
    input  wire                                               swap_train,
    output reg                                                swap_done,
    output wire                                               t_valid,
    output wire [                             `RK_BEAT_W-1:0] t_beat,
    output wire [                              `RK_TAG_W-1:0] t_tag,
    output wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] t_x_re,
    output wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] t_x_im,
    output wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] t_y_re,
    output wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] t_y_im,
    output wire                                               m_valid,
    output wire [                             `RK_BEAT_W-1:0] m_beat,
    output wire [                              `RK_TAG_W-1:0] m_tag,
    output wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] m_x_re,
    output wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] m_x_im,
    output wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] m_y_re,
    output wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] m_y_im,
    output wire [                           4*`RK_COEF_W-1:0] m_trk_re,
    output wire [                           4*`RK_COEF_W-1:0] m_trk_im,
    output wire                                               eq_lock,
    output wire                                               eq_lock_valid,
    output wire [                              `RK_TAG_W-1:0] eq_lock_tag
);

  // Both builds hand every unit the same parameter pair
  /* verilator lint_off UNUSEDPARAM */
  localparam LANE_CHECK = LANE_SAMPLES;
  /* verilator lint_on UNUSEDPARAM */

  localparam BF = `RK_FWD_POINTS / BLOCK_BEATS;
  localparam BI = `RK_INV_POINTS / BLOCK_BEATS;
  localparam SPEC_W = `RK_SPEC_W;
  localparam COEF_W = `RK_COEF_W;
  localparam TAG_W = `RK_TAG_W;
  localparam BEAT_W = `RK_BEAT_W;
  localparam FFT_LATENCY = (BLOCK_BEATS == 1) ? 19 : 23;
  localparam FOLD_LOW = 64 / BLOCK_BEATS;
  localparam FOLD_HIGH = 128 / BLOCK_BEATS;
  localparam CTL_W = 1 + BEAT_W + TAG_W + 8 + 1;
  localparam BFLY_DEPTH = 4;

  // Swap and commit at beat 0 of the tagged block
  wire swap_hit = rst_n && s_valid && (s_beat == {BEAT_W{1'b0}}) && swap_pend &&
      (s_tag == swap_tag);
  wire commit_hit = s_valid && (s_beat == {BEAT_W{1'b0}}) && commit_pend && (s_tag == commit_tag);

  reg qam16_reg;
  reg [7:0] scale_reg;
  wire beat_qam16 = commit_hit ? cfg_qam16 : qam16_reg;
  wire [7:0] beat_scale = commit_hit ? cfg_fft_scale : scale_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      qam16_reg <= cfg_qam16;
      scale_reg <= cfg_fft_scale;
      swap_done <= 1'b0;
    end else begin
      swap_done <= swap_hit;
      if (commit_hit) begin
        qam16_reg <= cfg_qam16;
        scale_reg <= cfg_fft_scale;
      end
    end
  end

  // Input stage
  reg  [BF*SPEC_W-1:0] in_x_re_reg;
  reg  [BF*SPEC_W-1:0] in_x_im_reg;
  reg  [BF*SPEC_W-1:0] in_y_re_reg;
  reg  [BF*SPEC_W-1:0] in_y_im_reg;
  wire [    CTL_W-1:0] in_ctl;
  wire [   BEAT_W-1:0] in_beat = in_ctl[CTL_W-2-:BEAT_W];

  always @(posedge clk) begin
    in_x_re_reg <= s_x_re;
    in_x_im_reg <= s_x_im;
    in_y_re_reg <= s_y_re;
    in_y_im_reg <= s_y_im;
  end

  rk_delay_ctl #(
      .WIDTH(CTL_W),
      .DEPTH(1)
  ) u_in_ctl (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({s_valid, s_beat, s_tag, beat_scale, beat_qam16}),
      .out_data(in_ctl)
  );

  // Weight banks
  wire [BF*4*COEF_W-1:0] op_re;
  wire [BF*4*COEF_W-1:0] op_im;

  rk_mimo_bank #(
      .BLOCK_BEATS(BLOCK_BEATS)
  ) u_bank (
      .clk         (clk),
      .rst_n       (rst_n),
      .swap        (swap_hit),
      .override    (),
      .w_wr_valid  (w_wr_valid),
      .w_wr_entry  (w_wr_entry),
      .w_wr_beat   (w_wr_beat),
      .w_wr_re     (w_wr_re),
      .w_wr_im     (w_wr_im),
      .w_one_valid (w_one_valid),
      .w_one_bin   (w_one_bin),
      .w_one_entry (w_one_entry),
      .w_one_re    (w_one_re),
      .w_one_im    (w_one_im),
      .w_rd_entry  (w_rd_entry),
      .w_rd_beat   (w_rd_beat),
      .w_rd_re     (w_rd_re),
      .w_rd_im     (w_rd_im),
      .tap_rd_bin  (tap_rd_bin),
      .tap_rd_entry(tap_rd_entry),
      .tap_rd_re   (tap_rd_re),
      .tap_rd_im   (tap_rd_im),
      .op_beat     (in_beat),
      .op_re       (op_re),
      .op_im       (op_im)
  );

  // Butterfly
  wire [BF*SPEC_W-1:0] u_x_re;
  wire [BF*SPEC_W-1:0] u_x_im;
  wire [BF*SPEC_W-1:0] u_y_re;
  wire [BF*SPEC_W-1:0] u_y_im;

  rk_mimo_bfly #(
      .COUNT(BF)
  ) u_bfly (
      .clk   (clk),
      .x_re  (in_x_re_reg),
      .x_im  (in_x_im_reg),
      .y_re  (in_y_re_reg),
      .y_im  (in_y_im_reg),
      .w_re  (op_re),
      .w_im  (op_im),
      .u_x_re(u_x_re),
      .u_x_im(u_x_im),
      .u_y_re(u_y_re),
      .u_y_im(u_y_im)
  );

  wire [CTL_W-1:0] bfly_ctl;

  rk_delay_ctl #(
      .WIDTH(CTL_W),
      .DEPTH(BFLY_DEPTH)
  ) u_bfly_ctl (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (in_ctl),
      .out_data(bfly_ctl)
  );

  // Fold onto the inverse bins
  wire [4*BF*SPEC_W-1:0] unfolded = {u_y_im, u_y_re, u_x_im, u_x_re};
  reg  [4*BI*SPEC_W-1:0] folded_reg;

  genvar part;
  genvar element;

  generate
    for (part = 0; part < 4; part = part + 1) begin : g_fold_part
      for (element = 0; element < BI; element = element + 1) begin : g_fold
        localparam HAS_LOW = element < FOLD_HIGH;
        localparam HAS_HIGH = element >= FOLD_LOW;
        localparam LOW_AT = (part * BF + element) * SPEC_W;
        localparam HIGH_AT = (part * BF + element + FOLD_LOW) * SPEC_W;

        wire [SPEC_W-1:0] low = unfolded[LOW_AT+:SPEC_W];
        wire [SPEC_W-1:0] high = unfolded[HIGH_AT+:SPEC_W];
        wire [  SPEC_W:0] pair_sum = {low[SPEC_W-1], low} + {high[SPEC_W-1], high};
        wire [SPEC_W-1:0] pair_sat;

        rk_rsat #(
            .IN_W (SPEC_W + 1),
            .OUT_W(SPEC_W),
            .SHIFT(0)
        ) u_sat (
            .in_value (pair_sum),
            .out_value(pair_sat),
            .overflow ()
        );

        always @(posedge clk) begin
          if (HAS_LOW && HAS_HIGH) begin
            folded_reg[(part*BI+element)*SPEC_W+:SPEC_W] <= pair_sat;
          end else if (HAS_LOW) begin
            folded_reg[(part*BI+element)*SPEC_W+:SPEC_W] <= low;
          end else begin
            folded_reg[(part*BI+element)*SPEC_W+:SPEC_W] <= high;
          end
        end
      end
    end
  endgenerate

  wire [CTL_W-1:0] fold_ctl;

  rk_delay_ctl #(
      .WIDTH(CTL_W),
      .DEPTH(1)
  ) u_fold_ctl (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (bfly_ctl),
      .out_data(fold_ctl)
  );

  wire                 fold_valid = fold_ctl[CTL_W-1];
  wire [   BEAT_W-1:0] fold_beat = fold_ctl[CTL_W-2-:BEAT_W];
  wire [    TAG_W-1:0] fold_tag = fold_ctl[CTL_W-2-BEAT_W-:TAG_W];
  wire [          7:0] fold_scale = fold_ctl[8:1];
  wire                 fold_qam16 = fold_ctl[0];

  // Inverse transforms
  wire                 inv_valid;
  wire [   BEAT_W-1:0] inv_beat;
  wire [    TAG_W-1:0] inv_tag;
  wire [BI*SPEC_W-1:0] inv_x_re;
  wire [BI*SPEC_W-1:0] inv_x_im;
  wire [BI*SPEC_W-1:0] inv_y_re;
  wire [BI*SPEC_W-1:0] inv_y_im;

  rk_fft #(
      .BLOCK_BEATS(BLOCK_BEATS),
      .INVERSE    (1),
      .IN_W       (SPEC_W),
      .OUT_W      (SPEC_W)
  ) u_inv_x (
      .clk    (clk),
      .rst_n  (rst_n),
      .scale  (fold_scale),
      .s_valid(fold_valid),
      .s_beat (fold_beat),
      .s_tag  (fold_tag),
      .s_re   (folded_reg[0*BI*SPEC_W+:BI*SPEC_W]),
      .s_im   (folded_reg[1*BI*SPEC_W+:BI*SPEC_W]),
      .m_valid(inv_valid),
      .m_beat (inv_beat),
      .m_tag  (inv_tag),
      .m_re   (inv_x_re),
      .m_im   (inv_x_im),
      .ovf    ()
  );

  rk_fft #(
      .BLOCK_BEATS(BLOCK_BEATS),
      .INVERSE    (1),
      .IN_W       (SPEC_W),
      .OUT_W      (SPEC_W)
  ) u_inv_y (
      .clk    (clk),
      .rst_n  (rst_n),
      .scale  (fold_scale),
      .s_valid(fold_valid),
      .s_beat (fold_beat),
      .s_tag  (fold_tag),
      .s_re   (folded_reg[2*BI*SPEC_W+:BI*SPEC_W]),
      .s_im   (folded_reg[3*BI*SPEC_W+:BI*SPEC_W]),
      .m_valid(),
      .m_beat (),
      .m_tag  (),
      .m_re   (inv_y_re),
      .m_im   (inv_y_im),
      .ovf    ()
  );

  // Carry the mode past the transform, which has a fixed latency
  wire inv_qam16;

  rk_delay_ctl #(
      .WIDTH(1),
      .DEPTH(FFT_LATENCY)
  ) u_inv_qam16 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (fold_qam16),
      .out_data(inv_qam16)
  );

  // Discard and re-beat
  wire trk_qam16;

  rk_mimo_rebeat #(
      .BLOCK_BEATS(BLOCK_BEATS)
  ) u_rebeat (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(inv_valid),
      .s_beat (inv_beat),
      .s_tag  (inv_tag),
      .s_qam16(inv_qam16),
      .s_x_re (inv_x_re),
      .s_x_im (inv_x_im),
      .s_y_re (inv_y_re),
      .s_y_im (inv_y_im),
      .m_valid(t_valid),
      .m_beat (t_beat),
      .m_tag  (t_tag),
      .m_qam16(trk_qam16),
      .m_x_re (t_x_re),
      .m_x_im (t_x_im),
      .m_y_re (t_y_re),
      .m_y_im (t_y_im)
  );

  // Polarization tracker
  rk_mimo_trk #(
      .BLOCK_BEATS(BLOCK_BEATS)
  ) u_trk (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_valid           (t_valid),
      .s_beat            (t_beat),
      .s_tag             (t_tag),
      .s_qam16           (trk_qam16),
      .s_x_re            (t_x_re),
      .s_x_im            (t_x_im),
      .s_y_re            (t_y_re),
      .s_y_im            (t_y_im),
      .cfg_trk_shift     (cfg_trk_shift),
      .cfg_eq_lock_thresh(cfg_eq_lock_thresh),
      .freeze            (freeze),
      .train_swap        (swap_hit && swap_train),
      .train_tag         (s_tag),
      .exchange_valid    (exchange_valid),
      .exchange_tag      (exchange_tag),
      .det_valid         (det_valid),
      .det_confirm       (det_confirm),
      .det_tag           (det_tag),
      .frame_valid       (det_frame_valid),
      .frame_tag         (det_frame_tag),
      .frame             (det_frame),
      .m_valid           (m_valid),
      .m_beat            (m_beat),
      .m_tag             (m_tag),
      .m_x_re            (m_x_re),
      .m_x_im            (m_x_im),
      .m_y_re            (m_y_re),
      .m_y_im            (m_y_im),
      .m_trk_re          (m_trk_re),
      .m_trk_im          (m_trk_im),
      .eq_lock           (eq_lock),
      .eq_lock_valid     (eq_lock_valid),
      .eq_lock_tag       (eq_lock_tag)
  );

endmodule
