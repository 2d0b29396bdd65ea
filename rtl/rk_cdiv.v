// Two-engine 2x2 inversion

`include "rk_defs.vh"

// The inversion does not depend on the build, which only sets the caller's rate
/* verilator lint_off UNUSEDPARAM */
module rk_cdiv #(
    parameter LANE_SAMPLES = 160,
    parameter BLOCK_BEATS  = 1
) (
    input  wire            clk,
    input  wire            rst_n,
    input  wire [     1:0] s_valid,
    input  wire [    15:0] s_id,
    input  wire [2*56-1:0] s_re,
    input  wire [2*56-1:0] s_im,
    output wire [     1:0] m_valid,
    output wire [    15:0] m_id,
    output wire [2*56-1:0] m_re,
    output wire [2*56-1:0] m_im,
    output wire [     1:0] m_singular
);

  localparam ENGINES = 2;
  localparam ENTRY_BITS = 4 * `RK_COEF_W;


  genvar engine;

  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_engine
      rk_cdiv_engine u_engine (
          .clk       (clk),
          .rst_n     (rst_n),
          .s_valid   (s_valid[engine]),
          .s_id      (s_id[engine*8+:8]),
          .s_re      (s_re[engine*ENTRY_BITS+:ENTRY_BITS]),
          .s_im      (s_im[engine*ENTRY_BITS+:ENTRY_BITS]),
          .m_valid   (m_valid[engine]),
          .m_id      (m_id[engine*8+:8]),
          .m_re      (m_re[engine*ENTRY_BITS+:ENTRY_BITS]),
          .m_im      (m_im[engine*ENTRY_BITS+:ENTRY_BITS]),
          .m_singular(m_singular[engine])
      );
    end
  endgenerate

endmodule
/* verilator lint_on UNUSEDPARAM */
