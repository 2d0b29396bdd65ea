// Correlation peak at the expected position

`include "rk_defs.vh"
`include "rk_sync_tab.vh"

module rk_sync_peak #(
    parameter SY          = 120,
    parameter BLOCK_BEATS = 1,
    parameter FRAME       = 0
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire [      7:0] in_tag,
    input  wire [      1:0] in_beat,
    input  wire [SY*32-1:0] in_entries,
    input  wire             watch,
    input  wire [      7:0] watch_tag,
    input  wire [      6:0] watch_index,
    input  wire             watch_cross,
    output reg              done,
    output reg  [      7:0] done_tag,
    output reg  [     25:0] peak_re,
    output reg  [     25:0] peak_im,
    output wire [     25:0] frame_re,
    output wire [     25:0] frame_im
);

  localparam R_W = 8;
  localparam ENTRY_W = 4 * R_W;
  localparam LENGTH = 3 * `RK_BLOCK_SYMBOLS;
  localparam LANES = 16;
  localparam STEPS = 15;
  localparam LAG = 4;
  localparam HEAD = 2 * LANES + LAG - 1;
  localparam PRODUCT_W = 17;
  localparam TERM_W = 18;
  localparam SUM_W = 26;
  localparam TREE_LEVELS = 5;
  localparam [1:0] LAST_BEAT = (BLOCK_BEATS == 4) ? 2'd3 : 2'd0;
  localparam [479:0] DIFF_X = `RK_SYNC_PEAK_X;
  localparam [479:0] DIFF_Y = `RK_SYNC_PEAK_Y;
  localparam [479:0] FRAME_CODES = `RK_SYNC_FRAME;
  localparam FRAME_LEVELS = 4;

  localparam [1:0] IDLE = 2'd0;
  localparam [1:0] SKIP = 2'd1;
  localparam [1:0] RUN = 2'd2;

  // Codes of one lane for every step, lane j of step c holding D[16c + j + LAG]
  function [2*STEPS-1:0] lane_codes;
    input [479:0] codes;
    input integer lane;
    integer step;
    integer n;
    begin
      lane_codes = {(2 * STEPS) {1'b0}};
      for (step = 0; step < STEPS; step = step + 1) begin
        n = LANES * step + lane + LAG;
        if (n < 240) lane_codes[step*2+:2] = codes[n*2+:2];
      end
    end
  endfunction

  // Codes of one lane of the frame angle, lane j of step c holding training symbol 16c + j
  function [2*STEPS-1:0] frame_lane_codes;
    input integer lane;
    integer step;
    begin
      for (step = 0; step < STEPS; step = step + 1) begin
        frame_lane_codes[step*2+:2] = FRAME_CODES[(LANES*step+lane)*2+:2];
      end
    end
  endfunction

  reg  [LENGTH*ENTRY_W-1:0] buffer_reg;
  reg  [               1:0] state_reg;
  reg  [               2:0] skip_reg;
  reg  [               3:0] fine_reg;
  reg  [               3:0] step_reg;
  reg  [               7:0] pass_tag_reg;

  wire [    SY*ENTRY_W-1:0] beat_entries = in_entries;
  wire [  HEAD*ENTRY_W-1:0] head = buffer_reg[HEAD*ENTRY_W-1:0];

  genvar n;
  genvar level;

  // Capture the three blocks that end with the watched block
  wire [7:0] tag_offset = watch_tag - in_tag;
  wire in_window = watch && (tag_offset <= 8'd2);
  wire capture = in_valid && in_window && state_reg == IDLE;
  wire last_capture = capture && tag_offset == 8'd0 && in_beat == LAST_BEAT;
  wire advance = state_reg == RUN || (state_reg == SKIP && skip_reg != 3'd0);
  wire [6:0] start = watch_index + 7'd1;

  always @(posedge clk) begin
    if (capture) begin
      buffer_reg <= {beat_entries, buffer_reg[LENGTH*ENTRY_W-1:SY*ENTRY_W]};
    end else if (advance) begin
      buffer_reg <= {{(LANES * ENTRY_W) {1'b0}}, buffer_reg[LENGTH*ENTRY_W-1:LANES*ENTRY_W]};
    end
  end

  // Step through the training span sixteen pairs at a time
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= IDLE;
      skip_reg <= 3'd0;
      fine_reg <= 4'd0;
      step_reg <= 4'd0;
      pass_tag_reg <= 8'd0;
    end else begin
      case (state_reg)
        IDLE: begin
          if (last_capture) begin
            state_reg <= SKIP;
            skip_reg <= start[6:4];
            fine_reg <= start[3:0];
            pass_tag_reg <= watch_tag;
          end
        end
        SKIP: begin
          if (skip_reg == 3'd0) begin
            state_reg <= RUN;
            step_reg  <= 4'd0;
          end else begin
            skip_reg <= skip_reg - 3'd1;
          end
        end
        RUN: begin
          step_reg <= step_reg + 4'd1;
          if (step_reg == STEPS - 1) begin
            state_reg <= IDLE;
          end
        end
        default: begin
          state_reg <= IDLE;
        end
      endcase
    end
  end

  // Select the pairs and turn the earlier symbol by D
  reg [      LANES*2*R_W*2-1:0] later_reg;
  reg [  LANES*2*(R_W+1)*2-1:0] earlier_reg;
  reg [LANES*2*4*PRODUCT_W-1:0] product_reg;
  reg [   LANES*2*2*TERM_W-1:0] term_reg;

  generate
    for (n = 0; n < LANES; n = n + 1) begin : g_lane
      localparam [2*STEPS-1:0] CODES_X = lane_codes(DIFF_X, n);
      localparam [2*STEPS-1:0] CODES_Y = lane_codes(DIFF_Y, n);
      wire [ENTRY_W-1:0] earlier = head[({1'b0, fine_reg}+n)*ENTRY_W+:ENTRY_W];
      wire [ENTRY_W-1:0] later = head[({1'b0, fine_reg}+n+LAG)*ENTRY_W+:ENTRY_W];
      wire used = state_reg == RUN && (step_reg != STEPS - 1 || n < LANES - LAG);
      wire [1:0] code_x = watch_cross ? CODES_Y[step_reg*2+:2] : CODES_X[step_reg*2+:2];
      wire [1:0] code_y = watch_cross ? CODES_X[step_reg*2+:2] : CODES_Y[step_reg*2+:2];
      wire signed [R_W:0] bx_re = {earlier[3*R_W+R_W-1], earlier[3*R_W+:R_W]};
      wire signed [R_W:0] bx_im = {earlier[2*R_W+R_W-1], earlier[2*R_W+:R_W]};
      wire signed [R_W:0] by_re = {earlier[R_W+R_W-1], earlier[R_W+:R_W]};
      wire signed [R_W:0] by_im = {earlier[0+R_W-1], earlier[0+:R_W]};
      reg signed [R_W:0] tx_re;
      reg signed [R_W:0] tx_im;
      reg signed [R_W:0] ty_re;
      reg signed [R_W:0] ty_im;

      always @(*) begin
        case (code_x)
          2'd0: begin
            tx_re = bx_re;
            tx_im = bx_im;
          end
          2'd1: begin
            tx_re = -bx_im;
            tx_im = bx_re;
          end
          2'd2: begin
            tx_re = -bx_re;
            tx_im = -bx_im;
          end
          default: begin
            tx_re = bx_im;
            tx_im = -bx_re;
          end
        endcase
        case (code_y)
          2'd0: begin
            ty_re = by_re;
            ty_im = by_im;
          end
          2'd1: begin
            ty_re = -by_im;
            ty_im = by_re;
          end
          2'd2: begin
            ty_re = -by_re;
            ty_im = -by_im;
          end
          default: begin
            ty_re = by_im;
            ty_im = -by_re;
          end
        endcase
      end

      // Register the multiplier inputs, the later symbol cleared outside the span
      always @(posedge clk) begin
        later_reg[n*4*R_W+:4*R_W] <= used ? later : {(4 * R_W) {1'b0}};
        earlier_reg[n*4*(R_W+1)+:4*(R_W+1)] <= {tx_re, tx_im, ty_re, ty_im};
      end

      // Multiply
      wire signed [R_W-1:0] ax_re = later_reg[n*4*R_W+3*R_W+:R_W];
      wire signed [R_W-1:0] ax_im = later_reg[n*4*R_W+2*R_W+:R_W];
      wire signed [R_W-1:0] ay_re = later_reg[n*4*R_W+R_W+:R_W];
      wire signed [R_W-1:0] ay_im = later_reg[n*4*R_W+:R_W];
      wire signed [R_W:0] rx_re = earlier_reg[n*4*(R_W+1)+3*(R_W+1)+:R_W+1];
      wire signed [R_W:0] rx_im = earlier_reg[n*4*(R_W+1)+2*(R_W+1)+:R_W+1];
      wire signed [R_W:0] ry_re = earlier_reg[n*4*(R_W+1)+(R_W+1)+:R_W+1];
      wire signed [R_W:0] ry_im = earlier_reg[n*4*(R_W+1)+:R_W+1];

      wire signed [PRODUCT_W-1:0] x_rr = ax_re * rx_re;
      wire signed [PRODUCT_W-1:0] x_ii = ax_im * rx_im;
      wire signed [PRODUCT_W-1:0] x_ir = ax_im * rx_re;
      wire signed [PRODUCT_W-1:0] x_ri = ax_re * rx_im;
      wire signed [PRODUCT_W-1:0] y_rr = ay_re * ry_re;
      wire signed [PRODUCT_W-1:0] y_ii = ay_im * ry_im;
      wire signed [PRODUCT_W-1:0] y_ir = ay_im * ry_re;
      wire signed [PRODUCT_W-1:0] y_ri = ay_re * ry_im;

      always @(posedge clk) begin
        product_reg[(2*n)*4*PRODUCT_W+:4*PRODUCT_W]   <= {x_rr, x_ii, x_ir, x_ri};
        product_reg[(2*n+1)*4*PRODUCT_W+:4*PRODUCT_W] <= {y_rr, y_ii, y_ir, y_ri};
      end
    end
  endgenerate

  // Form a[m] conj(b) for both outputs
  generate
    for (n = 0; n < 2 * LANES; n = n + 1) begin : g_term
      wire signed [PRODUCT_W-1:0] rr = product_reg[n*4*PRODUCT_W+3*PRODUCT_W+:PRODUCT_W];
      wire signed [PRODUCT_W-1:0] ii = product_reg[n*4*PRODUCT_W+2*PRODUCT_W+:PRODUCT_W];
      wire signed [PRODUCT_W-1:0] ir = product_reg[n*4*PRODUCT_W+PRODUCT_W+:PRODUCT_W];
      wire signed [PRODUCT_W-1:0] ri = product_reg[n*4*PRODUCT_W+:PRODUCT_W];

      always @(posedge clk) begin
        term_reg[n*2*TERM_W+TERM_W+:TERM_W] <= rr + ii;
        term_reg[n*2*TERM_W+:TERM_W] <= ir - ri;
      end
    end
  endgenerate

  // Add the 32 terms, one level per stage
  generate
    for (level = 0; level < TREE_LEVELS; level = level + 1) begin : g_tree
      localparam NEXT = (2 * LANES) >> (level + 1);
      localparam IN_W = TERM_W + level;
      localparam OUT_W = IN_W + 1;
      wire [2*NEXT*2*IN_W-1:0] terms;
      reg  [ NEXT*2*OUT_W-1:0] sum_reg;

      if (level == 0) begin : g_first
        assign terms = term_reg;
      end else begin : g_next
        assign terms = g_tree[level-1].sum_reg;
      end

      for (n = 0; n < NEXT; n = n + 1) begin : g_node
        wire signed [IN_W-1:0] left_re = terms[(2*n)*2*IN_W+IN_W+:IN_W];
        wire signed [IN_W-1:0] left_im = terms[(2*n)*2*IN_W+:IN_W];
        wire signed [IN_W-1:0] right_re = terms[(2*n+1)*2*IN_W+IN_W+:IN_W];
        wire signed [IN_W-1:0] right_im = terms[(2*n+1)*2*IN_W+:IN_W];

        always @(posedge clk) begin
          sum_reg[n*2*OUT_W+OUT_W+:OUT_W] <= left_re + right_re;
          sum_reg[n*2*OUT_W+:OUT_W] <= left_im + right_im;
        end
      end
    end
  endgenerate

  localparam TOTAL_W = TERM_W + TREE_LEVELS;

  wire signed [TOTAL_W-1:0] step_re = g_tree[TREE_LEVELS-1].sum_reg[TOTAL_W+:TOTAL_W];
  wire signed [TOTAL_W-1:0] step_im = g_tree[TREE_LEVELS-1].sum_reg[0+:TOTAL_W];

  // Accumulate the steps of the pass
  localparam PIPE = 3 + TREE_LEVELS;

  wire step_valid;
  wire step_first;
  wire step_last;
  wire [7:0] step_tag;

  rk_delay_ctl #(
      .WIDTH(3),
      .DEPTH(PIPE)
  ) u_step (
      .clk(clk),
      .rst_n(rst_n),
      .in_data({
        state_reg == RUN,
        state_reg == RUN && step_reg == 4'd0,
        state_reg == RUN && step_reg == STEPS - 1
      }),
      .out_data({step_valid, step_first, step_last})
  );

  rk_delay #(
      .WIDTH(8),
      .DEPTH(PIPE)
  ) u_step_tag (
      .clk     (clk),
      .in_data (pass_tag_reg),
      .out_data(step_tag)
  );

  reg signed  [SUM_W-1:0] acc_re_reg;
  reg signed  [SUM_W-1:0] acc_im_reg;

  wire signed [SUM_W-1:0] wide_re = {{(SUM_W - TOTAL_W) {step_re[TOTAL_W-1]}}, step_re};
  wire signed [SUM_W-1:0] wide_im = {{(SUM_W - TOTAL_W) {step_im[TOTAL_W-1]}}, step_im};
  wire signed [SUM_W-1:0] next_re = step_first ? wide_re : acc_re_reg + wide_re;
  wire signed [SUM_W-1:0] next_im = step_first ? wide_im : acc_im_reg + wide_im;

  always @(posedge clk) begin
    if (step_valid) begin
      acc_re_reg <= next_re;
      acc_im_reg <= next_im;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
      done_tag <= 8'd0;
    end else begin
      done <= step_valid && step_last;
      if (step_valid && step_last) begin
        done_tag <= step_tag;
      end
    end
  end

  always @(posedge clk) begin
    if (step_valid && step_last) begin
      peak_re <= next_re;
      peak_im <= next_im;
    end
  end

  // Correlate the two outputs of every training symbol for the frame angle
  // Output Y is turned by T_X conj(T_Y) / 2, or by its conjugate when crossed, so that each term is
  // o_X conj(o_Y) conj(T_X') T_Y' / 2. The sum is doubled on the way out.
  generate
    if (FRAME == 1) begin : g_frame
      reg [LANES*2*R_W-1:0] frame_x_reg;
      reg [LANES*2*(R_W+1)-1:0] frame_y_reg;
      reg [LANES*4*PRODUCT_W-1:0] frame_product_reg;
      reg [LANES*2*TERM_W-1:0] frame_term_reg;

      for (n = 0; n < LANES; n = n + 1) begin : g_frame_lane
        localparam [2*STEPS-1:0] CODES = frame_lane_codes(n);
        wire [ENTRY_W-1:0] entry = head[({1'b0, fine_reg}+n)*ENTRY_W+:ENTRY_W];
        wire [1:0] matched_code = CODES[step_reg*2+:2];
        wire [1:0] code = watch_cross ? 2'd0 - matched_code : matched_code;
        wire signed [R_W:0] oy_re = {entry[R_W+R_W-1], entry[R_W+:R_W]};
        wire signed [R_W:0] oy_im = {entry[R_W-1], entry[0+:R_W]};
        reg signed [R_W:0] turned_re;
        reg signed [R_W:0] turned_im;

        always @(*) begin
          case (code)
            2'd0: begin
              turned_re = oy_re;
              turned_im = oy_im;
            end
            2'd1: begin
              turned_re = -oy_im;
              turned_im = oy_re;
            end
            2'd2: begin
              turned_re = -oy_re;
              turned_im = -oy_im;
            end
            default: begin
              turned_re = oy_im;
              turned_im = -oy_re;
            end
          endcase
        end

        // Register the multiplier inputs, output X cleared outside the pass
        always @(posedge clk) begin
          frame_x_reg[n*2*R_W+:2*R_W] <= (state_reg == RUN) ? entry[2*R_W+:2*R_W] :
              {(2 * R_W) {1'b0}};
          frame_y_reg[n*2*(R_W+1)+:2*(R_W+1)] <= {turned_re, turned_im};
        end

        // Multiply
        wire signed [R_W-1:0] ox_re = frame_x_reg[n*2*R_W+R_W+:R_W];
        wire signed [R_W-1:0] ox_im = frame_x_reg[n*2*R_W+:R_W];
        wire signed [R_W:0] ty_re = frame_y_reg[n*2*(R_W+1)+(R_W+1)+:R_W+1];
        wire signed [R_W:0] ty_im = frame_y_reg[n*2*(R_W+1)+:R_W+1];
        wire signed [PRODUCT_W-1:0] rr = ox_re * ty_re;
        wire signed [PRODUCT_W-1:0] ii = ox_im * ty_im;
        wire signed [PRODUCT_W-1:0] ir = ox_im * ty_re;
        wire signed [PRODUCT_W-1:0] ri = ox_re * ty_im;

        always @(posedge clk) begin
          frame_product_reg[n*4*PRODUCT_W+:4*PRODUCT_W] <= {rr, ii, ir, ri};
        end

        // Form o_X conj(o_Y)
        wire signed [PRODUCT_W-1:0] p_rr = frame_product_reg[n*4*PRODUCT_W+3*PRODUCT_W+:PRODUCT_W];
        wire signed [PRODUCT_W-1:0] p_ii = frame_product_reg[n*4*PRODUCT_W+2*PRODUCT_W+:PRODUCT_W];
        wire signed [PRODUCT_W-1:0] p_ir = frame_product_reg[n*4*PRODUCT_W+PRODUCT_W+:PRODUCT_W];
        wire signed [PRODUCT_W-1:0] p_ri = frame_product_reg[n*4*PRODUCT_W+:PRODUCT_W];

        always @(posedge clk) begin
          frame_term_reg[n*2*TERM_W+TERM_W+:TERM_W] <= p_rr + p_ii;
          frame_term_reg[n*2*TERM_W+:TERM_W] <= p_ir - p_ri;
        end
      end

      // Add the 16 terms, one level per stage
      for (level = 0; level < FRAME_LEVELS; level = level + 1) begin : g_frame_tree
        localparam NEXT = LANES >> (level + 1);
        localparam IN_W = TERM_W + level;
        localparam OUT_W = IN_W + 1;
        wire [2*NEXT*2*IN_W-1:0] terms;
        reg  [ NEXT*2*OUT_W-1:0] sum_reg;

        if (level == 0) begin : g_first
          assign terms = frame_term_reg;
        end else begin : g_next
          assign terms = g_frame_tree[level-1].sum_reg;
        end

        for (n = 0; n < NEXT; n = n + 1) begin : g_node
          wire signed [IN_W-1:0] left_re = terms[(2*n)*2*IN_W+IN_W+:IN_W];
          wire signed [IN_W-1:0] left_im = terms[(2*n)*2*IN_W+:IN_W];
          wire signed [IN_W-1:0] right_re = terms[(2*n+1)*2*IN_W+IN_W+:IN_W];
          wire signed [IN_W-1:0] right_im = terms[(2*n+1)*2*IN_W+:IN_W];

          always @(posedge clk) begin
            sum_reg[n*2*OUT_W+OUT_W+:OUT_W] <= left_re + right_re;
            sum_reg[n*2*OUT_W+:OUT_W] <= left_im + right_im;
          end
        end
      end

      // Wait one stage more to meet the step controls of the peak tree
      localparam FRAME_STEP_W = TERM_W + FRAME_LEVELS;
      reg [2*FRAME_STEP_W-1:0] frame_step_reg;
      reg signed [SUM_W-1:0] frame_acc_re_reg;
      reg signed [SUM_W-1:0] frame_acc_im_reg;
      reg signed [SUM_W-2:0] frame_re_reg;
      reg signed [SUM_W-2:0] frame_im_reg;

      always @(posedge clk) begin
        frame_step_reg <= g_frame_tree[FRAME_LEVELS-1].sum_reg;
      end

      wire signed [FRAME_STEP_W-1:0] frame_step_re = frame_step_reg[FRAME_STEP_W+:FRAME_STEP_W];
      wire signed [FRAME_STEP_W-1:0] frame_step_im = frame_step_reg[0+:FRAME_STEP_W];
      wire signed [SUM_W-1:0] frame_wide_re = {
        {(SUM_W - FRAME_STEP_W) {frame_step_re[FRAME_STEP_W-1]}}, frame_step_re
      };
      wire signed [SUM_W-1:0] frame_wide_im = {
        {(SUM_W - FRAME_STEP_W) {frame_step_im[FRAME_STEP_W-1]}}, frame_step_im
      };
      wire signed [SUM_W-1:0] frame_next_re = step_first ? frame_wide_re :
          frame_acc_re_reg + frame_wide_re;
      wire signed [SUM_W-1:0] frame_next_im = step_first ? frame_wide_im :
          frame_acc_im_reg + frame_wide_im;

      always @(posedge clk) begin
        if (step_valid) begin
          frame_acc_re_reg <= frame_next_re;
          frame_acc_im_reg <= frame_next_im;
        end
        if (step_valid && step_last) begin
          frame_re_reg <= frame_next_re[SUM_W-2:0];
          frame_im_reg <= frame_next_im[SUM_W-2:0];
        end
      end

      // The sum of 240 terms fits 24 bits, so the doubled value fits the port
      assign frame_re = {frame_re_reg, 1'b0};
      assign frame_im = {frame_im_reg, 1'b0};
    end else begin : g_no_frame
      assign frame_re = 26'd0;
      assign frame_im = 26'd0;
    end
  endgenerate

endmodule
