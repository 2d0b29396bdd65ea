// Sign correlation at one end position

module rk_sync_corr_end #(
    parameter [479:0] SEQUENCE = 480'd0
) (
    input  wire         clk,
    input  wire [238:0] in_neg_re,
    input  wire [238:0] in_neg_im,
    output wire [  7:0] out_re,
    output wire [  7:0] out_im
);

  localparam TERMS = 239;

  // Mark the terms of one differential code
  function [TERMS-1:0] code_mask;
    input [479:0] codes;
    input [1:0] code;
    integer n;
    begin
      for (n = 1; n <= TERMS; n = n + 1) begin
        code_mask[n-1] = codes[n*2+:2] == code;
      end
    end
  endfunction

  localparam [TERMS-1:0] MASK0 = code_mask(SEQUENCE, 2'd0);
  localparam [TERMS-1:0] MASK1 = code_mask(SEQUENCE, 2'd1);
  localparam [TERMS-1:0] MASK2 = code_mask(SEQUENCE, 2'd2);
  localparam [TERMS-1:0] MASK3 = code_mask(SEQUENCE, 2'd3);

  wire [TERMS-1:0] term_re;
  wire [TERMS-1:0] term_im;

  // Multiply by conj(D) as a choice of sign flag and an inversion
  assign term_re = (in_neg_re & MASK0) | (in_neg_im & MASK1) | (~in_neg_re & MASK2) | (~in_neg_im & MASK3);
  assign term_im = (in_neg_im & MASK0) | (~in_neg_re & MASK1) | (~in_neg_im & MASK2) | (in_neg_re & MASK3);

  // Count the negative terms
  rk_sync_count #(
      .COUNT(TERMS),
      .OUT_W(8)
  ) u_count_re (
      .clk      (clk),
      .in_bits  (term_re),
      .out_count(out_re)
  );

  rk_sync_count #(
      .COUNT(TERMS),
      .OUT_W(8)
  ) u_count_im (
      .clk      (clk),
      .in_bits  (term_im),
      .out_count(out_im)
  );

endmodule
