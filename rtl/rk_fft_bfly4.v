// Radix-4 butterfly

module rk_fft_bfly4 #(
    parameter INVERSE = 0,
    parameter OUT_W   = 14
) (
    input  wire               clk,
    input  wire [        1:0] shift,
    input  wire [   4*14-1:0] in_re,
    input  wire [   4*14-1:0] in_im,
    input  wire [        3:0] in_ovf,
    output reg  [4*OUT_W-1:0] out_re,
    output reg  [4*OUT_W-1:0] out_im,
    output reg                out_ovf
);

  localparam WORD_W = 14;
  localparam PAIR_W = 17;
  localparam SUM_W = 18;

  wire signed [PAIR_W-1:0] x_re      [0:3];
  wire signed [PAIR_W-1:0] x_im      [0:3];
  wire signed [PAIR_W-1:0] half;

  reg signed  [PAIR_W-1:0] a_re_reg;
  reg signed  [PAIR_W-1:0] a_im_reg;
  reg signed  [PAIR_W-1:0] b_re_reg;
  reg signed  [PAIR_W-1:0] b_im_reg;
  reg signed  [PAIR_W-1:0] c_re_reg;
  reg signed  [PAIR_W-1:0] c_im_reg;
  reg signed  [PAIR_W-1:0] d_re_reg;
  reg signed  [PAIR_W-1:0] d_im_reg;
  reg         [       1:0] shift_reg;
  reg                      ovf_reg;

  wire signed [ SUM_W-1:0] y_re      [0:3];
  wire signed [ SUM_W-1:0] y_im      [0:3];
  wire        [ OUT_W-1:0] round_re  [0:3];
  wire        [ OUT_W-1:0] round_im  [0:3];
  wire        [       3:0] flag_re;
  wire        [       3:0] flag_im;

  genvar leg;

  generate
    for (leg = 0; leg < 4; leg = leg + 1) begin : g_leg
      assign x_re[leg] = {
        {(PAIR_W - WORD_W) {in_re[leg*WORD_W+WORD_W-1]}}, in_re[leg*WORD_W+:WORD_W]
      };
      assign x_im[leg] = {
        {(PAIR_W - WORD_W) {in_im[leg*WORD_W+WORD_W-1]}}, in_im[leg*WORD_W+:WORD_W]
      };
    end
  endgenerate

  // Put the rounding half into the even pairs so the second level has one add
  assign half = (shift == 2'd0) ? {PAIR_W{1'b0}} : ({{(PAIR_W - 1) {1'b0}}, 1'b1} << (shift - 2'd1));

  // First level sums
  always @(posedge clk) begin
    a_re_reg  <= x_re[0] + x_re[2] + half;
    a_im_reg  <= x_im[0] + x_im[2] + half;
    b_re_reg  <= x_re[0] - x_re[2] + half;
    b_im_reg  <= x_im[0] - x_im[2] + half;
    c_re_reg  <= x_re[1] + x_re[3];
    c_im_reg  <= x_im[1] + x_im[3];
    d_re_reg  <= x_re[1] - x_re[3];
    d_im_reg  <= x_im[1] - x_im[3];
    shift_reg <= shift;
    ovf_reg   <= |in_ovf;
  end

  // Second level sums, y1 = b + u*d and y3 = b - u*d
  assign y_re[0] = a_re_reg + c_re_reg;
  assign y_im[0] = a_im_reg + c_im_reg;
  assign y_re[2] = a_re_reg - c_re_reg;
  assign y_im[2] = a_im_reg - c_im_reg;

  generate
    if (INVERSE != 0) begin : g_inverse
      assign y_re[1] = b_re_reg - d_im_reg;
      assign y_im[1] = b_im_reg + d_re_reg;
      assign y_re[3] = b_re_reg + d_im_reg;
      assign y_im[3] = b_im_reg - d_re_reg;
    end else begin : g_forward
      assign y_re[1] = b_re_reg + d_im_reg;
      assign y_im[1] = b_im_reg - d_re_reg;
      assign y_re[3] = b_re_reg - d_im_reg;
      assign y_im[3] = b_im_reg + d_re_reg;
    end
  endgenerate

  // Shift and saturate
  generate
    for (leg = 0; leg < 4; leg = leg + 1) begin : g_round
      rk_fft_sat #(
          .IN_W (SUM_W),
          .OUT_W(OUT_W)
      ) u_sat_re (
          .in_value (y_re[leg]),
          .shift    (shift_reg),
          .out_value(round_re[leg]),
          .overflow (flag_re[leg])
      );

      rk_fft_sat #(
          .IN_W (SUM_W),
          .OUT_W(OUT_W)
      ) u_sat_im (
          .in_value (y_im[leg]),
          .shift    (shift_reg),
          .out_value(round_im[leg]),
          .overflow (flag_im[leg])
      );

      always @(posedge clk) begin
        out_re[leg*OUT_W+:OUT_W] <= round_re[leg];
        out_im[leg*OUT_W+:OUT_W] <= round_im[leg];
      end
    end
  endgenerate

  always @(posedge clk) begin
    out_ovf <= ovf_reg | (|flag_re) | (|flag_im);
  end

endmodule
