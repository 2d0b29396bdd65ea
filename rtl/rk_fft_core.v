// 48- and 64-point transform core

module rk_fft_core #(
    parameter RADIX     = 4,
    parameter INVERSE   = 0,
    parameter TABLE     = 0,
    parameter SCALE_LSB = 2,
    parameter OUT_W     = 14
) (
    input  wire                      clk,
    input  wire [               7:0] scale,
    input  wire [   16*RADIX*14-1:0] in_re,
    input  wire [   16*RADIX*14-1:0] in_im,
    input  wire [      16*RADIX-1:0] in_ovf,
    output wire [16*RADIX*OUT_W-1:0] out_re,
    output wire [16*RADIX*OUT_W-1:0] out_im,
    output wire [      16*RADIX-1:0] out_ovf
);

  localparam WORD_W = 14;
  localparam POINTS = 16 * RADIX;

  // The radix-3 butterfly takes one cycle more than the radix-4 one
  localparam STAGE1_DEPTH = (RADIX == 3) ? 6 : 5;
  localparam STAGE2_DEPTH = STAGE1_DEPTH + 5;

  // Stage shifts follow the data through the core
  reg  [              7:0] scale_pipe [1:STAGE2_DEPTH];

  wire [POINTS*WORD_W-1:0] stage0_re;
  wire [POINTS*WORD_W-1:0] stage0_im;
  wire [       POINTS-1:0] stage0_ovf;
  wire [POINTS*WORD_W-1:0] turn0_re;
  wire [POINTS*WORD_W-1:0] turn0_im;
  wire [       POINTS-1:0] turn0_ovf;
  wire [POINTS*WORD_W-1:0] stage1_re;
  wire [POINTS*WORD_W-1:0] stage1_im;
  wire [       POINTS-1:0] stage1_ovf;
  wire [POINTS*WORD_W-1:0] turn1_re;
  wire [POINTS*WORD_W-1:0] turn1_im;
  wire [       POINTS-1:0] turn1_ovf;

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

  // Stage 0 over n = p + 16*r, output r lands at r*16 + p
  generate
    for (p = 0; p < 16; p = p + 1) begin : g_stage0
      wire [RADIX*WORD_W-1:0] leg_re;
      wire [RADIX*WORD_W-1:0] leg_im;
      wire [       RADIX-1:0] leg_ovf;
      wire [RADIX*WORD_W-1:0] sum_re;
      wire [RADIX*WORD_W-1:0] sum_im;
      wire                    sum_ovf;

      for (leg = 0; leg < RADIX; leg = leg + 1) begin : g_leg
        assign leg_re[leg*WORD_W+:WORD_W] = in_re[(p+16*leg)*WORD_W+:WORD_W];
        assign leg_im[leg*WORD_W+:WORD_W] = in_im[(p+16*leg)*WORD_W+:WORD_W];
        assign leg_ovf[leg] = in_ovf[p+16*leg];
        assign stage0_re[(leg*16+p)*WORD_W+:WORD_W] = sum_re[leg*WORD_W+:WORD_W];
        assign stage0_im[(leg*16+p)*WORD_W+:WORD_W] = sum_im[leg*WORD_W+:WORD_W];
        assign stage0_ovf[leg*16+p] = sum_ovf;
      end

      // Radix 3 serves the inverse only
      if (RADIX == 3) begin : g_radix3
        rk_fft_bfly3 #(
            .OUT_W(WORD_W)
        ) u_bfly (
            .clk    (clk),
            .shift  (scale[SCALE_LSB+:2]),
            .in_re  (leg_re),
            .in_im  (leg_im),
            .in_ovf (leg_ovf),
            .out_re (sum_re),
            .out_im (sum_im),
            .out_ovf(sum_ovf)
        );
      end else begin : g_radix4
        rk_fft_bfly4 #(
            .INVERSE(INVERSE),
            .OUT_W  (WORD_W)
        ) u_bfly (
            .clk    (clk),
            .shift  (scale[SCALE_LSB+:2]),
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

  // Twiddle 0 by the table to the power 4*r*p
  generate
    for (r = 0; r < RADIX; r = r + 1) begin : g_turn0_set
      for (p = 0; p < 16; p = p + 1) begin : g_turn0
        rk_fft_twiddle #(
            .BLOCK_BEATS(1),
            .TABLE      (TABLE),
            .EXP0       (4 * r * p)
        ) u_twiddle (
            .clk       (clk),
            .beat_ahead(2'd0),
            .in_re     (stage0_re[(r*16+p)*WORD_W+:WORD_W]),
            .in_im     (stage0_im[(r*16+p)*WORD_W+:WORD_W]),
            .in_ovf    (stage0_ovf[r*16+p]),
            .out_re    (turn0_re[(r*16+p)*WORD_W+:WORD_W]),
            .out_im    (turn0_im[(r*16+p)*WORD_W+:WORD_W]),
            .out_ovf   (turn0_ovf[r*16+p])
        );
      end
    end
  endgenerate

  // Stage 1 over p = e + 4*f, output g lands at r*16 + e*4 + g
  generate
    for (r = 0; r < RADIX; r = r + 1) begin : g_stage1_set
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
            .INVERSE(INVERSE),
            .OUT_W  (WORD_W)
        ) u_bfly (
            .clk    (clk),
            .shift  (scale_pipe[STAGE1_DEPTH][SCALE_LSB+2+:2]),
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

  // Twiddle 1 by the table to the power 4*RADIX*e*g, which is W16^(e*g)
  generate
    for (r = 0; r < RADIX; r = r + 1) begin : g_turn1_set
      for (e = 0; e < 4; e = e + 1) begin : g_turn1_leg
        for (g = 0; g < 4; g = g + 1) begin : g_turn1
          rk_fft_twiddle #(
              .BLOCK_BEATS(1),
              .TABLE      (TABLE),
              .EXP0       (4 * RADIX * e * g)
          ) u_twiddle (
              .clk       (clk),
              .beat_ahead(2'd0),
              .in_re     (stage1_re[(r*16+e*4+g)*WORD_W+:WORD_W]),
              .in_im     (stage1_im[(r*16+e*4+g)*WORD_W+:WORD_W]),
              .in_ovf    (stage1_ovf[r*16+e*4+g]),
              .out_re    (turn1_re[(r*16+e*4+g)*WORD_W+:WORD_W]),
              .out_im    (turn1_im[(r*16+e*4+g)*WORD_W+:WORD_W]),
              .out_ovf   (turn1_ovf[r*16+e*4+g])
          );
        end
      end
    end
  endgenerate

  // Stage 2 over e, output h is point r + RADIX*g + 4*RADIX*h
  generate
    for (r = 0; r < RADIX; r = r + 1) begin : g_stage2_set
      for (g = 0; g < 4; g = g + 1) begin : g_stage2
        wire [4*WORD_W-1:0] leg_re;
        wire [4*WORD_W-1:0] leg_im;
        wire [         3:0] leg_ovf;
        wire [ 4*OUT_W-1:0] sum_re;
        wire [ 4*OUT_W-1:0] sum_im;
        wire                sum_ovf;

        for (leg = 0; leg < 4; leg = leg + 1) begin : g_leg
          assign leg_re[leg*WORD_W+:WORD_W] = turn1_re[(r*16+leg*4+g)*WORD_W+:WORD_W];
          assign leg_im[leg*WORD_W+:WORD_W] = turn1_im[(r*16+leg*4+g)*WORD_W+:WORD_W];
          assign leg_ovf[leg] = turn1_ovf[r*16+leg*4+g];
          assign out_re[(r+RADIX*g+4*RADIX*leg)*OUT_W+:OUT_W] = sum_re[leg*OUT_W+:OUT_W];
          assign out_im[(r+RADIX*g+4*RADIX*leg)*OUT_W+:OUT_W] = sum_im[leg*OUT_W+:OUT_W];
          assign out_ovf[r+RADIX*g+4*RADIX*leg] = sum_ovf;
        end

        rk_fft_bfly4 #(
            .INVERSE(INVERSE),
            .OUT_W  (OUT_W)
        ) u_bfly (
            .clk    (clk),
            .shift  (scale_pipe[STAGE2_DEPTH][SCALE_LSB+4+:2]),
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
