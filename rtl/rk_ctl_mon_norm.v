// Leading-one normalization of a window sum

module rk_ctl_mon_norm (
    input  wire        clk,
    input  wire [35:0] in_sum,
    output reg  [13:0] out_value,
    output reg  [ 4:0] out_exp
);

  localparam SUM_W = 36;
  localparam MANT_W = 14;
  localparam [SUM_W-1:0] FLOOR = 36'd1 << (MANT_W - 1);

  reg     [SUM_W-1:0] clamped;
  reg     [      4:0] exponent;
  reg     [SUM_W-1:0] sum_reg;
  reg     [      4:0] exp_reg;

  integer             bit_index;
  // Only the low bits of the offset are used
  /* verilator lint_off UNUSEDSIGNAL */
  integer             offset;
  /* verilator lint_on UNUSEDSIGNAL */

  // Clamp tiny sums and find the leading one
  always @(*) begin
    clamped  = (|in_sum[SUM_W-1:MANT_W-1]) ? in_sum : FLOOR;
    exponent = 5'd0;
    offset   = 0;
    for (bit_index = MANT_W; bit_index < SUM_W; bit_index = bit_index + 1) begin
      if (clamped[bit_index]) begin
        offset   = bit_index - (MANT_W - 1);
        exponent = offset[4:0];
      end
    end
  end

  always @(posedge clk) begin
    sum_reg <= clamped;
    exp_reg <= exponent;
  end

  // Shift the mantissa down to 14 bits, dropping the bits above
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] shifted = sum_reg >> exp_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    out_value <= shifted[MANT_W-1:0];
    out_exp   <= exp_reg;
  end

endmodule
