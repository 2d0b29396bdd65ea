// Frame search and frequency estimation

`include "rk_defs.vh"
`include "rk_sync_tab.vh"

module rk_sync #(
    parameter LANE_SAMPLES = 160,
    parameter BLOCK_BEATS  = 1
) (
    input  wire                                                 clk,
    input  wire                                                 rst_n,
    input  wire                                                 s_valid,
    input  wire [                               `RK_BEAT_W-1:0] s_beat,
    input  wire [                                `RK_TAG_W-1:0] s_tag,
    input  wire [(`RK_BLOCK_SYMBOLS/BLOCK_BEATS)*`RK_SYM_W-1:0] s_x_re,
    input  wire [(`RK_BLOCK_SYMBOLS/BLOCK_BEATS)*`RK_SYM_W-1:0] s_x_im,
    input  wire [(`RK_BLOCK_SYMBOLS/BLOCK_BEATS)*`RK_SYM_W-1:0] s_y_re,
    input  wire [(`RK_BLOCK_SYMBOLS/BLOCK_BEATS)*`RK_SYM_W-1:0] s_y_im,
    input  wire [                                         15:0] cfg_thresh,
    input  wire [                                          3:0] cfg_miss_limit,
    input  wire                                                 restart,
    input  wire                                                 hold,
    output reg                                                  frame_lock,
    output reg  [                                          6:0] frame_sym,
    output reg  [                                `RK_TAG_W-1:0] frame_ref_tag,
    output reg                                                  frame_event,
    output reg                                                  frame_miss_event,
    output reg                                                  frame_loss_event,
    output reg                                                  det_valid,
    output reg  [                                          6:0] det_sym,
    output reg  [                                `RK_TAG_W-1:0] det_tag,
    output reg                                                  det_confirm,
    output reg                                                  det_drop,
    output reg  [                                         25:0] det_peak,
    output wire [                               `RK_FREQ_W-1:0] freq_word,
    output reg  [                                `RK_TAG_W-1:0] freq_tag,
    output reg                                                  freq_upd
);

  localparam SY = `RK_BLOCK_SYMBOLS / BLOCK_BEATS;
  localparam SYM_W = `RK_SYM_W;
  localparam TAG_W = `RK_TAG_W;
  localparam WINDOW = SY + 4;
  localparam CORR_DELAY = 5;
  localparam INDEX_W = 7;
  localparam HIT_W = 1 + INDEX_W + 26;
  localparam [INDEX_W-1:0] SY_INDEX = SY[INDEX_W-1:0];
  localparam LABEL_W = TAG_W + 2;
  localparam [1:0] LAST_BEAT = (BLOCK_BEATS == 4) ? 2'd3 : 2'd0;
  localparam [TAG_W-1:0] LOCK_EFFECT = 24;
  localparam [TAG_W-1:0] FREQ_EFFECT = `RK_EP_FREQ;

  localparam [1:0] SEARCH = 2'd0;
  localparam [1:0] CONFIRM = 2'd1;
  localparam [1:0] LOCKED = 2'd2;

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

  // verilator lint_off UNUSEDPARAM
  localparam LANE_CHECK = LANE_SAMPLES;
  // verilator lint_on UNUSEDPARAM

  reg  [SY*SYM_W-1:0] in_x_re_reg;
  reg  [SY*SYM_W-1:0] in_x_im_reg;
  reg  [SY*SYM_W-1:0] in_y_re_reg;
  reg  [SY*SYM_W-1:0] in_y_im_reg;
  reg  [ LABEL_W-1:0] in_label_reg;
  reg                 in_valid_reg;
  reg  [    SY*4-1:0] a_x_re_reg;
  reg  [    SY*4-1:0] a_x_im_reg;
  reg  [    SY*4-1:0] a_y_re_reg;
  reg  [    SY*4-1:0] a_y_im_reg;
  reg  [         3:0] last_x_re_reg;
  reg  [         3:0] last_x_im_reg;
  reg  [         3:0] last_y_re_reg;
  reg  [         3:0] last_y_im_reg;
  reg  [   SY*32-1:0] product_x_reg;
  reg  [   SY*32-1:0] product_y_reg;
  reg  [WINDOW*4-1:0] q_x_re_reg;
  reg  [WINDOW*4-1:0] q_x_im_reg;
  reg  [WINDOW*4-1:0] q_y_re_reg;
  reg  [WINDOW*4-1:0] q_y_im_reg;
  reg  [   SY*13-1:0] metric_xx_reg;
  reg  [   SY*13-1:0] metric_yy_reg;
  reg  [   SY*13-1:0] metric_xy_reg;
  reg  [   SY*13-1:0] metric_yx_reg;
  reg  [   SY*26-1:0] peak_reg;
  reg  [   SY*26-1:0] peak_late_reg;
  reg  [   SY*14-1:0] match_reg;
  reg  [   SY*14-1:0] cross_reg;
  reg  [SY*HIT_W-1:0] hit_reg;

  wire [    SY*4-1:0] dq_x_re;
  wire [    SY*4-1:0] dq_x_im;
  wire [    SY*4-1:0] dq_y_re;
  wire [    SY*4-1:0] dq_y_im;
  wire [   SY*12-1:0] corr_xx_re;
  wire [   SY*12-1:0] corr_xx_im;
  wire [   SY*12-1:0] corr_yy_re;
  wire [   SY*12-1:0] corr_yy_im;
  wire [   SY*12-1:0] corr_xy_re;
  wire [   SY*12-1:0] corr_xy_im;
  wire [   SY*12-1:0] corr_yx_re;
  wire [   SY*12-1:0] corr_yx_im;
  wire                product_valid;
  wire                q_valid;
  wire                corr_valid;
  wire [ LABEL_W-1:0] corr_label;
  wire                hit_valid;
  wire [ LABEL_W-1:0] hit_label;
  wire [   HIT_W-1:0] beat_hit;
  wire                beat_valid;
  wire [ LABEL_W-1:0] beat_label;

  genvar n;

  // Register the inputs
  always @(posedge clk) begin
    in_x_re_reg  <= s_x_re;
    in_x_im_reg  <= s_x_im;
    in_y_re_reg  <= s_y_re;
    in_y_im_reg  <= s_y_im;
    in_label_reg <= {s_tag, s_beat};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_valid;
    end
  end

  // Reduce every symbol to four bits
  generate
    for (n = 0; n < SY; n = n + 1) begin : g_reduce
      wire [3:0] x_re;
      wire [3:0] x_im;
      wire [3:0] y_re;
      wire [3:0] y_im;

      rk_rsat #(
          .IN_W (SYM_W),
          .OUT_W(4),
          .SHIFT(7)
      ) u_x_re (
          .in_value (in_x_re_reg[n*SYM_W+:SYM_W]),
          .out_value(x_re),
          .overflow ()
      );

      rk_rsat #(
          .IN_W (SYM_W),
          .OUT_W(4),
          .SHIFT(7)
      ) u_x_im (
          .in_value (in_x_im_reg[n*SYM_W+:SYM_W]),
          .out_value(x_im),
          .overflow ()
      );

      rk_rsat #(
          .IN_W (SYM_W),
          .OUT_W(4),
          .SHIFT(7)
      ) u_y_re (
          .in_value (in_y_re_reg[n*SYM_W+:SYM_W]),
          .out_value(y_re),
          .overflow ()
      );

      rk_rsat #(
          .IN_W (SYM_W),
          .OUT_W(4),
          .SHIFT(7)
      ) u_y_im (
          .in_value (in_y_im_reg[n*SYM_W+:SYM_W]),
          .out_value(y_im),
          .overflow ()
      );

      always @(posedge clk) begin
        a_x_re_reg[n*4+:4] <= x_re;
        a_x_im_reg[n*4+:4] <= x_im;
        a_y_re_reg[n*4+:4] <= y_re;
        a_y_im_reg[n*4+:4] <= y_im;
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
      .in_data (in_valid_reg),
      .out_data(a_valid)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      last_x_re_reg <= 4'd0;
      last_x_im_reg <= 4'd0;
      last_y_re_reg <= 4'd0;
      last_y_im_reg <= 4'd0;
    end else if (a_valid) begin
      last_x_re_reg <= a_x_re_reg[(SY-1)*4+:4];
      last_x_im_reg <= a_x_im_reg[(SY-1)*4+:4];
      last_y_re_reg <= a_y_re_reg[(SY-1)*4+:4];
      last_y_im_reg <= a_y_im_reg[(SY-1)*4+:4];
    end
  end

  // Form the differential products
  generate
    for (n = 0; n < SY; n = n + 1) begin : g_product
      wire signed [3:0] xr = a_x_re_reg[n*4+:4];
      wire signed [3:0] xi = a_x_im_reg[n*4+:4];
      wire signed [3:0] xpr = (n == 0) ? last_x_re_reg : a_x_re_reg[((n==0)?0 : n-1)*4+:4];
      wire signed [3:0] xpi = (n == 0) ? last_x_im_reg : a_x_im_reg[((n==0)?0 : n-1)*4+:4];
      wire signed [3:0] yr = a_y_re_reg[n*4+:4];
      wire signed [3:0] yi = a_y_im_reg[n*4+:4];
      wire signed [3:0] ypr = (n == 0) ? last_y_re_reg : a_y_re_reg[((n==0)?0 : n-1)*4+:4];
      wire signed [3:0] ypi = (n == 0) ? last_y_im_reg : a_y_im_reg[((n==0)?0 : n-1)*4+:4];

      wire signed [7:0] x_rr = xr * xpr;
      wire signed [7:0] x_ii = xi * xpi;
      wire signed [7:0] x_ir = xi * xpr;
      wire signed [7:0] x_ri = xr * xpi;
      wire signed [7:0] y_rr = yr * ypr;
      wire signed [7:0] y_ii = yi * ypi;
      wire signed [7:0] y_ir = yi * ypr;
      wire signed [7:0] y_ri = yr * ypi;

      always @(posedge clk) begin
        product_x_reg[n*32+:32] <= {x_rr, x_ii, x_ir, x_ri};
        product_y_reg[n*32+:32] <= {y_rr, y_ii, y_ir, y_ri};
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

  // Quantize the products and shift them into the window
  generate
    for (n = 0; n < SY; n = n + 1) begin : g_quantize
      wire signed [7:0] x_rr = product_x_reg[n*32+24+:8];
      wire signed [7:0] x_ii = product_x_reg[n*32+16+:8];
      wire signed [7:0] x_ir = product_x_reg[n*32+8+:8];
      wire signed [7:0] x_ri = product_x_reg[n*32+:8];
      wire signed [7:0] y_rr = product_y_reg[n*32+24+:8];
      wire signed [7:0] y_ii = product_y_reg[n*32+16+:8];
      wire signed [7:0] y_ir = product_y_reg[n*32+8+:8];
      wire signed [7:0] y_ri = product_y_reg[n*32+:8];
      wire signed [8:0] x_re = x_rr + x_ii;
      wire signed [8:0] x_im = x_ir - x_ri;
      wire signed [8:0] y_re = y_rr + y_ii;
      wire signed [8:0] y_im = y_ir - y_ri;

      rk_rsat #(
          .IN_W (9),
          .OUT_W(4),
          .SHIFT(3)
      ) u_x_re (
          .in_value (x_re),
          .out_value(dq_x_re[n*4+:4]),
          .overflow ()
      );

      rk_rsat #(
          .IN_W (9),
          .OUT_W(4),
          .SHIFT(3)
      ) u_x_im (
          .in_value (x_im),
          .out_value(dq_x_im[n*4+:4]),
          .overflow ()
      );

      rk_rsat #(
          .IN_W (9),
          .OUT_W(4),
          .SHIFT(3)
      ) u_y_re (
          .in_value (y_re),
          .out_value(dq_y_re[n*4+:4]),
          .overflow ()
      );

      rk_rsat #(
          .IN_W (9),
          .OUT_W(4),
          .SHIFT(3)
      ) u_y_im (
          .in_value (y_im),
          .out_value(dq_y_im[n*4+:4]),
          .overflow ()
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      q_x_re_reg <= {(WINDOW * 4) {1'b0}};
      q_x_im_reg <= {(WINDOW * 4) {1'b0}};
      q_y_re_reg <= {(WINDOW * 4) {1'b0}};
      q_y_im_reg <= {(WINDOW * 4) {1'b0}};
    end else if (product_valid) begin
      q_x_re_reg <= {dq_x_re, q_x_re_reg[WINDOW*4-1:SY*4]};
      q_x_im_reg <= {dq_x_im, q_x_im_reg[WINDOW*4-1:SY*4]};
      q_y_re_reg <= {dq_y_re, q_y_re_reg[WINDOW*4-1:SY*4]};
      q_y_im_reg <= {dq_y_im, q_y_im_reg[WINDOW*4-1:SY*4]};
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
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(q_valid),
      .in_re   (q_x_re_reg),
      .in_im   (q_x_im_reg),
      .out_a_re(corr_xx_re),
      .out_a_im(corr_xx_im),
      .out_b_re(corr_xy_re),
      .out_b_im(corr_xy_im)
  );

  rk_sync_corr #(
      .SY        (SY),
      .SEQUENCE_A(`RK_SYNC_DIFF_Y),
      .SEQUENCE_B(`RK_SYNC_DIFF_X)
  ) u_corr_y (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(q_valid),
      .in_re   (q_y_re_reg),
      .in_im   (q_y_im_reg),
      .out_a_re(corr_yy_re),
      .out_a_im(corr_yy_im),
      .out_b_re(corr_yx_re),
      .out_b_im(corr_yx_im)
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
      .in_data (in_label_reg),
      .out_data(corr_label)
  );

  // Apply the detection rule
  function [12:0] magnitude;
    input [11:0] re;
    input [11:0] im;
    reg [12:0] abs_re;
    reg [12:0] abs_im;
    begin
      abs_re = re[11] ? -{re[11], re} : {re[11], re};
      abs_im = im[11] ? -{im[11], im} : {im[11], im};
      magnitude = abs_re + abs_im;
    end
  endfunction

  generate
    for (n = 0; n < SY; n = n + 1) begin : g_metric
      wire [INDEX_W-1:0] position = n;
      wire signed [12:0] peak_re = $signed(corr_xx_re[n*12+:12]) + $signed(corr_yy_re[n*12+:12]);
      wire signed [12:0] peak_im = $signed(corr_xx_im[n*12+:12]) + $signed(corr_yy_im[n*12+:12]);

      always @(posedge clk) begin
        metric_xx_reg[n*13+:13] <= magnitude(corr_xx_re[n*12+:12], corr_xx_im[n*12+:12]);
        metric_yy_reg[n*13+:13] <= magnitude(corr_yy_re[n*12+:12], corr_yy_im[n*12+:12]);
        metric_xy_reg[n*13+:13] <= magnitude(corr_xy_re[n*12+:12], corr_xy_im[n*12+:12]);
        metric_yx_reg[n*13+:13] <= magnitude(corr_yx_re[n*12+:12], corr_yx_im[n*12+:12]);
        peak_reg[n*26+:26] <= {peak_re, peak_im};
        match_reg[n*14+:14] <= {1'b0, metric_xx_reg[n*13+:13]} + {1'b0, metric_yy_reg[n*13+:13]};
        cross_reg[n*14+:14] <= {1'b0, metric_xy_reg[n*13+:13]} + {1'b0, metric_yx_reg[n*13+:13]};
        peak_late_reg[n*26+:26] <= peak_reg[n*26+:26];
        hit_reg[n*HIT_W+:HIT_W] <= {
          ({2'b00, match_reg[n*14+:14]} >= cfg_thresh) && (match_reg[n*14+:14] > cross_reg[n*14+:14]),
          position,
          peak_late_reg[n*26+:26]
        };
      end
    end
  endgenerate

  rk_delay_ctl #(
      .WIDTH(1),
      .DEPTH(3)
  ) u_hit_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (corr_valid),
      .out_data(hit_valid)
  );

  rk_delay #(
      .WIDTH(LABEL_W),
      .DEPTH(3)
  ) u_hit_label (
      .clk     (clk),
      .in_data (corr_label),
      .out_data(hit_label)
  );

  // Pick the first detection of the beat
  wire [SELECT_SIZE*HIT_W-1:0] select_node[0:SELECT_LEVELS];

  generate
    for (n = 0; n < SELECT_SIZE; n = n + 1) begin : g_select_leaf
      if (n < SY) begin : g_used
        assign select_node[0][n*HIT_W+:HIT_W] = hit_reg[n*HIT_W+:HIT_W];
      end else begin : g_empty
        assign select_node[0][n*HIT_W+:HIT_W] = {HIT_W{1'b0}};
      end
    end
  endgenerate

  genvar level;

  generate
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
  endgenerate

  localparam SELECT_DELAY = (SELECT_LEVELS > 4) ? 2 : 1;

  reg [HIT_W-1:0] beat_hit_reg;

  always @(posedge clk) begin
    beat_hit_reg <= select_node[SELECT_LEVELS][HIT_W-1:0];
  end

  assign beat_hit = beat_hit_reg;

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
  reg [INDEX_W-1:0] block_index_reg;
  reg [25:0] block_peak_reg;
  reg result_valid_reg;
  reg result_found_reg;
  reg [INDEX_W-1:0] result_index_reg;
  reg [25:0] result_peak_reg;
  reg [TAG_W-1:0] result_tag_reg;

  wire [1:0] beat_number = beat_label[1:0];
  wire [TAG_W-1:0] beat_tag = beat_label[LABEL_W-1:2];
  wire [INDEX_W-1:0] beat_offset = beat_number * SY_INDEX;
  wire [INDEX_W-1:0] beat_index = beat_hit[HIT_W-2-:INDEX_W] + beat_offset;
  wire beat_first = beat_number == 2'd0;
  wire merged_found = beat_first ? beat_hit[HIT_W-1] : block_found_reg | beat_hit[HIT_W-1];
  wire take_beat = beat_hit[HIT_W-1] & (beat_first | ~block_found_reg);
  wire [INDEX_W-1:0] merged_index = take_beat ? beat_index : block_index_reg;
  wire [25:0] merged_peak = take_beat ? beat_hit[25:0] : block_peak_reg;

  always @(posedge clk) begin
    if (beat_valid) begin
      block_found_reg <= merged_found;
      block_index_reg <= merged_index;
      block_peak_reg  <= merged_peak;
    end
    result_found_reg <= merged_found;
    result_index_reg <= merged_index;
    result_peak_reg  <= merged_peak;
    result_tag_reg   <= beat_tag;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      result_valid_reg <= 1'b0;
    end else begin
      result_valid_reg <= beat_valid & (beat_number == LAST_BEAT);
    end
  end

  // Track frame lock
  reg [1:0] state_reg;
  reg [TAG_W-1:0] expect_tag_reg;
  reg [INDEX_W-1:0] expect_index_reg;
  reg [3:0] miss_reg;
  reg pend_valid_reg;
  reg [TAG_W-1:0] pend_tag_reg;
  reg pend_lock_reg;
  reg [6:0] pend_sym_reg;
  reg [TAG_W-1:0] pend_ref_reg;
  reg coarse_start_reg;
  reg [TAG_W-1:0] coarse_tag_reg;

  wire expected = result_valid_reg & (result_tag_reg == expect_tag_reg);
  wire match = expected & result_found_reg & (result_index_reg == expect_index_reg);
  wire [3:0] miss_next = miss_reg + 4'd1;
  wire lose = miss_next >= cfg_miss_limit;
  wire last_symbol = result_index_reg == 7'd119;
  wire [6:0] found_sym = last_symbol ? 7'd0 : result_index_reg + 7'd1;
  wire [TAG_W-1:0] found_ref = result_tag_reg - (last_symbol ? 8'd1 : 8'd2);
  wire apply_now = s_valid & (s_beat == 2'd0) & pend_valid_reg & (s_tag == pend_tag_reg);
  wire stopped = restart | hold;

  // Report every detection and every unconfirmed first detection
  always @(posedge clk) begin
    if (!rst_n) begin
      det_valid   <= 1'b0;
      det_sym     <= 7'd0;
      det_tag     <= {TAG_W{1'b0}};
      det_confirm <= 1'b0;
      det_drop    <= 1'b0;
    end else begin
      det_valid   <= result_valid_reg & result_found_reg & ~stopped;
      det_sym     <= found_sym;
      det_tag     <= found_ref;
      det_confirm <= match & (state_reg != SEARCH);
      det_drop    <= (state_reg == CONFIRM) & (stopped | (expected & ~match));
    end
  end

  always @(posedge clk) begin
    det_peak <= result_peak_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= SEARCH;
      expect_tag_reg <= {TAG_W{1'b0}};
      expect_index_reg <= {INDEX_W{1'b0}};
      miss_reg <= 4'd0;
      pend_valid_reg <= 1'b0;
      pend_tag_reg <= {TAG_W{1'b0}};
      pend_lock_reg <= 1'b0;
      pend_sym_reg <= 7'd0;
      pend_ref_reg <= {TAG_W{1'b0}};
      frame_lock <= 1'b0;
      frame_sym <= 7'd0;
      frame_ref_tag <= {TAG_W{1'b0}};
      frame_event <= 1'b0;
      frame_miss_event <= 1'b0;
      frame_loss_event <= 1'b0;
      coarse_start_reg <= 1'b0;
      coarse_tag_reg <= {TAG_W{1'b0}};
    end else begin
      frame_event <= 1'b0;
      frame_miss_event <= 1'b0;
      frame_loss_event <= 1'b0;
      coarse_start_reg <= 1'b0;

      // Apply a decision at its block
      if (apply_now) begin
        frame_lock <= pend_lock_reg;
        frame_sym <= pend_sym_reg;
        frame_ref_tag <= pend_ref_reg;
        pend_valid_reg <= 1'b0;
      end

      if (restart || hold) begin
        state_reg <= SEARCH;
        pend_valid_reg <= 1'b0;
        frame_lock <= 1'b0;
        frame_loss_event <= state_reg == LOCKED;
      end else if (result_valid_reg) begin
        case (state_reg)
          SEARCH: begin
            if (result_found_reg) begin
              state_reg <= CONFIRM;
              expect_tag_reg <= result_tag_reg + 8'd128;
              expect_index_reg <= result_index_reg;
            end
          end
          CONFIRM: begin
            if (match) begin
              state_reg <= LOCKED;
              expect_tag_reg <= result_tag_reg + 8'd128;
              miss_reg <= 4'd0;
              frame_event <= 1'b1;
              pend_valid_reg <= 1'b1;
              pend_tag_reg <= result_tag_reg + LOCK_EFFECT;
              pend_lock_reg <= 1'b1;
              pend_sym_reg <= found_sym;
              pend_ref_reg <= found_ref;
              coarse_start_reg <= 1'b1;
              coarse_tag_reg <= result_tag_reg + FREQ_EFFECT;
            end else if (expected && result_found_reg) begin
              expect_tag_reg   <= result_tag_reg + 8'd128;
              expect_index_reg <= result_index_reg;
            end else if (expected) begin
              state_reg <= SEARCH;
            end
          end
          LOCKED: begin
            if (match) begin
              expect_tag_reg <= result_tag_reg + 8'd128;
              miss_reg <= 4'd0;
              frame_event <= 1'b1;
            end else if (expected) begin
              expect_tag_reg <= result_tag_reg + 8'd128;
              miss_reg <= miss_next;
              frame_miss_event <= 1'b1;
              if (lose) begin
                state_reg <= SEARCH;
                frame_loss_event <= 1'b1;
                pend_valid_reg <= 1'b1;
                pend_tag_reg <= result_tag_reg + LOCK_EFFECT;
                pend_lock_reg <= 1'b0;
                pend_sym_reg <= frame_sym;
                pend_ref_reg <= frame_ref_tag;
              end
            end
          end
          default: begin
            state_reg <= SEARCH;
          end
        endcase
      end
    end
  end

  reg [25:0] coarse_peak_reg;

  always @(posedge clk) begin
    if (result_valid_reg && state_reg == CONFIRM && match) begin
      coarse_peak_reg <= result_peak_reg;
    end
  end

  // Measure the frame-long phase advance
  wire             fine_start;
  wire [     25:0] fine_re;
  wire [     25:0] fine_im;
  wire [TAG_W-1:0] fine_tag;

  rk_sync_fine #(
      .SY         (SY),
      .BLOCK_BEATS(BLOCK_BEATS)
  ) u_fine (
      .clk          (clk),
      .rst_n        (rst_n),
      .restart      (restart),
      .hold         (hold),
      .s_valid      (s_valid),
      .s_beat       (s_beat),
      .frame_lock   (frame_lock),
      .frame_sym    (frame_sym),
      .frame_ref_tag(frame_ref_tag),
      .in_valid     (in_valid_reg),
      .in_tag       (in_label_reg[LABEL_W-1:2]),
      .in_beat      (in_label_reg[1:0]),
      .in_x_re      (in_x_re_reg),
      .in_x_im      (in_x_im_reg),
      .in_y_re      (in_y_re_reg),
      .in_y_im      (in_y_im_reg),
      .fine_start   (fine_start),
      .fine_re      (fine_re),
      .fine_im      (fine_im),
      .fine_tag     (fine_tag)
  );

  // Compute angles and the word
  wire             coarse_done;
  wire [     17:0] coarse_angle;
  wire             fine_done;
  wire [     17:0] fine_angle;
  wire             word_done;
  wire [     20:0] word_value;
  reg  [TAG_W-1:0] word_tag_reg;

  rk_sync_cordic #(
      .IN_W(26)
  ) u_coarse_angle (
      .clk  (clk),
      .rst_n(rst_n),
      .start(coarse_start_reg),
      .in_x ({{13{coarse_peak_reg[25]}}, coarse_peak_reg[25:13]}),
      .in_y ({{13{coarse_peak_reg[12]}}, coarse_peak_reg[12:0]}),
      .done (coarse_done),
      .angle(coarse_angle)
  );

  rk_sync_cordic #(
      .IN_W(26)
  ) u_fine_angle (
      .clk  (clk),
      .rst_n(rst_n),
      .start(fine_start),
      .in_x (fine_re),
      .in_y (fine_im),
      .done (fine_done),
      .angle(fine_angle)
  );

  rk_sync_word u_word (
      .clk         (clk),
      .rst_n       (rst_n),
      .coarse_start(coarse_done),
      .fine_start  (fine_done),
      .angle       (coarse_done ? coarse_angle : fine_angle),
      .word_now    (word_value),
      .done        (word_done),
      .word        (word_value)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      word_tag_reg <= {TAG_W{1'b0}};
      freq_tag <= {TAG_W{1'b0}};
      freq_upd <= 1'b0;
    end else begin
      freq_upd <= word_done;
      if (coarse_done) begin
        word_tag_reg <= coarse_tag_reg;
      end else if (fine_done) begin
        word_tag_reg <= fine_tag;
      end
      if (word_done) begin
        freq_tag <= word_tag_reg;
      end
    end
  end

  assign freq_word = word_value;

endmodule
