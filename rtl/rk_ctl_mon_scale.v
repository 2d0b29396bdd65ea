// Noise scale and SNR from the reciprocal

module rk_ctl_mon_scale (
    input  wire        clk,
    input  wire [13:0] inverse,
    input  wire [ 4:0] exponent,
    output reg  [15:0] scale,
    output reg  [31:0] snr
);

  localparam [4:0] UNIT_EXP = 5'd7;
  localparam [15:0] SCALE_MAX = 16'hFFFF;

  reg [17:0] p_reg;
  reg [ 4:0] exp1_reg;
  reg [17:0] p2_reg;
  reg [20:0] p5_reg;
  reg [ 4:0] exp2_reg;
  reg [24:0] shift_p_reg;
  reg [27:0] shift_p5_reg;
  reg        right_reg;

  // Multiply by 15, the window count over 2^10
  always @(posedge clk) begin
    p_reg    <= {inverse, 4'd0} - {4'd0, inverse};
    exp1_reg <= exponent;
  end

  // Multiply by 5 for the SNR at the nominal symbol energy
  always @(posedge clk) begin
    p5_reg   <= {1'b0, p_reg, 2'd0} + {3'd0, p_reg};
    p2_reg   <= p_reg;
    exp2_reg <= exp1_reg;
  end

  // Shift by 7 minus the exponent, keeping one bit for rounding
  always @(posedge clk) begin
    if (exp2_reg <= UNIT_EXP) begin
      shift_p_reg  <= {7'd0, p2_reg} << (UNIT_EXP - exp2_reg);
      shift_p5_reg <= {7'd0, p5_reg} << (UNIT_EXP - exp2_reg);
      right_reg    <= 1'b0;
    end else begin
      shift_p_reg  <= {7'd0, p2_reg} >> (exp2_reg - UNIT_EXP - 5'd1);
      shift_p5_reg <= {7'd0, p5_reg} >> (exp2_reg - UNIT_EXP - 5'd1);
      right_reg    <= 1'b1;
    end
  end

  // Round half up and saturate the scale
  wire [24:0] rounded_p = right_reg ? ({1'b0, shift_p_reg[24:1]} + {24'd0, shift_p_reg[0]}) :
      shift_p_reg;
  wire [27:0] rounded_p5 = right_reg ? ({1'b0, shift_p5_reg[27:1]} + {27'd0, shift_p5_reg[0]}) :
      shift_p5_reg;

  always @(posedge clk) begin
    scale <= (|rounded_p[24:16]) ? SCALE_MAX : rounded_p[15:0];
    snr   <= {4'd0, rounded_p5};
  end

endmodule
