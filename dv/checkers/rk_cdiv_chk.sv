// rk_cdiv checker

module rk_cdiv_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] s_valid,
    input logic [15:0] s_id,
    input logic [ 1:0] m_valid,
    input logic [15:0] m_id
);

  localparam LATENCY = 24;

  // Count cycles out of reset so that the history is known
  int unsigned settled;

  always_ff @(posedge clk) begin
    if (!rst_n) settled <= 0;
    else if (settled < LATENCY) settled <= settled + 1;
  end

  // Check results leave exactly LATENCY cycles after their matrix
  for (genvar engine = 0; engine < 2; engine++) begin : g_engine
    a_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled == LATENCY |-> m_valid[engine] == $past(
        s_valid[engine], LATENCY
    ));

    a_id :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_valid[engine] && settled == LATENCY |->
        m_id[engine*8+:8] == $past(
        s_id[engine*8+:8], LATENCY
    ));
  end

endmodule

bind rk_cdiv rk_cdiv_chk u_rk_cdiv_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_id   (s_id),
    .m_valid(m_valid),
    .m_id   (m_id)
);
