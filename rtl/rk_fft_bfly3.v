// Radix-3 inverse butterfly

module rk_fft_bfly3 #(
    parameter OUT_W = 14
) (
    input  wire               clk,
    input  wire [        1:0] shift,
    input  wire [   3*14-1:0] in_re,
    input  wire [   3*14-1:0] in_im,
    input  wire [        2:0] in_ovf,
    output reg  [3*OUT_W-1:0] out_re,
    output reg  [3*OUT_W-1:0] out_im,
    output reg                out_ovf
);

  localparam WORD_W = 14;
  localparam PAIR_W = 15;
  localparam C3_W = 13;
  localparam PROD_W = PAIR_W + C3_W;
  localparam WIDE_W = 30;
  localparam NARROW_W = 18;
  localparam FRAC = 12;
  localparam [NARROW_W-1:0] HALF_NARROW = 1;
  localparam [WIDE_W-1:0] HALF_WIDE = 1 << (FRAC - 1);

  // sqrt(3)/2 with 12 fraction bits
  localparam signed [C3_W-1:0] C3 = 13'sd3547;

  wire signed [  WORD_W-1:0] x_re        [0:2];
  wire signed [  WORD_W-1:0] x_im        [0:2];

  reg signed  [  WORD_W-1:0] x0_re_reg;
  reg signed  [  WORD_W-1:0] x0_im_reg;
  reg signed  [  PAIR_W-1:0] p_re_reg;
  reg signed  [  PAIR_W-1:0] p_im_reg;
  reg signed  [  PAIR_W-1:0] d_re_reg;
  reg signed  [  PAIR_W-1:0] d_im_reg;
  reg         [         1:0] shift_reg;
  reg                        ovf_reg;

  wire signed [NARROW_W-1:0] half_narrow;
  wire signed [  WIDE_W-1:0] x0_re_wide;
  wire signed [  WIDE_W-1:0] x0_im_wide;
  wire signed [  WIDE_W-1:0] p_re_wide;
  wire signed [  WIDE_W-1:0] p_im_wide;
  wire signed [  WIDE_W-1:0] cd_re_wide;
  wire signed [  WIDE_W-1:0] cd_im_wide;
  wire signed [  WIDE_W-1:0] half_wide;
  reg signed  [  PROD_W-1:0] cd_re_reg;
  reg signed  [  PROD_W-1:0] cd_im_reg;
  reg signed  [  WIDE_W-1:0] base_re_reg;
  reg signed  [  WIDE_W-1:0] base_im_reg;
  reg signed  [NARROW_W-1:0] y0_re_reg;
  reg signed  [NARROW_W-1:0] y0_im_reg;
  reg         [         1:0] shift2_reg;
  reg                        ovf2_reg;

  wire signed [  WIDE_W-1:0] y1_re;
  wire signed [  WIDE_W-1:0] y1_im;
  wire signed [  WIDE_W-1:0] y2_re;
  wire signed [  WIDE_W-1:0] y2_im;
  wire        [  WIDE_W-1:0] y1_re_low;
  wire        [  WIDE_W-1:0] y1_im_low;
  wire        [  WIDE_W-1:0] y2_re_low;
  wire        [  WIDE_W-1:0] y2_im_low;
  wire        [   OUT_W-1:0] round_re    [0:2];
  wire        [   OUT_W-1:0] round_im    [0:2];
  wire        [         2:0] flag_re;
  wire        [         2:0] flag_im;

  genvar leg;

  generate
    for (leg = 0; leg < 3; leg = leg + 1) begin : g_leg
      assign x_re[leg] = in_re[leg*WORD_W+:WORD_W];
      assign x_im[leg] = in_im[leg*WORD_W+:WORD_W];
    end
  endgenerate

  // Pair sums
  always @(posedge clk) begin
    x0_re_reg <= x_re[0];
    x0_im_reg <= x_im[0];
    p_re_reg  <= x_re[1] + x_re[2];
    p_im_reg  <= x_im[1] + x_im[2];
    d_re_reg  <= x_re[1] - x_re[2];
    d_im_reg  <= x_im[1] - x_im[2];
    shift_reg <= shift;
    ovf_reg   <= |in_ovf;
  end

  // Constant products and the rounded base terms
  assign half_narrow = (shift_reg == 2'd0) ? {NARROW_W{1'b0}} : (HALF_NARROW << (shift_reg - 2'd1));
  assign half_wide = HALF_WIDE << shift_reg;

  // Widen the operands of the base terms
  assign x0_re_wide = {{(WIDE_W - WORD_W) {x0_re_reg[WORD_W-1]}}, x0_re_reg};
  assign x0_im_wide = {{(WIDE_W - WORD_W) {x0_im_reg[WORD_W-1]}}, x0_im_reg};
  assign p_re_wide = {{(WIDE_W - PAIR_W) {p_re_reg[PAIR_W-1]}}, p_re_reg};
  assign p_im_wide = {{(WIDE_W - PAIR_W) {p_im_reg[PAIR_W-1]}}, p_im_reg};

  always @(posedge clk) begin
    cd_re_reg   <= d_re_reg * C3;
    cd_im_reg   <= d_im_reg * C3;
    base_re_reg <= ((x0_re_wide <<< FRAC) - (p_re_wide <<< (FRAC - 1))) + half_wide;
    base_im_reg <= ((x0_im_wide <<< FRAC) - (p_im_wide <<< (FRAC - 1))) + half_wide;
    y0_re_reg   <= x0_re_wide[NARROW_W-1:0] + p_re_wide[NARROW_W-1:0] + half_narrow;
    y0_im_reg   <= x0_im_wide[NARROW_W-1:0] + p_im_wide[NARROW_W-1:0] + half_narrow;
    shift2_reg  <= shift_reg;
    ovf2_reg    <= ovf_reg;
  end

  // Rotated outputs, base is 4096*x0 - 2048*p
  assign cd_re_wide = {{(WIDE_W - PROD_W) {cd_re_reg[PROD_W-1]}}, cd_re_reg};
  assign cd_im_wide = {{(WIDE_W - PROD_W) {cd_im_reg[PROD_W-1]}}, cd_im_reg};
  assign y1_re = base_re_reg - cd_im_wide;
  assign y1_im = base_im_reg + cd_re_wide;
  assign y2_re = base_re_reg + cd_im_wide;
  assign y2_im = base_im_reg - cd_re_wide;

  // Drop the 12 fraction bits here so the shared shifter only sees the stage shift
  assign y1_re_low = y1_re >>> FRAC;
  assign y1_im_low = y1_im >>> FRAC;
  assign y2_re_low = y2_re >>> FRAC;
  assign y2_im_low = y2_im >>> FRAC;

  rk_fft_sat #(
      .IN_W (NARROW_W),
      .OUT_W(OUT_W)
  ) u_sat0_re (
      .in_value (y0_re_reg),
      .shift    (shift2_reg),
      .out_value(round_re[0]),
      .overflow (flag_re[0])
  );

  rk_fft_sat #(
      .IN_W (NARROW_W),
      .OUT_W(OUT_W)
  ) u_sat0_im (
      .in_value (y0_im_reg),
      .shift    (shift2_reg),
      .out_value(round_im[0]),
      .overflow (flag_im[0])
  );

  rk_fft_sat #(
      .IN_W (WIDE_W),
      .OUT_W(OUT_W)
  ) u_sat1_re (
      .in_value (y1_re_low),
      .shift    (shift2_reg),
      .out_value(round_re[1]),
      .overflow (flag_re[1])
  );

  rk_fft_sat #(
      .IN_W (WIDE_W),
      .OUT_W(OUT_W)
  ) u_sat1_im (
      .in_value (y1_im_low),
      .shift    (shift2_reg),
      .out_value(round_im[1]),
      .overflow (flag_im[1])
  );

  rk_fft_sat #(
      .IN_W (WIDE_W),
      .OUT_W(OUT_W)
  ) u_sat2_re (
      .in_value (y2_re_low),
      .shift    (shift2_reg),
      .out_value(round_re[2]),
      .overflow (flag_re[2])
  );

  rk_fft_sat #(
      .IN_W (WIDE_W),
      .OUT_W(OUT_W)
  ) u_sat2_im (
      .in_value (y2_im_low),
      .shift    (shift2_reg),
      .out_value(round_im[2]),
      .overflow (flag_im[2])
  );

  generate
    for (leg = 0; leg < 3; leg = leg + 1) begin : g_out
      always @(posedge clk) begin
        out_re[leg*OUT_W+:OUT_W] <= round_re[leg];
        out_im[leg*OUT_W+:OUT_W] <= round_im[leg];
      end
    end
  endgenerate

  always @(posedge clk) begin
    out_ovf <= ovf2_reg | (|flag_re) | (|flag_im);
  end

endmodule
