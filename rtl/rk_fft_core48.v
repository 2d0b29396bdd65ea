// Inverse 48-point transform core

module rk_fft_core48 (
    input  wire             clk,
    input  wire [      7:0] scale,
    input  wire [48*14-1:0] in_re,
    input  wire [48*14-1:0] in_im,
    input  wire [     47:0] in_ovf,
    output wire [48*14-1:0] out_re,
    output wire [48*14-1:0] out_im,
    output wire [     47:0] out_ovf
);

  localparam WORD_W = 14;
  localparam STAGE1_DEPTH = 6;
  localparam STAGE2_DEPTH = 11;

  // Stage shifts follow the data through the core
  reg  [      7:0] scale_pipe [1:STAGE2_DEPTH];

  wire [48*14-1:0] stage0_re;
  wire [48*14-1:0] stage0_im;
  wire [     47:0] stage0_ovf;
  wire [48*14-1:0] turn0_re;
  wire [48*14-1:0] turn0_im;
  wire [     47:0] turn0_ovf;
  wire [48*14-1:0] stage1_re;
  wire [48*14-1:0] stage1_im;
  wire [     47:0] stage1_ovf;
  wire [48*14-1:0] turn1_re;
  wire [48*14-1:0] turn1_im;
  wire [     47:0] turn1_ovf;

  genvar depth;
  genvar p;
  genvar r;
  genvar e;
  genvar g;
  genvar leg;

  always @(posedge clk) begin
    scale_pipe[1] <= scale;
  end

  generate
    for (depth = 2; depth <= STAGE2_DEPTH; depth = depth + 1) begin : g_scale
      always @(posedge clk) begin
        scale_pipe[depth] <= scale_pipe[depth-1];
      end
    end
  endgenerate

  // Stage 0 radix-3 over k1 = p + 16*q, output r lands at r*16 + p
  generate
    for (p = 0; p < 16; p = p + 1) begin : g_stage0
      wire [3*WORD_W-1:0] leg_re;
      wire [3*WORD_W-1:0] leg_im;
      wire [         2:0] leg_ovf;
      wire [3*WORD_W-1:0] sum_re;
      wire [3*WORD_W-1:0] sum_im;
      wire                sum_ovf;

      for (leg = 0; leg < 3; leg = leg + 1) begin : g_leg
        assign leg_re[leg*WORD_W+:WORD_W] = in_re[(p+16*leg)*WORD_W+:WORD_W];
        assign leg_im[leg*WORD_W+:WORD_W] = in_im[(p+16*leg)*WORD_W+:WORD_W];
        assign leg_ovf[leg] = in_ovf[p+16*leg];
        assign stage0_re[(leg*16+p)*WORD_W+:WORD_W] = sum_re[leg*WORD_W+:WORD_W];
        assign stage0_im[(leg*16+p)*WORD_W+:WORD_W] = sum_im[leg*WORD_W+:WORD_W];
        assign stage0_ovf[leg*16+p] = sum_ovf;
      end

      rk_fft_bfly3 #(
          .OUT_W(WORD_W)
      ) u_bfly (
          .clk    (clk),
          .shift  (scale[1:0]),
          .in_re  (leg_re),
          .in_im  (leg_im),
          .in_ovf (leg_ovf),
          .out_re (sum_re),
          .out_im (sum_im),
          .out_ovf(sum_ovf)
      );
    end
  endgenerate

  // Twiddle 0 by W192^(-4*r*p)
  generate
    for (r = 0; r < 3; r = r + 1) begin : g_turn0_set
      for (p = 0; p < 16; p = p + 1) begin : g_turn0
        rk_fft_twiddle #(
            .BLOCK_BEATS(1),
            .TABLE      (1),
            .EXP0       (4 * r * p)
        ) u_twiddle (
            .clk    (clk),
            .beat   (2'd0),
            .in_re  (stage0_re[(r*16+p)*WORD_W+:WORD_W]),
            .in_im  (stage0_im[(r*16+p)*WORD_W+:WORD_W]),
            .in_ovf (stage0_ovf[r*16+p]),
            .out_re (turn0_re[(r*16+p)*WORD_W+:WORD_W]),
            .out_im (turn0_im[(r*16+p)*WORD_W+:WORD_W]),
            .out_ovf(turn0_ovf[r*16+p])
        );
      end
    end
  endgenerate

  // Stage 1 over p = e + 4*f, output g lands at r*16 + e*4 + g
  generate
    for (r = 0; r < 3; r = r + 1) begin : g_stage1_set
      for (e = 0; e < 4; e = e + 1) begin : g_stage1
        wire [4*WORD_W-1:0] leg_re;
        wire [4*WORD_W-1:0] leg_im;
        wire [         3:0] leg_ovf;
        wire [4*WORD_W-1:0] sum_re;
        wire [4*WORD_W-1:0] sum_im;
        wire                sum_ovf;

        for (leg = 0; leg < 4; leg = leg + 1) begin : g_leg
          assign leg_re[leg*WORD_W+:WORD_W] = turn0_re[(r*16+e+4*leg)*WORD_W+:WORD_W];
          assign leg_im[leg*WORD_W+:WORD_W] = turn0_im[(r*16+e+4*leg)*WORD_W+:WORD_W];
          assign leg_ovf[leg] = turn0_ovf[r*16+e+4*leg];
          assign stage1_re[(r*16+e*4+leg)*WORD_W+:WORD_W] = sum_re[leg*WORD_W+:WORD_W];
          assign stage1_im[(r*16+e*4+leg)*WORD_W+:WORD_W] = sum_im[leg*WORD_W+:WORD_W];
          assign stage1_ovf[r*16+e*4+leg] = sum_ovf;
        end

        rk_fft_bfly4 #(
            .INVERSE(1),
            .OUT_W  (WORD_W)
        ) u_bfly (
            .clk    (clk),
            .shift  (scale_pipe[STAGE1_DEPTH][3:2]),
            .in_re  (leg_re),
            .in_im  (leg_im),
            .in_ovf (leg_ovf),
            .out_re (sum_re),
            .out_im (sum_im),
            .out_ovf(sum_ovf)
        );
      end
    end
  endgenerate

  // Twiddle 1 by W192^(-12*e*g)
  generate
    for (r = 0; r < 3; r = r + 1) begin : g_turn1_set
      for (e = 0; e < 4; e = e + 1) begin : g_turn1_leg
        for (g = 0; g < 4; g = g + 1) begin : g_turn1
          rk_fft_twiddle #(
              .BLOCK_BEATS(1),
              .TABLE      (1),
              .EXP0       (12 * e * g)
          ) u_twiddle (
              .clk    (clk),
              .beat   (2'd0),
              .in_re  (stage1_re[(r*16+e*4+g)*WORD_W+:WORD_W]),
              .in_im  (stage1_im[(r*16+e*4+g)*WORD_W+:WORD_W]),
              .in_ovf (stage1_ovf[r*16+e*4+g]),
              .out_re (turn1_re[(r*16+e*4+g)*WORD_W+:WORD_W]),
              .out_im (turn1_im[(r*16+e*4+g)*WORD_W+:WORD_W]),
              .out_ovf(turn1_ovf[r*16+e*4+g])
          );
        end
      end
    end
  endgenerate

  // Stage 2 over e, output h is point r + 3*g + 12*h
  generate
    for (r = 0; r < 3; r = r + 1) begin : g_stage2_set
      for (g = 0; g < 4; g = g + 1) begin : g_stage2
        wire [4*WORD_W-1:0] leg_re;
        wire [4*WORD_W-1:0] leg_im;
        wire [         3:0] leg_ovf;
        wire [4*WORD_W-1:0] sum_re;
        wire [4*WORD_W-1:0] sum_im;
        wire                sum_ovf;

        for (leg = 0; leg < 4; leg = leg + 1) begin : g_leg
          assign leg_re[leg*WORD_W+:WORD_W] = turn1_re[(r*16+leg*4+g)*WORD_W+:WORD_W];
          assign leg_im[leg*WORD_W+:WORD_W] = turn1_im[(r*16+leg*4+g)*WORD_W+:WORD_W];
          assign leg_ovf[leg] = turn1_ovf[r*16+leg*4+g];
          assign out_re[(r+3*g+12*leg)*WORD_W+:WORD_W] = sum_re[leg*WORD_W+:WORD_W];
          assign out_im[(r+3*g+12*leg)*WORD_W+:WORD_W] = sum_im[leg*WORD_W+:WORD_W];
          assign out_ovf[r+3*g+12*leg] = sum_ovf;
        end

        rk_fft_bfly4 #(
            .INVERSE(1),
            .OUT_W  (WORD_W)
        ) u_bfly (
            .clk    (clk),
            .shift  (scale_pipe[STAGE2_DEPTH][5:4]),
            .in_re  (leg_re),
            .in_im  (leg_im),
            .in_ovf (leg_ovf),
            .out_re (sum_re),
            .out_im (sum_im),
            .out_ovf(sum_ovf)
        );
      end
    end
  endgenerate

endmodule
