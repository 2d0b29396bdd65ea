// Godard sum of a CD block

`include "rk_defs.vh"

// Only bins 64 to 191 enter the Godard sum
/* verilator lint_off UNUSEDSIGNAL */
module rk_tr_godard #(
    parameter BLOCK_BEATS = 4,
    parameter G_W         = 36,
    parameter PAIRS       = 64 / BLOCK_BEATS
) (
    input  wire                                               clk,
    input  wire                                               rst_n,
    input  wire                                               cd_valid,
    input  wire [                             `RK_BEAT_W-1:0] cd_beat,
    input  wire [                              `RK_TAG_W-1:0] cd_tag,
    input  wire [(`RK_FWD_POINTS/BLOCK_BEATS)*`RK_SPEC_W-1:0] cd_x_re,
    input  wire [(`RK_FWD_POINTS/BLOCK_BEATS)*`RK_SPEC_W-1:0] cd_x_im,
    input  wire [(`RK_FWD_POINTS/BLOCK_BEATS)*`RK_SPEC_W-1:0] cd_y_re,
    input  wire [(`RK_FWD_POINTS/BLOCK_BEATS)*`RK_SPEC_W-1:0] cd_y_im,
    input  wire                                               hold,
    output wire                                               g_valid,
    output wire [                                    G_W-1:0] g_re,
    output wire [                                    G_W-1:0] g_im,
    output wire [                              `RK_TAG_W-1:0] g_tag,
    output wire                                               g_hold
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam SPEC_W = `RK_SPEC_W;
  localparam TAG_W = `RK_TAG_W;
  localparam FIRST_BIN = 128 / BLOCK_BEATS;
  localparam PARTNER_OFFSET = 64 / BLOCK_BEATS;
  localparam PROD_W = 2 * SPEC_W;
  localparam TERMS = 4 * PAIRS;
  localparam SUM1_W = PROD_W + 3;
  localparam SUM2_W = PROD_W + 6;
  localparam N1 = (TERMS + 7) / 8;
  localparam N2 = (N1 + 7) / 8;
  localparam N3 = (N2 + 7) / 8;
  localparam [`RK_BEAT_W-1:0] LAST_BEAT = BLOCK_BEATS[`RK_BEAT_W-1:0] - 1'b1;

  genvar pair;

  // ---------------------------------------------------------------------
  // Godard products

  reg                     prod_valid_reg;
  reg                     prod_last_reg;
  reg                     prod_first_reg;
  reg  [       TAG_W-1:0] prod_tag_reg;
  reg                     prod_hold_reg;
  wire [TERMS*PROD_W-1:0] re_terms;
  wire [TERMS*PROD_W-1:0] im_terms;

  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      localparam HI = FIRST_BIN + pair;
      localparam LO = HI - PARTNER_OFFSET;

      reg signed [SPEC_W-1:0] xa_re;
      reg signed [SPEC_W-1:0] xa_im;
      reg signed [SPEC_W-1:0] xb_re;
      reg signed [SPEC_W-1:0] xb_im;
      reg signed [SPEC_W-1:0] ya_re;
      reg signed [SPEC_W-1:0] ya_im;
      reg signed [SPEC_W-1:0] yb_re;
      reg signed [SPEC_W-1:0] yb_im;

      reg signed [PROD_W-1:0] x_rr_reg;
      reg signed [PROD_W-1:0] x_ii_reg;
      reg signed [PROD_W-1:0] x_ir_reg;
      reg signed [PROD_W-1:0] x_ri_reg;
      reg signed [PROD_W-1:0] y_rr_reg;
      reg signed [PROD_W-1:0] y_ii_reg;
      reg signed [PROD_W-1:0] y_ir_reg;
      reg signed [PROD_W-1:0] y_ri_reg;

      // Register the operands of the pair
      always @(posedge clk) begin
        xa_re <= cd_x_re[HI*SPEC_W+:SPEC_W];
        xa_im <= cd_x_im[HI*SPEC_W+:SPEC_W];
        xb_re <= cd_x_re[LO*SPEC_W+:SPEC_W];
        xb_im <= cd_x_im[LO*SPEC_W+:SPEC_W];
        ya_re <= cd_y_re[HI*SPEC_W+:SPEC_W];
        ya_im <= cd_y_im[HI*SPEC_W+:SPEC_W];
        yb_re <= cd_y_re[LO*SPEC_W+:SPEC_W];
        yb_im <= cd_y_im[LO*SPEC_W+:SPEC_W];
      end

      always @(posedge clk) begin
        x_rr_reg <= xa_re * xb_re;
        x_ii_reg <= xa_im * xb_im;
        x_ir_reg <= xa_im * xb_re;
        x_ri_reg <= xa_re * xb_im;
        y_rr_reg <= ya_re * yb_re;
        y_ii_reg <= ya_im * yb_im;
        y_ir_reg <= ya_im * yb_re;
        y_ri_reg <= ya_re * yb_im;
      end

      assign re_terms[(4*pair+0)*PROD_W+:PROD_W] = x_rr_reg;
      assign re_terms[(4*pair+1)*PROD_W+:PROD_W] = x_ii_reg;
      assign re_terms[(4*pair+2)*PROD_W+:PROD_W] = y_rr_reg;
      assign re_terms[(4*pair+3)*PROD_W+:PROD_W] = y_ii_reg;
      // Odd terms are subtracted in the first sum stage (NEGATE)
      assign im_terms[(4*pair+0)*PROD_W+:PROD_W] = x_ir_reg;
      assign im_terms[(4*pair+1)*PROD_W+:PROD_W] = x_ri_reg;
      assign im_terms[(4*pair+2)*PROD_W+:PROD_W] = y_ir_reg;
      assign im_terms[(4*pair+3)*PROD_W+:PROD_W] = y_ri_reg;
    end
  endgenerate

  reg             in_valid_reg;
  reg             in_first_reg;
  reg             in_last_reg;
  reg [TAG_W-1:0] in_tag_reg;
  reg             in_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg   <= 1'b0;
      prod_valid_reg <= 1'b0;
    end else begin
      in_valid_reg   <= cd_valid;
      prod_valid_reg <= in_valid_reg;
    end
  end

  always @(posedge clk) begin
    in_first_reg   <= cd_beat == {`RK_BEAT_W{1'b0}};
    in_last_reg    <= cd_beat == LAST_BEAT;
    in_tag_reg     <= cd_tag;
    in_hold_reg    <= hold;
    prod_first_reg <= in_first_reg;
    prod_last_reg  <= in_last_reg;
    prod_tag_reg   <= in_tag_reg;
    prod_hold_reg  <= in_hold_reg;
  end

  // ---------------------------------------------------------------------
  // Sum over the pairs, three eight-to-one stages

  wire [N1*SUM1_W-1:0] re_sum1;
  wire [N1*SUM1_W-1:0] im_sum1;
  wire [N2*SUM2_W-1:0] re_sum2;
  wire [N2*SUM2_W-1:0] im_sum2;
  wire [N3*G_W-1:0] re_sum3;
  wire [N3*G_W-1:0] im_sum3;

  rk_tr_sum8 #(
      .N_IN (TERMS),
      .IN_W (PROD_W),
      .OUT_W(SUM1_W)
  ) u_re_sum1 (
      .clk     (clk),
      .in_data (re_terms),
      .out_data(re_sum1)
  );

  rk_tr_sum8 #(
      .N_IN  (TERMS),
      .IN_W  (PROD_W),
      .OUT_W (SUM1_W),
      .NEGATE(8'b1010_1010)
  ) u_im_sum1 (
      .clk     (clk),
      .in_data (im_terms),
      .out_data(im_sum1)
  );

  rk_tr_sum8 #(
      .N_IN (N1),
      .IN_W (SUM1_W),
      .OUT_W(SUM2_W)
  ) u_re_sum2 (
      .clk     (clk),
      .in_data (re_sum1),
      .out_data(re_sum2)
  );

  rk_tr_sum8 #(
      .N_IN (N1),
      .IN_W (SUM1_W),
      .OUT_W(SUM2_W)
  ) u_im_sum2 (
      .clk     (clk),
      .in_data (im_sum1),
      .out_data(im_sum2)
  );

  rk_tr_sum8 #(
      .N_IN (N2),
      .IN_W (SUM2_W),
      .OUT_W(G_W)
  ) u_re_sum3 (
      .clk     (clk),
      .in_data (re_sum2),
      .out_data(re_sum3)
  );

  rk_tr_sum8 #(
      .N_IN (N2),
      .IN_W (SUM2_W),
      .OUT_W(G_W)
  ) u_im_sum3 (
      .clk     (clk),
      .in_data (im_sum2),
      .out_data(im_sum3)
  );

  // Control alongside the three sum stages
  reg [2:0] sum_valid_reg;
  // The full-width build has no beats to accumulate
  /* verilator lint_off UNUSEDSIGNAL */
  reg [2:0] sum_first_reg;
  reg [2:0] sum_last_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [2:0] sum_hold_reg;
  reg [TAG_W-1:0] sum_tag_reg[0:2];

  always @(posedge clk) begin
    if (!rst_n) begin
      sum_valid_reg <= 3'b000;
    end else begin
      sum_valid_reg <= {sum_valid_reg[1:0], prod_valid_reg};
    end
  end

  always @(posedge clk) begin
    sum_first_reg  <= {sum_first_reg[1:0], prod_first_reg};
    sum_last_reg   <= {sum_last_reg[1:0], prod_last_reg};
    sum_hold_reg   <= {sum_hold_reg[1:0], prod_hold_reg};
    sum_tag_reg[0] <= prod_tag_reg;
    sum_tag_reg[1] <= sum_tag_reg[0];
    sum_tag_reg[2] <= sum_tag_reg[1];
  end

  // ---------------------------------------------------------------------
  // Godard sum of the block

  generate
    if (BLOCK_BEATS == 1) begin : g_single
      assign g_valid = sum_valid_reg[2];
      assign g_re    = re_sum3[G_W-1:0];
      assign g_im    = im_sum3[G_W-1:0];
      assign g_tag   = sum_tag_reg[2];
      assign g_hold  = sum_hold_reg[2];
    end else begin : g_multi
      reg             acc_valid_reg;
      reg [  G_W-1:0] acc_re_reg;
      reg [  G_W-1:0] acc_im_reg;
      reg [TAG_W-1:0] acc_tag_reg;
      reg             acc_hold_reg;

      // Accumulate the beats of a block
      always @(posedge clk) begin
        if (!rst_n) begin
          acc_valid_reg <= 1'b0;
        end else begin
          acc_valid_reg <= sum_valid_reg[2] & sum_last_reg[2];
        end
      end

      always @(posedge clk) begin
        if (sum_valid_reg[2]) begin
          if (sum_first_reg[2]) begin
            acc_re_reg   <= re_sum3[G_W-1:0];
            acc_im_reg   <= im_sum3[G_W-1:0];
            acc_tag_reg  <= sum_tag_reg[2];
            acc_hold_reg <= sum_hold_reg[2];
          end else begin
            acc_re_reg <= acc_re_reg + re_sum3[G_W-1:0];
            acc_im_reg <= acc_im_reg + im_sum3[G_W-1:0];
          end
        end
      end

      assign g_valid = acc_valid_reg;
      assign g_re    = acc_re_reg;
      assign g_im    = acc_im_reg;
      assign g_tag   = acc_tag_reg;
      assign g_hold  = acc_hold_reg;
    end
  endgenerate

endmodule
