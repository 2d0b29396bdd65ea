// Per-bin 2x2 butterfly

`include "rk_defs.vh"

module rk_mimo_bfly #(
    parameter COUNT = 64
) (
    input  wire                          clk,
    input  wire [  COUNT*`RK_SPEC_W-1:0] x_re,
    input  wire [  COUNT*`RK_SPEC_W-1:0] x_im,
    input  wire [  COUNT*`RK_SPEC_W-1:0] y_re,
    input  wire [  COUNT*`RK_SPEC_W-1:0] y_im,
    input  wire [COUNT*4*`RK_COEF_W-1:0] w_re,
    input  wire [COUNT*4*`RK_COEF_W-1:0] w_im,
    output wire [  COUNT*`RK_SPEC_W-1:0] u_x_re,
    output wire [  COUNT*`RK_SPEC_W-1:0] u_x_im,
    output wire [  COUNT*`RK_SPEC_W-1:0] u_y_re,
    output wire [  COUNT*`RK_SPEC_W-1:0] u_y_im
);

  localparam SPEC_W = `RK_SPEC_W;
  localparam COEF_W = `RK_COEF_W;
  localparam PROD_W = SPEC_W + COEF_W;
  localparam SUM_W = PROD_W + 2;
  localparam SHIFT = 12;

  localparam SHIFTED_W = SUM_W - SHIFT;

  // The real sum also carries the two ones that complete the inverted products
  localparam [SUM_W-1:0] RE_ROUND = (1 << (SHIFT - 1)) + 2;
  localparam [SUM_W-1:0] IM_ROUND = 1 << (SHIFT - 1);

  genvar bin;
  genvar row;

  generate
    for (bin = 0; bin < COUNT; bin = bin + 1) begin : g_bin
      reg signed [SPEC_W-1:0] x_re_reg;
      reg signed [SPEC_W-1:0] x_im_reg;
      reg signed [SPEC_W-1:0] y_re_reg;
      reg signed [SPEC_W-1:0] y_im_reg;

      // Operands
      always @(posedge clk) begin
        x_re_reg <= x_re[bin*SPEC_W+:SPEC_W];
        x_im_reg <= x_im[bin*SPEC_W+:SPEC_W];
        y_re_reg <= y_re[bin*SPEC_W+:SPEC_W];
        y_im_reg <= y_im[bin*SPEC_W+:SPEC_W];
      end

      for (row = 0; row < 2; row = row + 1) begin : g_row
        localparam FROM_X = (bin * 4 + 2 * row) * COEF_W;
        localparam FROM_Y = (bin * 4 + 2 * row + 1) * COEF_W;

        reg signed [COEF_W-1:0] wx_re_reg;
        reg signed [COEF_W-1:0] wx_im_reg;
        reg signed [COEF_W-1:0] wy_re_reg;
        reg signed [COEF_W-1:0] wy_im_reg;
        reg signed [PROD_W-1:0] product_reg  [0:7];
        reg        [ SUM_W-1:0] re_sum_reg;
        reg        [ SUM_W-1:0] re_carry_reg;
        reg        [ SUM_W-1:0] im_sum_reg;
        reg        [ SUM_W-1:0] im_carry_reg;
        reg        [SPEC_W-1:0] out_re_reg;
        reg        [SPEC_W-1:0] out_im_reg;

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
        wire       [SPEC_W-1:0] re_round;
        wire       [SPEC_W-1:0] im_round;

        always @(posedge clk) begin
          wx_re_reg <= w_re[FROM_X+:COEF_W];
          wx_im_reg <= w_im[FROM_X+:COEF_W];
          wy_re_reg <= w_re[FROM_Y+:COEF_W];
          wy_im_reg <= w_im[FROM_Y+:COEF_W];
        end

        // Products
        always @(posedge clk) begin
          product_reg[0] <= wx_re_reg * x_re_reg;
          product_reg[1] <= wx_im_reg * x_im_reg;
          product_reg[2] <= wy_re_reg * y_re_reg;
          product_reg[3] <= wy_im_reg * y_im_reg;
          product_reg[4] <= wx_re_reg * x_im_reg;
          product_reg[5] <= wx_im_reg * x_re_reg;
          product_reg[6] <= wy_re_reg * y_im_reg;
          product_reg[7] <= wy_im_reg * y_re_reg;
        end

        // Sign-extend, inverting the subtracted products
        genvar term_index;
        for (term_index = 0; term_index < 8; term_index = term_index + 1) begin : g_term
          localparam SUBTRACT = (term_index == 1) || (term_index == 3);
          wire [SUM_W-1:0] extended = {
            {(SUM_W - PROD_W) {product_reg[term_index][PROD_W-1]}}, product_reg[term_index]
          };
          assign term[term_index] = SUBTRACT ? ~extended : extended;
        end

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
            .OUT_W(SPEC_W),
            .SHIFT(0)
        ) u_re_sat (
            .in_value (re_total[SUM_W-1:SHIFT]),
            .out_value(re_round),
            .overflow ()
        );

        rk_rsat #(
            .IN_W (SHIFTED_W),
            .OUT_W(SPEC_W),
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

        if (row == 0) begin : g_x
          assign u_x_re[bin*SPEC_W+:SPEC_W] = out_re_reg;
          assign u_x_im[bin*SPEC_W+:SPEC_W] = out_im_reg;
        end else begin : g_y
          assign u_y_re[bin*SPEC_W+:SPEC_W] = out_re_reg;
          assign u_y_im[bin*SPEC_W+:SPEC_W] = out_im_reg;
        end
      end
    end
  endgenerate

endmodule
