// Frame search on differential signs

`include "rk_defs.vh"
`include "rk_sync_tab.vh"

module rk_sync_search #(
    parameter SY = 120,
    parameter BLOCK_BEATS = 1
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    in_valid,
    input  wire [ `RK_TAG_W+2-1:0] in_label,
    input  wire [SY*`RK_SYM_W-1:0] in_x_re,
    input  wire [SY*`RK_SYM_W-1:0] in_x_im,
    input  wire [SY*`RK_SYM_W-1:0] in_y_re,
    input  wire [SY*`RK_SYM_W-1:0] in_y_im,
    input  wire [            15:0] cfg_thresh,
    output wire                    result_valid,
    output wire                    result_found,
    output wire                    result_cross,
    output wire [             6:0] result_index,
    output wire [   `RK_TAG_W-1:0] result_tag
);

  localparam SYM_W = `RK_SYM_W;
  localparam TAG_W = `RK_TAG_W;
  localparam A_W = 5;
  localparam PRODUCT_W = 2 * A_W;
  localparam WINDOW = SY + 238;
  localparam CORR_DELAY = 4;
  localparam METRIC_DELAY = 4;
  localparam INDEX_W = 7;
  localparam HIT_W = 2 + INDEX_W;
  localparam TOTAL_W = 9;
  localparam [INDEX_W-1:0] SY_INDEX = SY[INDEX_W-1:0];
  localparam LABEL_W = TAG_W + 2;
  localparam [1:0] LAST_BEAT = (BLOCK_BEATS == 4) ? 2'd3 : 2'd0;

  function integer clog2;
    input integer value;
    integer shifted;
    begin
      clog2   = 0;
      shifted = value - 1;
      while (shifted > 0) begin
        clog2   = clog2 + 1;
        shifted = shifted >> 1;
      end
    end
  endfunction

  localparam SELECT_LEVELS = clog2(SY);
  localparam SELECT_SIZE = 1 << SELECT_LEVELS;

  reg  [        SY*A_W-1:0] a_x_re_reg;
  reg  [        SY*A_W-1:0] a_x_im_reg;
  reg  [        SY*A_W-1:0] a_y_re_reg;
  reg  [        SY*A_W-1:0] a_y_im_reg;
  reg  [           A_W-1:0] last_x_re_reg;
  reg  [           A_W-1:0] last_x_im_reg;
  reg  [           A_W-1:0] last_y_re_reg;
  reg  [           A_W-1:0] last_y_im_reg;
  reg  [SY*4*PRODUCT_W-1:0] product_x_reg;
  reg  [SY*4*PRODUCT_W-1:0] product_y_reg;
  reg  [        WINDOW-1:0] neg_x_re_reg;
  reg  [        WINDOW-1:0] neg_x_im_reg;
  reg  [        WINDOW-1:0] neg_y_re_reg;
  reg  [        WINDOW-1:0] neg_y_im_reg;
  reg  [        WINDOW-1:0] neg_sum_re_reg;
  reg  [        WINDOW-1:0] neg_sum_im_reg;
  reg  [        SY*8*8-1:0] size_reg;
  reg  [        SY*4*8-1:0] metric_reg;
  reg  [          SY*9-1:0] match_reg;
  reg  [          SY*9-1:0] cross_reg;
  reg  [  SY*2*TOTAL_W-1:0] total_reg;
  reg  [  SY*2*TOTAL_W-1:0] total_size_reg;
  reg  [    SY*TOTAL_W-1:0] total_metric_reg;
  reg  [      SY*HIT_W-1:0] hit_reg;

  wire [            SY-1:0] dq_x_re;
  wire [            SY-1:0] dq_x_im;
  wire [            SY-1:0] dq_y_re;
  wire [            SY-1:0] dq_y_im;
  wire [            SY-1:0] dq_sum_re;
  wire [            SY-1:0] dq_sum_im;
  wire [          SY*8-1:0] count_xx_re;
  wire [          SY*8-1:0] count_xx_im;
  wire [          SY*8-1:0] count_yy_re;
  wire [          SY*8-1:0] count_yy_im;
  wire [          SY*8-1:0] count_xy_re;
  wire [          SY*8-1:0] count_xy_im;
  wire [          SY*8-1:0] count_yx_re;
  wire [          SY*8-1:0] count_yx_im;
  wire [          SY*8-1:0] count_sum_x_re;
  wire [          SY*8-1:0] count_sum_x_im;
  wire [          SY*8-1:0] count_sum_y_re;
  wire [          SY*8-1:0] count_sum_y_im;
  wire                      product_valid;
  wire                      q_valid;
  wire                      corr_valid;
  wire [       LABEL_W-1:0] corr_label;
  wire                      hit_valid;
  wire [       LABEL_W-1:0] hit_label;
  wire [         HIT_W-1:0] beat_hit;
  wire                      beat_valid;
  wire [       LABEL_W-1:0] beat_label;

  genvar n;

  // Reduce every symbol to five bits
  generate
    for (n = 0; n < SY; n = n + 1) begin : g_reduce
      wire [A_W-1:0] x_re;
      wire [A_W-1:0] x_im;
      wire [A_W-1:0] y_re;
      wire [A_W-1:0] y_im;

      rk_rsat #(
          .IN_W (SYM_W),
          .OUT_W(A_W),
          .SHIFT(7)
      ) u_x_re (
          .in_value (in_x_re[n*SYM_W+:SYM_W]),
          .out_value(x_re),
          .overflow ()
      );

      rk_rsat #(
          .IN_W (SYM_W),
          .OUT_W(A_W),
          .SHIFT(7)
      ) u_x_im (
          .in_value (in_x_im[n*SYM_W+:SYM_W]),
          .out_value(x_im),
          .overflow ()
      );

      rk_rsat #(
          .IN_W (SYM_W),
          .OUT_W(A_W),
          .SHIFT(7)
      ) u_y_re (
          .in_value (in_y_re[n*SYM_W+:SYM_W]),
          .out_value(y_re),
          .overflow ()
      );

      rk_rsat #(
          .IN_W (SYM_W),
          .OUT_W(A_W),
          .SHIFT(7)
      ) u_y_im (
          .in_value (in_y_im[n*SYM_W+:SYM_W]),
          .out_value(y_im),
          .overflow ()
      );

      always @(posedge clk) begin
        a_x_re_reg[n*A_W+:A_W] <= x_re;
        a_x_im_reg[n*A_W+:A_W] <= x_im;
        a_y_re_reg[n*A_W+:A_W] <= y_re;
        a_y_im_reg[n*A_W+:A_W] <= y_im;
      end
    end
  endgenerate

  // Keep the last reduced symbol for the next beat
  wire a_valid;

  rk_delay_ctl #(
      .WIDTH(1),
      .DEPTH(1)
  ) u_a_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (in_valid),
      .out_data(a_valid)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      last_x_re_reg <= {A_W{1'b0}};
      last_x_im_reg <= {A_W{1'b0}};
      last_y_re_reg <= {A_W{1'b0}};
      last_y_im_reg <= {A_W{1'b0}};
    end else if (a_valid) begin
      last_x_re_reg <= a_x_re_reg[(SY-1)*A_W+:A_W];
      last_x_im_reg <= a_x_im_reg[(SY-1)*A_W+:A_W];
      last_y_re_reg <= a_y_re_reg[(SY-1)*A_W+:A_W];
      last_y_im_reg <= a_y_im_reg[(SY-1)*A_W+:A_W];
    end
  end

  // Form the differential products
  generate
    for (n = 0; n < SY; n = n + 1) begin : g_product
      localparam PREVIOUS = (n == 0) ? 0 : n - 1;
      wire signed [A_W-1:0] xr = a_x_re_reg[n*A_W+:A_W];
      wire signed [A_W-1:0] xi = a_x_im_reg[n*A_W+:A_W];
      wire signed [A_W-1:0] xpr = (n == 0) ? last_x_re_reg : a_x_re_reg[PREVIOUS*A_W+:A_W];
      wire signed [A_W-1:0] xpi = (n == 0) ? last_x_im_reg : a_x_im_reg[PREVIOUS*A_W+:A_W];
      wire signed [A_W-1:0] yr = a_y_re_reg[n*A_W+:A_W];
      wire signed [A_W-1:0] yi = a_y_im_reg[n*A_W+:A_W];
      wire signed [A_W-1:0] ypr = (n == 0) ? last_y_re_reg : a_y_re_reg[PREVIOUS*A_W+:A_W];
      wire signed [A_W-1:0] ypi = (n == 0) ? last_y_im_reg : a_y_im_reg[PREVIOUS*A_W+:A_W];

      wire signed [PRODUCT_W-1:0] x_rr = xr * xpr;
      wire signed [PRODUCT_W-1:0] x_ii = xi * xpi;
      wire signed [PRODUCT_W-1:0] x_ir = xi * xpr;
      wire signed [PRODUCT_W-1:0] x_ri = xr * xpi;
      wire signed [PRODUCT_W-1:0] y_rr = yr * ypr;
      wire signed [PRODUCT_W-1:0] y_ii = yi * ypi;
      wire signed [PRODUCT_W-1:0] y_ir = yi * ypr;
      wire signed [PRODUCT_W-1:0] y_ri = yr * ypi;

      always @(posedge clk) begin
        product_x_reg[n*4*PRODUCT_W+:4*PRODUCT_W] <= {x_rr, x_ii, x_ir, x_ri};
        product_y_reg[n*4*PRODUCT_W+:4*PRODUCT_W] <= {y_rr, y_ii, y_ir, y_ri};
      end
    end
  endgenerate

  rk_delay_ctl #(
      .WIDTH(1),
      .DEPTH(1)
  ) u_product_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (a_valid),
      .out_data(product_valid)
  );

  // Keep only the signs and shift them into the window
  generate
    for (n = 0; n < SY; n = n + 1) begin : g_sign
      wire signed [PRODUCT_W-1:0] x_rr = product_x_reg[n*4*PRODUCT_W+3*PRODUCT_W+:PRODUCT_W];
      wire signed [PRODUCT_W-1:0] x_ii = product_x_reg[n*4*PRODUCT_W+2*PRODUCT_W+:PRODUCT_W];
      wire signed [PRODUCT_W-1:0] x_ir = product_x_reg[n*4*PRODUCT_W+PRODUCT_W+:PRODUCT_W];
      wire signed [PRODUCT_W-1:0] x_ri = product_x_reg[n*4*PRODUCT_W+:PRODUCT_W];
      wire signed [PRODUCT_W-1:0] y_rr = product_y_reg[n*4*PRODUCT_W+3*PRODUCT_W+:PRODUCT_W];
      wire signed [PRODUCT_W-1:0] y_ii = product_y_reg[n*4*PRODUCT_W+2*PRODUCT_W+:PRODUCT_W];
      wire signed [PRODUCT_W-1:0] y_ir = product_y_reg[n*4*PRODUCT_W+PRODUCT_W+:PRODUCT_W];
      wire signed [PRODUCT_W-1:0] y_ri = product_y_reg[n*4*PRODUCT_W+:PRODUCT_W];
      wire signed [  PRODUCT_W:0] x_re = x_rr + x_ii;
      wire signed [  PRODUCT_W:0] x_im = x_ir - x_ri;
      wire signed [  PRODUCT_W:0] y_re = y_rr + y_ii;
      wire signed [  PRODUCT_W:0] y_im = y_ir - y_ri;
      wire signed [PRODUCT_W+1:0] sum_re = {x_re[PRODUCT_W], x_re} + {y_re[PRODUCT_W], y_re};
      wire signed [PRODUCT_W+1:0] sum_im = {x_im[PRODUCT_W], x_im} + {y_im[PRODUCT_W], y_im};

      assign dq_x_re[n] = x_re[PRODUCT_W];
      assign dq_x_im[n] = x_im[PRODUCT_W];
      assign dq_y_re[n] = y_re[PRODUCT_W];
      assign dq_y_im[n] = y_im[PRODUCT_W];
      assign dq_sum_re[n] = sum_re[PRODUCT_W+1];
      assign dq_sum_im[n] = sum_im[PRODUCT_W+1];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      neg_x_re_reg <= {WINDOW{1'b0}};
      neg_x_im_reg <= {WINDOW{1'b0}};
      neg_y_re_reg <= {WINDOW{1'b0}};
      neg_y_im_reg <= {WINDOW{1'b0}};
      neg_sum_re_reg <= {WINDOW{1'b0}};
      neg_sum_im_reg <= {WINDOW{1'b0}};
    end else if (product_valid) begin
      neg_x_re_reg <= {dq_x_re, neg_x_re_reg[WINDOW-1:SY]};
      neg_x_im_reg <= {dq_x_im, neg_x_im_reg[WINDOW-1:SY]};
      neg_y_re_reg <= {dq_y_re, neg_y_re_reg[WINDOW-1:SY]};
      neg_y_im_reg <= {dq_y_im, neg_y_im_reg[WINDOW-1:SY]};
      neg_sum_re_reg <= {dq_sum_re, neg_sum_re_reg[WINDOW-1:SY]};
      neg_sum_im_reg <= {dq_sum_im, neg_sum_im_reg[WINDOW-1:SY]};
    end
  end

  rk_delay_ctl #(
      .WIDTH(1),
      .DEPTH(1)
  ) u_q_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (product_valid),
      .out_data(q_valid)
  );

  // Correlate matched and crossed
  rk_sync_corr #(
      .SY        (SY),
      .SEQUENCE_A(`RK_SYNC_DIFF_X),
      .SEQUENCE_B(`RK_SYNC_DIFF_Y)
  ) u_corr_x (
      .clk      (clk),
      .in_neg_re(neg_x_re_reg),
      .in_neg_im(neg_x_im_reg),
      .out_a_re (count_xx_re),
      .out_a_im (count_xx_im),
      .out_b_re (count_xy_re),
      .out_b_im (count_xy_im)
  );

  rk_sync_corr #(
      .SY        (SY),
      .SEQUENCE_A(`RK_SYNC_DIFF_Y),
      .SEQUENCE_B(`RK_SYNC_DIFF_X)
  ) u_corr_y (
      .clk      (clk),
      .in_neg_re(neg_y_re_reg),
      .in_neg_im(neg_y_im_reg),
      .out_a_re (count_yy_re),
      .out_a_im (count_yy_im),
      .out_b_re (count_yx_re),
      .out_b_im (count_yx_im)
  );

  // Correlate the summed product with both sequences
  rk_sync_corr #(
      .SY        (SY),
      .SEQUENCE_A(`RK_SYNC_DIFF_X),
      .SEQUENCE_B(`RK_SYNC_DIFF_Y)
  ) u_corr_sum (
      .clk      (clk),
      .in_neg_re(neg_sum_re_reg),
      .in_neg_im(neg_sum_im_reg),
      .out_a_re (count_sum_x_re),
      .out_a_im (count_sum_x_im),
      .out_b_re (count_sum_y_re),
      .out_b_im (count_sum_y_im)
  );

  rk_delay_ctl #(
      .WIDTH(1),
      .DEPTH(CORR_DELAY)
  ) u_corr_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (q_valid),
      .out_data(corr_valid)
  );

  rk_delay #(
      .WIDTH(LABEL_W),
      .DEPTH(CORR_DELAY + 3)
  ) u_corr_label (
      .clk     (clk),
      .in_data (in_label),
      .out_data(corr_label)
  );

  // Apply the detection rule
  // The distance of a count from the middle is at most 239, so its top bit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  function [7:0] size;
    input [7:0] count;
    reg [8:0] twice;
    reg [8:0] distance;
    begin
      twice = {count, 1'b0};
      distance = (count >= 8'd120) ? twice - 9'd239 : 9'd239 - twice;
      size = distance[7:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Both sequences together give 478 terms, so the summed distance needs nine bits
  /* verilator lint_off UNUSEDSIGNAL */
  function [TOTAL_W-1:0] total_size;
    input [TOTAL_W-1:0] count;
    reg [TOTAL_W:0] twice;
    reg [TOTAL_W:0] distance;
    begin
      twice = {count, 1'b0};
      distance = (count >= 9'd239) ? twice - 10'd478 : 10'd478 - twice;
      total_size = distance[TOTAL_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function [7:0] larger;
    input [7:0] left;
    input [7:0] right;
    begin
      larger = (left >= right) ? left : right;
    end
  endfunction

  generate
    for (n = 0; n < SY; n = n + 1) begin : g_metric
      wire [INDEX_W-1:0] position = n;
      wire [7:0] m_xx = metric_reg[n*32+24+:8];
      wire [7:0] m_yy = metric_reg[n*32+16+:8];
      wire [7:0] m_xy = metric_reg[n*32+8+:8];
      wire [7:0] m_yx = metric_reg[n*32+:8];
      wire [8:0] match = match_reg[n*9+:9];
      wire [8:0] crossed = cross_reg[n*9+:9];
      wire [TOTAL_W-1:0] total_re = total_size_reg[n*2*TOTAL_W+TOTAL_W+:TOTAL_W];
      wire [TOTAL_W-1:0] total_im = total_size_reg[n*2*TOTAL_W+:TOTAL_W];
      wire [TOTAL_W-1:0] total_metric = total_metric_reg[n*TOTAL_W+:TOTAL_W];

      always @(posedge clk) begin
        size_reg[n*64+:64] <= {
          size(count_xx_re[n*8+:8]),
          size(count_xx_im[n*8+:8]),
          size(count_yy_re[n*8+:8]),
          size(count_yy_im[n*8+:8]),
          size(count_xy_re[n*8+:8]),
          size(count_xy_im[n*8+:8]),
          size(count_yx_re[n*8+:8]),
          size(count_yx_im[n*8+:8])
        };
        metric_reg[n*32+:32] <= {
          larger(size_reg[n*64+56+:8], size_reg[n*64+48+:8]),
          larger(size_reg[n*64+40+:8], size_reg[n*64+32+:8]),
          larger(size_reg[n*64+24+:8], size_reg[n*64+16+:8]),
          larger(size_reg[n*64+8+:8], size_reg[n*64+:8])
        };
        match_reg[n*9+:9] <= {1'b0, m_xx} + {1'b0, m_yy};
        cross_reg[n*9+:9] <= {1'b0, m_xy} + {1'b0, m_yx};
        total_reg[n*2*TOTAL_W+:2*TOTAL_W] <= {
          {1'b0, count_sum_x_re[n*8+:8]} + {1'b0, count_sum_y_re[n*8+:8]},
          {1'b0, count_sum_x_im[n*8+:8]} + {1'b0, count_sum_y_im[n*8+:8]}
        };
        total_size_reg[n*2*TOTAL_W+:2*TOTAL_W] <= {
          total_size(total_reg[n*2*TOTAL_W+TOTAL_W+:TOTAL_W]), total_size(total_reg[n*2*TOTAL_W+:TOTAL_W])
        };
        total_metric_reg[n*TOTAL_W+:TOTAL_W] <= (total_re >= total_im) ? total_re : total_im;
        hit_reg[n*HIT_W+:HIT_W] <= {
          {5'd0, total_metric, 2'b00} >= cfg_thresh, crossed > match, position
        };
      end
    end
  endgenerate

  rk_delay_ctl #(
      .WIDTH(1),
      .DEPTH(METRIC_DELAY)
  ) u_hit_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (corr_valid),
      .out_data(hit_valid)
  );

  rk_delay #(
      .WIDTH(LABEL_W),
      .DEPTH(METRIC_DELAY)
  ) u_hit_label (
      .clk     (clk),
      .in_data (corr_label),
      .out_data(hit_label)
  );

  // Pick the first detection of the beat
  localparam SELECT_DELAY = (SELECT_LEVELS > 4) ? 2 : 1;

  genvar level;

  generate
    if (1) begin : g_pick
      wire [SELECT_SIZE*HIT_W-1:0] select_node  [0:SELECT_LEVELS];
      reg  [            HIT_W-1:0] pick_out_reg;

      for (n = 0; n < SELECT_SIZE; n = n + 1) begin : g_select_leaf
        if (n < SY) begin : g_used
          assign select_node[0][n*HIT_W+:HIT_W] = hit_reg[n*HIT_W+:HIT_W];
        end else begin : g_empty
          assign select_node[0][n*HIT_W+:HIT_W] = {HIT_W{1'b0}};
        end
      end

      for (level = 0; level < SELECT_LEVELS; level = level + 1) begin : g_select
        localparam NEXT = SELECT_SIZE >> (level + 1);
        wire [NEXT*HIT_W-1:0] pick;

        for (n = 0; n < NEXT; n = n + 1) begin : g_node
          wire [HIT_W-1:0] left = select_node[level][2*n*HIT_W+:HIT_W];
          wire [HIT_W-1:0] right = select_node[level][(2*n+1)*HIT_W+:HIT_W];

          assign pick[n*HIT_W+:HIT_W] = left[HIT_W-1] ? left : right;
        end

        if (level == 3) begin : g_register
          reg [NEXT*HIT_W-1:0] pick_reg;

          always @(posedge clk) begin
            pick_reg <= pick;
          end

          assign select_node[level+1][NEXT*HIT_W-1:0] = pick_reg;
        end else begin : g_wire
          assign select_node[level+1][NEXT*HIT_W-1:0] = pick;
        end

        assign select_node[level+1][SELECT_SIZE*HIT_W-1:NEXT*HIT_W] = {((SELECT_SIZE - NEXT) * HIT_W) {1'b0}};
      end

      always @(posedge clk) begin
        pick_out_reg <= select_node[SELECT_LEVELS][HIT_W-1:0];
      end

      assign beat_hit = pick_out_reg;
    end
  endgenerate

  rk_delay_ctl #(
      .WIDTH(1),
      .DEPTH(SELECT_DELAY)
  ) u_beat_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (hit_valid),
      .out_data(beat_valid)
  );

  rk_delay #(
      .WIDTH(LABEL_W),
      .DEPTH(SELECT_DELAY)
  ) u_beat_label (
      .clk     (clk),
      .in_data (hit_label),
      .out_data(beat_label)
  );

  // Merge the beats of a block
  reg block_found_reg;
  reg block_cross_reg;
  reg [INDEX_W-1:0] block_index_reg;
  reg result_valid_reg;
  reg result_found_reg;
  reg result_cross_reg;
  reg [INDEX_W-1:0] result_index_reg;
  reg [TAG_W-1:0] result_tag_reg;

  wire [1:0] beat_number = beat_label[1:0];
  wire [TAG_W-1:0] beat_tag = beat_label[LABEL_W-1:2];
  wire [INDEX_W-1:0] beat_offset = beat_number * SY_INDEX;
  wire [INDEX_W-1:0] beat_index = beat_hit[INDEX_W-1:0] + beat_offset;
  wire beat_first = beat_number == 2'd0;
  wire merged_found = beat_first ? beat_hit[HIT_W-1] : block_found_reg | beat_hit[HIT_W-1];
  wire take_beat = beat_hit[HIT_W-1] & (beat_first | ~block_found_reg);
  wire [INDEX_W-1:0] merged_index = take_beat ? beat_index : block_index_reg;
  wire merged_cross = take_beat ? beat_hit[HIT_W-2] : block_cross_reg;

  // The first detection of the block carries its pairing
  always @(posedge clk) begin
    if (beat_valid) begin
      block_found_reg <= merged_found;
      block_index_reg <= merged_index;
      block_cross_reg <= merged_cross;
    end
    result_found_reg <= merged_found & ~merged_cross;
    result_cross_reg <= merged_found & merged_cross;
    result_index_reg <= merged_index;
    result_tag_reg   <= beat_tag;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      result_valid_reg <= 1'b0;
    end else begin
      result_valid_reg <= beat_valid & (beat_number == LAST_BEAT);
    end
  end

  assign result_valid = result_valid_reg;
  assign result_found = result_found_reg;
  assign result_cross = result_cross_reg;
  assign result_index = result_index_reg;
  assign result_tag   = result_tag_reg;

endmodule
