// rk_cdiv cover points

module rk_cdiv_cov (
    input logic       clk,
    input logic [1:0] m_valid,
    input logic [1:0] m_singular
);

  // Singular bin in each engine
  singular_engine0 :
  cover property (@(posedge clk) m_valid[0] && m_singular[0]);

  singular_engine1 :
  cover property (@(posedge clk) m_valid[1] && m_singular[1]);

endmodule

bind rk_cdiv rk_cdiv_cov u_rk_cdiv_cov (
    .clk       (clk),
    .m_valid   (m_valid),
    .m_singular(m_singular)
);
