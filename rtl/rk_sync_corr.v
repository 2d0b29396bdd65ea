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

  wire [2*SY*8-1:0] count_re;
  wire [2*SY*8-1:0] count_im;

  genvar s;
  genvar i;

  // Count the negative terms of every end position
  generate
    for (s = 0; s < 2; s = s + 1) begin : g_sequence
      localparam [479:0] SEQUENCE = (s == 0) ? SEQUENCE_A : SEQUENCE_B;

      for (i = 0; i < SY; i = i + 1) begin : g_end
        rk_sync_corr_end #(
            .SEQUENCE(SEQUENCE)
        ) u_end (
            .clk      (clk),
            .in_neg_re(in_neg_re[i+:TERMS]),
            .in_neg_im(in_neg_im[i+:TERMS]),
            .out_re   (count_re[(s*SY+i)*8+:8]),
            .out_im   (count_im[(s*SY+i)*8+:8])
        );
      end
    end
  endgenerate

  assign out_a_re = count_re[SY*8-1:0];
  assign out_a_im = count_im[SY*8-1:0];
  assign out_b_re = count_re[2*SY*8-1:SY*8];
  assign out_b_im = count_im[2*SY*8-1:SY*8];

endmodule
