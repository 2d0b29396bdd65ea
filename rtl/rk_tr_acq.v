// Acquisition preset

module rk_tr_acq #(
    parameter GN_W    = 14,
    parameter Z_W     = 18,
    parameter DELTA_W = 15,
    parameter LAG     = 4
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      restart_req,
    input  wire                      acq_step,
    input  wire                      accumulate,
    input  wire                      acc_clear,
    input  wire signed [   GN_W-1:0] gn_re,
    input  wire signed [   GN_W-1:0] gn_im,
    input  wire signed [    Z_W-1:0] integ_held,
    output reg signed  [DELTA_W-1:0] preset
);

  localparam D_W = 2 * GN_W;
  localparam A_W = 44;
  localparam CX_W = 16;
  localparam signed [DELTA_W-1:0] DELTA_MAX = 15'sd8389;
  localparam signed [Z_W-1:0] Z_MAX = 18'sd8389;

  integer skip_stage;
  integer history_stage;

  // ---------------------------------------------------------------------
  // Phase step products and their sum

  reg signed [GN_W-1:0] history_re_reg[0:LAG-1];
  reg signed [GN_W-1:0] history_im_reg[0:LAG-1];
  reg signed [D_W-1:0] d_rr_reg;
  reg signed [D_W-1:0] d_ii_reg;
  reg signed [D_W-1:0] d_ir_reg;
  reg signed [D_W-1:0] d_ri_reg;
  reg signed [A_W-1:0] acc_re_reg;
  reg signed [A_W-1:0] acc_im_reg;

  wire signed [GN_W-1:0] lag_re = history_re_reg[LAG-1];
  wire signed [GN_W-1:0] lag_im = history_im_reg[LAG-1];

  // Multiply by the sum of four blocks earlier. Outside the window the
  // products are held at zero, so the accumulator needs no hold select behind
  // its carry chain.
  wire product_enable = rst_n && !restart_req && accumulate;

  always @(posedge clk) begin
    if (product_enable) begin
      d_rr_reg <= gn_re * lag_re;
      d_ii_reg <= gn_im * lag_im;
      d_ir_reg <= gn_im * lag_re;
      d_ri_reg <= gn_re * lag_im;
    end else begin
      d_rr_reg <= {D_W{1'b0}};
      d_ii_reg <= {D_W{1'b0}};
      d_ir_reg <= {D_W{1'b0}};
      d_ri_reg <= {D_W{1'b0}};
    end
  end

  // Shift the history
  always @(posedge clk) begin
    if (acq_step) begin
      history_re_reg[0] <= gn_re;
      history_im_reg[0] <= gn_im;
      for (history_stage = 1; history_stage < LAG; history_stage = history_stage + 1) begin
        history_re_reg[history_stage] <= history_re_reg[history_stage-1];
        history_im_reg[history_stage] <= history_im_reg[history_stage-1];
      end
    end
  end

  wire signed [A_W-1:0] d_rr_ext = {{(A_W - D_W) {d_rr_reg[D_W-1]}}, d_rr_reg};
  wire signed [A_W-1:0] d_ii_ext = {{(A_W - D_W) {d_ii_reg[D_W-1]}}, d_ii_reg};
  wire signed [A_W-1:0] d_ir_ext = {{(A_W - D_W) {d_ir_reg[D_W-1]}}, d_ir_reg};
  wire signed [A_W-1:0] d_ri_ext = {{(A_W - D_W) {d_ri_reg[D_W-1]}}, d_ri_reg};

  // Add three rows with one 3:2 step and two half-width carry chains, the
  // upper half computed for both carries and picked by the lower. abc mapped
  // the plain 44-bit sum as one ripple chain, which missed 1.870 ns by 158 ps
  // in the full-width build.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [A_W-1:0] add_split;
    input [A_W-1:0] a;
    input [A_W-1:0] b;
    input [A_W-1:0] c;
    input one;
    reg [A_W-1:0] majority;
    reg [A_W-1:0] sum_row;
    reg [A_W-1:0] carry_row;
    reg [A_W/2:0] low;
    reg [A_W-A_W/2-1:0] high;
    reg [A_W-A_W/2-1:0] high_carried;
    begin
      majority = (a & b) | (a & c) | (b & c);
      sum_row = a ^ b ^ c;
      carry_row = {majority[A_W-2:0], one};
      low = {1'b0, sum_row[A_W/2-1:0]} + {1'b0, carry_row[A_W/2-1:0]};
      high = sum_row[A_W-1:A_W/2] + carry_row[A_W-1:A_W/2];
      high_carried = sum_row[A_W-1:A_W/2] + carry_row[A_W-1:A_W/2] + 1'b1;
      add_split = {low[A_W/2] ? high_carried : high, low[A_W/2-1:0]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Accumulate the products of an acquisition window
  always @(posedge clk) begin
    if (acc_clear) begin
      acc_re_reg <= {A_W{1'b0}};
      acc_im_reg <= {A_W{1'b0}};
    end else begin
      acc_re_reg <= add_split(acc_re_reg, d_rr_ext, d_ii_ext, 1'b0);
      acc_im_reg <= add_split(acc_im_reg, d_ir_ext, ~d_ri_ext, 1'b1);
    end
  end

  // Normalize the sum
  wire [GN_W-1:0] an_re;
  wire [GN_W-1:0] an_im;
  reg signed [CX_W-1:0] cordic_x_reg[0:5];
  reg signed [CX_W-1:0] cordic_y_reg[0:5];
  reg signed [Z_W-1:0] cordic_z_reg[0:5];
  reg cordic_skip_reg[0:5];

  rk_tr_norm #(
      .IN_W (A_W),
      .OUT_W(GN_W)
  ) u_norm_a (
      .in_re (acc_re_reg),
      .in_im (acc_im_reg),
      .out_re(an_re),
      .out_im(an_im)
  );

  // Start the angle from the held integrator, because after a hold outside
  // Track the window measures only the remaining step
  always @(posedge clk) begin
    cordic_x_reg[0]    <= {{(CX_W - GN_W) {an_re[GN_W-1]}}, an_re};
    cordic_y_reg[0]    <= {{(CX_W - GN_W) {an_im[GN_W-1]}}, an_im};
    cordic_z_reg[0]    <= integ_held;
    cordic_skip_reg[0] <= an_re[GN_W-1] || (an_re == {GN_W{1'b0}});
  end

  // ---------------------------------------------------------------------
  // CORDIC vectoring, two iterations per stage

  function automatic signed [Z_W-1:0] atan_step;
    input integer iteration;
    begin
      case (iteration)
        0: atan_step = 18'sd4369;
        1: atan_step = 18'sd2579;
        2: atan_step = 18'sd1363;
        3: atan_step = 18'sd692;
        4: atan_step = 18'sd347;
        5: atan_step = 18'sd174;
        6: atan_step = 18'sd87;
        7: atan_step = 18'sd43;
        8: atan_step = 18'sd22;
        default: atan_step = 18'sd11;
      endcase
    end
  endfunction

  genvar cordic_stage;

  generate
    for (cordic_stage = 0; cordic_stage < 5; cordic_stage = cordic_stage + 1) begin : g_cordic
      localparam I0 = 2 * cordic_stage;
      localparam I1 = 2 * cordic_stage + 1;

      wire signed [CX_W-1:0] x0 = cordic_x_reg[cordic_stage];
      wire signed [CX_W-1:0] y0 = cordic_y_reg[cordic_stage];
      wire signed [ Z_W-1:0] z0 = cordic_z_reg[cordic_stage];
      wire signed [CX_W-1:0] x1 = y0[CX_W-1] ? x0 - (y0 >>> I0) : x0 + (y0 >>> I0);
      wire signed [CX_W-1:0] y1 = y0[CX_W-1] ? y0 + (x0 >>> I0) : y0 - (x0 >>> I0);
      wire signed [CX_W-1:0] x2 = y1[CX_W-1] ? x1 - (y1 >>> I1) : x1 + (y1 >>> I1);
      wire signed [CX_W-1:0] y2 = y1[CX_W-1] ? y1 + (x1 >>> I1) : y1 - (x1 >>> I1);

      // Add both angle pairs beside the y1 add and pick one by the sign of y1, so
      // that the z add does not wait for that sign (full-width timing)
      wire signed [ Z_W-1:0] turn_minus = y0[CX_W-1] ? -atan_step(I0) - atan_step(I1) :
          atan_step(I0) - atan_step(I1);
      wire signed [ Z_W-1:0] turn_plus = y0[CX_W-1] ? -atan_step(I0) + atan_step(I1) :
          atan_step(I0) + atan_step(I1);
      wire signed [ Z_W-1:0] z_minus = z0 + turn_minus;
      wire signed [ Z_W-1:0] z_plus = z0 + turn_plus;
      wire signed [ Z_W-1:0] z2 = y1[CX_W-1] ? z_minus : z_plus;

      always @(posedge clk) begin
        cordic_x_reg[cordic_stage+1]    <= x2;
        cordic_y_reg[cordic_stage+1]    <= y2;
        cordic_z_reg[cordic_stage+1]    <= z2;
        cordic_skip_reg[cordic_stage+1] <= cordic_skip_reg[cordic_stage];
      end
    end
  endgenerate

  // Limit the preset
  wire signed [CX_W-1:0] skip_y = cordic_y_reg[0];
  reg skip_negative_reg[1:5];

  always @(posedge clk) begin
    skip_negative_reg[1] <= skip_y[CX_W-1];
    for (skip_stage = 2; skip_stage <= 5; skip_stage = skip_stage + 1) begin
      skip_negative_reg[skip_stage] <= skip_negative_reg[skip_stage-1];
    end
  end

  wire signed [Z_W-1:0] z_final = cordic_z_reg[5];

  always @* begin
    if (cordic_skip_reg[5]) begin
      preset = skip_negative_reg[5] ? -DELTA_MAX : DELTA_MAX;
    end else if (z_final > Z_MAX) begin
      preset = DELTA_MAX;
    end else if (z_final < -Z_MAX) begin
      preset = -DELTA_MAX;
    end else begin
      preset = z_final[DELTA_W-1:0];
    end
  end

endmodule
