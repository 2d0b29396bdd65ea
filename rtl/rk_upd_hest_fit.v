// Least-squares training fit for H estimation

module rk_upd_hest_fit (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [         6:0] frame_sym,
    input  wire                abort,
    input  wire                start,
    output reg                 done,
    // Lags -6, -5, 5 and 6 of the correlation are not fitted
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [12*13*14-1:0] corr_re,
    input  wire [12*13*14-1:0] corr_im,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                rd_pol,
    input  wire                rd_train,
    input  wire [         1:0] rd_phase,
    output wire [   13*14-1:0] rd_re,
    output wire [   13*14-1:0] rd_im
);

  `include "rk_upd_hest_fit_tab.vh"

  localparam WORD_W = 14;
  localparam LAGS = 13;
  localparam FIT_LAGS = 9;
  localparam SIZE = 54;
  localparam LEAVES = 64;
  localparam PROD_W = 29;
  localparam ACC_W = 35;
  localparam LEVELS = 6;
  localparam PIPE = 10;
  localparam [5:0] LAST_ROW = 6'd53;

  genvar pol;
  genvar column;
  genvar level;
  genvar node;
  genvar lag;

  reg                      run_reg;
  reg  [              5:0] row_reg;
  reg  [              1:0] rest_reg;
  // Only the two low quotient bits of f * 43 are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [             12:0] third_product;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [              1:0] third_times3;
  reg  [  SIZE*WORD_W-1:0] coef_re_reg;
  reg  [  SIZE*WORD_W-1:0] coef_im_reg;
  wire [2*SIZE*WORD_W-1:0] coef_row;
  wire                     pipe_valid;
  wire                     pipe_last;
  wire [              5:0] pipe_row;
  reg  [2*SIZE*WORD_W-1:0] fit_re_reg;
  reg  [2*SIZE*WORD_W-1:0] fit_im_reg;
  wire [              3:0] rd_set;

  // Split off f mod 3, with f * 43 >> 7 equal to f / 3 below 128
  assign third_product = ({6'd0, frame_sym} << 5) + ({6'd0, frame_sym} << 3) +
      ({6'd0, frame_sym} << 1) + {6'd0, frame_sym};
  assign third_times3 = {third_product[7], 1'b0} + third_product[8:7];

  // Step through the 54 rows of the fit matrix
  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg  <= 1'b0;
      row_reg  <= 6'd0;
      rest_reg <= 2'd0;
    end else if (abort) begin
      run_reg <= 1'b0;
    end else if (start && !run_reg) begin
      run_reg  <= 1'b1;
      row_reg  <= 6'd0;
      rest_reg <= frame_sym[1:0] - third_times3;
    end else if (run_reg) begin
      row_reg <= row_reg + 6'd1;
      if (row_reg == LAST_ROW) begin
        run_reg <= 1'b0;
      end
    end
  end

  // Look up the row
  assign coef_row = rk_upd_fit_row(rest_reg, row_reg);

  always @(posedge clk) begin
    coef_re_reg <= coef_row[SIZE*WORD_W-1:0];
    coef_im_reg <= coef_row[2*SIZE*WORD_W-1:SIZE*WORD_W];
  end

  // Row index and end of run follow the products and the sum
  rk_delay_ctl #(
      .WIDTH(8),
      .DEPTH(PIPE)
  ) u_pipe_ctl (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({run_reg, row_reg == LAST_ROW, row_reg}),
      .out_data({pipe_valid, pipe_last, pipe_row})
  );

  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_pol
      wire [LEAVES*ACC_W-1:0] leaf_re;
      wire [LEAVES*ACC_W-1:0] leaf_im;
      wire [   WORD_W-1:0]    out_re;
      wire [   WORD_W-1:0]    out_im;

      // Multiply every correlation tap of the polarization by its entry of the row
      for (column = 0; column < LEAVES; column = column + 1) begin : g_column
        if (column < SIZE) begin : g_product
          localparam integer TRAIN = column / 27;
          localparam integer PHASE = (column / FIT_LAGS) % 3;
          localparam integer LAG = column % FIT_LAGS + 2;
          localparam integer SLOT = ((pol * 2 + TRAIN) * 3 + PHASE) * LAGS + LAG;
          wire [PROD_W-1:0] p_re;
          wire [PROD_W-1:0] p_im;

          rk_cmul #(
              .A_W  (WORD_W),
              .B_W  (WORD_W),
              .OUT_W(PROD_W),
              .SHIFT(0)
          ) u_product (
              .clk (clk),
              .a_re(corr_re[SLOT*WORD_W+:WORD_W]),
              .a_im(corr_im[SLOT*WORD_W+:WORD_W]),
              .b_re(coef_re_reg[column*WORD_W+:WORD_W]),
              .b_im(coef_im_reg[column*WORD_W+:WORD_W]),
              .p_re(p_re),
              .p_im(p_im)
          );

          assign leaf_re[column*ACC_W+:ACC_W] = {{(ACC_W - PROD_W) {p_re[PROD_W-1]}}, p_re};
          assign leaf_im[column*ACC_W+:ACC_W] = {{(ACC_W - PROD_W) {p_im[PROD_W-1]}}, p_im};
        end else begin : g_pad
          assign leaf_re[column*ACC_W+:ACC_W] = {ACC_W{1'b0}};
          assign leaf_im[column*ACC_W+:ACC_W] = {ACC_W{1'b0}};
        end
      end

      // Sum the products in six registered levels
      for (level = 0; level < LEVELS; level = level + 1) begin : g_level
        localparam integer NODES = LEAVES >> (level + 1);
        reg [NODES*ACC_W-1:0] sum_re_reg;
        reg [NODES*ACC_W-1:0] sum_im_reg;
        for (node = 0; node < NODES; node = node + 1) begin : g_node
          wire [ACC_W-1:0] a_re;
          wire [ACC_W-1:0] b_re;
          wire [ACC_W-1:0] a_im;
          wire [ACC_W-1:0] b_im;
          if (level == 0) begin : g_leaf
            assign a_re = leaf_re[(2*node)*ACC_W+:ACC_W];
            assign b_re = leaf_re[(2*node+1)*ACC_W+:ACC_W];
            assign a_im = leaf_im[(2*node)*ACC_W+:ACC_W];
            assign b_im = leaf_im[(2*node+1)*ACC_W+:ACC_W];
          end else begin : g_inner
            assign a_re = g_level[level-1].sum_re_reg[(2*node)*ACC_W+:ACC_W];
            assign b_re = g_level[level-1].sum_re_reg[(2*node+1)*ACC_W+:ACC_W];
            assign a_im = g_level[level-1].sum_im_reg[(2*node)*ACC_W+:ACC_W];
            assign b_im = g_level[level-1].sum_im_reg[(2*node+1)*ACC_W+:ACC_W];
          end
          always @(posedge clk) begin
            sum_re_reg[node*ACC_W+:ACC_W] <= a_re + b_re;
            sum_im_reg[node*ACC_W+:ACC_W] <= a_im + b_im;
          end
        end
      end

      // Round the row sum to a tap and store it
      rk_rsat #(
          .IN_W (ACC_W),
          .OUT_W(WORD_W),
          .SHIFT(12)
      ) u_round_re (
          .in_value (g_level[LEVELS-1].sum_re_reg),
          .out_value(out_re),
          .overflow ()
      );

      rk_rsat #(
          .IN_W (ACC_W),
          .OUT_W(WORD_W),
          .SHIFT(12)
      ) u_round_im (
          .in_value (g_level[LEVELS-1].sum_im_reg),
          .out_value(out_im),
          .overflow ()
      );

      for (node = 0; node < SIZE; node = node + 1) begin : g_store
        localparam [5:0] ROW = node;
        always @(posedge clk) begin
          if (pipe_valid && (pipe_row == ROW)) begin
            fit_re_reg[(pol*SIZE+node)*WORD_W+:WORD_W] <= out_re;
            fit_im_reg[(pol*SIZE+node)*WORD_W+:WORD_W] <= out_im;
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= pipe_valid && pipe_last;
    end
  end

  // Read the 13 lags of one set, with the lags outside -4 to 4 at zero
  assign rd_set = ({2'b00, rd_pol, rd_train} * 4'd3) + {2'b00, rd_phase};

  generate
    for (lag = 0; lag < LAGS; lag = lag + 1) begin : g_read
      if ((lag < 2) || (lag > 10)) begin : g_zero
        assign rd_re[lag*WORD_W+:WORD_W] = {WORD_W{1'b0}};
        assign rd_im[lag*WORD_W+:WORD_W] = {WORD_W{1'b0}};
      end else begin : g_tap
        assign rd_re[lag*WORD_W+:WORD_W] = fit_re_reg[(rd_set*FIT_LAGS+lag-2)*WORD_W+:WORD_W];
        assign rd_im[lag*WORD_W+:WORD_W] = fit_im_reg[(rd_set*FIT_LAGS+lag-2)*WORD_W+:WORD_W];
      end
    end
  endgenerate

endmodule
