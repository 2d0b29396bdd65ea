// Per-bin 2x2 butterfly

`include "rk_defs.vh"

module rk_mimo_bfly #(
    parameter COUNT = 64
) (
    input  wire                          clk,
    input  wire [  COUNT*`RK_SPEC_W-1:0] x_re,
    input  wire [  COUNT*`RK_SPEC_W-1:0] x_im,
    input  wire [  COUNT*`RK_SPEC_W-1:0] y_re,
    input  wire [  COUNT*`RK_SPEC_W-1:0] y_im,
    input  wire [COUNT*4*`RK_COEF_W-1:0] w_re,
    input  wire [COUNT*4*`RK_COEF_W-1:0] w_im,
    output wire [  COUNT*`RK_SPEC_W-1:0] u_x_re,
    output wire [  COUNT*`RK_SPEC_W-1:0] u_x_im,
    output wire [  COUNT*`RK_SPEC_W-1:0] u_y_re,
    output wire [  COUNT*`RK_SPEC_W-1:0] u_y_im
);

  localparam SPEC_W = `RK_SPEC_W;
  localparam COEF_W = `RK_COEF_W;

  genvar bin;
  genvar row;

  generate
    for (bin = 0; bin < COUNT; bin = bin + 1) begin : g_bin
      reg signed [SPEC_W-1:0] x_re_reg;
      reg signed [SPEC_W-1:0] x_im_reg;
      reg signed [SPEC_W-1:0] y_re_reg;
      reg signed [SPEC_W-1:0] y_im_reg;

      // Operands
      always @(posedge clk) begin
        x_re_reg <= x_re[bin*SPEC_W+:SPEC_W];
        x_im_reg <= x_im[bin*SPEC_W+:SPEC_W];
        y_re_reg <= y_re[bin*SPEC_W+:SPEC_W];
        y_im_reg <= y_im[bin*SPEC_W+:SPEC_W];
      end

      for (row = 0; row < 2; row = row + 1) begin : g_row
        localparam FROM_X = (bin * 4 + 2 * row) * COEF_W;
        localparam FROM_Y = (bin * 4 + 2 * row + 1) * COEF_W;

        reg signed [COEF_W-1:0] wx_re_reg;
        reg signed [COEF_W-1:0] wx_im_reg;
        reg signed [COEF_W-1:0] wy_re_reg;
        reg signed [COEF_W-1:0] wy_im_reg;
        wire       [SPEC_W-1:0] out_re;
        wire       [SPEC_W-1:0] out_im;

        // Weights of the row
        always @(posedge clk) begin
          wx_re_reg <= w_re[FROM_X+:COEF_W];
          wx_im_reg <= w_im[FROM_X+:COEF_W];
          wy_re_reg <= w_re[FROM_Y+:COEF_W];
          wy_im_reg <= w_im[FROM_Y+:COEF_W];
        end

        // Dot product of the row
        rk_mimo_dot #(
            .DATA_W(SPEC_W),
            .COEF_W(COEF_W)
        ) u_dot (
            .clk   (clk),
            .w0_re (wx_re_reg),
            .w0_im (wx_im_reg),
            .w1_re (wy_re_reg),
            .w1_im (wy_im_reg),
            .a_re  (x_re_reg),
            .a_im  (x_im_reg),
            .b_re  (y_re_reg),
            .b_im  (y_im_reg),
            .out_re(out_re),
            .out_im(out_im)
        );

        if (row == 0) begin : g_x
          assign u_x_re[bin*SPEC_W+:SPEC_W] = out_re;
          assign u_x_im[bin*SPEC_W+:SPEC_W] = out_im;
        end else begin : g_y
          assign u_y_re[bin*SPEC_W+:SPEC_W] = out_re;
          assign u_y_im[bin*SPEC_W+:SPEC_W] = out_im;
        end
      end
    end
  endgenerate

endmodule
