// Registered complex multiplier

module rk_cmul #(
    parameter A_W   = 14,
    parameter B_W   = 14,
    parameter OUT_W = 14,
    parameter SHIFT = 12
) (
    input  wire             clk,
    input  wire [  A_W-1:0] a_re,
    input  wire [  A_W-1:0] a_im,
    input  wire [  B_W-1:0] b_re,
    input  wire [  B_W-1:0] b_im,
    output reg  [OUT_W-1:0] p_re,
    output reg  [OUT_W-1:0] p_im
);

  localparam PROD_W = A_W + B_W;
  localparam SUM_W = PROD_W + 1;

  reg signed  [   A_W-1:0] a_re_reg;
  reg signed  [   A_W-1:0] a_im_reg;
  reg signed  [   B_W-1:0] b_re_reg;
  reg signed  [   B_W-1:0] b_im_reg;
  reg signed  [PROD_W-1:0] rr_reg;
  reg signed  [PROD_W-1:0] ii_reg;
  reg signed  [PROD_W-1:0] ri_reg;
  reg signed  [PROD_W-1:0] ir_reg;

  wire signed [ SUM_W-1:0] re_sum;
  wire signed [ SUM_W-1:0] im_sum;
  wire        [ OUT_W-1:0] re_round;
  wire        [ OUT_W-1:0] im_round;

  // Stage 1: operands
  always @(posedge clk) begin
    a_re_reg <= a_re;
    a_im_reg <= a_im;
    b_re_reg <= b_re;
    b_im_reg <= b_im;
  end

  // Stage 2: partial products
  always @(posedge clk) begin
    rr_reg <= a_re_reg * b_re_reg;
    ii_reg <= a_im_reg * b_im_reg;
    ri_reg <= a_re_reg * b_im_reg;
    ir_reg <= a_im_reg * b_re_reg;
  end

  // Stage 3: combine, round and saturate
  assign re_sum = {rr_reg[PROD_W-1], rr_reg} - {ii_reg[PROD_W-1], ii_reg};
  assign im_sum = {ri_reg[PROD_W-1], ri_reg} + {ir_reg[PROD_W-1], ir_reg};

  rk_rsat #(
      .IN_W (SUM_W),
      .OUT_W(OUT_W),
      .SHIFT(SHIFT)
  ) u_round_re (
      .in_value (re_sum),
      .out_value(re_round),
      .overflow ()
  );

  rk_rsat #(
      .IN_W (SUM_W),
      .OUT_W(OUT_W),
      .SHIFT(SHIFT)
  ) u_round_im (
      .in_value (im_sum),
      .out_value(im_round),
      .overflow ()
  );

  always @(posedge clk) begin
    p_re <= re_round;
    p_im <= im_round;
  end

endmodule
