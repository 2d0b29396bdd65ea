// rk_tr assertions

module rk_tr_chk #(
    parameter LANE_SAMPLES = 16,
    parameter BLOCK_BEATS  = 4
) (
    input logic       clk,
    input logic       rst_n,
    input logic       m_valid,
    input logic [1:0] m_beat,
    input logic       stuff_event,
    input logic       slip_event,
    input logic       block_event,
    input logic       ovf_event,
    input logic       restart,
    input logic       overflow_now,
    input logic       head_late,
    input logic       head_valid_reg,
    input logic [6:0] queue_write_reg,
    input logic [6:0] queue_read_reg,
    input logic       result_valid,
    input logic [1:0] beat_reg
);

  localparam logic [1:0] LAST_BEAT = 2'(BLOCK_BEATS - 1);

  // Beats of a block follow on consecutive cycles
  beats_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_valid && m_beat != LAST_BEAT |=> m_valid && m_beat == $past(
      m_beat
  ) + 2'd1);

  // Events only with output beats, at most one move per beat
  events_on_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    (stuff_event || slip_event || block_event || ovf_event) |-> m_valid);
  one_move :
  assert property (@(posedge clk) disable iff (!rst_n) !(stuff_event && slip_event));
  block_on_beat0 :
  assert property (@(posedge clk) disable iff (!rst_n) block_event == (m_valid && m_beat == 2'd0));
  restart_with_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) restart == ovf_event);
  overflow_on_block :
  assert property (@(posedge clk) disable iff (!rst_n) ovf_event |-> block_event);

  // The reduced build has spare beats and never overflows
  overflow_full_width_only :
  assert property (@(posedge clk) disable iff (!rst_n) overflow_now |-> BLOCK_BEATS == 1);

  // An overflow never cuts a block
  overflow_between_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) overflow_now |-> beat_reg == 2'd0);

  // Loop results arrive before their block and the queue never fills
  result_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) !head_late);
  queue_not_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid |-> 7'(queue_write_reg - queue_read_reg) < 7'd64);

endmodule

bind rk_tr rk_tr_chk #(
    .LANE_SAMPLES(LANE_SAMPLES),
    .BLOCK_BEATS (BLOCK_BEATS)
) u_rk_tr_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .m_valid        (m_valid),
    .m_beat         (m_beat),
    .stuff_event    (stuff_event),
    .slip_event     (slip_event),
    .block_event    (block_event),
    .ovf_event      (ovf_event),
    .restart        (restart),
    .overflow_now   (overflow_now),
    .head_late      (head_late),
    .head_valid_reg (head_valid_reg),
    .queue_write_reg(queue_write_reg),
    .queue_read_reg (queue_read_reg),
    .result_valid   (result_valid),
    .beat_reg       (beat_reg)
);
