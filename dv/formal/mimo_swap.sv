// rk_mimo weight swap proof harness

`include "rk_defs.vh"

module mimo_swap #(
    parameter BLOCK_BEATS = 4
) (
    input wire                                          clk,
    input wire                                          rst_n,
    input wire                                          s_valid,
    input wire [                                   1:0] s_beat,
    input wire [                                   7:0] s_tag,
    input wire                                          w_wr_valid,
    input wire [                                   1:0] w_wr_entry,
    input wire [                                   1:0] w_wr_beat,
    input wire [`RK_FWD_POINTS/BLOCK_BEATS*`RK_COEF_W-1:0] w_wr_re,
    input wire [`RK_FWD_POINTS/BLOCK_BEATS*`RK_COEF_W-1:0] w_wr_im,
    input wire                                          w_one_valid,
    input wire [                                   7:0] w_one_bin,
    input wire [                                   1:0] w_one_entry,
    input wire [                        `RK_COEF_W-1:0] w_one_re,
    input wire [                        `RK_COEF_W-1:0] w_one_im,
    input wire                                          swap_pend,
    input wire [                                   7:0] swap_tag
);

  localparam COEF_W = `RK_COEF_W;
  localparam SPECS = `RK_FWD_POINTS / BLOCK_BEATS * `RK_SPEC_W;

  wire swap_done;

  rk_mimo #(
      .LANE_SAMPLES(16),
      .BLOCK_BEATS (BLOCK_BEATS)
  ) u_mimo (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_valid           (s_valid),
      .s_beat            (s_beat),
      .s_tag             (s_tag),
      .s_x_re            ({SPECS{1'b0}}),
      .s_x_im            ({SPECS{1'b0}}),
      .s_y_re            ({SPECS{1'b0}}),
      .s_y_im            ({SPECS{1'b0}}),
      .cfg_qam16         (1'b0),
      .cfg_fft_scale     (8'd0),
      .cfg_trk_shift     (4'd0),
      .cfg_eq_lock_thresh(16'd0),
      .commit_pend       (1'b0),
      .commit_tag        (8'd0),
      .freeze            (1'b0),
      .exchange_valid    (1'b0),
      .exchange_tag      (8'd0),
      .det_valid         (1'b0),
      .det_confirm       (1'b0),
      .det_tag           (8'd0),
      .det_frame_valid   (1'b0),
      .det_frame_tag     (8'd0),
      .det_frame         (11'd0),
      .w_wr_valid        (w_wr_valid),
      .w_wr_entry        (w_wr_entry),
      .w_wr_beat         (w_wr_beat),
      .w_wr_re           (w_wr_re),
      .w_wr_im           (w_wr_im),
      .w_one_valid       (w_one_valid),
      .w_one_bin         (w_one_bin),
      .w_one_entry       (w_one_entry),
      .w_one_re          (w_one_re),
      .w_one_im          (w_one_im),
      .w_rd_entry        (2'd0),
      .w_rd_beat         (2'd0),
      .w_rd_re           (),
      .w_rd_im           (),
      .tap_rd_bin        (8'd0),
      .tap_rd_entry      (2'd0),
      .tap_rd_re         (),
      .tap_rd_im         (),
      .swap_pend         (swap_pend),
      .swap_tag          (swap_tag),
      .swap_train        (1'b0),
      .swap_done         (swap_done),
      .t_valid           (),
      .t_beat            (),
      .t_tag             (),
      .t_x_re            (),
      .t_x_im            (),
      .t_y_re            (),
      .t_y_im            (),
      .m_valid           (),
      .m_beat            (),
      .m_tag             (),
      .m_x_re            (),
      .m_x_im            (),
      .m_y_re            (),
      .m_y_im            (),
      .m_trk_re          (),
      .m_trk_im          (),
      .eq_lock           (),
      .eq_lock_valid     (),
      .eq_lock_tag       ()
  );

  // Start in reset
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
  end

  // Blocks arrive whole, as rk_cdc_chk asserts on the rk_cdc output
  localparam [1:0] LAST_BEAT = BLOCK_BEATS - 1;

  reg       in_block_reg;
  reg [1:0] next_beat_reg;
  reg [7:0] block_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_block_reg  <= 1'b0;
      next_beat_reg <= 2'd0;
    end else if (s_valid) begin
      in_block_reg  <= s_beat != LAST_BEAT;
      next_beat_reg <= s_beat + 2'd1;
      block_tag_reg <= s_tag;
    end
  end

  always @(*) begin
    if (started_reg && rst_n && in_block_reg) begin
      assume (s_valid && s_beat == next_beat_reg && s_tag == block_tag_reg);
    end
    if (started_reg && rst_n && !in_block_reg && s_valid) begin
      assume (s_beat == 2'd0);
    end
  end

  // Keep the previous cycle
  wire tag_hit = rst_n && s_valid && s_beat == 2'd0 && swap_pend && s_tag == swap_tag;

  reg hit_past_reg;
  reg override_past_reg;
  reg running_reg = 1'b0;

  always @(posedge clk) begin
    hit_past_reg      <= tag_hit;
    override_past_reg <= u_mimo.u_bank.override;
    running_reg       <= started_reg && rst_n;
  end

  // Swap only at the first beat of the block of the tag
  always @(*) begin
    if (started_reg && rst_n) begin
      assert (u_mimo.swap_hit == tag_hit);
      assert (swap_done == hit_past_reg);
    end
    if (running_reg && rst_n) begin
      assert (u_mimo.u_bank.override == (override_past_reg && !hit_past_reg));
    end
  end

  // Watch three words of the active bank, which share one generate loop
  genvar pick;

  generate
    for (pick = 0; pick < 3; pick = pick + 1) begin : g_word
      localparam WORD = (pick == 0) ? 0 : (pick == 1) ? 517 : 1023;

      wire [2*COEF_W-1:0] active = {
        u_mimo.u_bank.active_re_reg[WORD*COEF_W+:COEF_W],
        u_mimo.u_bank.active_im_reg[WORD*COEF_W+:COEF_W]
      };
      wire [2*COEF_W-1:0] shadow = {
        u_mimo.u_bank.shadow_re_reg[WORD*COEF_W+:COEF_W],
        u_mimo.u_bank.shadow_im_reg[WORD*COEF_W+:COEF_W]
      };

      reg [2*COEF_W-1:0] active_past_reg;
      reg [2*COEF_W-1:0] shadow_past_reg;

      always @(posedge clk) begin
        active_past_reg <= active;
        shadow_past_reg <= shadow;
      end

      // The active word takes the shadow word at a swap and holds through the block
      always @(*) begin
        if (running_reg) begin
          assert (active == (hit_past_reg ? shadow_past_reg : active_past_reg));
        end
        if (running_reg && rst_n && u_mimo.in_ctl[19] && u_mimo.in_beat != 2'd0) begin
          assert (active == active_past_reg);
        end
      end
    end
  endgenerate

endmodule
