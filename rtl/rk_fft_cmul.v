// Twiddle multiplier with overflow flag

module rk_fft_cmul (
    input  wire        clk,
    input  wire [13:0] a_re,
    input  wire [13:0] a_im,
    input  wire        a_ovf,
    input  wire [13:0] w_re,
    input  wire [13:0] w_im,
    output reg  [13:0] p_re,
    output reg  [13:0] p_im,
    output reg         p_ovf
);

  localparam WORD_W = 14;
  localparam PROD_W = 2 * WORD_W;
  localparam SUM_W = PROD_W + 1;
  localparam FRAC = 12;
  localparam [SUM_W-1:0] HALF = {{(SUM_W - 1) {1'b0}}, 1'b1} << (FRAC - 1);

  reg signed  [WORD_W-1:0] a_re_reg;
  reg signed  [WORD_W-1:0] a_im_reg;
  // Keep a twiddle register in every multiplier. Merged across the elements,
  // one register drove about 250 loads through a chain of over 20 buffers.
  (* keep *)
  reg signed  [WORD_W-1:0] w_re_reg;
  (* keep *)
  reg signed  [WORD_W-1:0] w_im_reg;
  reg                      ovf_reg;
  reg signed  [PROD_W-1:0] rr_reg;
  reg signed  [PROD_W-1:0] ii_reg;
  reg signed  [PROD_W-1:0] ri_reg;
  reg signed  [PROD_W-1:0] ir_reg;
  reg                      ovf2_reg;

  wire signed [ SUM_W-1:0] re_sum;
  wire signed [ SUM_W-1:0] im_sum;
  wire        [ SUM_W-1:0] re_low;
  wire        [ SUM_W-1:0] im_low;
  wire        [WORD_W-1:0] re_round;
  wire        [WORD_W-1:0] im_round;
  wire                     re_flag;
  wire                     im_flag;

  // Operands
  always @(posedge clk) begin
    a_re_reg <= a_re;
    a_im_reg <= a_im;
    w_re_reg <= w_re;
    w_im_reg <= w_im;
    ovf_reg  <= a_ovf;
  end

  // Partial products
  always @(posedge clk) begin
    rr_reg   <= a_re_reg * w_re_reg;
    ii_reg   <= a_im_reg * w_im_reg;
    ri_reg   <= a_re_reg * w_im_reg;
    ir_reg   <= a_im_reg * w_re_reg;
    ovf2_reg <= ovf_reg;
  end

  // Combine with the rounding half, drop the fraction, saturate
  assign re_sum = rr_reg - ii_reg + $signed(HALF);
  assign im_sum = ri_reg + ir_reg + $signed(HALF);
  assign re_low = re_sum >>> FRAC;
  assign im_low = im_sum >>> FRAC;

  rk_fft_sat #(
      .IN_W (SUM_W),
      .OUT_W(WORD_W)
  ) u_sat_re (
      .in_value (re_low),
      .shift    (2'd0),
      .out_value(re_round),
      .overflow (re_flag)
  );

  rk_fft_sat #(
      .IN_W (SUM_W),
      .OUT_W(WORD_W)
  ) u_sat_im (
      .in_value (im_low),
      .shift    (2'd0),
      .out_value(im_round),
      .overflow (im_flag)
  );

  always @(posedge clk) begin
    p_re  <= re_round;
    p_im  <= im_round;
    p_ovf <= ovf2_reg | re_flag | im_flag;
  end

endmodule
