// Frame search and frequency estimation

`include "rk_defs.vh"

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
    input  wire                                                 s_restart,
    input  wire                                                 s_hold,
    output wire                                                 frame_lock,
    output wire                                                 frame_conf,
    output wire [                                          6:0] frame_sym,
    output wire [                                `RK_TAG_W-1:0] frame_ref_tag,
    output wire                                                 frame_event,
    output wire                                                 frame_miss_event,
    output wire                                                 frame_loss_event,
    output wire                                                 det_valid,
    output wire [                                          6:0] det_sym,
    output wire [                                `RK_TAG_W-1:0] det_tag,
    output wire                                                 det_confirm,
    output wire                                                 det_drop,
    output wire                                                 exchange_valid,
    output wire [                                `RK_TAG_W-1:0] exchange_tag,
    output wire                                                 det_peak_valid,
    output wire [                                `RK_TAG_W-1:0] det_peak_tag,
    output wire [                                         25:0] det_peak,
    output wire                                                 det_frame_valid,
    output wire [                                `RK_TAG_W-1:0] det_frame_tag,
    output wire [                                         10:0] det_frame,
    output wire [                               `RK_FREQ_W-1:0] freq_word,
    output wire [                                `RK_TAG_W-1:0] freq_tag,
    output wire                                                 freq_upd
);

  localparam SY = `RK_BLOCK_SYMBOLS / BLOCK_BEATS;
  localparam SYM_W = `RK_SYM_W;
  localparam TAG_W = `RK_TAG_W;
  localparam LABEL_W = TAG_W + 2;

  // verilator lint_off UNUSEDPARAM
  localparam LANE_CHECK = LANE_SAMPLES;
  // verilator lint_on UNUSEDPARAM

  reg  [SY*SYM_W-1:0] in_x_re_reg;
  reg  [SY*SYM_W-1:0] in_x_im_reg;
  reg  [SY*SYM_W-1:0] in_y_re_reg;
  reg  [SY*SYM_W-1:0] in_y_im_reg;
  reg  [ LABEL_W-1:0] in_label_reg;
  reg                 in_valid_reg;

  wire                result_valid;
  wire                result_found;
  wire                result_cross;
  wire [         6:0] result_index;
  wire [   TAG_W-1:0] result_tag;
  wire                det_first;
  wire                measure_valid;
  wire [   TAG_W-1:0] measure_tag;
  wire [         6:0] measure_index;
  wire                measure_cross;
  wire                watch;
  wire [   TAG_W-1:0] watch_tag;
  wire [         6:0] watch_index;
  wire [   TAG_W-1:0] measure_ref;
  wire                measure_word;
  wire                coarse_wait;
  wire [   TAG_W-1:0] coarse_tag;
  wire                coarse_start;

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

  // Search every block for the training
  rk_sync_search #(
      .SY         (SY),
      .BLOCK_BEATS(BLOCK_BEATS)
  ) u_search (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid_reg),
      .in_label    (in_label_reg),
      .in_x_re     (in_x_re_reg),
      .in_x_im     (in_x_im_reg),
      .in_y_re     (in_y_re_reg),
      .in_y_im     (in_y_im_reg),
      .cfg_thresh  (cfg_thresh),
      .result_valid(result_valid),
      .result_found(result_found),
      .result_cross(result_cross),
      .result_index(result_index),
      .result_tag  (result_tag)
  );

  // Track frame lock and report detections
  rk_sync_lock u_lock (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_valid         (s_valid),
      .s_beat          (s_beat),
      .s_tag           (s_tag),
      .s_restart       (s_restart),
      .s_hold          (s_hold),
      .cfg_miss_limit  (cfg_miss_limit),
      .result_valid    (result_valid),
      .result_found    (result_found),
      .result_cross    (result_cross),
      .result_index    (result_index),
      .result_tag      (result_tag),
      .coarse_start    (coarse_start),
      .frame_lock      (frame_lock),
      .frame_conf      (frame_conf),
      .frame_sym       (frame_sym),
      .frame_ref_tag   (frame_ref_tag),
      .frame_event     (frame_event),
      .frame_miss_event(frame_miss_event),
      .frame_loss_event(frame_loss_event),
      .det_valid       (det_valid),
      .det_sym         (det_sym),
      .det_tag         (det_tag),
      .det_confirm     (det_confirm),
      .det_drop        (det_drop),
      .det_first       (det_first),
      .exchange_valid  (exchange_valid),
      .exchange_tag    (exchange_tag),
      .measure_valid   (measure_valid),
      .measure_tag     (measure_tag),
      .measure_index   (measure_index),
      .measure_cross   (measure_cross),
      .watch           (watch),
      .watch_tag       (watch_tag),
      .watch_index     (watch_index),
      .measure_ref     (measure_ref),
      .measure_word    (measure_word),
      .coarse_wait     (coarse_wait),
      .coarse_tag      (coarse_tag)
  );

  // Estimate the carrier frequency
  rk_sync_freq #(
      .SY         (SY),
      .BLOCK_BEATS(BLOCK_BEATS)
  ) u_freq (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_valid        (s_valid),
      .s_beat         (s_beat),
      .s_restart      (s_restart),
      .s_hold         (s_hold),
      .in_valid       (in_valid_reg),
      .in_tag         (in_label_reg[LABEL_W-1:2]),
      .in_beat        (in_label_reg[1:0]),
      .in_x_re        (in_x_re_reg),
      .in_x_im        (in_x_im_reg),
      .in_y_re        (in_y_re_reg),
      .in_y_im        (in_y_im_reg),
      .frame_conf     (frame_conf),
      .frame_sym      (frame_sym),
      .frame_ref_tag  (frame_ref_tag),
      .measure_valid  (measure_valid),
      .measure_tag    (measure_tag),
      .measure_index  (measure_index),
      .measure_cross  (measure_cross),
      .watch          (watch),
      .watch_tag      (watch_tag),
      .watch_index    (watch_index),
      .measure_ref    (measure_ref),
      .measure_word   (measure_word),
      .det_first      (det_first),
      .coarse_wait    (coarse_wait),
      .coarse_tag     (coarse_tag),
      .coarse_start   (coarse_start),
      .det_peak_valid (det_peak_valid),
      .det_peak_tag   (det_peak_tag),
      .det_peak       (det_peak),
      .det_frame_valid(det_frame_valid),
      .det_frame_tag  (det_frame_tag),
      .det_frame      (det_frame),
      .freq_word      (freq_word),
      .freq_tag       (freq_tag),
      .freq_upd       (freq_upd)
  );

endmodule
