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
    input  wire                                                   frame_conf,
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
    output wire                                                   m_frame_conf,
    output wire [                                            6:0] m_frame_sym,
    output wire [                                  `RK_TAG_W-1:0] m_frame_ref_tag,
    output wire                                                   c_valid,
    output wire [                                 `RK_BEAT_W-1:0] c_beat,
    output wire [                                  `RK_TAG_W-1:0] c_tag,
    output wire                                                   c_frame_lock,
    output wire                                                   c_frame_conf,
    output wire [                                            6:0] c_frame_sym,
    output wire [                                  `RK_TAG_W-1:0] c_frame_ref_tag,
    output wire                                                   c_qam16,
    output wire [  (`RK_BLOCK_SYMBOLS/BLOCK_BEATS)*`RK_SYM_W-1:0] c_x_re,
    output wire [  (`RK_BLOCK_SYMBOLS/BLOCK_BEATS)*`RK_SYM_W-1:0] c_x_im,
    output wire [  (`RK_BLOCK_SYMBOLS/BLOCK_BEATS)*`RK_SYM_W-1:0] c_y_re,
    output wire [  (`RK_BLOCK_SYMBOLS/BLOCK_BEATS)*`RK_SYM_W-1:0] c_y_im,
    output wire [(`RK_BLOCK_SYMBOLS/BLOCK_BEATS)*`RK_PHASE_W-1:0] c_phase_x,
    output wire [(`RK_BLOCK_SYMBOLS/BLOCK_BEATS)*`RK_PHASE_W-1:0] c_phase_y,
    output wire [                                            1:0] slip_event,
    output reg  [                                `RK_PHASE_W-1:0] phase_mon
);

  localparam SY = `RK_BLOCK_SYMBOLS / BLOCK_BEATS;
  localparam SYM_W = `RK_SYM_W;
  localparam TAG_W = `RK_TAG_W;
  localparam LABEL_W = TAG_W + 2 + 1 + 7 + 1 + TAG_W + 1;
  localparam REBEAT_W = LABEL_W + 4 * SY * SYM_W + 2 * SY * 4 + 2 * SY * 16;
  localparam HISTORY_W = LABEL_W + 4 * SY * SYM_W + SY * 16;
  localparam SEARCH_DELAY = 18;
  localparam CORRECT_DELAY = 6;
  localparam DELAY_BLOCKS = 28;
  localparam [1:0] LAST_BEAT = (BLOCK_BEATS == 4) ? 2'd3 : 2'd0;

  // verilator lint_off UNUSEDPARAM
  localparam LANE_CHECK = LANE_SAMPLES;
  // verilator lint_on UNUSEDPARAM

  wire                 front_valid;
  wire [  LABEL_W-1:0] front_label;
  wire [       SY-1:0] front_qam16;
  wire [    SY*10-1:0] u_x_re;
  wire [    SY*10-1:0] u_x_im;
  wire [    SY*10-1:0] u_y_re;
  wire [    SY*10-1:0] u_y_im;
  wire [    SY*16-1:0] theta16;
  wire [       SY-1:0] search_qam16;
  wire [HISTORY_W-1:0] centre;
  wire [ SY*SYM_W-1:0] late_x_re;
  wire [ SY*SYM_W-1:0] late_x_im;
  wire [ SY*SYM_W-1:0] late_y_re;
  wire [ SY*SYM_W-1:0] late_y_im;
  wire                 search_valid;
  wire                 late_valid;
  wire [  LABEL_W-1:0] unwrap_label;
  wire                 unwrap_valid;
  wire [ SY*SYM_W-1:0] unwrap_x_re;
  wire [ SY*SYM_W-1:0] unwrap_x_im;
  wire [ SY*SYM_W-1:0] unwrap_y_re;
  wire [ SY*SYM_W-1:0] unwrap_y_im;
  wire [    SY*16-1:0] unwrap_theta16;
  wire [     SY*4-1:0] coarse_x;
  wire [     SY*4-1:0] coarse_y;
  wire [     SY*3-1:0] fine_x;
  wire [     SY*3-1:0] fine_y;
  wire [  LABEL_W-1:0] out_label;
  wire                 out_valid;
  wire [ SY*SYM_W-1:0] core_x_re;
  wire [ SY*SYM_W-1:0] core_x_im;
  wire [ SY*SYM_W-1:0] core_y_re;
  wire [ SY*SYM_W-1:0] core_y_im;
  wire [     SY*9-1:0] core_psi_x;
  wire [     SY*9-1:0] core_psi_y;
  wire [          1:0] core_offset_x;
  wire [          1:0] core_offset_y;
  wire                 line_valid;
  wire [  LABEL_W-1:0] line_label;
  wire [ SY*SYM_W-1:0] line_x_re;
  wire [ SY*SYM_W-1:0] line_x_im;
  wire [ SY*SYM_W-1:0] line_y_re;
  wire [ SY*SYM_W-1:0] line_y_im;
  wire [     SY*4-1:0] line_dec_x;
  wire [     SY*4-1:0] line_dec_y;
  wire [    SY*16-1:0] line_phase_x;
  wire [    SY*16-1:0] line_phase_y;
  wire                 start_set_x;
  wire                 start_set_y;
  wire [          1:0] start_value_x;
  wire [          1:0] start_value_y;
  wire [    TAG_W-1:0] start_tag_x;
  wire [    TAG_W-1:0] start_tag_y;
  wire [    SY*16-1:0] core_phase_x;
  wire [    SY*16-1:0] core_phase_y;
  wire [          1:0] core_beat;
  wire [ REBEAT_W-1:0] rebeat_data;
  wire [  LABEL_W-1:0] m_label;
  wire                 offset_set_x;
  wire                 offset_set_y;
  wire [          1:0] offset_value_x;
  wire [          1:0] offset_value_y;
  wire [    TAG_W-1:0] offset_tag_x;
  wire [    TAG_W-1:0] offset_tag_y;

  // Unwrapped phase taps, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     SY*9-1:0] unwrapped_x;
  wire [     SY*9-1:0] unwrapped_y;
  wire                 unwrapped_valid_x;
  wire                 unwrapped_valid_y;
  wire                 unwrapped_jump_x;
  wire                 unwrapped_jump_y;
  wire [     SY*9-1:0] fixed_x;
  wire [     SY*9-1:0] fixed_y;
  wire                 fixed_jump_x;
  wire                 fixed_jump_y;
  /* verilator lint_on UNUSEDSIGNAL */

  // Derotate by the frequency word and reduce for the search
  rk_cpr_derotate #(
      .SY     (SY),
      .LABEL_W(LABEL_W)
  ) u_derotate (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (s_valid),
      .s_beat       (s_beat),
      .s_tag        (s_tag),
      .s_x_re       (s_x_re),
      .s_x_im       (s_x_im),
      .s_y_re       (s_y_re),
      .s_y_im       (s_y_im),
      .freq_word    (freq_word),
      .freq_tag     (freq_tag),
      .freq_upd     (freq_upd),
      .frame_lock   (frame_lock),
      .frame_conf   (frame_conf),
      .frame_sym    (frame_sym),
      .frame_ref_tag(frame_ref_tag),
      .cfg_qam16    (cfg_qam16),
      .commit_pend  (commit_pend),
      .commit_tag   (commit_tag),
      .out_valid    (front_valid),
      .out_label    (front_label),
      .out_qam16    (front_qam16),
      .out_u_x_re   (u_x_re),
      .out_u_x_im   (u_x_im),
      .out_u_y_re   (u_y_re),
      .out_u_y_im   (u_y_im),
      .out_x_re     (late_x_re),
      .out_x_im     (late_x_im),
      .out_y_re     (late_y_re),
      .out_y_im     (late_y_im),
      .out_theta16  (theta16)
  );

  // Hold each beat until the window around it is complete
  rk_cpr_history #(
      .SY     (SY),
      .LABEL_W(LABEL_W)
  ) u_history (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (front_valid),
      .in_label    (front_label),
      .in_qam16    (front_qam16),
      .in_x_re     (late_x_re),
      .in_x_im     (late_x_im),
      .in_y_re     (late_y_re),
      .in_y_im     (late_y_im),
      .in_theta16  (theta16),
      .search_valid(search_valid),
      .search_qam16(search_qam16),
      .centre_valid(late_valid),
      .centre      (centre)
  );

  // Search each polarization
  rk_cpr_bps #(
      .SY(SY)
  ) u_bps_x (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (search_valid),
      .in_qam16    (search_qam16),
      .in_u_re     (u_x_re),
      .in_u_im     (u_x_im),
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
      .in_u_re     (u_y_re),
      .in_u_im     (u_y_im),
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
      .in_data (centre),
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

  // Hand the corrected beats to rk_upd as they enter the line
  assign c_valid = out_valid;
  assign c_beat = core_beat;
  assign c_tag = out_label[LABEL_W-1-:TAG_W];
  assign c_frame_lock = out_label[LABEL_W-TAG_W-3];
  assign c_frame_conf = out_label[TAG_W+1];
  assign c_frame_sym = out_label[LABEL_W-TAG_W-4-:7];
  assign c_frame_ref_tag = out_label[TAG_W:1];
  assign c_qam16 = out_label[0];
  assign c_x_re = core_x_re;
  assign c_x_im = core_x_im;
  assign c_y_re = core_y_re;
  assign c_y_im = core_y_im;
  assign c_phase_x = core_phase_x;
  assign c_phase_y = core_phase_y;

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
  assign m_frame_conf = m_label[TAG_W+1];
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
      .in_lock        (out_label[TAG_W+1]),
      .in_sym         (out_label[LABEL_W-TAG_W-4-:7]),
      .in_ref         (out_label[TAG_W-1:1]),
      .in_re          (core_x_re),
      .in_im          (core_x_im),
      .cfg_blocks_log2(cfg_slip_blocks_log2),
      .commit_pend    (commit_pend),
      .commit_tag     (commit_tag),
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
      .in_lock        (out_label[TAG_W+1]),
      .in_sym         (out_label[LABEL_W-TAG_W-4-:7]),
      .in_ref         (out_label[TAG_W-1:1]),
      .in_re          (core_y_re),
      .in_im          (core_y_im),
      .cfg_blocks_log2(cfg_slip_blocks_log2),
      .commit_pend    (commit_pend),
      .commit_tag     (commit_tag),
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
