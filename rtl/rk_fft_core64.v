// Forward 64-point transform core

module rk_fft_core64 #(
    parameter OUT_W = 14
) (
    input  wire                clk,
    input  wire [         7:0] scale,
    input  wire [   64*14-1:0] in_re,
    input  wire [   64*14-1:0] in_im,
    input  wire [        63:0] in_ovf,
    output wire [64*OUT_W-1:0] out_re,
    output wire [64*OUT_W-1:0] out_im,
    output wire [        63:0] out_ovf
);

  localparam WORD_W = 14;
  localparam STAGE2_DEPTH = 5;
  localparam STAGE3_DEPTH = 10;

  // Stage shifts follow the data through the core
  reg  [      7:0] scale_pipe [1:STAGE3_DEPTH];

  wire [64*14-1:0] stage1_re;
  wire [64*14-1:0] stage1_im;
  wire [     63:0] stage1_ovf;
  wire [64*14-1:0] turn1_re;
  wire [64*14-1:0] turn1_im;
  wire [     63:0] turn1_ovf;
  wire [64*14-1:0] stage2_re;
  wire [64*14-1:0] stage2_im;
  wire [     63:0] stage2_ovf;
  wire [64*14-1:0] turn2_re;
  wire [64*14-1:0] turn2_im;
  wire [     63:0] turn2_ovf;

  genvar depth;
  genvar q;
  genvar c;
  genvar e;
  genvar g;
  genvar leg;

  always @(posedge clk) begin
    scale_pipe[1] <= scale;
  end

  generate
    for (depth = 2; depth <= STAGE3_DEPTH; depth = depth + 1) begin : g_scale
      always @(posedge clk) begin
        scale_pipe[depth] <= scale_pipe[depth-1];
      end
    end
  endgenerate

  // Stage 1 over n1 = q + 16*r, output c lands at c*16 + q
  generate
    for (q = 0; q < 16; q = q + 1) begin : g_stage1
      wire [4*WORD_W-1:0] leg_re;
      wire [4*WORD_W-1:0] leg_im;
      wire [         3:0] leg_ovf;
      wire [4*WORD_W-1:0] sum_re;
      wire [4*WORD_W-1:0] sum_im;
      wire                sum_ovf;

      for (leg = 0; leg < 4; leg = leg + 1) begin : g_leg
        assign leg_re[leg*WORD_W+:WORD_W] = in_re[(q+16*leg)*WORD_W+:WORD_W];
        assign leg_im[leg*WORD_W+:WORD_W] = in_im[(q+16*leg)*WORD_W+:WORD_W];
        assign leg_ovf[leg] = in_ovf[q+16*leg];
        assign stage1_re[(leg*16+q)*WORD_W+:WORD_W] = sum_re[leg*WORD_W+:WORD_W];
        assign stage1_im[(leg*16+q)*WORD_W+:WORD_W] = sum_im[leg*WORD_W+:WORD_W];
        assign stage1_ovf[leg*16+q] = sum_ovf;
      end

      rk_fft_bfly4 #(
          .INVERSE(0),
          .OUT_W  (WORD_W)
      ) u_bfly (
          .clk    (clk),
          .shift  (scale[3:2]),
          .in_re  (leg_re),
          .in_im  (leg_im),
          .in_ovf (leg_ovf),
          .out_re (sum_re),
          .out_im (sum_im),
          .out_ovf(sum_ovf)
      );
    end
  endgenerate

  // Twiddle 1 by W256^(4*q*c)
  generate
    for (c = 0; c < 4; c = c + 1) begin : g_turn1_set
      for (q = 0; q < 16; q = q + 1) begin : g_turn1
        rk_fft_twiddle #(
            .BLOCK_BEATS(1),
            .TABLE      (0),
            .EXP0       (4 * q * c)
        ) u_twiddle (
            .clk    (clk),
            .beat   (2'd0),
            .in_re  (stage1_re[(c*16+q)*WORD_W+:WORD_W]),
            .in_im  (stage1_im[(c*16+q)*WORD_W+:WORD_W]),
            .in_ovf (stage1_ovf[c*16+q]),
            .out_re (turn1_re[(c*16+q)*WORD_W+:WORD_W]),
            .out_im (turn1_im[(c*16+q)*WORD_W+:WORD_W]),
            .out_ovf(turn1_ovf[c*16+q])
        );
      end
    end
  endgenerate

  // Stage 2 over q = e + 4*f, output g lands at c*16 + e*4 + g
  generate
    for (c = 0; c < 4; c = c + 1) begin : g_stage2_set
      for (e = 0; e < 4; e = e + 1) begin : g_stage2
        wire [4*WORD_W-1:0] leg_re;
        wire [4*WORD_W-1:0] leg_im;
        wire [         3:0] leg_ovf;
        wire [4*WORD_W-1:0] sum_re;
        wire [4*WORD_W-1:0] sum_im;
        wire                sum_ovf;

        for (leg = 0; leg < 4; leg = leg + 1) begin : g_leg
          assign leg_re[leg*WORD_W+:WORD_W] = turn1_re[(c*16+e+4*leg)*WORD_W+:WORD_W];
          assign leg_im[leg*WORD_W+:WORD_W] = turn1_im[(c*16+e+4*leg)*WORD_W+:WORD_W];
          assign leg_ovf[leg] = turn1_ovf[c*16+e+4*leg];
          assign stage2_re[(c*16+e*4+leg)*WORD_W+:WORD_W] = sum_re[leg*WORD_W+:WORD_W];
          assign stage2_im[(c*16+e*4+leg)*WORD_W+:WORD_W] = sum_im[leg*WORD_W+:WORD_W];
          assign stage2_ovf[c*16+e*4+leg] = sum_ovf;
        end

        rk_fft_bfly4 #(
            .INVERSE(0),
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

  // Twiddle 2 by W256^(16*e*g)
  generate
    for (c = 0; c < 4; c = c + 1) begin : g_turn2_set
      for (e = 0; e < 4; e = e + 1) begin : g_turn2_leg
        for (g = 0; g < 4; g = g + 1) begin : g_turn2
          rk_fft_twiddle #(
              .BLOCK_BEATS(1),
              .TABLE      (0),
              .EXP0       (16 * e * g)
          ) u_twiddle (
              .clk    (clk),
              .beat   (2'd0),
              .in_re  (stage2_re[(c*16+e*4+g)*WORD_W+:WORD_W]),
              .in_im  (stage2_im[(c*16+e*4+g)*WORD_W+:WORD_W]),
              .in_ovf (stage2_ovf[c*16+e*4+g]),
              .out_re (turn2_re[(c*16+e*4+g)*WORD_W+:WORD_W]),
              .out_im (turn2_im[(c*16+e*4+g)*WORD_W+:WORD_W]),
              .out_ovf(turn2_ovf[c*16+e*4+g])
          );
        end
      end
    end
  endgenerate

  // Stage 3 over e, output h is bin c + 4*g + 16*h
  generate
    for (c = 0; c < 4; c = c + 1) begin : g_stage3_set
      for (g = 0; g < 4; g = g + 1) begin : g_stage3
        wire [4*WORD_W-1:0] leg_re;
        wire [4*WORD_W-1:0] leg_im;
        wire [         3:0] leg_ovf;
        wire [ 4*OUT_W-1:0] sum_re;
        wire [ 4*OUT_W-1:0] sum_im;
        wire                sum_ovf;

        for (leg = 0; leg < 4; leg = leg + 1) begin : g_leg
          assign leg_re[leg*WORD_W+:WORD_W] = turn2_re[(c*16+leg*4+g)*WORD_W+:WORD_W];
          assign leg_im[leg*WORD_W+:WORD_W] = turn2_im[(c*16+leg*4+g)*WORD_W+:WORD_W];
          assign leg_ovf[leg] = turn2_ovf[c*16+leg*4+g];
          assign out_re[(c+4*g+16*leg)*OUT_W+:OUT_W] = sum_re[leg*OUT_W+:OUT_W];
          assign out_im[(c+4*g+16*leg)*OUT_W+:OUT_W] = sum_im[leg*OUT_W+:OUT_W];
          assign out_ovf[c+4*g+16*leg] = sum_ovf;
        end

        rk_fft_bfly4 #(
            .INVERSE(0),
            .OUT_W  (OUT_W)
        ) u_bfly (
            .clk    (clk),
            .shift  (scale_pipe[STAGE3_DEPTH][7:6]),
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
