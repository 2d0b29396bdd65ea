// Tracker preset frame

`include "rk_defs.vh"
`include "rk_cpr_tab.vh"

module rk_mimo_trk_frame (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    start,
    input  wire                    crossed,
    input  wire [             9:0] angle,
    input  wire [8*`RK_COEF_W-1:0] inverse,
    output reg                     done,
    output reg  [8*`RK_COEF_W-1:0] n_x,
    output reg  [8*`RK_COEF_W-1:0] n_y,
    output reg  [2*`RK_COEF_W-1:0] skew_unit
);

  localparam COEF_W = `RK_COEF_W;
  localparam PRODUCT_W = 2 * COEF_W;
  localparam SUM_W = PRODUCT_W + 1;
  localparam TURNS = 4;
  localparam [14*256-1:0] ROT_COS = `RK_CPR_ROT_C;
  localparam [14*256-1:0] ROT_SIN = `RK_CPR_ROT_S;

  // Entries of the inverse and of its four turned components
  localparam XX = 0;
  localparam XY = 1;
  localparam YX = 2;
  localparam YY = 3;

  // Step the pass once per stage
  reg [3:0] stage_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_reg <= 4'd0;
      done      <= 1'b0;
    end else begin
      stage_reg <= {stage_reg[2:0], start};
      done      <= stage_reg[3];
    end
  end

  // Look up the table entry of the angle
  reg [COEF_W-1:0] table_cos_reg;
  reg [COEF_W-1:0] table_sin_reg;
  reg [1:0] quadrant_reg;
  reg crossed_reg;

  always @(posedge clk) begin
    if (start) begin
      table_cos_reg <= ROT_COS[angle[7:0]*14+:14];
      table_sin_reg <= ROT_SIN[angle[7:0]*14+:14];
      quadrant_reg  <= angle[9:8];
      crossed_reg   <= crossed;
    end
  end

  // Add the quarter turns
  reg signed [COEF_W-1:0] unit_re_reg;
  reg signed [COEF_W-1:0] unit_im_reg;

  always @(posedge clk) begin
    if (stage_reg[0]) begin
      case (quadrant_reg)
        2'd0: begin
          unit_re_reg <= table_cos_reg;
          unit_im_reg <= table_sin_reg;
        end
        2'd1: begin
          unit_re_reg <= -table_sin_reg;
          unit_im_reg <= table_cos_reg;
        end
        2'd2: begin
          unit_re_reg <= -table_cos_reg;
          unit_im_reg <= -table_sin_reg;
        end
        default: begin
          unit_re_reg <= table_sin_reg;
          unit_im_reg <= -table_cos_reg;
        end
      endcase
    end
  end

  // Multiply xx and yx by the unit and xy and yy by its conjugate
  reg [TURNS*4*PRODUCT_W-1:0] product_reg;
  reg [TURNS*2*SUM_W-1:0] sum_reg;
  wire [TURNS*2*COEF_W-1:0] turned;

  genvar turn;

  generate
    for (turn = 0; turn < TURNS; turn = turn + 1) begin : g_turn
      localparam BACK = (turn == XY) || (turn == YY);

      wire signed [COEF_W-1:0] v_re = inverse[(2*turn)*COEF_W+:COEF_W];
      wire signed [COEF_W-1:0] v_im = inverse[(2*turn+1)*COEF_W+:COEF_W];
      wire signed [PRODUCT_W-1:0] re_cos = v_re * unit_re_reg;
      wire signed [PRODUCT_W-1:0] im_sin = v_im * unit_im_reg;
      wire signed [PRODUCT_W-1:0] re_sin = v_re * unit_im_reg;
      wire signed [PRODUCT_W-1:0] im_cos = v_im * unit_re_reg;

      always @(posedge clk) begin
        if (stage_reg[1]) begin
          product_reg[turn*4*PRODUCT_W+:4*PRODUCT_W] <= {re_cos, im_sin, re_sin, im_cos};
        end
      end

      wire signed [PRODUCT_W-1:0] p_re_cos = product_reg[turn*4*PRODUCT_W+3*PRODUCT_W+:PRODUCT_W];
      wire signed [PRODUCT_W-1:0] p_im_sin = product_reg[turn*4*PRODUCT_W+2*PRODUCT_W+:PRODUCT_W];
      wire signed [PRODUCT_W-1:0] p_re_sin = product_reg[turn*4*PRODUCT_W+PRODUCT_W+:PRODUCT_W];
      wire signed [PRODUCT_W-1:0] p_im_cos = product_reg[turn*4*PRODUCT_W+:PRODUCT_W];

      always @(posedge clk) begin
        if (stage_reg[2]) begin
          if (BACK) begin
            sum_reg[turn*2*SUM_W+SUM_W+:SUM_W] <= p_re_cos + p_im_sin;
            sum_reg[turn*2*SUM_W+:SUM_W] <= p_im_cos - p_re_sin;
          end else begin
            sum_reg[turn*2*SUM_W+SUM_W+:SUM_W] <= p_re_cos - p_im_sin;
            sum_reg[turn*2*SUM_W+:SUM_W] <= p_re_sin + p_im_cos;
          end
        end
      end

      rk_rsat #(
          .IN_W (SUM_W),
          .OUT_W(COEF_W),
          .SHIFT(12)
      ) u_round_re (
          .in_value (sum_reg[turn*2*SUM_W+SUM_W+:SUM_W]),
          .out_value(turned[(2*turn)*COEF_W+:COEF_W]),
          .overflow ()
      );

      rk_rsat #(
          .IN_W (SUM_W),
          .OUT_W(COEF_W),
          .SHIFT(12)
      ) u_round_im (
          .in_value (sum_reg[turn*2*SUM_W+:SUM_W]),
          .out_value(turned[(2*turn+1)*COEF_W+:COEF_W]),
          .overflow ()
      );
    end
  endgenerate

  // Place the turned and the plain components in the inverse of each row
  wire [2*COEF_W-1:0] plain_xx = inverse[2*XX*COEF_W+:2*COEF_W];
  wire [2*COEF_W-1:0] plain_xy = inverse[2*XY*COEF_W+:2*COEF_W];
  wire [2*COEF_W-1:0] plain_yx = inverse[2*YX*COEF_W+:2*COEF_W];
  wire [2*COEF_W-1:0] plain_yy = inverse[2*YY*COEF_W+:2*COEF_W];
  wire [2*COEF_W-1:0] turned_xx = turned[2*XX*COEF_W+:2*COEF_W];
  wire [2*COEF_W-1:0] turned_xy = turned[2*XY*COEF_W+:2*COEF_W];
  wire [2*COEF_W-1:0] turned_yx = turned[2*YX*COEF_W+:2*COEF_W];
  wire [2*COEF_W-1:0] turned_yy = turned[2*YY*COEF_W+:2*COEF_W];
  wire [  COEF_W-1:0] unit_back_im = -unit_im_reg;

  always @(posedge clk) begin
    if (stage_reg[3]) begin
      if (crossed_reg) begin
        n_x <= {turned_yx, plain_yy, turned_xx, plain_xy};
        n_y <= {plain_yx, turned_yy, plain_xx, turned_xy};
        skew_unit <= {unit_im_reg, unit_re_reg};
      end else begin
        n_x <= {turned_yy, plain_yx, turned_xy, plain_xx};
        n_y <= {plain_yy, turned_yx, plain_xy, turned_xx};
        skew_unit <= {unit_back_im, unit_re_reg};
      end
    end
  end

endmodule
