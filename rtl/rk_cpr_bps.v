// Two-stage blind phase search

`include "rk_cpr_tab.vh"

module rk_cpr_bps #(
    parameter SY = 120
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire [   SY-1:0] in_qam16,
    input  wire [SY*10-1:0] in_u_re,
    input  wire [SY*10-1:0] in_u_im,
    output wire [ SY*4-1:0] coarse_index,
    output wire [ SY*3-1:0] fine_index
);

  localparam U_W = 10;
  localparam V_W = 12;
  localparam G_W = 13;
  localparam DIST_W = 8;
  localparam SUM_W = 13;
  localparam COARSE = 16;
  localparam FINE = 8;
  localparam LAG_BEATS = (32 + SY - 1) / SY;
  localparam DEPTH = 32 + LAG_BEATS * SY + SY;
  localparam SPAN = SY + 32;
  localparam ELEM_W = 2 * U_W + 1 + COARSE * DIST_W;

  wire [       SY*COARSE*DIST_W-1:0] coarse_metric;
  wire [                 SY*U_W-1:0] late_u_re;
  wire [                 SY*U_W-1:0] late_u_im;
  wire [                     SY-1:0] late_qam16;
  wire [                     SY-1:0] metric_qam16;
  wire                               late_valid;

  reg  [           DEPTH*ELEM_W-1:0] buffer_reg;
  wire [              SY*ELEM_W-1:0] buffer_in;

  wire [(SPAN+32)*COARSE*DIST_W-1:0] coarse_window_in;
  wire [      SPAN*COARSE*SUM_W-1:0] coarse_sum;
  wire [                 SPAN*4-1:0] coarse_best;
  wire [               SPAN*U_W-1:0] span_u_re;
  wire [               SPAN*U_W-1:0] span_u_im;
  wire [                   SPAN-1:0] span_qam16;
  wire [               SPAN*U_W-1:0] rotate_u_re;
  wire [               SPAN*U_W-1:0] rotate_u_im;
  wire [                   SPAN-1:0] fine_qam16;
  reg  [                 SPAN*9-1:0] coarse_cos_reg;
  reg  [                 SPAN*9-1:0] coarse_sin_reg;
  wire [               SPAN*V_W-1:0] rotated_re;
  wire [               SPAN*V_W-1:0] rotated_im;
  wire [       SPAN*FINE*DIST_W-1:0] fine_metric;
  wire [          SY*FINE*SUM_W-1:0] fine_sum;

  localparam [COARSE*9-1:0] COARSE_COS = `RK_CPR_COARSE_C;
  localparam [COARSE*9-1:0] COARSE_SIN = `RK_CPR_COARSE_S;
  localparam [FINE*12-1:0] FINE_COS = `RK_CPR_FINE_C;
  localparam [FINE*12-1:0] FINE_SIN = `RK_CPR_FINE_S;

  genvar n;
  genvar c;

  // Measure coarse distances
  rk_delay #(
      .WIDTH(SY),
      .DEPTH(2)
  ) u_metric_mode (
      .clk     (clk),
      .in_data (in_qam16),
      .out_data(metric_qam16)
  );

  generate
    for (n = 0; n < SY; n = n + 1) begin : g_coarse
      for (c = 0; c < COARSE; c = c + 1) begin : g_phase
        wire [V_W-1:0] test_re;
        wire [V_W-1:0] test_im;

        rk_cpr_rotate #(
            .IN_W  (U_W),
            .COEF_W(9),
            .SHIFT (7),
            .OUT_W (V_W)
        ) u_rotate (
            .clk     (clk),
            .in_re   (in_u_re[n*U_W+:U_W]),
            .in_im   (in_u_im[n*U_W+:U_W]),
            .coef_cos(COARSE_COS[c*9+:9]),
            .coef_sin(COARSE_SIN[c*9+:9]),
            .out_re  (test_re),
            .out_im  (test_im)
        );

        rk_cpr_metric #(
            .IN_W(V_W)
        ) u_metric (
            .clk   (clk),
            .qam16 (metric_qam16[n]),
            .in_re (test_re),
            .in_im (test_im),
            .metric(coarse_metric[(n*COARSE+c)*DIST_W+:DIST_W])
        );
      end
    end
  endgenerate

  // Align symbols with their distances
  rk_delay #(
      .WIDTH(2 * SY * U_W + SY),
      .DEPTH(5)
  ) u_late_symbols (
      .clk     (clk),
      .in_data ({in_u_re, in_u_im, in_qam16}),
      .out_data({late_u_re, late_u_im, late_qam16})
  );

  rk_delay_ctl #(
      .WIDTH(1),
      .DEPTH(5)
  ) u_late_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (in_valid),
      .out_data(late_valid)
  );

  // Shift each beat into the window buffer
  generate
    for (n = 0; n < SY; n = n + 1) begin : g_pack
      assign buffer_in[n*ELEM_W+:ELEM_W] = {
        late_u_re[n*U_W+:U_W],
        late_u_im[n*U_W+:U_W],
        late_qam16[n],
        coarse_metric[n*COARSE*DIST_W+:COARSE*DIST_W]
      };
    end
  endgenerate

  // Start from zero symbols whose metrics are all zero
  always @(posedge clk) begin
    if (!rst_n) begin
      buffer_reg <= 0;
    end else if (late_valid) begin
      buffer_reg <= {buffer_in, buffer_reg[DEPTH*ELEM_W-1:SY*ELEM_W]};
    end
  end

  // Sum and pick coarse phases
  generate
    for (n = 0; n < SPAN + 32; n = n + 1) begin : g_coarse_in
      assign coarse_window_in[n*COARSE*DIST_W+:COARSE*DIST_W] = buffer_reg[n*ELEM_W+:COARSE*DIST_W];
    end
    for (n = 0; n < SPAN; n = n + 1) begin : g_span
      assign span_u_re[n*U_W+:U_W] = buffer_reg[(n+16)*ELEM_W+COARSE*DIST_W+1+U_W+:U_W];
      assign span_u_im[n*U_W+:U_W] = buffer_reg[(n+16)*ELEM_W+COARSE*DIST_W+1+:U_W];
      assign span_qam16[n] = buffer_reg[(n+16)*ELEM_W+COARSE*DIST_W];
    end
  endgenerate

  rk_cpr_window_bank #(
      .COUNT(SPAN),
      .BANKS(COARSE)
  ) u_coarse_window (
      .clk      (clk),
      .in_metric(coarse_window_in),
      .out_sum  (coarse_sum)
  );

  rk_cpr_argmin #(
      .COUNT     (SPAN),
      .CANDIDATES(COARSE),
      .INDEX_W   (4),
      .SUM_W     (SUM_W)
  ) u_coarse_best (
      .clk      (clk),
      .in_sum   (coarse_sum),
      .out_index(coarse_best)
  );

  // Rotate each symbol by its own coarse winner
  rk_delay #(
      .WIDTH(2 * SPAN * U_W),
      .DEPTH(6)
  ) u_span_symbols (
      .clk     (clk),
      .in_data ({span_u_re, span_u_im}),
      .out_data({rotate_u_re, rotate_u_im})
  );

  rk_delay #(
      .WIDTH(SPAN),
      .DEPTH(10)
  ) u_span_mode (
      .clk     (clk),
      .in_data (span_qam16),
      .out_data(fine_qam16)
  );

  generate
    for (n = 0; n < SPAN; n = n + 1) begin : g_fine
      always @(posedge clk) begin
        coarse_cos_reg[n*9+:9] <= COARSE_COS[coarse_best[n*4+:4]*9+:9];
        coarse_sin_reg[n*9+:9] <= COARSE_SIN[coarse_best[n*4+:4]*9+:9];
      end

      rk_cpr_rotate #(
          .IN_W  (U_W),
          .COEF_W(9),
          .SHIFT (7),
          .OUT_W (V_W)
      ) u_coarse_rotate (
          .clk     (clk),
          .in_re   (rotate_u_re[n*U_W+:U_W]),
          .in_im   (rotate_u_im[n*U_W+:U_W]),
          .coef_cos(coarse_cos_reg[n*9+:9]),
          .coef_sin(coarse_sin_reg[n*9+:9]),
          .out_re  (rotated_re[n*V_W+:V_W]),
          .out_im  (rotated_im[n*V_W+:V_W])
      );

      // Measure fine distances
      for (c = 0; c < FINE; c = c + 1) begin : g_phase
        wire [G_W-1:0] test_re;
        wire [G_W-1:0] test_im;

        rk_cpr_rotate #(
            .IN_W  (V_W),
            .COEF_W(12),
            .SHIFT (10),
            .OUT_W (G_W)
        ) u_rotate (
            .clk     (clk),
            .in_re   (rotated_re[n*V_W+:V_W]),
            .in_im   (rotated_im[n*V_W+:V_W]),
            .coef_cos(FINE_COS[c*12+:12]),
            .coef_sin(FINE_SIN[c*12+:12]),
            .out_re  (test_re),
            .out_im  (test_im)
        );

        rk_cpr_metric #(
            .IN_W(G_W)
        ) u_metric (
            .clk   (clk),
            .qam16 (fine_qam16[n]),
            .in_re (test_re),
            .in_im (test_im),
            .metric(fine_metric[(n*FINE+c)*DIST_W+:DIST_W])
        );
      end
    end
  endgenerate

  // Sum and pick fine phases
  rk_cpr_window_bank #(
      .COUNT(SY),
      .BANKS(FINE)
  ) u_fine_window (
      .clk      (clk),
      .in_metric(fine_metric),
      .out_sum  (fine_sum)
  );

  rk_cpr_argmin #(
      .COUNT     (SY),
      .CANDIDATES(FINE),
      .INDEX_W   (3),
      .SUM_W     (SUM_W),
      .CENTRE    (1)
  ) u_fine_best (
      .clk      (clk),
      .in_sum   (fine_sum),
      .out_index(fine_index)
  );

  // Hold the coarse winners of the centres for the fine result
  rk_delay #(
      .WIDTH(SY * 4),
      .DEPTH(13)
  ) u_centre_coarse (
      .clk     (clk),
      .in_data (coarse_best[16*4+:SY*4]),
      .out_data(coarse_index)
  );

endmodule
