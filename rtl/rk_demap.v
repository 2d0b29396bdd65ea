// Max-log demapper

`include "rk_defs.vh"

module rk_demap #(
    parameter LANE_SAMPLES = 16,
    parameter BLOCK_BEATS  = 4
) (
    input  wire                                                 clk,
    input  wire                                                 rst_n,
    input  wire                                                 s_valid,
    input  wire [                               `RK_BEAT_W-1:0] s_beat,
    input  wire [                                `RK_TAG_W-1:0] s_tag,
    input  wire [  `RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] s_x_re,
    input  wire [  `RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] s_x_im,
    input  wire [  `RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] s_y_re,
    input  wire [  `RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] s_y_im,
    input  wire [                                         15:0] noise_scale,
    input  wire                                                 cfg_noise_ovr,
    input  wire                                                 mon_scale_valid,
    input  wire [                                `RK_TAG_W-1:0] mon_scale_tag,
    input  wire [                                         15:0] mon_scale_x,
    input  wire [                                         15:0] mon_scale_y,
    input  wire                                                 cfg_qam16,
    output wire                                                 beat_qam16,
    input  wire                                                 commit_pend,
    input  wire [                                `RK_TAG_W-1:0] commit_tag,
    output reg                                                  commit_done,
    input  wire                                                 frame_lock,
    input  wire [                                          6:0] frame_sym,
    // The frame block is the tag difference modulo 128
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                                `RK_TAG_W-1:0] frame_ref_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                                 m_llr_valid,
    output wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*4*`RK_LLR_W-1:0] m_llr_x,
    output wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*4*`RK_LLR_W-1:0] m_llr_y,
    output wire                                                 m_llr_sof,
    output wire [                                          6:0] m_llr_sof_pos,
    output wire                                                 m_llr_qam16,
    output wire                                                 m_llr_block
);

  // Both builds hand every unit the same parameter pair
  /* verilator lint_off UNUSEDPARAM */
  localparam LANE_CHECK = LANE_SAMPLES;
  /* verilator lint_on UNUSEDPARAM */

  localparam SY = `RK_BLOCK_SYMBOLS / BLOCK_BEATS;
  localparam SYM_W = `RK_SYM_W;
  localparam LLR_W = `RK_LLR_W;
  localparam DIMS = 4 * SY;
  localparam METRIC_W = 14;
  localparam SCALE_W = 18;
  localparam PROD_W = METRIC_W + SCALE_W + 1;
  localparam HALF_W = SCALE_W / 2;
  localparam PART_W = PROD_W - HALF_W;
  localparam ROUND_SHIFT = 15;
  localparam signed [PROD_W-1:0] ROUND_BIAS = 1 <<< (ROUND_SHIFT - 1);
  localparam QPSK_LEVEL = 572;
  localparam INNER_EDGE = 512;
  localparam LLR_MAX = 15;
  localparam [LLR_W-1:0] LLR_POS = 5'd15;
  localparam [LLR_W-1:0] LLR_NEG = 5'b10001;
  localparam [6:0] SY_SYMBOLS = SY[6:0];
  localparam CTL_W = 1 + 1 + 1 + 7;
  localparam GROUP_SYMBOLS = 6;
  localparam GROUPS = SY / GROUP_SYMBOLS;

  // Applied mode, scale select and scales
  reg                   qam16_reg;
  reg                   noise_ovr_reg;
  reg  [          15:0] ovr_scale_reg;
  reg  [          15:0] est_x_reg;
  reg  [          15:0] est_y_reg;
  reg                   est_pend_reg;
  reg  [ `RK_TAG_W-1:0] est_tag_reg;
  reg  [          15:0] est_next_x_reg;
  reg  [          15:0] est_next_y_reg;
  reg                   in_valid_reg;
  reg                   in_qam16_reg;
  reg                   in_sof_reg;
  reg  [           6:0] in_sof_pos_reg;
  reg                   in_first_reg;
  reg  [DIMS*SYM_W-1:0] in_dim_reg;
  reg  [          15:0] in_scale_x_reg;
  reg  [          15:0] in_scale_y_reg;

  wire                  first_beat;
  wire                  commit_hit;
  wire                  est_hit;
  wire                  beat_ovr;
  wire [          15:0] beat_ovr_scale;
  wire [          15:0] beat_est_x;
  wire [          15:0] beat_est_y;
  wire [           6:0] beat_base;
  wire                  frame_block_zero;
  wire                  sof_in_beat;
  wire [DIMS*SYM_W-1:0] dims;

  assign first_beat = s_valid && (s_beat == {`RK_BEAT_W{1'b0}});
  assign commit_hit = first_beat && commit_pend && (s_tag == commit_tag);
  assign est_hit = first_beat && est_pend_reg && (s_tag == est_tag_reg);
  assign beat_qam16 = commit_hit ? cfg_qam16 : qam16_reg;
  assign beat_ovr = commit_hit ? cfg_noise_ovr : noise_ovr_reg;
  assign beat_ovr_scale = commit_hit ? noise_scale : ovr_scale_reg;
  assign beat_est_x = est_hit ? est_next_x_reg : est_x_reg;
  assign beat_est_y = est_hit ? est_next_y_reg : est_y_reg;

  // The estimates start from the override value until the first window arrives
  always @(posedge clk) begin
    if (!rst_n) begin
      qam16_reg     <= cfg_qam16;
      noise_ovr_reg <= cfg_noise_ovr;
      ovr_scale_reg <= noise_scale;
      est_x_reg     <= noise_scale;
      est_y_reg     <= noise_scale;
      est_pend_reg  <= 1'b0;
      commit_done   <= 1'b0;
    end else begin
      commit_done <= commit_hit;
      if (commit_hit) begin
        qam16_reg     <= cfg_qam16;
        noise_ovr_reg <= cfg_noise_ovr;
        ovr_scale_reg <= noise_scale;
      end
      if (est_hit) begin
        est_x_reg <= est_next_x_reg;
        est_y_reg <= est_next_y_reg;
      end
      if (mon_scale_valid) begin
        est_pend_reg <= 1'b1;
      end else if (est_hit) begin
        est_pend_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (mon_scale_valid) begin
      est_tag_reg    <= mon_scale_tag;
      est_next_x_reg <= mon_scale_x;
      est_next_y_reg <= mon_scale_y;
    end
  end

  // Frame sideband of the beat
  assign beat_base = s_beat * SY_SYMBOLS;
  assign frame_block_zero = (s_tag[6:0] == frame_ref_tag[6:0]);
  assign sof_in_beat = frame_lock && frame_block_zero && (frame_sym >= beat_base) &&
      (frame_sym < beat_base + SY_SYMBOLS);

  // Group the dimensions as x_re x_im y_re y_im
  assign dims = {s_y_im, s_y_re, s_x_im, s_x_re};

  // Input stage
  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg   <= 1'b0;
      in_qam16_reg   <= 1'b0;
      in_sof_reg     <= 1'b0;
      in_sof_pos_reg <= 7'd0;
      in_first_reg   <= 1'b0;
    end else begin
      in_valid_reg   <= s_valid;
      in_first_reg   <= first_beat;
      in_qam16_reg   <= beat_qam16;
      in_sof_reg     <= s_valid && sof_in_beat;
      in_sof_pos_reg <= (s_valid && sof_in_beat) ? frame_sym - beat_base : 7'd0;
    end
  end

  always @(posedge clk) begin
    in_dim_reg     <= dims;
    in_scale_x_reg <= beat_ovr ? beat_ovr_scale : beat_est_x;
    in_scale_y_reg <= beat_ovr ? beat_ovr_scale : beat_est_y;
  end

  // Scale per mode and polarization
  reg  [25:0] qpsk_x_reg;
  reg  [25:0] qpsk_y_reg;
  reg  [15:0] delay_x_reg;
  reg  [15:0] delay_y_reg;
  // The rounded fraction is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [25:0] rounded_x;
  wire [25:0] rounded_y;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        qam16_d1;

  always @(posedge clk) begin
    qpsk_x_reg  <= in_scale_x_reg * QPSK_LEVEL[9:0];
    qpsk_y_reg  <= in_scale_y_reg * QPSK_LEVEL[9:0];
    delay_x_reg <= in_scale_x_reg;
    delay_y_reg <= in_scale_y_reg;
  end

  assign rounded_x = qpsk_x_reg + 26'd128;
  assign rounded_y = qpsk_y_reg + 26'd128;

  // Copy the scale per group of six symbols to keep the fan-out of each copy small
  reg [GROUPS*SCALE_W-1:0] scale_x_reg;
  reg [GROUPS*SCALE_W-1:0] scale_y_reg;

  genvar group;

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      always @(posedge clk) begin
        scale_x_reg[group*SCALE_W+:SCALE_W] <= qam16_d1 ? {2'b00, delay_x_reg} : rounded_x[25:8];
        scale_y_reg[group*SCALE_W+:SCALE_W] <= qam16_d1 ? {2'b00, delay_y_reg} : rounded_y[25:8];
      end
    end
  endgenerate

  // Side pipeline of mode, valid and sideband
  wire [CTL_W-1:0] ctl_in = {in_qam16_reg, in_sof_reg, in_first_reg, in_sof_pos_reg};
  wire [CTL_W-1:0] ctl_d1;
  wire [CTL_W-1:0] ctl_out;
  wire             valid_out;

  rk_delay_ctl #(
      .WIDTH(CTL_W),
      .DEPTH(1)
  ) u_ctl_d1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (ctl_in),
      .out_data(ctl_d1)
  );

  rk_delay_ctl #(
      .WIDTH(CTL_W),
      .DEPTH(3)
  ) u_ctl_out (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (ctl_d1),
      .out_data(ctl_out)
  );

  rk_delay_ctl #(
      .WIDTH(1),
      .DEPTH(4)
  ) u_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (in_valid_reg),
      .out_data(valid_out)
  );

  // Gate the strobes with rst_n, because their registers clear one cycle into the reset
  assign m_llr_valid   = valid_out & rst_n;

  assign qam16_d1      = ctl_d1[CTL_W-1];

  assign m_llr_qam16   = ctl_out[CTL_W-1];
  assign m_llr_sof     = ctl_out[CTL_W-2] & rst_n;
  assign m_llr_block   = ctl_out[CTL_W-3] & m_llr_valid;
  assign m_llr_sof_pos = ctl_out[6:0];

  // Per-dimension metrics and LLRs
  genvar dim;

  generate
    for (dim = 0; dim < DIMS; dim = dim + 1) begin : g_dim
      localparam POL = dim / (2 * SY);
      localparam PART = (dim / SY) % 2;
      localparam SYMBOL = dim % SY;
      localparam SIGN_LANE = SYMBOL * 4 + PART;
      localparam MAG_LANE = SYMBOL * 4 + 2 + PART;
      localparam GROUP = SYMBOL / GROUP_SYMBOLS;

      wire signed [SYM_W-1:0] value = in_dim_reg[dim*SYM_W+:SYM_W];
      wire signed [METRIC_W-1:0] value_ext = {{(METRIC_W - SYM_W) {value[SYM_W-1]}}, value};
      wire signed [METRIC_W-1:0] outer_pos = (value_ext <<< 1) - INNER_EDGE;
      wire signed [METRIC_W-1:0] outer_neg = (value_ext <<< 1) + INNER_EDGE;
      wire signed [METRIC_W-1:0] mag_pos = INNER_EDGE - value_ext;
      wire signed [METRIC_W-1:0] mag_neg = INNER_EDGE + value_ext;
      wire above = value_ext > INNER_EDGE;
      wire below = value_ext < -INNER_EDGE;

      reg signed [METRIC_W-1:0] sign_metric_reg;
      reg signed [METRIC_W-1:0] mag_metric_reg;
      reg signed [METRIC_W-1:0] sign_operand_reg;
      reg signed [METRIC_W-1:0] mag_operand_reg;
      reg signed [PART_W-1:0] sign_low_reg;
      reg signed [PART_W-1:0] sign_high_reg;
      reg signed [PART_W-1:0] mag_low_reg;
      reg signed [PART_W-1:0] mag_high_reg;
      reg [LLR_W-1:0] sign_llr_reg;
      reg [LLR_W-1:0] mag_llr_reg;

      wire [SCALE_W-1:0] scale_operand = (POL == 0) ? scale_x_reg[GROUP*SCALE_W+:SCALE_W] :
          scale_y_reg[GROUP*SCALE_W+:SCALE_W];
      wire signed [HALF_W:0] scale_low = {1'b0, scale_operand[HALF_W-1:0]};
      wire signed [HALF_W:0] scale_high = {1'b0, scale_operand[SCALE_W-1:HALF_W]};

      wire signed [PROD_W-1:0] sign_low_ext = {
        {(PROD_W - PART_W) {sign_low_reg[PART_W-1]}}, sign_low_reg
      };
      wire signed [PROD_W-1:0] sign_high_ext = {sign_high_reg, {HALF_W{1'b0}}};
      wire signed [PROD_W-1:0] mag_low_ext = {
        {(PROD_W - PART_W) {mag_low_reg[PART_W-1]}}, mag_low_reg
      };
      wire signed [PROD_W-1:0] mag_high_ext = {mag_high_reg, {HALF_W{1'b0}}};

      // Join the partial products and round, dropping the fraction
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [PROD_W-1:0] sign_rounded = sign_high_ext + sign_low_ext + ROUND_BIAS;
      wire signed [PROD_W-1:0] mag_rounded = mag_high_ext + mag_low_ext + ROUND_BIAS;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [PROD_W-ROUND_SHIFT-1:0] sign_shifted = sign_rounded[PROD_W-1:ROUND_SHIFT];
      wire signed [PROD_W-ROUND_SHIFT-1:0] mag_shifted = mag_rounded[PROD_W-1:ROUND_SHIFT];

      // Select the metric of the mode
      always @(posedge clk) begin
        if (!in_qam16_reg) begin
          sign_metric_reg <= value_ext;
          mag_metric_reg  <= {METRIC_W{1'b0}};
        end else begin
          sign_metric_reg <= above ? outer_pos : (below ? outer_neg : value_ext);
          mag_metric_reg  <= value[SYM_W-1] ? mag_neg : mag_pos;
        end
      end

      // Multiply by the low and high halves of the scale
      always @(posedge clk) begin
        sign_operand_reg <= sign_metric_reg;
        mag_operand_reg  <= mag_metric_reg;
        sign_low_reg     <= sign_operand_reg * scale_low;
        sign_high_reg    <= sign_operand_reg * scale_high;
        mag_low_reg      <= mag_operand_reg * scale_low;
        mag_high_reg     <= mag_operand_reg * scale_high;
      end

      // Round and saturate to the LLR word
      always @(posedge clk) begin
        if (sign_shifted > LLR_MAX) begin
          sign_llr_reg <= LLR_POS;
        end else if (sign_shifted < -LLR_MAX) begin
          sign_llr_reg <= LLR_NEG;
        end else begin
          sign_llr_reg <= sign_shifted[LLR_W-1:0];
        end
        if (mag_shifted > LLR_MAX) begin
          mag_llr_reg <= LLR_POS;
        end else if (mag_shifted < -LLR_MAX) begin
          mag_llr_reg <= LLR_NEG;
        end else begin
          mag_llr_reg <= mag_shifted[LLR_W-1:0];
        end
      end

      if (POL == 0) begin : g_x
        assign m_llr_x[SIGN_LANE*LLR_W+:LLR_W] = sign_llr_reg;
        assign m_llr_x[MAG_LANE*LLR_W+:LLR_W]  = mag_llr_reg;
      end else begin : g_y
        assign m_llr_y[SIGN_LANE*LLR_W+:LLR_W] = sign_llr_reg;
        assign m_llr_y[MAG_LANE*LLR_W+:LLR_W]  = mag_llr_reg;
      end
    end
  endgenerate

endmodule
