// CD filter stream and swap checks

module rk_cdc_chk #(
    parameter BLOCK_BEATS = 4
) (
    input logic       clk,
    input logic       rst_n,
    input logic       s_valid,
    input logic [1:0] s_beat,
    input logic [7:0] s_tag,
    input logic       m_valid,
    input logic [1:0] m_beat,
    input logic [7:0] m_tag,
    input logic       cd_swap_pend,
    input logic       cd_swap_done,
    input logic       dec_valid,
    input logic [1:0] dec_beat,
    input logic       block_bank,
    input logic       cd_bank_sel,
    input logic [7:0] cd_swap_tag,
    input logic       fft_m_valid,
    input logic [1:0] fft_m_beat,
    input logic [7:0] fft_m_tag
);

  localparam logic [1:0] LAST_BEAT = 2'(BLOCK_BEATS - 1);

  logic       prev_valid;
  logic [1:0] prev_beat;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  always_ff @(posedge clk) begin
    prev_valid <= rst_n && s_valid;
    prev_beat  <= s_beat;
  end

  // Input blocks arrive whole
  input_beats_follow :
  assert property (s_valid && s_beat != LAST_BEAT |=> s_valid && s_beat == $past(
      s_beat
  ) + 2'd1 && s_tag == $past(
      s_tag
  ))
  else $error("rk_cdc: input block broken after beat %0d", $past(s_beat));

  input_starts_at_zero :
  assert property (s_valid && s_beat != 2'd0 |-> prev_valid && prev_beat == s_beat - 2'd1)
  else $error("rk_cdc: input beat %0d without its predecessor", s_beat);

  output_beats_follow :
  assert property (m_valid && m_beat != LAST_BEAT |=> m_valid && m_beat == $past(
      m_beat
  ) + 2'd1 && m_tag == $past(
      m_tag
  ))
  else $error("rk_cdc: output block broken after beat %0d", $past(m_beat));

  // One bank for every beat of a block
  bank_held_in_block :
  assert property (dec_valid && dec_beat != 2'd0 |-> block_bank == $past(block_bank))
  else $error("rk_cdc: bank changed inside a block");

  // The swap pulse is one cycle wide and answers a pending swap
  swap_done_pulse :
  assert property (cd_swap_done |=> !cd_swap_done)
  else $error("rk_cdc: cd_swap_done longer than one cycle");

  swap_done_pending :
  assert property (cd_swap_done |-> $past(cd_swap_pend))
  else $error("rk_cdc: cd_swap_done without a pending swap");

  output_known :
  assert property (!$isunknown(
      {m_valid, cd_swap_done}
  ) && (!m_valid || !$isunknown(
      {m_beat, m_tag}
  )))
  else $error("rk_cdc: unknown output control");

  // Follow the bank of every block from the tags alone
  logic block_start;
  logic tag_hit;
  logic have_block;
  logic expected_bank;
  logic owed;
  logic bank_prev;

  assign block_start = fft_m_valid && fft_m_beat == 2'd0;
  assign tag_hit = cd_swap_pend && fft_m_tag == cd_swap_tag;

  always_ff @(posedge clk) begin
    bank_prev <= cd_bank_sel;
    if (!rst_n) begin
      have_block <= 1'b0;
      owed       <= 1'b0;
    end else begin
      if (block_start) begin
        have_block    <= 1'b1;
        expected_bank <= (have_block ? expected_bank : cd_bank_sel) ^ tag_hit;
      end
      if (cd_swap_done) begin
        owed <= 1'b1;
      end else if (cd_bank_sel != bank_prev) begin
        owed <= 1'b0;
      end
    end
  end

  // The controller flips its bank once after each pulse and before the next swap
  bank_flip_after_pulse :
  assert property ($past(rst_n) && cd_bank_sel != bank_prev |-> owed)
  else $error("rk_cdc: bank select changed without a swap");

  swap_after_flip :
  assert property (block_start && tag_hit |-> !owed && !cd_swap_done)
  else $error("rk_cdc: swap taken before the bank select followed the last one");

  // Banks swap only at the first beat of the block of the tag
  bank_follows_tags :
  assert property (have_block |-> block_bank == expected_bank)
  else $error("rk_cdc: block bank differs from the swaps by tag");

  bank_matches_select :
  assert property (have_block |-> expected_bank == cd_bank_sel || owed || cd_swap_done)
  else $error("rk_cdc: block bank differs from the bank select");

  swap_done_on_tag :
  assert property ($past(rst_n) |-> cd_swap_done == $past(block_start && tag_hit))
  else $error("rk_cdc: cd_swap_done without the block of the tag");

endmodule

bind rk_cdc rk_cdc_chk #(
    .BLOCK_BEATS(BLOCK_BEATS)
) u_rk_cdc_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_valid     (s_valid),
    .s_beat      (s_beat),
    .s_tag       (s_tag),
    .m_valid     (m_valid),
    .m_beat      (m_beat),
    .m_tag       (m_tag),
    .cd_swap_pend(cd_swap_pend),
    .cd_swap_done(cd_swap_done),
    .dec_valid   (dec_valid_reg),
    .dec_beat    (dec_beat_reg),
    .block_bank  (block_bank_reg),
    .cd_bank_sel (cd_bank_sel),
    .cd_swap_tag (cd_swap_tag),
    .fft_m_valid (fft_m_valid),
    .fft_m_beat  (fft_m_beat),
    .fft_m_tag   (fft_m_tag)
);
