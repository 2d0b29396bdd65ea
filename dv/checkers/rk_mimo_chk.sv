// rk_mimo assertions

`timescale 1ns / 1ps

module rk_mimo_chk #(
    parameter BLOCK_BEATS = 4,
    parameter FFT_LATENCY = 23
) (
    input logic         clk,
    input logic         rst_n,
    input logic         s_valid,
    input logic [  1:0] s_beat,
    input logic         fold_valid,
    input logic         inv_valid,
    input logic         swap_hit,
    input logic         swap_done,
    input logic         override,
    input logic         t_valid,
    input logic [  1:0] t_beat,
    input logic         m_valid,
    input logic [  1:0] m_beat,
    input logic         trk_start,
    input logic [  7:0] trk_tag,
    input logic         trk_slot_valid,
    input logic         trk_write,
    input logic [  7:0] trk_write_tag,
    input logic         exchange_valid,
    input logic         exchange_pend,
    input logic         exchange_open,
    input logic         rate_last,
    input logic         rate_freeze,
    input logic         rate_exchange,
    input logic         rate_preset,
    input logic [191:0] rate,
    input logic [  7:0] s_tag,
    input logic         swap_pend,
    input logic [  7:0] swap_tag,
    input logic [  7:0] m_tag,
    input logic         eq_lock,
    input logic         eq_lock_valid,
    input logic [  7:0] eq_lock_tag
);

  localparam [1:0] LAST_BEAT = 2'(BLOCK_BEATS - 1);

  // Beats of a block arrive back to back on every stream
  a_in_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_valid && s_beat != LAST_BEAT |=> s_valid && s_beat == $past(
      s_beat
  ) + 2'd1);

  a_t_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
    t_valid && t_beat != LAST_BEAT |=> t_valid && t_beat == $past(
      t_beat
  ) + 2'd1);

  a_m_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_valid && m_beat != LAST_BEAT |=> m_valid && m_beat == $past(
      m_beat
  ) + 2'd1);

  // The mode travels past the transform on a delay of its documented latency
  a_fft_latency :
  assert property (@(posedge clk) disable iff (!rst_n) fold_valid |-> ##FFT_LATENCY inv_valid);

  // Swap
  a_swap_done :
  assert property (@(posedge clk) disable iff (!rst_n) swap_hit |=> swap_done);
  a_swap_single :
  assert property (@(posedge clk) disable iff (!rst_n) swap_done |=> !swap_done);
  a_override_set :
  assert property (@(posedge clk) !rst_n |=> override);
  a_override_clear :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(override) |-> $past(swap_hit));

  // The update read by a block comes from the block sixteen tags back
  logic [7:0] written_tag[16];

  always_ff @(posedge clk) begin
    if (trk_write) written_tag[trk_write_tag[3:0]] <= trk_write_tag;
  end

  a_trk_effect_point :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_start && trk_slot_valid |-> written_tag[trk_tag[3:0]] == 8'(trk_tag - 8'd16));

  // A row exchange is requested only after the previous one has been applied and its
  // earlier updates have left the pipe
  a_exchange_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    exchange_valid |-> !exchange_pend && !exchange_open);

  // The rate moves only on the last beat of a block, and a frozen block moves it only by an
  // exchange or a preset
  a_trk_rate_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(rate_last && (!rate_freeze || rate_exchange || rate_preset)) |=> $stable(
      rate
  ));

  // Weights swap only at the first beat of the block of the tag
  a_swap_on_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      swap_hit == (s_valid && s_beat == 2'd0 && swap_pend && s_tag == swap_tag))
  else $error("rk_mimo: weight swap off the block of its tag");

  // Every block leaves its lock with its tag 9 cycles after its last beat, and the lock moves
  // only then
  a_eq_lock_after_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_valid && m_beat == LAST_BEAT |-> ##9 eq_lock_valid && eq_lock_tag == $past(m_tag, 9))
  else $error("rk_mimo: no eq_lock_valid with the tag of the block 9 cycles after its last beat");

  a_eq_lock_valid_of_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    eq_lock_valid |-> $past(m_valid && m_beat == LAST_BEAT, 9))
  else $error("rk_mimo: eq_lock_valid without a block");

  a_eq_lock_moves_on_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) && eq_lock != $past(eq_lock) |-> eq_lock_valid)
  else $error("rk_mimo: eq_lock moved without eq_lock_valid");

  a_override_held :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && !$past(swap_hit) |-> override == $past(override));

endmodule

// Active weights change only at a swap, to the shadow bank
module rk_mimo_bank_chk #(
    parameter WIDTH = 14336
) (
    input logic             clk,
    input logic             rst_n,
    input logic             swap,
    input logic [WIDTH-1:0] active_re,
    input logic [WIDTH-1:0] active_im,
    input logic [WIDTH-1:0] shadow_re,
    input logic [WIDTH-1:0] shadow_im
);

  logic             swap_prev;
  logic [WIDTH-1:0] expect_re;
  logic [WIDTH-1:0] expect_im;

  always_ff @(posedge clk) begin
    swap_prev <= swap;
    expect_re <= swap ? shadow_re : active_re;
    expect_im <= swap ? shadow_im : active_im;
  end

  a_active_on_swap :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> active_re == expect_re && active_im == expect_im)
  else $error("rk_mimo_bank: active weights changed %0s a swap", swap_prev ? "at" : "without");

endmodule

bind rk_mimo_bank rk_mimo_bank_chk #(
    .WIDTH(4 * 256 * 14)
) u_rk_mimo_bank_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .swap     (swap),
    .active_re(active_re_reg),
    .active_im(active_im_reg),
    .shadow_re(shadow_re_reg),
    .shadow_im(shadow_im_reg)
);

bind rk_mimo rk_mimo_chk #(
    .BLOCK_BEATS(BLOCK_BEATS),
    .FFT_LATENCY(FFT_LATENCY)
) u_rk_mimo_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_valid       (s_valid),
    .s_beat        (s_beat),
    .fold_valid    (fold_valid),
    .inv_valid     (inv_valid),
    .swap_hit      (swap_hit),
    .swap_done     (swap_done),
    .override      (u_bank.override),
    .t_valid       (t_valid),
    .t_beat        (t_beat),
    .m_valid       (m_valid),
    .m_beat        (m_beat),
    .trk_start     (u_trk.block_start),
    .trk_tag       (t_tag),
    .trk_slot_valid(u_trk.slot_valid_reg[t_tag[3:0]]),
    .trk_write     (u_trk.write_update),
    .trk_write_tag (u_trk.ctl_pipe[13][u_trk.TAG_LSB+:8]),
    .exchange_valid(exchange_valid),
    .exchange_pend (u_trk.exchange_pend_reg),
    .exchange_open (u_trk.exchange_open_reg),
    .rate_last     (u_trk.u_rate.last),
    .rate_freeze   (u_trk.u_rate.freeze),
    .rate_exchange (u_trk.u_rate.exchange),
    .rate_preset   (u_trk.u_rate.preset),
    .rate          (u_trk.u_rate.rate_reg),
    .s_tag         (s_tag),
    .swap_pend     (swap_pend),
    .swap_tag      (swap_tag),
    .m_tag         (m_tag),
    .eq_lock       (eq_lock),
    .eq_lock_valid (eq_lock_valid),
    .eq_lock_tag   (eq_lock_tag)
);
