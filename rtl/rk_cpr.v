// Carrier phase recovery

`include "rk_defs.vh"
`include "rk_cpr_tab.vh"

module rk_cpr #(
    parameter LANE_SAMPLES = 160,
    parameter BLOCK_BEATS  = 1
) (
    input  wire                                                   clk,
    input  wire                                                   rst_n,
    input  wire                                                   s_valid,
    input  wire [                                 `RK_BEAT_W-1:0] s_beat,
    input  wire [                                  `RK_TAG_W-1:0] s_tag,
    input  wire [  (`RK_BLOCK_SYMBOLS/BLOCK_BEATS)*`RK_SYM_W-1:0] s_x_re,
    input  wire [  (`RK_BLOCK_SYMBOLS/BLOCK_BEATS)*`RK_SYM_W-1:0] s_x_im,
    input  wire [  (`RK_BLOCK_SYMBOLS/BLOCK_BEATS)*`RK_SYM_W-1:0] s_y_re,
    input  wire [  (`RK_BLOCK_SYMBOLS/BLOCK_BEATS)*`RK_SYM_W-1:0] s_y_im,
    input  wire [                                 `RK_FREQ_W-1:0] freq_word,
    input  wire [                                  `RK_TAG_W-1:0] freq_tag,
    input  wire                                                   freq_upd,
    input  wire                                                   frame_lock,
    input  wire [                                            6:0] frame_sym,
    input  wire [                                  `RK_TAG_W-1:0] frame_ref_tag,
    input  wire                                                   cfg_qam16,
    input  wire [                                            3:0] cfg_slip_blocks_log2,
    input  wire                                                   commit_pend,
    input  wire [                                  `RK_TAG_W-1:0] commit_tag,
    output wire                                                   m_valid,
    output wire [                                 `RK_BEAT_W-1:0] m_beat,
    output wire [                                  `RK_TAG_W-1:0] m_tag,
    output wire [  (`RK_BLOCK_SYMBOLS/BLOCK_BEATS)*`RK_SYM_W-1:0] m_x_re,
    output wire [  (`RK_BLOCK_SYMBOLS/BLOCK_BEATS)*`RK_SYM_W-1:0] m_x_im,
    output wire [  (`RK_BLOCK_SYMBOLS/BLOCK_BEATS)*`RK_SYM_W-1:0] m_y_re,
    output wire [  (`RK_BLOCK_SYMBOLS/BLOCK_BEATS)*`RK_SYM_W-1:0] m_y_im,
    output wire [(`RK_BLOCK_SYMBOLS/BLOCK_BEATS)*`RK_PHASE_W-1:0] m_phase_x,
    output wire [(`RK_BLOCK_SYMBOLS/BLOCK_BEATS)*`RK_PHASE_W-1:0] m_phase_y,
    output wire [          (`RK_BLOCK_SYMBOLS/BLOCK_BEATS)*4-1:0] m_dec_x,
    output wire [          (`RK_BLOCK_SYMBOLS/BLOCK_BEATS)*4-1:0] m_dec_y,
    output wire                                                   m_frame_lock,
    output wire [                                            6:0] m_frame_sym,
    output wire [                                  `RK_TAG_W-1:0] m_frame_ref_tag,
    output wire [                                            1:0] slip_event,
    output reg  [                                `RK_PHASE_W-1:0] phase_mon
);

  localparam SY = `RK_BLOCK_SYMBOLS / BLOCK_BEATS;
  localparam SYM_W = `RK_SYM_W;
  localparam TAG_W = `RK_TAG_W;
  localparam ACC_W = 23;
  localparam U_W = 10;
  localparam [7:0] SY_STEP = SY[7:0];
  localparam LAG_BEATS = (32 + SY - 1) / SY;
  localparam LABEL_W = TAG_W + 2 + 1 + 7 + TAG_W + 1;
  localparam REBEAT_W = LABEL_W + 4 * SY * SYM_W + 2 * SY * 4 + 2 * SY * 16;
  localparam HISTORY_W = LABEL_W + 4 * SY * SYM_W + SY * 16;
  localparam FRONT_DELAY = 6;
  localparam BUFFER_DELAY = 5;
  localparam SEARCH_DELAY = 18;
  localparam CORRECT_DELAY = 6;
  localparam DELAY_BLOCKS = 28;
  localparam [1:0] LAST_BEAT = (BLOCK_BEATS == 4) ? 2'd3 : 2'd0;
  localparam [14*256-1:0] ROT_COS = `RK_CPR_ROT_C;
  localparam [14*256-1:0] ROT_SIN = `RK_CPR_ROT_S;

  // verilator lint_off UNUSEDPARAM
  localparam LANE_CHECK = LANE_SAMPLES;
  // verilator lint_on UNUSEDPARAM

  reg  [           SY*SYM_W-1:0] in_x_re_reg;
  reg  [           SY*SYM_W-1:0] in_x_im_reg;
  reg  [           SY*SYM_W-1:0] in_y_re_reg;
  reg  [           SY*SYM_W-1:0] in_y_im_reg;
  reg  [            LABEL_W-1:0] in_label_reg;
  reg                            in_valid_reg;
  reg                            block_lock_reg;
  reg  [                    6:0] block_sym_reg;
  reg  [              TAG_W-1:0] block_ref_reg;
  reg                            block_qam16_reg;
  reg                            qam16_reg;
  reg  [                 SY-1:0] symbol_qam16_reg;

  reg  [         `RK_FREQ_W-1:0] pend_word_reg;
  reg  [              TAG_W-1:0] pend_tag_reg;
  reg                            pend_valid_reg;
  reg  [           SY*ACC_W-1:0] pend_offset_reg;
  reg  [              ACC_W-1:0] pend_step_reg;
  reg  [           SY*ACC_W-1:0] active_offset_reg;
  reg  [              ACC_W-1:0] active_step_reg;
  reg  [              ACC_W-1:0] accum_reg;
  // The six low phase bits only carry into the rounding
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [           SY*ACC_W-1:0] theta_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [              SY*10-1:0] index_reg;
  reg  [              SY*16-1:0] theta16_reg;
  reg  [              SY*14-1:0] rot_cos_reg;
  reg  [              SY*14-1:0] rot_sin_reg;
  reg  [             SY*U_W-1:0] u_x_re_reg;
  reg  [             SY*U_W-1:0] u_x_im_reg;
  reg  [             SY*U_W-1:0] u_y_re_reg;
  reg  [             SY*U_W-1:0] u_y_im_reg;

  reg  [LAG_BEATS*HISTORY_W-1:0] history_reg;
  reg  [          LAG_BEATS-1:0] history_full_reg;
  // The top bit of the shifted history falls off by design
  /* verilator lint_off UNUSEDSIGNAL */
  wire [            LAG_BEATS:0] history_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [          HISTORY_W-1:0] centre_reg;
  reg                            centre_valid_reg;

  wire                           first_beat;
  wire                           commit_now;
  wire                           block_qam16;
  wire                           freq_switch;
  wire [           SY*ACC_W-1:0] offset_use;
  wire [              ACC_W-1:0] step_use;
  wire [           SY*SYM_W-1:0] rot_x_re;
  wire [           SY*SYM_W-1:0] rot_x_im;
  wire [           SY*SYM_W-1:0] rot_y_re;
  wire [           SY*SYM_W-1:0] rot_y_im;
  wire [           SY*SYM_W-1:0] late_x_re;
  wire [           SY*SYM_W-1:0] late_x_im;
  wire [           SY*SYM_W-1:0] late_y_re;
  wire [           SY*SYM_W-1:0] late_y_im;
  wire [              SY*16-1:0] late_theta16;
  wire [           SY*SYM_W-1:0] hold_x_re;
  wire [           SY*SYM_W-1:0] hold_x_im;
  wire [           SY*SYM_W-1:0] hold_y_re;
  wire [           SY*SYM_W-1:0] hold_y_im;
  wire [            LABEL_W-1:0] search_label;
  wire                           search_valid;
  wire [            LABEL_W-1:0] buffer_label;
  wire                           buffer_valid;
  wire                           late_valid;
  wire [          HISTORY_W-1:0] history_in;
  wire [          HISTORY_W-1:0] history_out;
  wire [            LABEL_W-1:0] unwrap_label;
  wire                           unwrap_valid;
  wire [           SY*SYM_W-1:0] unwrap_x_re;
  wire [           SY*SYM_W-1:0] unwrap_x_im;
  wire [           SY*SYM_W-1:0] unwrap_y_re;
  wire [           SY*SYM_W-1:0] unwrap_y_im;
  wire [              SY*16-1:0] unwrap_theta16;
  wire [               SY*4-1:0] coarse_x;
  wire [               SY*4-1:0] coarse_y;
  wire [               SY*3-1:0] fine_x;
  wire [               SY*3-1:0] fine_y;
  wire [            LABEL_W-1:0] out_label;
  wire                           out_valid;
  wire [           SY*SYM_W-1:0] core_x_re;
  wire [           SY*SYM_W-1:0] core_x_im;
  wire [           SY*SYM_W-1:0] core_y_re;
  wire [           SY*SYM_W-1:0] core_y_im;
  wire [               SY*9-1:0] core_psi_x;
  wire [               SY*9-1:0] core_psi_y;
  wire [                    1:0] core_offset_x;
  wire [                    1:0] core_offset_y;
  wire                           line_valid;
  wire [            LABEL_W-1:0] line_label;
  wire [           SY*SYM_W-1:0] line_x_re;
  wire [           SY*SYM_W-1:0] line_x_im;
  wire [           SY*SYM_W-1:0] line_y_re;
  wire [           SY*SYM_W-1:0] line_y_im;
  wire [               SY*4-1:0] line_dec_x;
  wire [               SY*4-1:0] line_dec_y;
  wire [              SY*16-1:0] line_phase_x;
  wire [              SY*16-1:0] line_phase_y;
  wire                           start_set_x;
  wire                           start_set_y;
  wire [                    1:0] start_value_x;
  wire [                    1:0] start_value_y;
  wire [              TAG_W-1:0] start_tag_x;
  wire [              TAG_W-1:0] start_tag_y;
  wire [              SY*16-1:0] core_phase_x;
  wire [              SY*16-1:0] core_phase_y;
  wire [                    1:0] core_beat;
  wire [           REBEAT_W-1:0] rebeat_data;
  wire [            LABEL_W-1:0] m_label;
  wire                           offset_set_x;
  wire                           offset_set_y;
  wire [                    1:0] offset_value_x;
  wire [                    1:0] offset_value_y;
  wire [              TAG_W-1:0] offset_tag_x;
  wire [              TAG_W-1:0] offset_tag_y;

  // Unwrapped phase taps, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [               SY*9-1:0] unwrapped_x;
  wire [               SY*9-1:0] unwrapped_y;
  wire                           unwrapped_valid_x;
  wire                           unwrapped_valid_y;
  wire                           unwrapped_jump_x;
  wire                           unwrapped_jump_y;
  wire [               SY*9-1:0] fixed_x;
  wire [               SY*9-1:0] fixed_y;
  wire                           fixed_jump_x;
  wire                           fixed_jump_y;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar n;

  // Take the block context with beat 0
  assign first_beat  = s_valid & (s_beat == {`RK_BEAT_W{1'b0}});
  assign commit_now  = first_beat & commit_pend & (s_tag == commit_tag);
  assign block_qam16 = commit_now ? cfg_qam16 : qam16_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      qam16_reg <= cfg_qam16;
      block_lock_reg <= 1'b0;
      block_sym_reg <= 7'd0;
      block_ref_reg <= {TAG_W{1'b0}};
      block_qam16_reg <= cfg_qam16;
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_valid;
      if (first_beat) begin
        qam16_reg <= block_qam16;
        block_lock_reg <= frame_lock;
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
      in_label_reg <= {s_tag, s_beat, frame_lock, frame_sym, frame_ref_tag, block_qam16};
    end else begin
      in_label_reg <= {
        s_tag, s_beat, block_lock_reg, block_sym_reg, block_ref_reg, block_qam16_reg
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

      assign late_x_re[n*SYM_W+:SYM_W] = r_x_re;
      assign late_x_im[n*SYM_W+:SYM_W] = r_x_im;
      assign late_y_re[n*SYM_W+:SYM_W] = r_y_re;
      assign late_y_im[n*SYM_W+:SYM_W] = r_y_im;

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

  // Delay labels and symbols
  rk_delay_ctl #(
      .WIDTH(1),
      .DEPTH(FRONT_DELAY)
  ) u_search_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (in_valid_reg),
      .out_data(search_valid)
  );

  rk_delay #(
      .WIDTH(LABEL_W),
      .DEPTH(FRONT_DELAY)
  ) u_search_label (
      .clk     (clk),
      .in_data (in_label_reg),
      .out_data(search_label)
  );

  rk_delay_ctl #(
      .WIDTH(1),
      .DEPTH(BUFFER_DELAY)
  ) u_buffer_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (search_valid),
      .out_data(buffer_valid)
  );

  rk_delay #(
      .WIDTH(LABEL_W),
      .DEPTH(BUFFER_DELAY)
  ) u_buffer_label (
      .clk     (clk),
      .in_data (search_label),
      .out_data(buffer_label)
  );

  rk_delay #(
      .WIDTH(4 * SY * SYM_W),
      .DEPTH(BUFFER_DELAY + 1)
  ) u_hold_symbols (
      .clk     (clk),
      .in_data ({late_x_re, late_x_im, late_y_re, late_y_im}),
      .out_data({hold_x_re, hold_x_im, hold_y_re, hold_y_im})
  );

  rk_delay #(
      .WIDTH(SY * 16),
      .DEPTH(FRONT_DELAY + BUFFER_DELAY - 1)
  ) u_hold_theta (
      .clk     (clk),
      .in_data (theta16_reg),
      .out_data(late_theta16)
  );

  // Hold each beat until its lookahead has arrived
  assign history_in  = {buffer_label, hold_x_re, hold_x_im, hold_y_re, hold_y_im, late_theta16};
  assign history_out = history_reg[(LAG_BEATS-1)*HISTORY_W+:HISTORY_W];

  generate
    if (LAG_BEATS == 1) begin : g_lag_one
      always @(posedge clk) begin
        if (buffer_valid) begin
          history_reg <= history_in;
        end
      end
    end else begin : g_lag_more
      always @(posedge clk) begin
        if (buffer_valid) begin
          history_reg <= {history_reg[(LAG_BEATS-1)*HISTORY_W-1:0], history_in};
        end
      end
    end
  endgenerate

  // Fill the history one beat at a time
  assign history_shifted = {history_full_reg, 1'b1};

  always @(posedge clk) begin
    if (!rst_n) begin
      history_full_reg <= {LAG_BEATS{1'b0}};
      centre_valid_reg <= 1'b0;
    end else begin
      centre_valid_reg <= buffer_valid & history_full_reg[LAG_BEATS-1];
      if (buffer_valid) begin
        history_full_reg <= history_shifted[LAG_BEATS-1:0];
      end
    end
  end

  always @(posedge clk) begin
    centre_reg <= history_out;
  end

  assign late_valid = centre_valid_reg;

  wire [SY-1:0] search_qam16;

  rk_delay #(
      .WIDTH(SY),
      .DEPTH(FRONT_DELAY)
  ) u_search_mode (
      .clk     (clk),
      .in_data (symbol_qam16_reg),
      .out_data(search_qam16)
  );

  // Search each polarization
  rk_cpr_bps #(
      .SY(SY)
  ) u_bps_x (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (search_valid),
      .in_qam16    (search_qam16),
      .in_u_re     (u_x_re_reg),
      .in_u_im     (u_x_im_reg),
      .coarse_index(coarse_x),
      .fine_index  (fine_x)
  );

  rk_cpr_bps #(
      .SY(SY)
  ) u_bps_y (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (search_valid),
      .in_qam16    (search_qam16),
      .in_u_re     (u_y_re_reg),
      .in_u_im     (u_y_im_reg),
      .coarse_index(coarse_y),
      .fine_index  (fine_y)
  );

  rk_delay_ctl #(
      .WIDTH(1),
      .DEPTH(SEARCH_DELAY)
  ) u_unwrap_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (late_valid),
      .out_data(unwrap_valid)
  );

  rk_delay #(
      .WIDTH(HISTORY_W),
      .DEPTH(SEARCH_DELAY)
  ) u_unwrap_data (
      .clk     (clk),
      .in_data (centre_reg),
      .out_data({unwrap_label, unwrap_x_re, unwrap_x_im, unwrap_y_re, unwrap_y_im, unwrap_theta16})
  );

  // Unwrap, correct and decide per polarization
  rk_cpr_unwrap #(
      .SY(SY)
  ) u_unwrap_x (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (unwrap_valid),
      .in_first       (unwrap_label[LABEL_W-TAG_W-1-:2] == 2'd0),
      .in_tag         (unwrap_label[LABEL_W-1-:TAG_W]),
      .in_coarse      (coarse_x),
      .in_fine        (fine_x),
      .in_re          (unwrap_x_re),
      .in_im          (unwrap_x_im),
      .in_theta       (unwrap_theta16),
      .offset_set     (offset_set_x),
      .offset_value   (offset_value_x),
      .offset_tag     (offset_tag_x),
      .out_re         (core_x_re),
      .out_im         (core_x_im),
      .out_phase      (core_phase_x),
      .out_psi        (core_psi_x),
      .out_offset     (core_offset_x),
      .unwrapped      (unwrapped_x),
      .unwrapped_valid(unwrapped_valid_x),
      .unwrapped_jump (unwrapped_jump_x)
  );

  rk_cpr_unwrap #(
      .SY(SY)
  ) u_unwrap_y (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (unwrap_valid),
      .in_first       (unwrap_label[LABEL_W-TAG_W-1-:2] == 2'd0),
      .in_tag         (unwrap_label[LABEL_W-1-:TAG_W]),
      .in_coarse      (coarse_y),
      .in_fine        (fine_y),
      .in_re          (unwrap_y_re),
      .in_im          (unwrap_y_im),
      .in_theta       (unwrap_theta16),
      .offset_set     (offset_set_y),
      .offset_value   (offset_value_y),
      .offset_tag     (offset_tag_y),
      .out_re         (core_y_re),
      .out_im         (core_y_im),
      .out_phase      (core_phase_y),
      .out_psi        (core_psi_y),
      .out_offset     (core_offset_y),
      .unwrapped      (unwrapped_y),
      .unwrapped_valid(unwrapped_valid_y),
      .unwrapped_jump (unwrapped_jump_y)
  );

  rk_delay_ctl #(
      .WIDTH(1),
      .DEPTH(CORRECT_DELAY)
  ) u_out_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (unwrap_valid),
      .out_data(out_valid)
  );

  rk_delay #(
      .WIDTH(LABEL_W),
      .DEPTH(CORRECT_DELAY)
  ) u_out_label (
      .clk     (clk),
      .in_data (unwrap_label),
      .out_data(out_label)
  );

  assign core_beat = out_label[LABEL_W-TAG_W-1-:2];

  // Hold the corrected beats until a late slip decision can reach them
  rk_cpr_line #(
      .SY          (SY),
      .BLOCK_BEATS (BLOCK_BEATS),
      .DELAY_BLOCKS(DELAY_BLOCKS),
      .LABEL_W     (LABEL_W)
  ) u_line (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (out_valid),
      .in_label     (out_label),
      .in_x_re      (core_x_re),
      .in_x_im      (core_x_im),
      .in_y_re      (core_y_re),
      .in_y_im      (core_y_im),
      .in_phase_x   (core_phase_x),
      .in_phase_y   (core_phase_y),
      .in_psi_x     (core_psi_x),
      .in_psi_y     (core_psi_y),
      .in_offset_x  (core_offset_x),
      .in_offset_y  (core_offset_y),
      .start_set_x  (start_set_x),
      .start_value_x(start_value_x),
      .start_tag_x  (start_tag_x),
      .start_set_y  (start_set_y),
      .start_value_y(start_value_y),
      .start_tag_y  (start_tag_y),
      .out_valid    (line_valid),
      .out_label    (line_label),
      .out_x_re     (line_x_re),
      .out_x_im     (line_x_im),
      .out_y_re     (line_y_re),
      .out_y_im     (line_y_im),
      .out_dec_x    (line_dec_x),
      .out_dec_y    (line_dec_y),
      .out_phase_x  (line_phase_x),
      .out_phase_y  (line_phase_y),
      .out_psi_x    (fixed_x),
      .out_psi_y    (fixed_y),
      .out_jump_x   (fixed_jump_x),
      .out_jump_y   (fixed_jump_y)
  );

  // Present the beats of a block on consecutive cycles
  // The centred window releases the last beats of a block with the next
  // block's first beats, so the reduced build holds them here.
  rk_rebeat #(
      .WIDTH      (REBEAT_W),
      .BLOCK_BEATS(BLOCK_BEATS),
      .DEPTH_LOG2 (3)
  ) u_rebeat (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(line_valid),
      .in_beat(line_label[LABEL_W-TAG_W-1-:2]),
      .in_data({
        line_label,
        line_x_re,
        line_x_im,
        line_y_re,
        line_y_im,
        line_dec_x,
        line_dec_y,
        line_phase_x,
        line_phase_y
      }),
      .out_valid(m_valid),
      .out_beat(m_beat),
      .out_data(rebeat_data)
  );

  assign {m_label, m_x_re, m_x_im, m_y_re, m_y_im, m_dec_x, m_dec_y, m_phase_x, m_phase_y} = rebeat_data;
  assign m_tag = m_label[LABEL_W-1-:TAG_W];
  assign m_frame_lock = m_label[LABEL_W-TAG_W-3];
  assign m_frame_sym = m_label[LABEL_W-TAG_W-4-:7];
  assign m_frame_ref_tag = m_label[TAG_W:1];

  // Decide slips per polarization
  rk_cpr_slip #(
      .SY         (SY),
      .BLOCK_BEATS(BLOCK_BEATS),
      .REFERENCE  (`RK_CPR_REF_X)
  ) u_slip_x (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (out_valid),
      .in_beat        (core_beat),
      .in_tag         (out_label[LABEL_W-1-:TAG_W]),
      .in_lock        (out_label[LABEL_W-TAG_W-3]),
      .in_sym         (out_label[LABEL_W-TAG_W-4-:7]),
      .in_ref         (out_label[TAG_W-1:1]),
      .in_re          (core_x_re),
      .in_im          (core_x_im),
      .cfg_blocks_log2(cfg_slip_blocks_log2),
      .slip_event     (slip_event[0]),
      .offset_set     (offset_set_x),
      .offset_value   (offset_value_x),
      .offset_tag     (offset_tag_x),
      .start_set      (start_set_x),
      .start_value    (start_value_x),
      .start_tag      (start_tag_x)
  );

  rk_cpr_slip #(
      .SY         (SY),
      .BLOCK_BEATS(BLOCK_BEATS),
      .REFERENCE  (`RK_CPR_REF_Y)
  ) u_slip_y (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (out_valid),
      .in_beat        (core_beat),
      .in_tag         (out_label[LABEL_W-1-:TAG_W]),
      .in_lock        (out_label[LABEL_W-TAG_W-3]),
      .in_sym         (out_label[LABEL_W-TAG_W-4-:7]),
      .in_ref         (out_label[TAG_W-1:1]),
      .in_re          (core_y_re),
      .in_im          (core_y_im),
      .cfg_blocks_log2(cfg_slip_blocks_log2),
      .slip_event     (slip_event[1]),
      .offset_set     (offset_set_y),
      .offset_value   (offset_value_y),
      .offset_tag     (offset_tag_y),
      .start_set      (start_set_y),
      .start_value    (start_value_y),
      .start_tag      (start_tag_y)
  );

  // Capture the last phase
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_mon <= {`RK_PHASE_W{1'b0}};
    end else if (out_valid && core_beat == LAST_BEAT) begin
      phase_mon <= core_phase_x[(SY-1)*16+:16];
    end
  end

endmodule
