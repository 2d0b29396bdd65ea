// Carrier phase derotation

`include "rk_defs.vh"
`include "rk_cpr_tab.vh"

module rk_cpr_derotate #(
    parameter SY      = 120,
    parameter LABEL_W = 27
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    s_valid,
    input  wire [  `RK_BEAT_W-1:0] s_beat,
    input  wire [   `RK_TAG_W-1:0] s_tag,
    input  wire [SY*`RK_SYM_W-1:0] s_x_re,
    input  wire [SY*`RK_SYM_W-1:0] s_x_im,
    input  wire [SY*`RK_SYM_W-1:0] s_y_re,
    input  wire [SY*`RK_SYM_W-1:0] s_y_im,
    input  wire [  `RK_FREQ_W-1:0] freq_word,
    input  wire [   `RK_TAG_W-1:0] freq_tag,
    input  wire                    freq_upd,
    input  wire                    frame_lock,
    input  wire                    frame_conf,
    input  wire [             6:0] frame_sym,
    input  wire [   `RK_TAG_W-1:0] frame_ref_tag,
    input  wire                    cfg_qam16,
    input  wire                    commit_pend,
    input  wire [   `RK_TAG_W-1:0] commit_tag,
    output wire                    out_valid,
    output wire [     LABEL_W-1:0] out_label,
    output wire [          SY-1:0] out_qam16,
    output wire [       SY*10-1:0] out_u_x_re,
    output wire [       SY*10-1:0] out_u_x_im,
    output wire [       SY*10-1:0] out_u_y_re,
    output wire [       SY*10-1:0] out_u_y_im,
    output wire [SY*`RK_SYM_W-1:0] out_x_re,
    output wire [SY*`RK_SYM_W-1:0] out_x_im,
    output wire [SY*`RK_SYM_W-1:0] out_y_re,
    output wire [SY*`RK_SYM_W-1:0] out_y_im,
    output wire [       SY*16-1:0] out_theta16
);

  localparam SYM_W = `RK_SYM_W;
  localparam TAG_W = `RK_TAG_W;
  localparam ACC_W = 23;
  localparam U_W = 10;
  localparam [7:0] SY_STEP = SY[7:0];
  localparam [14*256-1:0] ROT_COS = `RK_CPR_ROT_C;
  localparam [14*256-1:0] ROT_SIN = `RK_CPR_ROT_S;

  reg  [  SY*SYM_W-1:0] in_x_re_reg;
  reg  [  SY*SYM_W-1:0] in_x_im_reg;
  reg  [  SY*SYM_W-1:0] in_y_re_reg;
  reg  [  SY*SYM_W-1:0] in_y_im_reg;
  reg  [   LABEL_W-1:0] in_label_reg;
  reg                   in_valid_reg;
  reg                   block_conf_reg;
  reg                   block_lock_reg;
  reg  [           6:0] block_sym_reg;
  reg  [     TAG_W-1:0] block_ref_reg;
  reg                   block_qam16_reg;
  reg                   qam16_reg;
  reg  [        SY-1:0] symbol_qam16_reg;

  reg  [`RK_FREQ_W-1:0] pend_word_reg;
  reg  [     TAG_W-1:0] pend_tag_reg;
  reg                   pend_valid_reg;
  reg  [  SY*ACC_W-1:0] pend_offset_reg;
  reg  [     ACC_W-1:0] pend_step_reg;
  reg  [  SY*ACC_W-1:0] active_offset_reg;
  reg  [     ACC_W-1:0] active_step_reg;
  reg  [     ACC_W-1:0] accum_reg;
  // The six low phase bits only carry into the rounding
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [  SY*ACC_W-1:0] theta_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [     SY*10-1:0] index_reg;
  reg  [     SY*16-1:0] theta16_reg;
  reg  [     SY*14-1:0] rot_cos_reg;
  reg  [     SY*14-1:0] rot_sin_reg;
  reg  [    SY*U_W-1:0] u_x_re_reg;
  reg  [    SY*U_W-1:0] u_x_im_reg;
  reg  [    SY*U_W-1:0] u_y_re_reg;
  reg  [    SY*U_W-1:0] u_y_im_reg;

  wire                  first_beat;
  wire                  commit_now;
  wire                  block_qam16;
  wire                  freq_switch;
  wire [  SY*ACC_W-1:0] offset_use;
  wire [     ACC_W-1:0] step_use;
  wire [  SY*SYM_W-1:0] rot_x_re;
  wire [  SY*SYM_W-1:0] rot_x_im;
  wire [  SY*SYM_W-1:0] rot_y_re;
  wire [  SY*SYM_W-1:0] rot_y_im;

  genvar n;

  // Take the block context with beat 0
  assign first_beat  = s_valid & (s_beat == {`RK_BEAT_W{1'b0}});
  assign commit_now  = first_beat & commit_pend & (s_tag == commit_tag);
  assign block_qam16 = commit_now ? cfg_qam16 : qam16_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      qam16_reg <= cfg_qam16;
      block_lock_reg <= 1'b0;
      block_conf_reg <= 1'b0;
      block_sym_reg <= 7'd0;
      block_ref_reg <= {TAG_W{1'b0}};
      block_qam16_reg <= cfg_qam16;
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_valid;
      if (first_beat) begin
        qam16_reg <= block_qam16;
        block_lock_reg <= frame_lock;
        block_conf_reg <= frame_conf;
        block_sym_reg <= frame_sym;
        block_ref_reg <= frame_ref_tag;
        block_qam16_reg <= block_qam16;
      end
    end
  end

  always @(posedge clk) begin
    in_x_re_reg <= s_x_re;
    in_x_im_reg <= s_x_im;
    in_y_re_reg <= s_y_re;
    in_y_im_reg <= s_y_im;
    if (first_beat) begin
      in_label_reg <= {s_tag, s_beat, frame_lock, frame_sym, frame_conf, frame_ref_tag, block_qam16};
    end else begin
      in_label_reg <= {
        s_tag, s_beat, block_lock_reg, block_sym_reg, block_conf_reg, block_ref_reg, block_qam16_reg
      };
    end
  end

  // Use the QPSK metric on training and pilot symbols
  wire       beat_lock = first_beat ? frame_lock : block_lock_reg;
  wire [6:0] beat_sym = first_beat ? frame_sym : block_sym_reg;
  wire [6:0] beat_frame = s_tag[6:0] - (first_beat ? frame_ref_tag[6:0] : block_ref_reg[6:0]);
  wire [6:0] beat_base = s_beat * SY[6:0];

  generate
    for (n = 0; n < SY; n = n + 1) begin : g_known
      localparam [6:0] OFFSET = n;
      wire [6:0] index = beat_base + OFFSET;
      wire known = beat_lock & (((beat_frame == 7'd0) & (index >= beat_sym)) | (beat_frame == 7'd1) |
          ((beat_frame == 7'd2) & (index < beat_sym)) | ((beat_frame >= 7'd2) & (index == beat_sym)));

      always @(posedge clk) begin
        symbol_qam16_reg[n] <= (first_beat ? block_qam16 : block_qam16_reg) & ~known;
      end
    end
  endgenerate

  // Hold pending and active words
  assign freq_switch = first_beat & pend_valid_reg & (s_tag == pend_tag_reg);
  assign offset_use = freq_switch ? pend_offset_reg : active_offset_reg;
  assign step_use = freq_switch ? pend_step_reg : active_step_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_word_reg <= {`RK_FREQ_W{1'b0}};
      pend_tag_reg <= {TAG_W{1'b0}};
      pend_valid_reg <= 1'b0;
      active_offset_reg <= {(SY * ACC_W) {1'b0}};
      active_step_reg <= {ACC_W{1'b0}};
      accum_reg <= {ACC_W{1'b0}};
    end else begin
      if (freq_switch) begin
        active_offset_reg <= pend_offset_reg;
        active_step_reg <= pend_step_reg;
        pend_valid_reg <= 1'b0;
      end
      if (freq_upd) begin
        pend_word_reg  <= freq_word;
        pend_tag_reg   <= freq_tag;
        pend_valid_reg <= 1'b1;
      end
      if (s_valid) begin
        accum_reg <= accum_reg + step_use;
      end
    end
  end

  // Precompute symbol offsets
  generate
    for (n = 0; n < SY; n = n + 1) begin : g_offset
      localparam [7:0] POSITION = n;
      wire signed [ACC_W-1:0] word_wide = {
        {(ACC_W - `RK_FREQ_W) {pend_word_reg[`RK_FREQ_W-1]}}, pend_word_reg
      };

      always @(posedge clk) begin
        pend_offset_reg[n*ACC_W+:ACC_W] <= word_wide * $signed(POSITION);
      end
    end
  endgenerate

  wire signed [ACC_W-1:0] step_wide = {
    {(ACC_W - `RK_FREQ_W) {pend_word_reg[`RK_FREQ_W-1]}}, pend_word_reg
  };

  always @(posedge clk) begin
    pend_step_reg <= step_wide * $signed(SY_STEP);
  end

  // Look up the symbol rotation
  generate
    for (n = 0; n < SY; n = n + 1) begin : g_theta
      wire [ACC_W-1:6] theta = theta_reg[n*ACC_W+6+:ACC_W-6];
      wire [1:0] quarter = index_reg[n*10+8+:2];
      wire [13:0] table_cos = ROT_COS[index_reg[n*10+:8]*14+:14];
      wire [13:0] table_sin = ROT_SIN[index_reg[n*10+:8]*14+:14];

      always @(posedge clk) begin
        theta_reg[n*ACC_W+:ACC_W] <= accum_reg + offset_use[n*ACC_W+:ACC_W];
        index_reg[n*10+:10] <= theta[ACC_W-1:13] + {9'd0, theta[12]};
        theta16_reg[n*16+:16] <= theta[ACC_W-1:7] + {15'd0, theta[6]};
      end

      // Derotation takes the conjugate, so the sine enters negated
      always @(posedge clk) begin
        case (quarter)
          2'd0: begin
            rot_cos_reg[n*14+:14] <= table_cos;
            rot_sin_reg[n*14+:14] <= -table_sin;
          end
          2'd1: begin
            rot_cos_reg[n*14+:14] <= -table_sin;
            rot_sin_reg[n*14+:14] <= -table_cos;
          end
          2'd2: begin
            rot_cos_reg[n*14+:14] <= -table_cos;
            rot_sin_reg[n*14+:14] <= table_sin;
          end
          default: begin
            rot_cos_reg[n*14+:14] <= table_sin;
            rot_sin_reg[n*14+:14] <= table_cos;
          end
        endcase
      end
    end
  endgenerate

  rk_delay #(
      .WIDTH(4 * SY * SYM_W),
      .DEPTH(2)
  ) u_rot_symbols (
      .clk     (clk),
      .in_data ({in_x_re_reg, in_x_im_reg, in_y_re_reg, in_y_im_reg}),
      .out_data({rot_x_re, rot_x_im, rot_y_re, rot_y_im})
  );

  generate
    for (n = 0; n < SY; n = n + 1) begin : g_derotate
      wire [SYM_W-1:0] r_x_re;
      wire [SYM_W-1:0] r_x_im;
      wire [SYM_W-1:0] r_y_re;
      wire [SYM_W-1:0] r_y_im;
      wire [  U_W-1:0] q_x_re;
      wire [  U_W-1:0] q_x_im;
      wire [  U_W-1:0] q_y_re;
      wire [  U_W-1:0] q_y_im;

      rk_cmul #(
          .A_W  (SYM_W),
          .B_W  (14),
          .OUT_W(SYM_W),
          .SHIFT(12)
      ) u_derotate_x (
          .clk (clk),
          .a_re(rot_x_re[n*SYM_W+:SYM_W]),
          .a_im(rot_x_im[n*SYM_W+:SYM_W]),
          .b_re(rot_cos_reg[n*14+:14]),
          .b_im(rot_sin_reg[n*14+:14]),
          .p_re(r_x_re),
          .p_im(r_x_im)
      );

      rk_cmul #(
          .A_W  (SYM_W),
          .B_W  (14),
          .OUT_W(SYM_W),
          .SHIFT(12)
      ) u_derotate_y (
          .clk (clk),
          .a_re(rot_y_re[n*SYM_W+:SYM_W]),
          .a_im(rot_y_im[n*SYM_W+:SYM_W]),
          .b_re(rot_cos_reg[n*14+:14]),
          .b_im(rot_sin_reg[n*14+:14]),
          .p_re(r_y_re),
          .p_im(r_y_im)
      );

      assign out_x_re[n*SYM_W+:SYM_W] = r_x_re;
      assign out_x_im[n*SYM_W+:SYM_W] = r_x_im;
      assign out_y_re[n*SYM_W+:SYM_W] = r_y_re;
      assign out_y_im[n*SYM_W+:SYM_W] = r_y_im;

      // Reduce for the search
      rk_rsat #(
          .IN_W (SYM_W),
          .OUT_W(U_W),
          .SHIFT(2)
      ) u_reduce_x_re (
          .in_value (r_x_re),
          .out_value(q_x_re),
          .overflow ()
      );

      rk_rsat #(
          .IN_W (SYM_W),
          .OUT_W(U_W),
          .SHIFT(2)
      ) u_reduce_x_im (
          .in_value (r_x_im),
          .out_value(q_x_im),
          .overflow ()
      );

      rk_rsat #(
          .IN_W (SYM_W),
          .OUT_W(U_W),
          .SHIFT(2)
      ) u_reduce_y_re (
          .in_value (r_y_re),
          .out_value(q_y_re),
          .overflow ()
      );

      rk_rsat #(
          .IN_W (SYM_W),
          .OUT_W(U_W),
          .SHIFT(2)
      ) u_reduce_y_im (
          .in_value (r_y_im),
          .out_value(q_y_im),
          .overflow ()
      );

      always @(posedge clk) begin
        u_x_re_reg[n*U_W+:U_W] <= q_x_re;
        u_x_im_reg[n*U_W+:U_W] <= q_x_im;
        u_y_re_reg[n*U_W+:U_W] <= q_y_re;
        u_y_im_reg[n*U_W+:U_W] <= q_y_im;
      end
    end
  endgenerate

  assign out_valid   = in_valid_reg;
  assign out_label   = in_label_reg;
  assign out_qam16   = symbol_qam16_reg;
  assign out_u_x_re  = u_x_re_reg;
  assign out_u_x_im  = u_x_im_reg;
  assign out_u_y_re  = u_y_re_reg;
  assign out_u_y_im  = u_y_im_reg;
  assign out_theta16 = theta16_reg;

endmodule
