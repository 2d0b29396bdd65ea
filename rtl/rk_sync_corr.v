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

  // Read one differential code
  function integer code_at;
    input [479:0] codes;
    input integer n;
    begin
      code_at = 0;
      code_at[1:0] = codes[n*2+:2];
    end
  endfunction

  wire [2*SY*8-1:0] count_re;
  wire [2*SY*8-1:0] count_im;

  genvar s;
  genvar i;
  genvar n;

  // Count the negative terms of every end position
  generate
    for (s = 0; s < 2; s = s + 1) begin : g_sequence
      localparam [479:0] SEQUENCE = (s == 0) ? SEQUENCE_A : SEQUENCE_B;

      for (i = 0; i < SY; i = i + 1) begin : g_end
        wire [TERMS-1:0] term_re;
        wire [TERMS-1:0] term_im;

        // Multiply by conj(D) as a choice of sign flag and an inversion
        for (n = 1; n <= TERMS; n = n + 1) begin : g_term
          localparam CODE = code_at(SEQUENCE, n);
          wire neg_re = in_neg_re[i+n-1];
          wire neg_im = in_neg_im[i+n-1];

          if (CODE == 0) begin : g_code0
            assign term_re[n-1] = neg_re;
            assign term_im[n-1] = neg_im;
          end else if (CODE == 1) begin : g_code1
            assign term_re[n-1] = neg_im;
            assign term_im[n-1] = ~neg_re;
          end else if (CODE == 2) begin : g_code2
            assign term_re[n-1] = ~neg_re;
            assign term_im[n-1] = ~neg_im;
          end else begin : g_code3
            assign term_re[n-1] = ~neg_im;
            assign term_im[n-1] = neg_re;
          end
        end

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
