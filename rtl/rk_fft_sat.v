// Transform shift and saturate

module rk_fft_sat #(
    parameter IN_W  = 18,
    parameter OUT_W = 14
) (
    input  wire [ IN_W-1:0] in_value,
    input  wire [      1:0] shift,
    output wire [OUT_W-1:0] out_value,
    output wire             overflow
);

  localparam [OUT_W-1:0] MAX_OUT = {1'b0, {(OUT_W - 1) {1'b1}}};
  localparam [OUT_W-1:0] MIN_OUT = {1'b1, {(OUT_W - 1) {1'b0}}};

  wire signed [IN_W-1:0] shifted;
  wire                   upper_ones;
  wire                   upper_zeros;

  // Shift arithmetically, the half LSB is already in the sum
  assign shifted = $signed(in_value) >>> shift;

  // Saturate when the high bits are not a sign extension
  assign upper_ones = &shifted[IN_W-1:OUT_W-1];
  assign upper_zeros = ~|shifted[IN_W-1:OUT_W-1];
  assign overflow = ~(upper_ones | upper_zeros);
  assign out_value = (upper_ones | upper_zeros) ? shifted[OUT_W-1:0] :
      (shifted[IN_W-1] ? MIN_OUT : MAX_OUT);

endmodule
