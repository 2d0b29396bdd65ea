// Six-tap cubic Farrow interpolator lane

`include "rk_tr_farrow_tab.vh"

module rk_tr_farrow #(
    parameter IN_W  = 10,
    parameter MU_W  = 10,
    parameter OUT_W = 12
) (
    input  wire              clk,
    input  wire [6*IN_W-1:0] taps,
    input  wire [  MU_W-1:0] mu,
    output wire [ OUT_W-1:0] y
);

  localparam PAIRS = 3;
  localparam ORDERS = 4;
  localparam PAIR_W = IN_W + 1;
  localparam COEF_W = 14;
  localparam CPROD_W = COEF_W + PAIR_W;
  localparam BRANCH_W = CPROD_W + 2;
  localparam PROD_W = COEF_W + MU_W + 1;
  localparam SUM_W = PROD_W + 2;

  // Kernel table, [order][pair]
  function signed [COEF_W-1:0] coef;
    input integer order;
    input integer pair;
    begin
      case (order * PAIRS + pair)
        0: coef = `RK_TR_FARROW_C01;
        1: coef = `RK_TR_FARROW_C02;
        2: coef = `RK_TR_FARROW_C03;
        3: coef = `RK_TR_FARROW_C11;
        4: coef = `RK_TR_FARROW_C12;
        5: coef = `RK_TR_FARROW_C13;
        6: coef = `RK_TR_FARROW_C21;
        7: coef = `RK_TR_FARROW_C22;
        8: coef = `RK_TR_FARROW_C23;
        9: coef = `RK_TR_FARROW_C31;
        10: coef = `RK_TR_FARROW_C32;
        default: coef = `RK_TR_FARROW_C33;
      endcase
    end
  endfunction

  genvar pair;
  genvar order;

  // ---------------------------------------------------------------------
  // Pair sums and differences about the centre p + 1/2

  reg signed [PAIR_W-1:0] sum_reg [0:PAIRS-1];
  reg signed [PAIR_W-1:0] diff_reg[0:PAIRS-1];
  reg signed [    MU_W:0] w_reg;

  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      wire signed [IN_W-1:0] upper = taps[(PAIRS+pair)*IN_W+:IN_W];
      wire signed [IN_W-1:0] lower = taps[(PAIRS-1-pair)*IN_W+:IN_W];

      always @(posedge clk) begin
        sum_reg[pair]  <= {upper[IN_W-1], upper} + {lower[IN_W-1], lower};
        diff_reg[pair] <= {upper[IN_W-1], upper} - {lower[IN_W-1], lower};
      end
    end
  endgenerate

  // Flip the top bit to centre mu, which gives mu - 512 as a signed word
  always @(posedge clk) begin
    w_reg <= {~mu[MU_W-1], ~mu[MU_W-1], mu[MU_W-2:0]};
  end

  // ---------------------------------------------------------------------
  // Branches: constant products, then their sum

  reg signed [COEF_W-1:0] branch_reg[0:ORDERS-1];
  reg signed [    MU_W:0] w_d1_reg;
  reg signed [    MU_W:0] w_d2_reg;

  generate
    for (order = 0; order < ORDERS; order = order + 1) begin : g_branch
      reg signed  [ CPROD_W-1:0] prod_reg    [0:PAIRS-1];
      wire signed [BRANCH_W-1:0] total;
      wire        [  COEF_W-1:0] total_round;

      for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_prod
        localparam signed [COEF_W-1:0] COEF = coef(order, pair);
        localparam signed [CPROD_W-1:0] C = {{(CPROD_W - COEF_W) {COEF[COEF_W-1]}}, COEF};

        wire signed [PAIR_W-1:0] operand;
        wire signed [CPROD_W-1:0] operand_wide = {
          {(CPROD_W - PAIR_W) {operand[PAIR_W-1]}}, operand
        };

        // Even orders take the pair sums and odd orders the differences
        if (order % 2 == 0) begin : g_even
          assign operand = sum_reg[pair];
        end else begin : g_odd
          assign operand = diff_reg[pair];
        end

        always @(posedge clk) begin
          prod_reg[pair] <= C * operand_wide;
        end
      end

      assign total = {{(BRANCH_W - CPROD_W) {prod_reg[0][CPROD_W-1]}}, prod_reg[0]} +
          {{(BRANCH_W - CPROD_W) {prod_reg[1][CPROD_W-1]}}, prod_reg[1]} +
          {{(BRANCH_W - CPROD_W) {prod_reg[2][CPROD_W-1]}}, prod_reg[2]};

      rk_rsat #(
          .IN_W (BRANCH_W),
          .OUT_W(COEF_W),
          .SHIFT(MU_W)
      ) u_round (
          .in_value (total),
          .out_value(total_round),
          .overflow ()
      );

      always @(posedge clk) begin
        branch_reg[order] <= total_round;
      end
    end
  endgenerate

  always @(posedge clk) begin
    w_d1_reg <= w_reg;
    w_d2_reg <= w_d1_reg;
  end

  // ---------------------------------------------------------------------
  // Horner evaluation in w

  reg signed  [PROD_W-1:0] p3_reg;
  reg signed  [COEF_W-1:0] b2_d1_reg;
  reg signed  [COEF_W-1:0] b1_d1_reg;
  reg signed  [COEF_W-1:0] b0_d1_reg;
  reg signed  [    MU_W:0] w_d3_reg;

  reg signed  [COEF_W-1:0] h2_reg;
  reg signed  [COEF_W-1:0] b1_d2_reg;
  reg signed  [COEF_W-1:0] b0_d2_reg;
  reg signed  [    MU_W:0] w_d4_reg;

  reg signed  [PROD_W-1:0] p2_reg;
  reg signed  [COEF_W-1:0] b1_d3_reg;
  reg signed  [COEF_W-1:0] b0_d3_reg;
  reg signed  [    MU_W:0] w_d5_reg;

  reg signed  [COEF_W-1:0] h1_reg;
  reg signed  [COEF_W-1:0] b0_d4_reg;
  reg signed  [    MU_W:0] w_d6_reg;

  reg signed  [PROD_W-1:0] p1_reg;
  reg signed  [COEF_W-1:0] b0_d5_reg;

  reg         [ OUT_W-1:0] y_reg;

  wire signed [ SUM_W-1:0] b2_ext = {{(SUM_W - COEF_W) {b2_d1_reg[COEF_W-1]}}, b2_d1_reg};
  wire signed [ SUM_W-1:0] b1_ext = {{(SUM_W - COEF_W) {b1_d3_reg[COEF_W-1]}}, b1_d3_reg};
  wire signed [ SUM_W-1:0] b0_ext = {{(SUM_W - COEF_W) {b0_d5_reg[COEF_W-1]}}, b0_d5_reg};
  wire signed [ SUM_W-1:0] p3_ext = {{(SUM_W - PROD_W) {p3_reg[PROD_W-1]}}, p3_reg};
  wire signed [ SUM_W-1:0] p2_ext = {{(SUM_W - PROD_W) {p2_reg[PROD_W-1]}}, p2_reg};
  wire signed [ SUM_W-1:0] p1_ext = {{(SUM_W - PROD_W) {p1_reg[PROD_W-1]}}, p1_reg};
  wire signed [ SUM_W-1:0] h2_sum;
  wire signed [ SUM_W-1:0] h1_sum;
  wire signed [ SUM_W-1:0] y_sum;
  wire        [COEF_W-1:0] h2_round;
  wire        [COEF_W-1:0] h1_round;
  wire        [ OUT_W-1:0] y_round;

  // Multiply w by b3
  always @(posedge clk) begin
    p3_reg    <= branch_reg[3] * w_d2_reg;
    b2_d1_reg <= branch_reg[2];
    b1_d1_reg <= branch_reg[1];
    b0_d1_reg <= branch_reg[0];
    w_d3_reg  <= w_d2_reg;
  end

  // Add b2
  assign h2_sum = (b2_ext <<< MU_W) + p3_ext;

  rk_rsat #(
      .IN_W (SUM_W),
      .OUT_W(COEF_W),
      .SHIFT(MU_W)
  ) u_round_h2 (
      .in_value (h2_sum),
      .out_value(h2_round),
      .overflow ()
  );

  always @(posedge clk) begin
    h2_reg    <= h2_round;
    b1_d2_reg <= b1_d1_reg;
    b0_d2_reg <= b0_d1_reg;
    w_d4_reg  <= w_d3_reg;
  end

  // Multiply w by h2
  always @(posedge clk) begin
    p2_reg    <= h2_reg * w_d4_reg;
    b1_d3_reg <= b1_d2_reg;
    b0_d3_reg <= b0_d2_reg;
    w_d5_reg  <= w_d4_reg;
  end

  // Add b1
  assign h1_sum = (b1_ext <<< MU_W) + p2_ext;

  rk_rsat #(
      .IN_W (SUM_W),
      .OUT_W(COEF_W),
      .SHIFT(MU_W)
  ) u_round_h1 (
      .in_value (h1_sum),
      .out_value(h1_round),
      .overflow ()
  );

  always @(posedge clk) begin
    h1_reg    <= h1_round;
    b0_d4_reg <= b0_d3_reg;
    w_d6_reg  <= w_d5_reg;
  end

  // Multiply w by h1
  always @(posedge clk) begin
    p1_reg    <= h1_reg * w_d6_reg;
    b0_d5_reg <= b0_d4_reg;
  end

  // Add b0
  assign y_sum = (b0_ext <<< MU_W) + p1_ext;

  rk_rsat #(
      .IN_W (SUM_W),
      .OUT_W(OUT_W),
      .SHIFT(MU_W)
  ) u_round_y (
      .in_value (y_sum),
      .out_value(y_round),
      .overflow ()
  );

  always @(posedge clk) begin
    y_reg <= y_round;
  end

  assign y = y_reg;

endmodule
