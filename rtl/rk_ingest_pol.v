// Polarization correction and loop measurements

module rk_ingest_pol #(
    parameter LANE_SAMPLES = 16
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       in_valid,
    input  wire                       in_first,
    input  wire                       in_last,
    input  wire [LANE_SAMPLES*12-1:0] s_i,
    input  wire [LANE_SAMPLES*12-1:0] s_q,
    input  wire [               12:0] dc_i,
    input  wire [               12:0] dc_q,
    input  wire [               13:0] rho,
    input  wire [               14:0] gain_i,
    input  wire [               14:0] gain_q,
    output wire [LANE_SAMPLES*10-1:0] y_i,
    output wire [LANE_SAMPLES*10-1:0] y_q,
    output wire                       dc_valid,
    output wire [               21:0] dc_sum_i,
    output wire [               21:0] dc_sum_q,
    output wire                       out_valid,
    output wire [               28:0] corr_sum,
    output wire [               28:0] power_sum_i,
    output wire [               28:0] power_sum_q
);

  localparam L = LANE_SAMPLES;
  localparam D_W = 13;
  localparam Y_W = 10;
  localparam GS_W = D_W + 14 + 2;
  localparam GAIN_W = D_W + 15;
  localparam SQ_W = 2 * Y_W;
  localparam DC1_W = D_W + 3;
  localparam DC2_W = D_W + 6;
  localparam DC_W = 22;
  localparam M1_W = SQ_W + 3;
  localparam M2_W = SQ_W + 6;
  localparam M_W = 29;
  localparam N1 = (L + 7) / 8;
  localparam N2 = (N1 + 7) / 8;

  genvar lane;

  wire [ L*D_W-1:0] d_i;
  wire [ L*D_W-1:0] d_q;
  wire [L*SQ_W-1:0] corr_terms;
  wire [L*SQ_W-1:0] power_terms_i;
  wire [L*SQ_W-1:0] power_terms_q;

  generate
    for (lane = 0; lane < L; lane = lane + 1) begin : g_lane
      wire signed [D_W:0] s_i_wide = {{2{s_i[lane*12+11]}}, s_i[lane*12+:12]};
      wire signed [D_W:0] s_q_wide = {{2{s_q[lane*12+11]}}, s_q[lane*12+:12]};
      wire signed [D_W:0] d_i_diff = s_i_wide - {dc_i[D_W-1], dc_i};
      wire signed [D_W:0] d_q_diff = s_q_wide - {dc_q[D_W-1], dc_q};
      wire [D_W-1:0] d_i_sat;
      wire [D_W-1:0] d_q_sat;
      reg signed [D_W-1:0] d_i_reg;
      reg signed [D_W-1:0] d_q_reg;
      reg signed [GS_W-1:0] gs_product_reg;
      reg signed [D_W-1:0] d_i_d1_reg;
      reg signed [D_W-1:0] d_q_d1_reg;
      reg signed [D_W-1:0] q_reg;
      reg signed [D_W-1:0] d_i_d2_reg;
      reg signed [GAIN_W-1:0] gain_i_reg;
      reg signed [GAIN_W-1:0] gain_q_reg;
      reg [Y_W-1:0] y_i_reg;
      reg [Y_W-1:0] y_q_reg;
      reg signed [SQ_W-1:0] corr_reg;
      reg signed [SQ_W-1:0] power_i_reg;
      reg signed [SQ_W-1:0] power_q_reg;

      wire signed [GS_W-1:0] d_i_gs = {{(GS_W - D_W) {d_i_reg[D_W-1]}}, d_i_reg};
      wire signed [GS_W-1:0] rho_gs = {{(GS_W - 14) {rho[13]}}, rho};
      wire signed [GS_W-1:0] q_scaled = {
        {(GS_W - D_W - 12) {d_q_d1_reg[D_W-1]}}, d_q_d1_reg, 12'd0
      };
      wire [D_W-1:0] q_round;
      wire signed [GAIN_W-1:0] d_i_gain = {{(GAIN_W - D_W) {d_i_d2_reg[D_W-1]}}, d_i_d2_reg};
      wire signed [GAIN_W-1:0] q_gain = {{(GAIN_W - D_W) {q_reg[D_W-1]}}, q_reg};
      wire signed [GAIN_W-1:0] gain_i_wide = {{(GAIN_W - 15) {gain_i[14]}}, gain_i};
      wire signed [GAIN_W-1:0] gain_q_wide = {{(GAIN_W - 15) {gain_q[14]}}, gain_q};
      wire [Y_W-1:0] y_i_round;
      wire [Y_W-1:0] y_q_round;
      wire signed [SQ_W-1:0] y_i_wide = {{Y_W{y_i_reg[Y_W-1]}}, y_i_reg};
      wire signed [SQ_W-1:0] y_q_wide = {{Y_W{y_q_reg[Y_W-1]}}, y_q_reg};

      // Remove DC, saturating in case the DC loop runs away
      rk_rsat #(
          .IN_W (D_W + 1),
          .OUT_W(D_W),
          .SHIFT(0)
      ) u_sat_i (
          .in_value (d_i_diff),
          .out_value(d_i_sat),
          .overflow ()
      );

      rk_rsat #(
          .IN_W (D_W + 1),
          .OUT_W(D_W),
          .SHIFT(0)
      ) u_sat_q (
          .in_value (d_q_diff),
          .out_value(d_q_sat),
          .overflow ()
      );

      always @(posedge clk) begin
        d_i_reg <= d_i_sat;
        d_q_reg <= d_q_sat;
      end

      // Multiply I by rho
      always @(posedge clk) begin
        gs_product_reg <= d_i_gs * rho_gs;
        d_i_d1_reg     <= d_i_reg;
        d_q_d1_reg     <= d_q_reg;
      end

      // Subtract from Q, round and saturate
      rk_rsat #(
          .IN_W (GS_W),
          .OUT_W(D_W),
          .SHIFT(12)
      ) u_round_q (
          .in_value (q_scaled - gs_product_reg),
          .out_value(q_round),
          .overflow ()
      );

      always @(posedge clk) begin
        q_reg      <= q_round;
        d_i_d2_reg <= d_i_d1_reg;
      end

      // Apply the gains
      always @(posedge clk) begin
        gain_i_reg <= d_i_gain * gain_i_wide;
        gain_q_reg <= q_gain * gain_q_wide;
      end

      rk_rsat #(
          .IN_W (GAIN_W),
          .OUT_W(Y_W),
          .SHIFT(12)
      ) u_round_i (
          .in_value (gain_i_reg),
          .out_value(y_i_round),
          .overflow ()
      );

      rk_rsat #(
          .IN_W (GAIN_W),
          .OUT_W(Y_W),
          .SHIFT(12)
      ) u_round_gq (
          .in_value (gain_q_reg),
          .out_value(y_q_round),
          .overflow ()
      );

      always @(posedge clk) begin
        y_i_reg <= y_i_round;
        y_q_reg <= y_q_round;
      end

      // Products for the orthogonalization and gain loops
      always @(posedge clk) begin
        corr_reg    <= y_i_wide * y_q_wide;
        power_i_reg <= y_i_wide * y_i_wide;
        power_q_reg <= y_q_wide * y_q_wide;
      end

      assign d_i[lane*D_W+:D_W] = d_i_reg;
      assign d_q[lane*D_W+:D_W] = d_q_reg;
      assign y_i[lane*Y_W+:Y_W] = y_i_reg;
      assign y_q[lane*Y_W+:Y_W] = y_q_reg;
      assign corr_terms[lane*SQ_W+:SQ_W] = corr_reg;
      assign power_terms_i[lane*SQ_W+:SQ_W] = power_i_reg;
      assign power_terms_q[lane*SQ_W+:SQ_W] = power_q_reg;
    end
  endgenerate

  // Group flags from the DC stage on
  reg [8:0] valid_reg;
  reg [8:0] first_reg;
  reg [8:0] last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 9'd0;
    end else begin
      valid_reg <= {valid_reg[7:0], in_valid};
    end
  end

  always @(posedge clk) begin
    first_reg <= {first_reg[7:0], in_first};
    last_reg  <= {last_reg[7:0], in_last};
  end

  // ---------------------------------------------------------------------
  // DC sums over the group

  wire [N1*DC1_W-1:0] dc1_i;
  wire [N1*DC1_W-1:0] dc1_q;
  wire [N2*DC2_W-1:0] dc2_i;
  wire [N2*DC2_W-1:0] dc2_q;
  wire [DC_W-1:0] dc3_i;
  wire [DC_W-1:0] dc3_q;

  rk_tr_sum8 #(
      .N_IN (L),
      .IN_W (D_W),
      .OUT_W(DC1_W)
  ) u_dc1_i (
      .clk     (clk),
      .in_data (d_i),
      .out_data(dc1_i)
  );

  rk_tr_sum8 #(
      .N_IN (L),
      .IN_W (D_W),
      .OUT_W(DC1_W)
  ) u_dc1_q (
      .clk     (clk),
      .in_data (d_q),
      .out_data(dc1_q)
  );

  rk_tr_sum8 #(
      .N_IN (N1),
      .IN_W (DC1_W),
      .OUT_W(DC2_W)
  ) u_dc2_i (
      .clk     (clk),
      .in_data (dc1_i),
      .out_data(dc2_i)
  );

  rk_tr_sum8 #(
      .N_IN (N1),
      .IN_W (DC1_W),
      .OUT_W(DC2_W)
  ) u_dc2_q (
      .clk     (clk),
      .in_data (dc1_q),
      .out_data(dc2_q)
  );

  rk_tr_sum8 #(
      .N_IN (N2),
      .IN_W (DC2_W),
      .OUT_W(DC_W)
  ) u_dc3_i (
      .clk     (clk),
      .in_data (dc2_i),
      .out_data(dc3_i)
  );

  rk_tr_sum8 #(
      .N_IN (N2),
      .IN_W (DC2_W),
      .OUT_W(DC_W)
  ) u_dc3_q (
      .clk     (clk),
      .in_data (dc2_q),
      .out_data(dc3_q)
  );

  reg [DC_W-1:0] dc_acc_i_reg;
  reg [DC_W-1:0] dc_acc_q_reg;
  reg            dc_valid_reg;

  // The beat sums sit three stages after the DC stage
  always @(posedge clk) begin
    if (valid_reg[3]) begin
      dc_acc_i_reg <= (first_reg[3] ? {DC_W{1'b0}} : dc_acc_i_reg) + dc3_i;
      dc_acc_q_reg <= (first_reg[3] ? {DC_W{1'b0}} : dc_acc_q_reg) + dc3_q;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      dc_valid_reg <= 1'b0;
    end else begin
      dc_valid_reg <= valid_reg[3] & last_reg[3];
    end
  end

  assign dc_valid = dc_valid_reg;
  assign dc_sum_i = dc_acc_i_reg;
  assign dc_sum_q = dc_acc_q_reg;

  // ---------------------------------------------------------------------
  // Correlation and power sums over the group

  wire [N1*M1_W-1:0] corr1;
  wire [N1*M1_W-1:0] pow1_i;
  wire [N1*M1_W-1:0] pow1_q;
  wire [N2*M2_W-1:0] corr2;
  wire [N2*M2_W-1:0] pow2_i;
  wire [N2*M2_W-1:0] pow2_q;
  wire [M_W-1:0] corr3;
  wire [M_W-1:0] pow3_i;
  wire [M_W-1:0] pow3_q;

  rk_tr_sum8 #(
      .N_IN (L),
      .IN_W (SQ_W),
      .OUT_W(M1_W)
  ) u_corr1 (
      .clk     (clk),
      .in_data (corr_terms),
      .out_data(corr1)
  );

  rk_tr_sum8 #(
      .N_IN (L),
      .IN_W (SQ_W),
      .OUT_W(M1_W)
  ) u_pow1_i (
      .clk     (clk),
      .in_data (power_terms_i),
      .out_data(pow1_i)
  );

  rk_tr_sum8 #(
      .N_IN (L),
      .IN_W (SQ_W),
      .OUT_W(M1_W)
  ) u_pow1_q (
      .clk     (clk),
      .in_data (power_terms_q),
      .out_data(pow1_q)
  );

  rk_tr_sum8 #(
      .N_IN (N1),
      .IN_W (M1_W),
      .OUT_W(M2_W)
  ) u_corr2 (
      .clk     (clk),
      .in_data (corr1),
      .out_data(corr2)
  );

  rk_tr_sum8 #(
      .N_IN (N1),
      .IN_W (M1_W),
      .OUT_W(M2_W)
  ) u_pow2_i (
      .clk     (clk),
      .in_data (pow1_i),
      .out_data(pow2_i)
  );

  rk_tr_sum8 #(
      .N_IN (N1),
      .IN_W (M1_W),
      .OUT_W(M2_W)
  ) u_pow2_q (
      .clk     (clk),
      .in_data (pow1_q),
      .out_data(pow2_q)
  );

  rk_tr_sum8 #(
      .N_IN (N2),
      .IN_W (M2_W),
      .OUT_W(M_W)
  ) u_corr3 (
      .clk     (clk),
      .in_data (corr2),
      .out_data(corr3)
  );

  rk_tr_sum8 #(
      .N_IN (N2),
      .IN_W (M2_W),
      .OUT_W(M_W)
  ) u_pow3_i (
      .clk     (clk),
      .in_data (pow2_i),
      .out_data(pow3_i)
  );

  rk_tr_sum8 #(
      .N_IN (N2),
      .IN_W (M2_W),
      .OUT_W(M_W)
  ) u_pow3_q (
      .clk     (clk),
      .in_data (pow2_q),
      .out_data(pow3_q)
  );

  reg [M_W-1:0] corr_acc_reg;
  reg [M_W-1:0] pow_acc_i_reg;
  reg [M_W-1:0] pow_acc_q_reg;
  reg           out_valid_reg;

  // The beat sums sit eight stages after the DC stage
  always @(posedge clk) begin
    if (valid_reg[8]) begin
      corr_acc_reg  <= (first_reg[8] ? {M_W{1'b0}} : corr_acc_reg) + corr3;
      pow_acc_i_reg <= (first_reg[8] ? {M_W{1'b0}} : pow_acc_i_reg) + pow3_i;
      pow_acc_q_reg <= (first_reg[8] ? {M_W{1'b0}} : pow_acc_q_reg) + pow3_q;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= valid_reg[8] & last_reg[8];
    end
  end

  assign out_valid   = out_valid_reg;
  assign corr_sum    = corr_acc_reg;
  assign power_sum_i = pow_acc_i_reg;
  assign power_sum_q = pow_acc_q_reg;

endmodule
