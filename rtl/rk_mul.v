// Registered signed multiplier

module rk_mul #(
    parameter A_W = 14,
    parameter B_W = 14
) (
    input  wire               clk,
    input  wire [    A_W-1:0] a,
    input  wire [    B_W-1:0] b,
    output reg  [A_W+B_W-1:0] p
);

  reg signed [A_W-1:0] a_reg;
  reg signed [B_W-1:0] b_reg;

  // Operands, then product
  always @(posedge clk) begin
    a_reg <= a;
    b_reg <= b;
    p     <= a_reg * b_reg;
  end

endmodule
