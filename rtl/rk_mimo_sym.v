// Tracker symbol slice

`include "rk_defs.vh"

module rk_mimo_sym (
    input  wire                    clk,
    input  wire                    qam16,
    input  wire                    qam16_product,
    input  wire [   `RK_SYM_W-1:0] t_x_re,
    input  wire [   `RK_SYM_W-1:0] t_x_im,
    input  wire [   `RK_SYM_W-1:0] t_y_re,
    input  wire [   `RK_SYM_W-1:0] t_y_im,
    input  wire [4*`RK_COEF_W-1:0] r_re,
    input  wire [4*`RK_COEF_W-1:0] r_im,
    output wire [   `RK_SYM_W-1:0] z_x_re,
    output wire [   `RK_SYM_W-1:0] z_x_im,
    output wire [   `RK_SYM_W-1:0] z_y_re,
    output wire [   `RK_SYM_W-1:0] z_y_im,
    output wire [        2*19-1:0] power,
    output wire [       16*34-1:0] gradient
);

  localparam SYM_W = `RK_SYM_W;
  localparam COEF_W = `RK_COEF_W;
  localparam ERR_W = 14;
  localparam SQ_W = 2 * SYM_W;
  localparam CAND_W = SQ_W + 2;
  localparam ED_W = SYM_W + ERR_W;
  localparam POWER_W = 19;
  localparam GRAD_W = 34;
  localparam GP_W = ERR_W + SYM_W + 1;

  // Radii less the rounding half of the error shift
  localparam [CAND_W-1:0] QPSK_RADIUS = 26'd654368 - 26'd128;
  localparam [CAND_W-1:0] QAM16_RADIUS = 26'd865075 - 26'd128;

  // Rings of the 16QAM lock error, the same way, and the edges between them
  localparam [CAND_W-1:0] INNER_RING = 26'd131072 - 26'd128;
  localparam [CAND_W-1:0] MIDDLE_RING = 26'd655360 - 26'd128;
  localparam [CAND_W-1:0] OUTER_RING = 26'd1179648 - 26'd128;
  localparam [CAND_W-1:0] INNER_EDGE = 26'd393216;
  localparam [CAND_W-1:0] OUTER_EDGE = 26'd917504;

  // Input operands in pipeline order
  reg signed  [SYM_W-1:0] t_reg[0:5] [0:3];
  wire signed [SYM_W-1:0] t_in [0:3];

  assign t_in[0] = t_x_re;
  assign t_in[1] = t_x_im;
  assign t_in[2] = t_y_re;
  assign t_in[3] = t_y_im;

  genvar part;
  genvar stage;
  genvar row;

  // Hold the input for the gradient
  generate
    for (part = 0; part < 4; part = part + 1) begin : g_t
      always @(posedge clk) begin
        t_reg[0][part] <= t_in[part];
      end
      for (stage = 1; stage < 6; stage = stage + 1) begin : g_stage
        always @(posedge clk) begin
          t_reg[stage][part] <= t_reg[stage-1][part];
        end
      end
    end
  endgenerate

  // Apply the matrix, one output row at a time
  wire [SYM_W-1:0] z_out[0:1][0:1];

  generate
    for (row = 0; row < 2; row = row + 1) begin : g_row
      rk_mimo_dot #(
          .DATA_W(SYM_W),
          .COEF_W(COEF_W)
      ) u_dot (
          .clk   (clk),
          .w0_re (r_re[(2*row)*COEF_W+:COEF_W]),
          .w0_im (r_im[(2*row)*COEF_W+:COEF_W]),
          .w1_re (r_re[(2*row+1)*COEF_W+:COEF_W]),
          .w1_im (r_im[(2*row+1)*COEF_W+:COEF_W]),
          .a_re  (t_in[0]),
          .a_im  (t_in[1]),
          .b_re  (t_in[2]),
          .b_im  (t_in[3]),
          .out_re(z_out[row][0]),
          .out_im(z_out[row][1])
      );
    end
  endgenerate

  assign z_x_re = z_out[0][0];
  assign z_x_im = z_out[0][1];
  assign z_y_re = z_out[1][0];
  assign z_y_im = z_out[1][1];

  // Blind error per output row
  wire signed [ERR_W-1:0] error [0:1][0:1];
  wire signed [SYM_W-1:0] z_late[0:1][0:1];

  generate
    for (row = 0; row < 2; row = row + 1) begin : g_err
      wire signed [SYM_W-1:0] z_re = z_out[row][0];
      wire signed [SYM_W-1:0] z_im = z_out[row][1];

      reg signed [SQ_W-1:0] square_re_reg;
      reg signed [SQ_W-1:0] square_im_reg;
      // The bits below the error shift, and below the lock power, are not needed
      /* verilator lint_off UNUSEDSIGNAL */
      reg signed [CAND_W-1:0] distance_reg;
      reg signed [ERR_W-1:0] lock_d_reg;
      /* verilator lint_on UNUSEDSIGNAL */
      reg signed [CAND_W-1:0] ring_distance_reg[0:2];
      reg use_ring_reg;
      reg below_inner_reg;
      reg below_outer_reg;
      reg signed [ERR_W-1:0] d_reg;
      reg signed [SYM_W-1:0] z_re_delay_reg[0:2];
      reg signed [SYM_W-1:0] z_im_delay_reg[0:2];
      reg signed [ED_W-1:0] ed_re_reg;
      reg signed [ED_W-1:0] ed_im_reg;
      reg signed [ERR_W-1:0] e_re_reg;
      reg signed [ERR_W-1:0] e_im_reg;
      reg [POWER_W-1:0] power_reg;

      wire [CAND_W-1:0] square_sum[0:5];
      wire [CAND_W-1:0] square_carry[0:5];
      wire [CAND_W-1:0] reference[0:5];
      // Shifted-out bits and the sign of the square are not needed
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CAND_W-1:0] distance = square_sum[0] + square_carry[0];
      wire signed [CAND_W-9:0] distance_shifted = distance[CAND_W-1:8];
      wire signed [CAND_W-1:0] lock_distance;
      wire signed [CAND_W-9:0] lock_shifted = lock_distance[CAND_W-1:8];
      wire [ERR_W-1:0] d_sat;
      wire [ERR_W-1:0] lock_d_sat;
      wire signed [ED_W-1:0] ed_re_round = ed_re_reg + 512;
      wire signed [ED_W-1:0] ed_im_round = ed_im_reg + 512;
      wire [ERR_W-1:0] e_re_sat;
      wire [ERR_W-1:0] e_im_sat;
      wire signed [9:0] d_coarse = lock_d_reg[ERR_W-1:4];
      wire signed [2*10-1:0] d_coarse_square = d_coarse * d_coarse;
      /* verilator lint_on UNUSEDSIGNAL */

      // Squares of the output
      always @(posedge clk) begin
        square_re_reg <= z_re * z_re;
        square_im_reg <= z_im * z_im;
      end

      // Power less the radius of the mode, less each ring, and the ring edges
      assign reference[0] = qam16 ? QAM16_RADIUS : QPSK_RADIUS;
      assign reference[1] = INNER_RING;
      assign reference[2] = MIDDLE_RING;
      assign reference[3] = OUTER_RING;
      assign reference[4] = INNER_EDGE;
      assign reference[5] = OUTER_EDGE;

      genvar candidate;
      for (candidate = 0; candidate < 6; candidate = candidate + 1) begin : g_candidate
        rk_mimo_csa #(
            .COUNT      (3),
            .WIDTH      (CAND_W),
            .SPLIT_LEVEL(0)
        ) u_csa (
            .clk(clk),
            .in_terms({
              ~reference[candidate] + 1'b1,
              {{(CAND_W - SQ_W) {1'b0}}, square_im_reg},
              {{(CAND_W - SQ_W) {1'b0}}, square_re_reg}
            }),
            .out_sum(square_sum[candidate]),
            .out_carry(square_carry[candidate])
        );
      end

      wire [CAND_W-1:0] inner_difference = square_sum[4] + square_carry[4];
      wire [CAND_W-1:0] outer_difference = square_sum[5] + square_carry[5];

      always @(posedge clk) begin
        distance_reg <= distance;
        ring_distance_reg[0] <= square_sum[1] + square_carry[1];
        ring_distance_reg[1] <= square_sum[2] + square_carry[2];
        ring_distance_reg[2] <= square_sum[3] + square_carry[3];
        use_ring_reg <= qam16;
        below_inner_reg <= inner_difference[CAND_W-1];
        below_outer_reg <= outer_difference[CAND_W-1];
      end

      // Lock error, the distance to the nearest ring in 16QAM
      assign lock_distance = !use_ring_reg ? distance_reg :
          below_inner_reg ? ring_distance_reg[0] :
          below_outer_reg ? ring_distance_reg[1] : ring_distance_reg[2];

      rk_rsat #(
          .IN_W (CAND_W - 8),
          .OUT_W(ERR_W),
          .SHIFT(0)
      ) u_lock_sat (
          .in_value (lock_shifted),
          .out_value(lock_d_sat),
          .overflow ()
      );

      // Radius error
      rk_rsat #(
          .IN_W (CAND_W - 8),
          .OUT_W(ERR_W),
          .SHIFT(0)
      ) u_d_sat (
          .in_value (distance_shifted),
          .out_value(d_sat),
          .overflow ()
      );

      always @(posedge clk) begin
        d_reg <= d_sat;
        lock_d_reg <= lock_d_sat;
        z_re_delay_reg[0] <= z_re;
        z_im_delay_reg[0] <= z_im;
        z_re_delay_reg[1] <= z_re_delay_reg[0];
        z_im_delay_reg[1] <= z_im_delay_reg[0];
        z_re_delay_reg[2] <= z_re_delay_reg[1];
        z_im_delay_reg[2] <= z_im_delay_reg[1];
      end

      // Error vector and power
      always @(posedge clk) begin
        ed_re_reg <= z_re_delay_reg[1] * d_reg;
        ed_im_reg <= z_im_delay_reg[1] * d_reg;
        power_reg <= d_coarse_square[POWER_W-1:0];
      end

      rk_rsat #(
          .IN_W (ED_W - 10),
          .OUT_W(ERR_W),
          .SHIFT(0)
      ) u_e_re_sat (
          .in_value (ed_re_round[ED_W-1:10]),
          .out_value(e_re_sat),
          .overflow ()
      );

      rk_rsat #(
          .IN_W (ED_W - 10),
          .OUT_W(ERR_W),
          .SHIFT(0)
      ) u_e_im_sat (
          .in_value (ed_im_round[ED_W-1:10]),
          .out_value(e_im_sat),
          .overflow ()
      );

      always @(posedge clk) begin
        e_re_reg <= e_re_sat;
        e_im_reg <= e_im_sat;
      end

      assign error[row][0] = e_re_reg;
      assign error[row][1] = e_im_reg;
      assign z_late[row][0] = z_re_delay_reg[2];
      assign z_late[row][1] = z_im_delay_reg[2];
      assign power[row*POWER_W+:POWER_W] = power_reg;
    end
  endgenerate

  // Gradient operand of each column, the tracker input for QPSK and the output for 16QAM
  reg signed [SYM_W-1:0] operand_re_reg[0:1];
  reg signed [SYM_W-1:0] operand_im_reg[0:1];
  reg signed [SYM_W:0] operand_im_negated_reg[0:1];

  generate
    for (row = 0; row < 2; row = row + 1) begin : g_operand
      wire signed [SYM_W-1:0] operand_re = qam16_product ? z_late[row][0] : t_reg[5][2*row];
      wire signed [SYM_W-1:0] operand_im = qam16_product ? z_late[row][1] : t_reg[5][2*row+1];

      // Negate here so the multiplier stage holds only the product
      always @(posedge clk) begin
        operand_re_reg[row] <= operand_re;
        operand_im_reg[row] <= operand_im;
        operand_im_negated_reg[row] <= -{operand_im[SYM_W-1], operand_im};
      end
    end
  endgenerate

  // Gradient products, entry order xx xy yx yy
  generate
    for (row = 0; row < 2; row = row + 1) begin : g_grad_row
      genvar column;
      for (column = 0; column < 2; column = column + 1) begin : g_grad_column
        localparam ENTRY = 2 * row + column;

        wire signed [SYM_W-1:0] t_re = operand_re_reg[column];
        wire signed [SYM_W-1:0] t_im = operand_im_reg[column];
        wire signed [SYM_W:0] t_im_negated = operand_im_negated_reg[column];

        reg signed [GP_W-1:0] product_reg[0:3];

        always @(posedge clk) begin
          product_reg[0] <= error[row][0] * t_re;
          product_reg[1] <= error[row][1] * t_im;
          product_reg[2] <= error[row][1] * t_re;
          product_reg[3] <= error[row][0] * t_im_negated;
        end

        genvar index;
        for (index = 0; index < 4; index = index + 1) begin : g_out
          assign gradient[(ENTRY*4+index)*GRAD_W+:GRAD_W] = {
            {(GRAD_W - GP_W) {product_reg[index][GP_W-1]}}, product_reg[index]
          };
        end
      end
    end
  endgenerate

endmodule
