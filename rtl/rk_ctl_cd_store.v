// CD coefficient banks

`include "rk_defs.vh"

module rk_ctl_cd_store (
    input  wire                      clk,
    input  wire                      wr_en,
    input  wire                      wr_bank,
    input  wire [               7:0] wr_bin,
    input  wire [    `RK_COEF_W-1:0] wr_re,
    input  wire [    `RK_COEF_W-1:0] wr_im,
    input  wire                      rd_bank,
    input  wire [               7:0] rd_bin,
    output reg  [    `RK_COEF_W-1:0] rd_re,
    output reg  [    `RK_COEF_W-1:0] rd_im,
    output reg  [256*`RK_COEF_W-1:0] coef0_re,
    output reg  [256*`RK_COEF_W-1:0] coef0_im,
    output reg  [256*`RK_COEF_W-1:0] coef1_re,
    output reg  [256*`RK_COEF_W-1:0] coef1_im
);

  localparam W = `RK_COEF_W;
  localparam BINS = 256;
  localparam GROUPS = 16;
  localparam GROUP_BITS = GROUPS * W;

  reg [GROUP_BITS-1:0] group_re_reg;
  reg [GROUP_BITS-1:0] group_im_reg;
  reg [           3:0] group_sel_reg;

  genvar bin;
  genvar group;

  // Write one bin of one bank, decoded per bin
  generate
    for (bin = 0; bin < BINS; bin = bin + 1) begin : g_bin
      always @(posedge clk) begin
        if (wr_en && wr_bin == bin && !wr_bank) begin
          coef0_re[bin*W+:W] <= wr_re;
          coef0_im[bin*W+:W] <= wr_im;
        end
        if (wr_en && wr_bin == bin && wr_bank) begin
          coef1_re[bin*W+:W] <= wr_re;
          coef1_im[bin*W+:W] <= wr_im;
        end
      end
    end
  endgenerate

  // Pick one candidate per group of 16 bins
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      wire [GROUP_BITS-1:0] bank_re;
      wire [GROUP_BITS-1:0] bank_im;

      assign bank_re = rd_bank ? coef1_re[group*GROUP_BITS+:GROUP_BITS] :
          coef0_re[group*GROUP_BITS+:GROUP_BITS];
      assign bank_im = rd_bank ? coef1_im[group*GROUP_BITS+:GROUP_BITS] :
          coef0_im[group*GROUP_BITS+:GROUP_BITS];

      always @(posedge clk) begin
        group_re_reg[group*W+:W] <= bank_re[rd_bin[3:0]*W+:W];
        group_im_reg[group*W+:W] <= bank_im[rd_bin[3:0]*W+:W];
      end
    end
  endgenerate

  // Pick the group
  always @(posedge clk) begin
    group_sel_reg <= rd_bin[7:4];
    rd_re <= group_re_reg[group_sel_reg*W+:W];
    rd_im <= group_im_reg[group_sel_reg*W+:W];
  end

endmodule
