// rk_sync_line assertions

module rk_sync_line_chk (
    input logic clk,
    input logic rst_n,
    input logic measure_valid,
    input logic read_busy_reg,
    input logic replay_valid,
    input logic replay_stale
);

  // Every replayed beat is the one that was written for its tag
  replay_in_line :
  assert property (@(posedge clk) disable iff (!rst_n) replay_valid |-> !replay_stale)
  else $error("rk_sync_line: replayed beat already overwritten");

  // A request never meets a replay in progress
  one_replay :
  assert property (@(posedge clk) disable iff (!rst_n) measure_valid |-> !read_busy_reg)
  else $error("rk_sync_line: measurement requested during a replay");

endmodule

bind rk_sync_line rk_sync_line_chk u_rk_sync_line_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .measure_valid(measure_valid),
    .read_busy_reg(read_busy_reg),
    .replay_valid (replay_valid),
    .replay_stale (replay_stale)
);
