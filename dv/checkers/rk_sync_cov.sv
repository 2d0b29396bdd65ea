// rk_sync cover points

module rk_sync_cov (
    input logic clk,
    input logic rst_n,
    input logic exchange_valid
);

  // Detection on the crossed outputs
  crossed_detection :
  cover property (@(posedge clk) disable iff (!rst_n) exchange_valid);

endmodule

bind rk_sync rk_sync_cov u_rk_sync_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .exchange_valid(exchange_valid)
);
