// Transform stream checks

module rk_fft_chk #(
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
    input logic       ovf
);

  localparam logic [1:0] LAST_BEAT = 2'(BLOCK_BEATS - 1);

  logic       prev_valid;
  logic [1:0] prev_beat;

  default clocking cb @(posedge clk);
  endclocking

  always_ff @(posedge clk) begin
    prev_valid <= rst_n && s_valid;
    prev_beat  <= s_beat;
  end

  default disable iff (!rst_n);

  // Input beats arrive back to back with one tag
  input_beats_follow :
  assert property (s_valid && s_beat != LAST_BEAT |=> s_valid && s_beat == $past(
      s_beat
  ) + 2'd1 && s_tag == $past(
      s_tag
  ))
  else $error("rk_fft: input block broken after beat %0d", $past(s_beat));

  input_starts_at_zero :
  assert property (s_valid && s_beat != 2'd0 |-> prev_valid && prev_beat == s_beat - 2'd1)
  else $error("rk_fft: input beat %0d without its predecessor", s_beat);

  input_beat_range :
  assert property (s_valid |-> s_beat <= LAST_BEAT)
  else $error("rk_fft: input beat %0d out of range", s_beat);

  // Output blocks keep the same shape
  output_beats_follow :
  assert property (m_valid && m_beat != LAST_BEAT |=> m_valid && m_beat == $past(
      m_beat
  ) + 2'd1 && m_tag == $past(
      m_tag
  ))
  else $error("rk_fft: output block broken after beat %0d", $past(m_beat));

  // Overflow only with the last beat
  ovf_on_last_beat :
  assert property (ovf |-> m_valid && m_beat == LAST_BEAT)
  else $error("rk_fft: ovf away from the last output beat");

  output_known :
  assert property (!$isunknown({m_valid, ovf}) && (!m_valid || !$isunknown({m_beat, m_tag})))
  else $error("rk_fft: unknown output control");

endmodule

bind rk_fft rk_fft_chk #(
    .BLOCK_BEATS(BLOCK_BEATS)
) u_rk_fft_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_beat (s_beat),
    .s_tag  (s_tag),
    .m_valid(m_valid),
    .m_beat (m_beat),
    .m_tag  (m_tag),
    .ovf    (ovf)
);
