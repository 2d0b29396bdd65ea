// rk_ingest assertions

module rk_ingest_chk #(
    parameter LANE_SAMPLES = 16
) (
    input logic clk,
    input logic rst_n,
    input logic m_valid,
    input logic m_group_first,
    input logic clip_valid,
    input logic los_status,
    input logic los_event
);

  localparam int GROUP_BEATS = 160 / LANE_SAMPLES;

  // Once valid, the output never pauses
  valid_steady :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |=> m_valid);

  // A group starts every GROUP_BEATS beats
  group_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_valid && m_group_first |-> ##GROUP_BEATS m_group_first);

  // Loss-of-signal event only where the status rises, and only with a group report
  los_event_rise :
  assert property (@(posedge clk) disable iff (!rst_n) los_event |-> los_status && clip_valid);
  los_changes_with_group :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(los_status) |-> clip_valid);

endmodule

bind rk_ingest rk_ingest_chk #(
    .LANE_SAMPLES(LANE_SAMPLES)
) u_rk_ingest_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_valid      (m_valid),
    .m_group_first(m_group_first),
    .clip_valid   (clip_valid),
    .los_status   (los_status),
    .los_event    (los_event)
);
