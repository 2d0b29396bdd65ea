// rk_upd cover points

module rk_upd_err_cov (
    input logic clk,
    input logic load,
    input logic qam16
);

  // Constant-modulus error in each modulation
  cm_error_qpsk :
  cover property (@(posedge clk) load && !qam16);

  cm_error_qam16 :
  cover property (@(posedge clk) load && qam16);

endmodule

bind rk_upd_err rk_upd_err_cov u_rk_upd_err_cov (
    .clk  (clk),
    .load (load),
    .qam16(qam16)
);
