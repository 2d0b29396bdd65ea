// rk_sync_lock assertions

module rk_sync_lock_chk (
    input logic clk,
    input logic rst_n,
    input logic pend_push,
    input logic pend_valid_reg,
    input logic next_valid_reg,
    input logic last_valid_reg,
    input logic apply_now
);

  // The frame output queue holds three decisions
  queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      pend_push |-> !(pend_valid_reg && next_valid_reg && last_valid_reg && !apply_now))
  else $error("rk_sync_lock: fourth frame decision queued");

endmodule

bind rk_sync_lock rk_sync_lock_chk u_rk_sync_lock_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .pend_push     (pend_push),
    .pend_valid_reg(pend_valid_reg),
    .next_valid_reg(next_valid_reg),
    .last_valid_reg(last_valid_reg),
    .apply_now     (apply_now)
);
