// Cubic Farrow interpolator lane

module rk_tr_farrow #(
    parameter IN_W  = 10,
    parameter MU_W  = 10,
    parameter OUT_W = 12
) (
    input  wire             clk,
    input  wire [ IN_W-1:0] xa,
    input  wire [ IN_W-1:0] xb,
    input  wire [ IN_W-1:0] xc,
    input  wire [ IN_W-1:0] xd,
    input  wire [ MU_W-1:0] mu,
    output wire [OUT_W-1:0] y
);

  localparam COEF_W = 14;
  localparam PROD_W = COEF_W + MU_W + 1;
  localparam SUM_W = PROD_W + 2;

  localparam EXT_W = COEF_W - IN_W;

  wire signed [COEF_W-1:0] a_s = {{EXT_W{xa[IN_W-1]}}, xa};
  wire signed [COEF_W-1:0] b_s = {{EXT_W{xb[IN_W-1]}}, xb};
  wire signed [COEF_W-1:0] c_s = {{EXT_W{xc[IN_W-1]}}, xc};
  wire signed [COEF_W-1:0] d_s = {{EXT_W{xd[IN_W-1]}}, xd};
  wire signed [COEF_W-1:0] bc_diff = b_s - c_s;

  reg signed  [COEF_W-1:0] k3_reg;
  reg signed  [COEF_W-1:0] k2_reg;
  reg signed  [COEF_W-1:0] k1_reg;
  reg         [  IN_W-1:0] xb_reg;
  reg signed  [    MU_W:0] mu_reg;

  reg signed  [PROD_W-1:0] p3_reg;
  reg signed  [COEF_W-1:0] k2_d1_reg;
  reg signed  [COEF_W-1:0] k1_d1_reg;
  reg signed  [  IN_W-1:0] xb_d1_reg;
  reg signed  [    MU_W:0] mu_d1_reg;

  reg signed  [COEF_W-1:0] h2_reg;
  reg signed  [COEF_W-1:0] k1_d2_reg;
  reg signed  [  IN_W-1:0] xb_d2_reg;
  reg signed  [    MU_W:0] mu_d2_reg;

  reg signed  [PROD_W-1:0] p2_reg;
  reg signed  [COEF_W-1:0] k1_d3_reg;
  reg signed  [  IN_W-1:0] xb_d3_reg;
  reg signed  [    MU_W:0] mu_d3_reg;

  reg signed  [COEF_W-1:0] h1_reg;
  reg signed  [  IN_W-1:0] xb_d4_reg;
  reg signed  [    MU_W:0] mu_d4_reg;

  reg signed  [PROD_W-1:0] p1_reg;
  reg signed  [  IN_W-1:0] xb_d5_reg;

  reg         [ OUT_W-1:0] y_reg;

  wire signed [ SUM_W-1:0] k2_ext = {{(SUM_W - COEF_W) {k2_d1_reg[COEF_W-1]}}, k2_d1_reg};
  wire signed [ SUM_W-1:0] k1_ext = {{(SUM_W - COEF_W) {k1_d3_reg[COEF_W-1]}}, k1_d3_reg};
  wire signed [ SUM_W-1:0] xb_ext = {{(SUM_W - IN_W) {xb_d5_reg[IN_W-1]}}, xb_d5_reg};
  wire signed [ SUM_W-1:0] p3_ext = {{(SUM_W - PROD_W) {p3_reg[PROD_W-1]}}, p3_reg};
  wire signed [ SUM_W-1:0] p2_ext = {{(SUM_W - PROD_W) {p2_reg[PROD_W-1]}}, p2_reg};
  wire signed [ SUM_W-1:0] p1_ext = {{(SUM_W - PROD_W) {p1_reg[PROD_W-1]}}, p1_reg};
  wire signed [PROD_W-1:0] k3_wide = {{(PROD_W - COEF_W) {k3_reg[COEF_W-1]}}, k3_reg};
  wire signed [PROD_W-1:0] h2_wide = {{(PROD_W - COEF_W) {h2_reg[COEF_W-1]}}, h2_reg};
  wire signed [PROD_W-1:0] h1_wide = {{(PROD_W - COEF_W) {h1_reg[COEF_W-1]}}, h1_reg};
  wire signed [PROD_W-1:0] mu_wide = {{(PROD_W - MU_W - 1) {1'b0}}, mu_reg};
  wire signed [PROD_W-1:0] mu_d2_wide = {{(PROD_W - MU_W - 1) {1'b0}}, mu_d2_reg};
  wire signed [PROD_W-1:0] mu_d4_wide = {{(PROD_W - MU_W - 1) {1'b0}}, mu_d4_reg};
  wire signed [ SUM_W-1:0] h2_sum;
  wire signed [ SUM_W-1:0] h1_sum;
  wire signed [ SUM_W-1:0] y_sum;
  wire        [COEF_W-1:0] h2_round;
  wire        [COEF_W-1:0] h1_round;
  wire        [ OUT_W-1:0] y_round;

  // Coefficients
  always @(posedge clk) begin
    k3_reg <= (d_s - a_s) + (bc_diff <<< 1) + bc_diff;
    k2_reg <= (a_s <<< 1) - (b_s <<< 2) - b_s + (c_s <<< 2) - d_s;
    k1_reg <= c_s - a_s;
    xb_reg <= xb;
    mu_reg <= {1'b0, mu};
  end

  // Multiply mu by k3
  always @(posedge clk) begin
    p3_reg    <= k3_wide * mu_wide;
    k2_d1_reg <= k2_reg;
    k1_d1_reg <= k1_reg;
    xb_d1_reg <= xb_reg;
    mu_d1_reg <= mu_reg;
  end

  // Add k2
  assign h2_sum = (k2_ext <<< MU_W) + p3_ext;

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
    k1_d2_reg <= k1_d1_reg;
    xb_d2_reg <= xb_d1_reg;
    mu_d2_reg <= mu_d1_reg;
  end

  // Multiply mu by h2
  always @(posedge clk) begin
    p2_reg    <= h2_wide * mu_d2_wide;
    k1_d3_reg <= k1_d2_reg;
    xb_d3_reg <= xb_d2_reg;
    mu_d3_reg <= mu_d2_reg;
  end

  // Add k1
  assign h1_sum = (k1_ext <<< MU_W) + p2_ext;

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
    xb_d4_reg <= xb_d3_reg;
    mu_d4_reg <= mu_d3_reg;
  end

  // Multiply mu by h1
  always @(posedge clk) begin
    p1_reg    <= h1_wide * mu_d4_wide;
    xb_d5_reg <= xb_d4_reg;
  end

  // Add the centre sample, scaled by four
  assign y_sum = (xb_ext <<< (MU_W + 1)) + p1_ext;

  rk_rsat #(
      .IN_W (SUM_W),
      .OUT_W(OUT_W),
      .SHIFT(MU_W - 1)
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
