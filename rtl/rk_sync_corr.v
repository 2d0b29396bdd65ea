// Differential correlation against one training

module rk_sync_corr #(
    parameter SY = 120,
    parameter [479:0] SEQUENCE = 480'd0
) (
    input  wire                  clk,
    input  wire [(SY+238)*4-1:0] in_re,
    input  wire [(SY+238)*4-1:0] in_im,
    output wire [     SY*12-1:0] out_re,
    output wire [     SY*12-1:0] out_im
);

  localparam TERMS = 239;
  localparam TERM_W = 5;

  genvar i;
  genvar n;

  generate
    for (i = 0; i < SY; i = i + 1) begin : g_end
      reg [TERMS*TERM_W-1:0] term_re_reg;
      reg [TERMS*TERM_W-1:0] term_im_reg;

      // Multiply by the conjugate of each differential symbol
      for (n = 1; n <= TERMS; n = n + 1) begin : g_term
        wire signed [TERM_W-1:0] q_re = {in_re[(i+n-1)*4+3], in_re[(i+n-1)*4+:4]};
        wire signed [TERM_W-1:0] q_im = {in_im[(i+n-1)*4+3], in_im[(i+n-1)*4+:4]};
        wire [1:0] code = SEQUENCE[n*2+:2];

        always @(posedge clk) begin
          case (code)
            2'd0: begin
              term_re_reg[(n-1)*TERM_W+:TERM_W] <= q_re;
              term_im_reg[(n-1)*TERM_W+:TERM_W] <= q_im;
            end
            2'd1: begin
              term_re_reg[(n-1)*TERM_W+:TERM_W] <= q_im;
              term_im_reg[(n-1)*TERM_W+:TERM_W] <= -q_re;
            end
            2'd2: begin
              term_re_reg[(n-1)*TERM_W+:TERM_W] <= -q_re;
              term_im_reg[(n-1)*TERM_W+:TERM_W] <= -q_im;
            end
            default: begin
              term_re_reg[(n-1)*TERM_W+:TERM_W] <= -q_im;
              term_im_reg[(n-1)*TERM_W+:TERM_W] <= q_re;
            end
          endcase
        end
      end

      rk_sync_tree #(
          .COUNT(TERMS),
          .IN_W (TERM_W),
          .OUT_W(12)
      ) u_tree_re (
          .clk     (clk),
          .in_terms(term_re_reg),
          .out_sum (out_re[i*12+:12])
      );

      rk_sync_tree #(
          .COUNT(TERMS),
          .IN_W (TERM_W),
          .OUT_W(12)
      ) u_tree_im (
          .clk     (clk),
          .in_terms(term_im_reg),
          .out_sum (out_im[i*12+:12])
      );
    end
  endgenerate

endmodule
