// Tracker leak toward a unitary matrix

`include "rk_defs.vh"

module rk_mimo_trk_leak (
    input  wire                    clk,
    input  wire [4*`RK_COEF_W-1:0] r_re,
    input  wire [4*`RK_COEF_W-1:0] r_im,
    output wire [        8*12-1:0] leak
);

  localparam COEF_W = `RK_COEF_W;
  localparam PRODUCT_W = 2 * COEF_W;
  localparam GRAM_SUM_W = PRODUCT_W + 2;
  localparam GRAM_SHIFT = 10;
  localparam GRAM_W = 14;
  localparam LEAK_SUM_W = PRODUCT_W + 2;
  localparam LEAK_SHIFT = 17;
  localparam LEAK_W = 12;
  localparam XX = 0;
  localparam XY = 1;
  localparam YX = 2;
  localparam YY = 3;

  // Identity and the rounding half, with the ones that complete negated products
  localparam [GRAM_SUM_W-1:0] DIAGONAL_BIAS = (1 << (GRAM_SHIFT - 1)) - (1 << 24);
  localparam [GRAM_SUM_W-1:0] CROSS_BIAS = 1 << (GRAM_SHIFT - 1);
  localparam [GRAM_SUM_W-1:0] CROSS_IM_BIAS = (1 << (GRAM_SHIFT - 1)) + 2;
  localparam [LEAK_SUM_W-1:0] LEAK_BIAS = 1 << (LEAK_SHIFT - 1);
  localparam [LEAK_SUM_W-1:0] LEAK_NEGATED_BIAS = (1 << (LEAK_SHIFT - 1)) + 1;

  wire signed [COEF_W-1:0] re[0:3];
  wire signed [COEF_W-1:0] im[0:3];

  genvar entry;

  generate
    for (entry = 0; entry < 4; entry = entry + 1) begin : g_entry
      assign re[entry] = r_re[entry*COEF_W+:COEF_W];
      assign im[entry] = r_im[entry*COEF_W+:COEF_W];
    end
  endgenerate

  // Gram products of the rows
  reg signed [PRODUCT_W-1:0] gram_reg[0:15];

  always @(posedge clk) begin
    gram_reg[0]  <= re[XX] * re[XX];
    gram_reg[1]  <= im[XX] * im[XX];
    gram_reg[2]  <= re[XY] * re[XY];
    gram_reg[3]  <= im[XY] * im[XY];
    gram_reg[4]  <= re[YX] * re[YX];
    gram_reg[5]  <= im[YX] * im[YX];
    gram_reg[6]  <= re[YY] * re[YY];
    gram_reg[7]  <= im[YY] * im[YY];
    gram_reg[8]  <= re[XX] * re[YX];
    gram_reg[9]  <= im[XX] * im[YX];
    gram_reg[10] <= re[XY] * re[YY];
    gram_reg[11] <= im[XY] * im[YY];
    gram_reg[12] <= im[XX] * re[YX];
    gram_reg[13] <= re[XX] * im[YX];
    gram_reg[14] <= im[XY] * re[YY];
    gram_reg[15] <= re[XY] * im[YY];
  end

  // Sum the Gram error, exx eyy exy_re exy_im
  wire [4*GRAM_W-1:0] gram_error;

  genvar part;

  generate
    for (part = 0; part < 4; part = part + 1) begin : g_gram
      localparam [GRAM_SUM_W-1:0] BIAS = (part < 2) ? DIAGONAL_BIAS :
          ((part == 2) ? CROSS_BIAS : CROSS_IM_BIAS);

      wire [GRAM_SUM_W-1:0] term[0:3];
      wire [GRAM_SUM_W-1:0] sum;
      wire [GRAM_SUM_W-1:0] carry;
      // The fraction below the rounding point is dropped
      /* verilator lint_off UNUSEDSIGNAL */
      wire [GRAM_SUM_W-1:0] total = sum + carry;
      /* verilator lint_on UNUSEDSIGNAL */

      genvar index;
      for (index = 0; index < 4; index = index + 1) begin : g_term
        localparam NEGATE = (part == 3) && (index % 2 == 1);

        wire signed [PRODUCT_W-1:0] product = gram_reg[4*part+index];
        wire [GRAM_SUM_W-1:0] extended = {
          {(GRAM_SUM_W - PRODUCT_W) {product[PRODUCT_W-1]}}, product
        };

        assign term[index] = NEGATE ? ~extended : extended;
      end

      rk_mimo_csa #(
          .COUNT      (5),
          .WIDTH      (GRAM_SUM_W),
          .SPLIT_LEVEL(0)
      ) u_csa (
          .clk      (clk),
          .in_terms ({BIAS, term[3], term[2], term[1], term[0]}),
          .out_sum  (sum),
          .out_carry(carry)
      );

      rk_rsat #(
          .IN_W (GRAM_SUM_W - GRAM_SHIFT),
          .OUT_W(GRAM_W),
          .SHIFT(0)
      ) u_sat (
          .in_value (total[GRAM_SUM_W-1:GRAM_SHIFT]),
          .out_value(gram_error[part*GRAM_W+:GRAM_W]),
          .overflow ()
      );
    end
  endgenerate

  // Hold the Gram error with the matrix of the same block
  reg  [4*GRAM_W-1:0] gram_error_reg;
  wire [4*COEF_W-1:0] late_re;
  wire [4*COEF_W-1:0] late_im;

  always @(posedge clk) begin
    gram_error_reg <= gram_error;
  end

  rk_delay #(
      .WIDTH(8 * COEF_W),
      .DEPTH(2)
  ) u_r_delay (
      .clk     (clk),
      .in_data ({r_im, r_re}),
      .out_data({late_im, late_re})
  );

  wire signed [GRAM_W-1:0] exx = gram_error_reg[0*GRAM_W+:GRAM_W];
  wire signed [GRAM_W-1:0] eyy = gram_error_reg[1*GRAM_W+:GRAM_W];
  wire signed [GRAM_W-1:0] exy_re = gram_error_reg[2*GRAM_W+:GRAM_W];
  wire signed [GRAM_W-1:0] exy_im = gram_error_reg[3*GRAM_W+:GRAM_W];

  // Leak products E R, three per component
  reg [8*LEAK_W-1:0] leak_reg;

  genvar component;

  generate
    for (component = 0; component < 8; component = component + 1) begin : g_leak
      localparam ROW = component / 4;
      localparam COLUMN = (component / 2) % 2;
      localparam IMAG = component % 2;
      localparam TOP = COLUMN;
      localparam BOTTOM = 2 + COLUMN;
      localparam [LEAK_SUM_W-1:0] BIAS = (IMAG == ROW) ? LEAK_NEGATED_BIAS : LEAK_BIAS;

      wire signed [COEF_W-1:0] top_re = late_re[TOP*COEF_W+:COEF_W];
      wire signed [COEF_W-1:0] top_im = late_im[TOP*COEF_W+:COEF_W];
      wire signed [COEF_W-1:0] bottom_re = late_re[BOTTOM*COEF_W+:COEF_W];
      wire signed [COEF_W-1:0] bottom_im = late_im[BOTTOM*COEF_W+:COEF_W];

      // Row x takes exx R[x] + exy R[y], row y conj(exy) R[x] + eyy R[y]
      wire signed [COEF_W-1:0] diagonal_coef = (ROW == 0) ? ((IMAG == 1) ? top_im : top_re) :
          ((IMAG == 1) ? bottom_im : bottom_re);
      wire signed [COEF_W-1:0] cross_re_coef = (ROW == 0) ? ((IMAG == 1) ? bottom_im : bottom_re) :
          ((IMAG == 1) ? top_im : top_re);
      wire signed [COEF_W-1:0] cross_im_coef = (ROW == 0) ? ((IMAG == 1) ? bottom_re : bottom_im) :
          ((IMAG == 1) ? top_re : top_im);
      wire signed [GRAM_W-1:0] diagonal_error = (ROW == 0) ? exx : eyy;

      reg signed [PRODUCT_W-1:0] product_reg[0:2];

      always @(posedge clk) begin
        product_reg[0] <= diagonal_error * diagonal_coef;
        product_reg[1] <= exy_re * cross_re_coef;
        product_reg[2] <= exy_im * cross_im_coef;
      end

      // The exy_im product is subtracted in row x re and row y im
      wire [LEAK_SUM_W-1:0] term[0:2];
      wire [LEAK_SUM_W-1:0] sum;
      wire [LEAK_SUM_W-1:0] carry;
      // L fits in its word, so the bits above it and the fraction are dropped
      /* verilator lint_off UNUSEDSIGNAL */
      wire [LEAK_SUM_W-1:0] total = sum + carry;
      /* verilator lint_on UNUSEDSIGNAL */

      genvar index;
      for (index = 0; index < 3; index = index + 1) begin : g_term
        wire signed [PRODUCT_W-1:0] product = product_reg[index];
        wire [LEAK_SUM_W-1:0] extended = {
          {(LEAK_SUM_W - PRODUCT_W) {product[PRODUCT_W-1]}}, product
        };

        assign term[index] = (index == 2 && IMAG == ROW) ? ~extended : extended;
      end

      rk_mimo_csa #(
          .COUNT      (4),
          .WIDTH      (LEAK_SUM_W),
          .SPLIT_LEVEL(0)
      ) u_csa (
          .clk      (clk),
          .in_terms ({BIAS, term[2], term[1], term[0]}),
          .out_sum  (sum),
          .out_carry(carry)
      );

      always @(posedge clk) begin
        leak_reg[component*LEAK_W+:LEAK_W] <= total[LEAK_SHIFT+:LEAK_W];
      end
    end
  endgenerate

  assign leak = leak_reg;

endmodule
