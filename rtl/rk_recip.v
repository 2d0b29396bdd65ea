// Newton-Raphson reciprocal

`include "rk_recip_seed.vh"

module rk_recip (
    input  wire        clk,
    input  wire [13:0] in_value,
    output reg  [13:0] out_value
);

  localparam OP_W = 14;
  localparam PROD_W = 28;
  localparam [PROD_W:0] ONE_HALF = (29'd1 << 27) + 29'd32;
  localparam [OP_W-1:0] OUT_MAX = 14'h3FFF;

  wire        [   OP_W-1:0] operand;
  reg         [   OP_W-1:0] seed_entry;

  reg         [   OP_W-1:0] seed_reg;
  reg         [   OP_W-1:0] modified_reg;
  reg         [   OP_W-1:0] x1_reg;
  reg         [PROD_W-1:12] seed_prod_reg;
  reg         [   OP_W-1:0] x2_reg;
  reg         [   OP_W-1:0] y0_reg;
  reg         [   OP_W-1:0] x3_reg;
  reg         [ PROD_W-1:0] check_prod_reg;
  reg         [   OP_W-1:0] y0_4_reg;
  reg signed  [   OP_W-1:0] residual_reg;
  reg         [   OP_W-1:0] y0_5_reg;
  reg signed  [  PROD_W:20] step_prod_reg;
  reg         [   OP_W-1:0] y0_6_reg;

  // Bits below the rounding point are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [ PROD_W-1:0] seed_full;
  wire        [   PROD_W:0] step_full;
  wire        [ PROD_W+1:0] residual_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [PROD_W-13:0] seed_round;
  wire        [   OP_W-1:0] y0_next;
  wire        [   OP_W-1:0] residual_next;
  wire signed [   OP_W+1:0] y1_sum;
  wire        [   OP_W-1:0] y1_next;

  assign operand = in_value;

  // Look up the seed
  always @(*) begin
    case (operand[12:10])
      3'd0: seed_entry = `RK_RECIP_SEED_0;
      3'd1: seed_entry = `RK_RECIP_SEED_1;
      3'd2: seed_entry = `RK_RECIP_SEED_2;
      3'd3: seed_entry = `RK_RECIP_SEED_3;
      3'd4: seed_entry = `RK_RECIP_SEED_4;
      3'd5: seed_entry = `RK_RECIP_SEED_5;
      3'd6: seed_entry = `RK_RECIP_SEED_6;
      default: seed_entry = `RK_RECIP_SEED_7;
    endcase
  end

  // Register seed and modified operand (stage 1)
  always @(posedge clk) begin
    seed_reg     <= seed_entry;
    modified_reg <= {operand[13:10], ~operand[9:0]};
    x1_reg       <= operand;
  end

  // Multiply for the seed (stage 2)
  assign seed_full = seed_reg * modified_reg;

  always @(posedge clk) begin
    seed_prod_reg <= seed_full[PROD_W-1:12];
    x2_reg        <= x1_reg;
  end

  // Round the seed to 14 fraction bits (stage 3)
  assign seed_round = seed_prod_reg[PROD_W-1:13] + {{(PROD_W - 14) {1'b0}}, seed_prod_reg[12]};
  assign y0_next = (|seed_round[PROD_W-13:OP_W]) ? OUT_MAX : seed_round[OP_W-1:0];

  always @(posedge clk) begin
    y0_reg <= y0_next;
    x3_reg <= x2_reg;
  end

  // Multiply x by the seed (stage 4)
  always @(posedge clk) begin
    check_prod_reg <= x3_reg * y0_reg;
    y0_4_reg       <= y0_reg;
  end

  // Form 1 - x y0 with 21 fraction bits, rounding constant folded in (stage 5)
  assign residual_full = {1'b0, ONE_HALF} - {2'b00, check_prod_reg};

  rk_rsat #(
      .IN_W (PROD_W + 2 - 6),
      .OUT_W(OP_W),
      .SHIFT(0)
  ) u_residual (
      .in_value (residual_full[PROD_W+1:6]),
      .out_value(residual_next),
      .overflow ()
  );

  always @(posedge clk) begin
    residual_reg <= residual_next;
    y0_5_reg     <= y0_4_reg;
  end

  // Multiply for the correction (stage 6)
  assign step_full = $signed({1'b0, y0_5_reg}) * residual_reg;

  always @(posedge clk) begin
    step_prod_reg <= step_full[PROD_W:20];
    y0_6_reg      <= y0_5_reg;
  end

  // Add the rounded correction and clamp (stage 7)
  assign y1_sum = $signed(
      {2'b00, y0_6_reg}
  ) + $signed(
      {{(OP_W + 2 - (PROD_W - 20)) {step_prod_reg[PROD_W]}}, step_prod_reg[PROD_W:21]}
  ) + $signed(
      {{(OP_W + 1) {1'b0}}, step_prod_reg[20]}
  );
  assign y1_next = y1_sum[OP_W+1] ? {OP_W{1'b0}} : (y1_sum[OP_W] ? OUT_MAX : y1_sum[OP_W-1:0]);

  always @(posedge clk) begin
    out_value <= y1_next;
  end

endmodule
