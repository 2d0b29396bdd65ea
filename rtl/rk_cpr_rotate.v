// Test phase rotation

module rk_cpr_rotate #(
    parameter IN_W   = 10,
    parameter COEF_W = 9,
    parameter SHIFT  = 7,
    parameter OUT_W  = 12
) (
    input  wire              clk,
    input  wire [  IN_W-1:0] in_re,
    input  wire [  IN_W-1:0] in_im,
    input  wire [COEF_W-1:0] coef_cos,
    input  wire [COEF_W-1:0] coef_sin,
    output reg  [ OUT_W-1:0] out_re,
    output reg  [ OUT_W-1:0] out_im
);

  localparam PROD_W = IN_W + COEF_W;
  localparam SUM_W = PROD_W + 1;
  localparam [SUM_W-1:0] HALF = {{(SUM_W - 1) {1'b0}}, 1'b1} << (SHIFT - 1);

  reg signed  [PROD_W-1:0] re_cos_reg;
  reg signed  [PROD_W-1:0] im_sin_reg;
  reg signed  [PROD_W-1:0] im_cos_reg;
  reg signed  [PROD_W-1:0] re_sin_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  // The fraction and the unused top bits of the sums are dropped
  wire signed [ SUM_W-1:0] re_sum;
  wire signed [ SUM_W-1:0] im_sum;
  wire signed [ SUM_W-1:0] re_shifted;
  wire signed [ SUM_W-1:0] im_shifted;
  /* verilator lint_on UNUSEDSIGNAL */

  // Multiply
  always @(posedge clk) begin
    re_cos_reg <= $signed(in_re) * $signed(coef_cos);
    im_sin_reg <= $signed(in_im) * $signed(coef_sin);
    im_cos_reg <= $signed(in_im) * $signed(coef_cos);
    re_sin_reg <= $signed(in_re) * $signed(coef_sin);
  end

  // Combine and round
  assign re_sum = re_cos_reg + im_sin_reg + $signed(HALF);
  assign im_sum = im_cos_reg - re_sin_reg + $signed(HALF);
  assign re_shifted = re_sum >>> SHIFT;
  assign im_shifted = im_sum >>> SHIFT;

  always @(posedge clk) begin
    out_re <= re_shifted[OUT_W-1:0];
    out_im <= im_shifted[OUT_W-1:0];
  end

endmodule
