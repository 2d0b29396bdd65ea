// rk_demap assertions

`timescale 1ns / 1ps

module rk_demap_chk #(
    parameter BLOCK_BEATS = 4
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          s_valid,
    input logic [                   1:0] s_beat,
    input logic                          commit_done,
    input logic                          m_llr_valid,
    input logic [120/BLOCK_BEATS*20-1:0] m_llr_x,
    input logic [120/BLOCK_BEATS*20-1:0] m_llr_y,
    input logic                          m_llr_sof,
    input logic [                   6:0] m_llr_sof_pos,
    input logic                          m_llr_block,
    input logic                          est_pend_reg
);

  localparam SY = 120 / BLOCK_BEATS;
  localparam [1:0] LAST_BEAT = 2'(BLOCK_BEATS - 1);

  // Find an LLR of -16 on either bus
  function automatic bit has_minus_16(logic [SY*20-1:0] x, logic [SY*20-1:0] y);
    for (int lane = 0; lane < 4 * SY; lane++) begin
      if (x[lane*5+:5] == 5'b10000 || y[lane*5+:5] == 5'b10000) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Beats of a block arrive back to back
  a_beats_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_valid && s_beat != LAST_BEAT |=> s_valid && s_beat == $past(
      s_beat
  ) + 2'd1);

  a_beat_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |-> s_beat <= LAST_BEAT);

  // Outputs
  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_llr_valid && !m_llr_sof);

  a_llr_symmetric :
  assert property (@(posedge clk) disable iff (!rst_n) m_llr_valid |-> !has_minus_16(
      m_llr_x, m_llr_y
  ));

  a_sof_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_llr_sof |-> m_llr_valid);

  a_sof_position :
  assert property (@(posedge clk) disable iff (!rst_n) m_llr_sof |-> m_llr_sof_pos < SY);

  a_block_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_llr_block |-> m_llr_valid);

  // Check an estimate presented in reset is never taken
  a_estimate_dropped :
  assert property (@(posedge clk) !rst_n |=> !est_pend_reg);

  a_commit_single :
  assert property (@(posedge clk) disable iff (!rst_n) commit_done |=> !commit_done);

endmodule

bind rk_demap rk_demap_chk #(.BLOCK_BEATS(BLOCK_BEATS)) u_rk_demap_chk (.*);
