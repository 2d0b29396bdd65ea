// rk_cpr_line_fix assertions

module rk_cpr_line_fix_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       start_set,
    input logic       out_apply,
    input logic [4:0] count_reg
);

  // At most 15 located starts wait at once, one slot below the queue size
  queue_depth :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg <= 5'd15)
  else $error("rk_cpr_line_fix: %0d slip starts waiting", count_reg);

  // A start is never written over one that still waits
  queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) start_set && !out_apply |-> count_reg < 5'd16)
  else $error("rk_cpr_line_fix: slip start queue overflowed");

endmodule

bind rk_cpr_line_fix rk_cpr_line_fix_chk u_rk_cpr_line_fix_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .start_set(start_set),
    .out_apply(out_apply),
    .count_reg(count_reg)
);
