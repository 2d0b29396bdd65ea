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
    input logic       block_bank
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
    .block_bank  (block_bank_reg)
);
