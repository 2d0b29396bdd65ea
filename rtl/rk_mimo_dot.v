// Complex 2x1 dot product

module rk_mimo_dot #(
    parameter DATA_W = 14,
    parameter COEF_W = 14
) (
    input  wire                     clk,
    input  wire signed [COEF_W-1:0] w0_re,
    input  wire signed [COEF_W-1:0] w0_im,
    input  wire signed [COEF_W-1:0] w1_re,
    input  wire signed [COEF_W-1:0] w1_im,
    input  wire signed [DATA_W-1:0] a_re,
    input  wire signed [DATA_W-1:0] a_im,
    input  wire signed [DATA_W-1:0] b_re,
    input  wire signed [DATA_W-1:0] b_im,
    output wire        [DATA_W-1:0] out_re,
    output wire        [DATA_W-1:0] out_im
);

  localparam PROD_W = DATA_W + COEF_W;
  localparam SUM_W = PROD_W + 2;
  localparam SHIFT = 12;
  localparam SHIFTED_W = SUM_W - SHIFT;

  // The real sum also carries the two ones that complete the inverted products
  localparam [SUM_W-1:0] RE_ROUND = (1 << (SHIFT - 1)) + 2;
  localparam [SUM_W-1:0] IM_ROUND = 1 << (SHIFT - 1);

  reg signed [PROD_W-1:0] product_reg  [0:7];
  reg        [ SUM_W-1:0] re_sum_reg;
  reg        [ SUM_W-1:0] re_carry_reg;
  reg        [ SUM_W-1:0] im_sum_reg;
  reg        [ SUM_W-1:0] im_carry_reg;
  reg        [DATA_W-1:0] out_re_reg;
  reg        [DATA_W-1:0] out_im_reg;

  wire       [ SUM_W-1:0] term         [0:7];
  wire       [ SUM_W-1:0] re_sum;
  wire       [ SUM_W-1:0] re_carry;
  wire       [ SUM_W-1:0] im_sum;
  wire       [ SUM_W-1:0] im_carry;
  // The fraction bits are dropped by the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [ SUM_W-1:0] re_total;
  wire       [ SUM_W-1:0] im_total;
  /* verilator lint_on UNUSEDSIGNAL */
  wire       [DATA_W-1:0] re_round;
  wire       [DATA_W-1:0] im_round;

  // Products
  always @(posedge clk) begin
    product_reg[0] <= w0_re * a_re;
    product_reg[1] <= w0_im * a_im;
    product_reg[2] <= w1_re * b_re;
    product_reg[3] <= w1_im * b_im;
    product_reg[4] <= w0_re * a_im;
    product_reg[5] <= w0_im * a_re;
    product_reg[6] <= w1_re * b_im;
    product_reg[7] <= w1_im * b_re;
  end

  // Sign-extend, inverting the subtracted products
  genvar index;

  generate
    for (index = 0; index < 8; index = index + 1) begin : g_term
      localparam SUBTRACT = (index == 1) || (index == 3);
      wire [SUM_W-1:0] extended = {
        {(SUM_W - PROD_W) {product_reg[index][PROD_W-1]}}, product_reg[index]
      };
      assign term[index] = SUBTRACT ? ~extended : extended;
    end
  endgenerate

  // Reduce four products and the rounding constant
  rk_mimo_csa #(
      .COUNT      (5),
      .WIDTH      (SUM_W),
      .SPLIT_LEVEL(0)
  ) u_re_csa (
      .clk      (clk),
      .in_terms ({RE_ROUND, term[3], term[2], term[1], term[0]}),
      .out_sum  (re_sum),
      .out_carry(re_carry)
  );

  rk_mimo_csa #(
      .COUNT      (5),
      .WIDTH      (SUM_W),
      .SPLIT_LEVEL(0)
  ) u_im_csa (
      .clk      (clk),
      .in_terms ({IM_ROUND, term[7], term[6], term[5], term[4]}),
      .out_sum  (im_sum),
      .out_carry(im_carry)
  );

  always @(posedge clk) begin
    re_sum_reg   <= re_sum;
    re_carry_reg <= re_carry;
    im_sum_reg   <= im_sum;
    im_carry_reg <= im_carry;
  end

  // Final add, shift and saturate
  assign re_total = re_sum_reg + re_carry_reg;
  assign im_total = im_sum_reg + im_carry_reg;

  rk_rsat #(
      .IN_W (SHIFTED_W),
      .OUT_W(DATA_W),
      .SHIFT(0)
  ) u_re_sat (
      .in_value (re_total[SUM_W-1:SHIFT]),
      .out_value(re_round),
      .overflow ()
  );

  rk_rsat #(
      .IN_W (SHIFTED_W),
      .OUT_W(DATA_W),
      .SHIFT(0)
  ) u_im_sat (
      .in_value (im_total[SUM_W-1:SHIFT]),
      .out_value(im_round),
      .overflow ()
  );

  always @(posedge clk) begin
    out_re_reg <= re_round;
    out_im_reg <= im_round;
  end

  assign out_re = out_re_reg;
  assign out_im = out_im_reg;

endmodule
