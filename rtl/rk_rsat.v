// Round half up and saturate

module rk_rsat #(
    parameter IN_W  = 28,
    parameter OUT_W = 14,
    parameter SHIFT = 12
) (
    input  wire [ IN_W-1:0] in_value,
    output wire [OUT_W-1:0] out_value,
    output wire             overflow
);

  localparam SUM_W = IN_W + 1;
  localparam SHIFTED_W = SUM_W - SHIFT;
  localparam [SUM_W-1:0] HALF = (SHIFT > 0) ? ({{(SUM_W - 1) {1'b0}}, 1'b1} << (SHIFT - 1)) : {SUM_W{1'b0}};
  localparam [OUT_W-1:0] MAX_OUT = {1'b0, {(OUT_W - 1) {1'b1}}};
  localparam [OUT_W-1:0] MIN_OUT = {1'b1, {(OUT_W - 1) {1'b0}}};

  // The fraction bits of the sum are dropped by the rounding
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [    SUM_W-1:0] sum_value;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [SHIFTED_W-1:0] shifted_value;
  wire                        upper_ones;
  wire                        upper_zeros;

  // Add half an LSB, then drop the fraction
  assign sum_value = $signed({in_value[IN_W-1], in_value}) + $signed(HALF);
  assign shifted_value = sum_value[SUM_W-1:SHIFT];

  // Saturate when the dropped high bits are not a sign extension
  assign upper_ones = &shifted_value[SHIFTED_W-1:OUT_W-1];
  assign upper_zeros = ~|shifted_value[SHIFTED_W-1:OUT_W-1];
  assign overflow = ~(upper_ones | upper_zeros);
  assign out_value = upper_zeros | upper_ones ? shifted_value[OUT_W-1:0] :
      (shifted_value[SHIFTED_W-1] ? MIN_OUT : MAX_OUT);

endmodule
