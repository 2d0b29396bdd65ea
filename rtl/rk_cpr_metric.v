// Distance to the nearest point

module rk_cpr_metric #(
    parameter IN_W = 12
) (
    input  wire            clk,
    input  wire            qam16,
    input  wire [IN_W-1:0] in_re,
    input  wire [IN_W-1:0] in_im,
    output reg  [     7:0] metric
);

  localparam E_W = IN_W + 1;
  localparam [E_W-1:0] LEVEL_INNER = 64;
  localparam [E_W-1:0] LEVEL_OUTER = 192;
  localparam [E_W-1:0] LEVEL_QPSK = 143;
  localparam [E_W-1:0] SPLIT = 128;
  localparam [E_W-1:0] CLAMP = 124;

  wire       [E_W-1:0] abs_re;
  wire       [E_W-1:0] abs_im;
  wire       [E_W-1:0] level_re;
  wire       [E_W-1:0] level_im;
  wire       [E_W-1:0] dist_re;
  wire       [E_W-1:0] dist_im;
  // The scaling drops the three low bits of the sum
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [   10:0] square_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [E_W-1:0] err_re_reg;
  reg signed [E_W-1:0] err_im_reg;
  reg        [    4:0] coarse_re_reg;
  reg        [    4:0] coarse_im_reg;

  // Fold to the first quadrant and pick the level
  assign abs_re   = in_re[IN_W-1] ? -{in_re[IN_W-1], in_re} : {in_re[IN_W-1], in_re};
  assign abs_im   = in_im[IN_W-1] ? -{in_im[IN_W-1], in_im} : {in_im[IN_W-1], in_im};
  assign level_re = !qam16 ? LEVEL_QPSK : (abs_re < SPLIT ? LEVEL_INNER : LEVEL_OUTER);
  assign level_im = !qam16 ? LEVEL_QPSK : (abs_im < SPLIT ? LEVEL_INNER : LEVEL_OUTER);

  always @(posedge clk) begin
    err_re_reg <= abs_re - level_re;
    err_im_reg <= abs_im - level_im;
  end

  // Quarter the distance and clamp it to five bits
  assign dist_re = err_re_reg[E_W-1] ? -err_re_reg : err_re_reg;
  assign dist_im = err_im_reg[E_W-1] ? -err_im_reg : err_im_reg;

  always @(posedge clk) begin
    coarse_re_reg <= dist_re >= CLAMP ? 5'd31 : dist_re[6:2];
    coarse_im_reg <= dist_im >= CLAMP ? 5'd31 : dist_im[6:2];
  end

  // Square and add
  assign square_sum = coarse_re_reg * coarse_re_reg + coarse_im_reg * coarse_im_reg;

  always @(posedge clk) begin
    metric <= square_sum[10:3];
  end

endmodule
