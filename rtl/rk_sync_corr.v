// Sign correlation of one output

module rk_sync_corr #(
    parameter SY = 120,
    parameter [479:0] SEQUENCE_A = 480'd0,
    parameter [479:0] SEQUENCE_B = 480'd0
) (
    input  wire              clk,
    input  wire [SY+238-1:0] in_neg_re,
    input  wire [SY+238-1:0] in_neg_im,
    output wire [  SY*8-1:0] out_a_re,
    output wire [  SY*8-1:0] out_a_im,
    output wire [  SY*8-1:0] out_b_re,
    output wire [  SY*8-1:0] out_b_im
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

  wire [2*SY*8-1:0] count_re;
  wire [2*SY*8-1:0] count_im;

  genvar s;
  genvar i;

  // Count the negative terms of every end position
  generate
    for (s = 0; s < 2; s = s + 1) begin : g_sequence
      localparam [479:0] SEQUENCE = (s == 0) ? SEQUENCE_A : SEQUENCE_B;
      localparam [TERMS-1:0] MASK0 = code_mask(SEQUENCE, 2'd0);
      localparam [TERMS-1:0] MASK1 = code_mask(SEQUENCE, 2'd1);
      localparam [TERMS-1:0] MASK2 = code_mask(SEQUENCE, 2'd2);
      localparam [TERMS-1:0] MASK3 = code_mask(SEQUENCE, 2'd3);

      for (i = 0; i < SY; i = i + 1) begin : g_end
        wire [TERMS-1:0] term_re;
        wire [TERMS-1:0] term_im;

        wire [TERMS-1:0] window_re = in_neg_re[i+:TERMS];
        wire [TERMS-1:0] window_im = in_neg_im[i+:TERMS];

        // Multiply by conj(D) as a choice of sign flag and an inversion
        assign term_re = (window_re & MASK0) | (window_im & MASK1) | (~window_re & MASK2) | (~window_im & MASK3);
        assign term_im = (window_im & MASK0) | (~window_re & MASK1) | (~window_im & MASK2) | (window_re & MASK3);

        rk_sync_count #(
            .COUNT(TERMS),
            .OUT_W(8)
        ) u_count_re (
            .clk      (clk),
            .in_bits  (term_re),
            .out_count(count_re[(s*SY+i)*8+:8])
        );

        rk_sync_count #(
            .COUNT(TERMS),
            .OUT_W(8)
        ) u_count_im (
            .clk      (clk),
            .in_bits  (term_im),
            .out_count(count_im[(s*SY+i)*8+:8])
        );
      end
    end
  endgenerate

  assign out_a_re = count_re[SY*8-1:0];
  assign out_a_im = count_im[SY*8-1:0];
  assign out_b_re = count_re[2*SY*8-1:SY*8];
  assign out_b_im = count_im[2*SY*8-1:SY*8];

endmodule
