// Leading-one normalization to 14 bits

module rk_tr_norm #(
    parameter IN_W  = 36,
    parameter OUT_W = 14
) (
    input  wire [ IN_W-1:0] in_re,
    input  wire [ IN_W-1:0] in_im,
    output wire [OUT_W-1:0] out_re,
    output wire [OUT_W-1:0] out_im
);

  localparam SHIFT_W = $clog2(IN_W + 1);

  wire        [   IN_W-1:0] mag_re = in_re ^ {IN_W{in_re[IN_W-1]}};
  wire        [   IN_W-1:0] mag_im = in_im ^ {IN_W{in_im[IN_W-1]}};
  wire        [   IN_W-1:0] mag_any = mag_re | mag_im;

  reg         [SHIFT_W-1:0] bit_length;
  reg         [SHIFT_W-1:0] shift;
  // The shift leaves only sign copies above the output word
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [   IN_W-1:0] shifted_re;
  wire signed [   IN_W-1:0] shifted_im;
  /* verilator lint_on UNUSEDSIGNAL */

  integer                   position;

  // Find the bit length of the larger part
  always @* begin
    bit_length = {SHIFT_W{1'b0}};
    for (position = 0; position < IN_W; position = position + 1) begin
      if (mag_any[position]) begin
        bit_length = position[SHIFT_W-1:0] + 1'b1;
      end
    end
  end

  // Shift so that both parts fit the output word
  always @* begin
    if (bit_length > OUT_W - 1) begin
      shift = bit_length - (OUT_W - 1);
    end else begin
      shift = {SHIFT_W{1'b0}};
    end
  end

  assign shifted_re = $signed(in_re) >>> shift;
  assign shifted_im = $signed(in_im) >>> shift;
  assign out_re = shifted_re[OUT_W-1:0];
  assign out_im = shifted_im[OUT_W-1:0];

endmodule
