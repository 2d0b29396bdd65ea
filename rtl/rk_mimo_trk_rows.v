// Partial product rows of a signed product

module rk_mimo_trk_rows #(
    parameter X_W    = 24,
    parameter M_W    = 14,
    parameter OUT_W  = 40,
    parameter INVERT = 0
) (
    input  wire [      X_W-1:0] multiplicand,
    input  wire [      M_W-1:0] multiplier,
    output wire [M_W*OUT_W-1:0] rows
);

  localparam SIGN_BIT = M_W - 1;

  wire [OUT_W-1:0] extended = {{(OUT_W - X_W) {multiplicand[X_W-1]}}, multiplicand};

  genvar row_bit;

  // Each inverted row takes the ones that complete it in free low bits, so the rows add up to
  // the product, or to its negation with INVERT, exactly
  generate
    for (row_bit = 0; row_bit < M_W; row_bit = row_bit + 1) begin : g_row
      localparam SUBTRACT = (INVERT == 1) != (row_bit == SIGN_BIT);
      localparam [OUT_W-1:0] ROW_MASK = (row_bit == SIGN_BIT && INVERT == 0) ? {OUT_W{1'b1}} :
          ({OUT_W{1'b1}} << row_bit);

      wire [OUT_W-1:0] shifted = extended << row_bit;
      wire [OUT_W-1:0] row_value = SUBTRACT ? (~shifted & ROW_MASK) : shifted;
      wire [OUT_W-1:0] completion;

      // Place the one of the sign row in row 1, and those of the other rows in the sign row
      if (row_bit == 1 && INVERT == 0) begin : g_sign_one
        assign completion = {{(OUT_W - 1) {1'b0}}, multiplier[SIGN_BIT]};
      end else if (row_bit == SIGN_BIT && INVERT == 1) begin : g_row_ones
        assign completion = {{(OUT_W - SIGN_BIT) {1'b0}}, multiplier[SIGN_BIT-1:0]};
      end else begin : g_none
        assign completion = {OUT_W{1'b0}};
      end

      assign rows[row_bit*OUT_W+:OUT_W] = (multiplier[row_bit] ? row_value : {OUT_W{1'b0}}) |
          completion;
    end
  endgenerate

endmodule
