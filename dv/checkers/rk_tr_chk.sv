// rk_tr assertions

module rk_tr_chk #(
    parameter LANE_SAMPLES = 16,
    parameter BLOCK_BEATS  = 4,
    parameter POS_W        = 9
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
    input logic [1:0] beat_reg,
    input logic       s_valid,
    input logic       issue_first,
    input logic       read_valid_reg,
    input logic [3:0] read_event_reg,
    input logic       overflow_pending_reg,
    input logic [POS_W+1:0] backlog_reg,
    input logic [POS_W-1:0] position_reg,
    input logic [$clog2((BLOCK_BEATS == 1) ? 4 : 320 / LANE_SAMPLES)-1:0] write_slot_reg,
    input logic       phase_valid,
    input logic [7:0] phase_tag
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

  // Count the samples written, read with their events and dropped
  localparam int IP = 160 / BLOCK_BEATS;
  localparam int STORE = ((BLOCK_BEATS == 1) ? 4 : 320 / LANE_SAMPLES) * LANE_SAMPLES;
  localparam int LEAD = 2;

  logic [11:0] written;
  logic [11:0] read;
  logic [11:0] dropped;
  logic        owed;
  logic [11:0] beat_samples;
  logic [11:0] unread;
  logic [11:0] distance;

  assign beat_samples = 12'(IP) + 12'(read_event_reg[0]) - 12'(read_event_reg[1]);
  assign unread = written - read - (read_valid_reg ? beat_samples : 12'd0) - dropped + 12'(LEAD);
  assign distance = 12'(position_reg) + 12'(backlog_reg) - 12'(write_slot_reg) * 12'(LANE_SAMPLES);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
      read    <= '0;
      dropped <= '0;
      owed    <= 1'b0;
    end else begin
      if (s_valid) written <= written + 12'(LANE_SAMPLES);
      if (read_valid_reg) read <= read + beat_samples;
      if (overflow_now) begin
        dropped <= dropped + 12'(2 * LANE_SAMPLES);
        owed    <= 1'b1;
      end else if (issue_first) begin
        owed <= 1'b0;
      end
    end
  end

  // Every written sample is unread, dropped, or read once with its stuff or slip
  samples_accounted :
  assert property (@(posedge clk) disable iff (!rst_n) unread == 12'(backlog_reg))
  else $error("rk_tr: %0d samples unread, backlog %0d", unread, backlog_reg);

  store_not_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) 12'(backlog_reg) <= 12'(STORE));

  read_behind_write :
  assert property (@(posedge clk) disable iff (!rst_n) distance == 12'd0 || distance == 12'(STORE))
  else $error("rk_tr: read position %0d is not the backlog behind the write", position_reg);

  // An overflow is flagged on the first beat of the next block
  overflow_owed :
  assert property (@(posedge clk) disable iff (!rst_n) overflow_pending_reg == owed);

  overflow_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_first |=> read_valid_reg && read_event_reg[3] == $past(owed));

  // Timing phase reports follow the CD blocks in tag order
  logic       phase_seen;
  logic [7:0] phase_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_seen <= 1'b0;
    end else if (phase_valid) begin
      phase_seen <= 1'b1;
      phase_last <= phase_tag;
    end
  end

  phase_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    phase_valid && phase_seen |-> phase_tag == phase_last + 8'd1)
  else $error("rk_tr: timing phase report of tag %0d after tag %0d", phase_tag, phase_last);

endmodule

bind rk_tr rk_tr_chk #(
    .LANE_SAMPLES(LANE_SAMPLES),
    .BLOCK_BEATS (BLOCK_BEATS),
    .POS_W       (POS_W)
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
    .beat_reg       (beat_reg),
    .s_valid        (s_valid),
    .issue_first    (issue_first),
    .read_valid_reg (read_valid_reg),
    .read_event_reg (read_event_reg),
    .overflow_pending_reg(overflow_pending_reg),
    .backlog_reg    (backlog_reg),
    .position_reg   (position_reg),
    .write_slot_reg (write_slot_reg),
    .phase_valid    (phase_valid),
    .phase_tag      (phase_tag)
);
