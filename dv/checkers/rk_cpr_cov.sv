// rk_cpr cover points

module rk_cpr_line_fix_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       out_apply,
    input logic [1:0] true_use,
    input logic [1:0] true_offset_reg
);

  // Slip corrected from the block where it started
  slip_fixed_at_start :
  cover property (@(posedge clk) disable iff (!rst_n) out_apply && true_use != true_offset_reg);

endmodule

bind rk_cpr_line_fix rk_cpr_line_fix_cov u_rk_cpr_line_fix_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .out_apply      (out_apply),
    .true_use       (true_use),
    .true_offset_reg(true_offset_reg)
);
