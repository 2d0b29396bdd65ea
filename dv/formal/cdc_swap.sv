// rk_cdc bank swap proof harness

`include "rk_defs.vh"

module cdc_swap #(
    parameter LANE_SAMPLES = 16,
    parameter BLOCK_BEATS  = 4
) (
    input wire                                     clk,
    input wire                                     rst_n,
    input wire                                     s_valid,
    input wire [                              1:0] s_beat,
    input wire [                              7:0] s_tag,
    input wire [(160/BLOCK_BEATS)*`RK_INT_W-1:0] s_x_re,
    input wire [(160/BLOCK_BEATS)*`RK_INT_W-1:0] s_x_im,
    input wire [(160/BLOCK_BEATS)*`RK_INT_W-1:0] s_y_re,
    input wire [(160/BLOCK_BEATS)*`RK_INT_W-1:0] s_y_im,
    input wire [                              7:0] cfg_fft_scale,
    input wire                                     commit_pend,
    input wire [                              7:0] commit_tag,
    input wire                                     cd_bank_sel,
    input wire                                     cd_swap_pend,
    input wire [                              7:0] cd_swap_tag
);

  localparam COEFS = `RK_FWD_POINTS * `RK_COEF_W;

  wire cd_swap_done;

  rk_cdc #(
      .LANE_SAMPLES(LANE_SAMPLES),
      .BLOCK_BEATS (BLOCK_BEATS)
  ) u_cdc (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (s_valid),
      .s_beat       (s_beat),
      .s_tag        (s_tag),
      .s_x_re       (s_x_re),
      .s_x_im       (s_x_im),
      .s_y_re       (s_y_re),
      .s_y_im       (s_y_im),
      .cfg_fft_scale(cfg_fft_scale),
      .commit_pend  (commit_pend),
      .commit_tag   (commit_tag),
      .cd_coef0_re  ({COEFS{1'b0}}),
      .cd_coef0_im  ({COEFS{1'b0}}),
      .cd_coef1_re  ({COEFS{1'b0}}),
      .cd_coef1_im  ({COEFS{1'b0}}),
      .cd_bank_sel  (cd_bank_sel),
      .cd_swap_pend (cd_swap_pend),
      .cd_swap_tag  (cd_swap_tag),
      .cd_swap_done (cd_swap_done),
      .m_valid      (),
      .m_beat       (),
      .m_tag        (),
      .m_x_re       (),
      .m_x_im       (),
      .m_y_re       (),
      .m_y_im       ()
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

  wire block_start = rst_n && u_cdc.fft_m_valid && u_cdc.fft_m_beat == 2'd0;
  wire tag_hit = cd_swap_pend && u_cdc.fft_m_tag == cd_swap_tag;

  // Flip the bank select once after each swap pulse and before the next swap
  // is taken, as rk_ctl_tags does one cycle after the pulse
  reg bank_past_reg;
  reg owed_reg;

  always @(posedge clk) begin
    bank_past_reg <= cd_bank_sel;
    if (!rst_n) begin
      owed_reg <= 1'b0;
    end else if (cd_swap_done) begin
      owed_reg <= 1'b1;
    end else if (cd_bank_sel != bank_past_reg) begin
      owed_reg <= 1'b0;
    end
  end

  wire owed = owed_reg || cd_swap_done;

  always @(*) begin
    if (started_reg && rst_n) begin
      assume (cd_bank_sel == bank_past_reg || owed_reg);
      assume (!(block_start && tag_hit && owed));
    end
  end

  // Follow the bank of every block from the tags alone
  reg have_block_reg;
  reg expected_bank_reg;
  reg checked_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      have_block_reg <= 1'b0;
      checked_reg    <= 1'b0;
    end else begin
      checked_reg <= block_start && tag_hit;
      if (block_start) begin
        have_block_reg    <= 1'b1;
        expected_bank_reg <= (have_block_reg ? expected_bank_reg : cd_bank_sel) ^ tag_hit;
      end
    end
  end

  // Swap only at the first beat of the block of the tag
  always @(*) begin
    if (started_reg && rst_n && have_block_reg) begin
      assert (u_cdc.block_bank_reg == expected_bank_reg);
      assert (expected_bank_reg == cd_bank_sel || owed);
    end
    if (started_reg && rst_n) begin
      assert (cd_swap_done == checked_reg);
    end
  end

endmodule
