// rk_mimo testbench

`timescale 1ns / 1ps

module tb_mimo #(
    parameter LANE_SAMPLES = 16,
    parameter BLOCK_BEATS  = 4
);

  localparam BF = 256 / BLOCK_BEATS;
  localparam BI = 192 / BLOCK_BEATS;
  localparam SY = 120 / BLOCK_BEATS;
  localparam LATENCY_T = (BLOCK_BEATS == 1) ? 26 : 32;
  localparam LATENCY_M = LATENCY_T + 5;
  localparam HEAD = 36;
  localparam COLS = HEAD + 6 * BF;
  localparam MAX_CYCLES = 2400;
  localparam WATCHDOG = 20000;

  // Stimulus columns
  localparam C_VALID = 0;
  localparam C_BEAT = 1;
  localparam C_TAG = 2;
  localparam C_SWAP_PEND = 3;
  localparam C_SWAP_TAG = 4;
  localparam C_COMMIT_PEND = 5;
  localparam C_COMMIT_TAG = 6;
  localparam C_QAM16 = 7;
  localparam C_SCALE = 8;
  localparam C_FREEZE = 9;
  localparam C_SHIFT = 10;
  localparam C_THRESH = 11;
  localparam C_WR_VALID = 12;
  localparam C_WR_ENTRY = 13;
  localparam C_WR_BEAT = 14;
  localparam C_ONE_VALID = 15;
  localparam C_ONE_BIN = 16;
  localparam C_ONE_ENTRY = 17;
  localparam C_ONE_RE = 18;
  localparam C_ONE_IM = 19;
  localparam C_RD_VALID = 20;
  localparam C_RD_ENTRY = 21;
  localparam C_RD_BEAT = 22;
  localparam C_TAP_VALID = 23;
  localparam C_TAP_BIN = 24;
  localparam C_TAP_ENTRY = 25;
  localparam C_RST_N = 26;
  localparam C_EXCHANGE_VALID = 27;
  localparam C_EXCHANGE_TAG = 28;
  localparam C_SWAP_TRAIN = 29;
  localparam C_DET_VALID = 30;
  localparam C_DET_CONFIRM = 31;
  localparam C_DET_TAG = 32;
  localparam C_FRAME_VALID = 33;
  localparam C_FRAME_TAG = 34;
  localparam C_FRAME = 35;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic s_valid = 1'b0;
  logic [1:0] s_beat = '0;
  logic [7:0] s_tag = '0;
  logic [BF*14-1:0] s_x_re = '0;
  logic [BF*14-1:0] s_x_im = '0;
  logic [BF*14-1:0] s_y_re = '0;
  logic [BF*14-1:0] s_y_im = '0;
  logic cfg_qam16 = 1'b0;
  logic [7:0] cfg_fft_scale = 8'h55;
  logic [3:0] cfg_trk_shift = 4'd4;
  logic [15:0] cfg_eq_lock_thresh = 16'h800;
  logic commit_pend = 1'b0;
  logic [7:0] commit_tag = '0;
  logic freeze = 1'b0;
  logic exchange_valid = 1'b0;
  logic [7:0] exchange_tag = '0;
  logic swap_train = 1'b0;
  logic det_valid = 1'b0;
  logic det_confirm = 1'b0;
  logic [7:0] det_tag = '0;
  logic det_frame_valid = 1'b0;
  logic [7:0] det_frame_tag = '0;
  logic [10:0] det_frame = '0;
  logic w_wr_valid = 1'b0;
  logic [1:0] w_wr_entry = '0;
  logic [1:0] w_wr_beat = '0;
  logic [BF*14-1:0] w_wr_re = '0;
  logic [BF*14-1:0] w_wr_im = '0;
  logic w_one_valid = 1'b0;
  logic [7:0] w_one_bin = '0;
  logic [1:0] w_one_entry = '0;
  logic [13:0] w_one_re = '0;
  logic [13:0] w_one_im = '0;
  logic [1:0] w_rd_entry = '0;
  logic [1:0] w_rd_beat = '0;
  wire [BF*14-1:0] w_rd_re;
  wire [BF*14-1:0] w_rd_im;
  logic [7:0] tap_rd_bin = '0;
  logic [1:0] tap_rd_entry = '0;
  wire [13:0] tap_rd_re;
  wire [13:0] tap_rd_im;
  logic swap_pend = 1'b0;
  logic [7:0] swap_tag = '0;
  wire swap_done;
  wire t_valid;
  wire [1:0] t_beat;
  wire [7:0] t_tag;
  wire [SY*12-1:0] t_x_re;
  wire [SY*12-1:0] t_x_im;
  wire [SY*12-1:0] t_y_re;
  wire [SY*12-1:0] t_y_im;
  wire m_valid;
  wire [1:0] m_beat;
  wire [7:0] m_tag;
  wire [SY*12-1:0] m_x_re;
  wire [SY*12-1:0] m_x_im;
  wire [SY*12-1:0] m_y_re;
  wire [SY*12-1:0] m_y_im;
  wire [4*14-1:0] m_trk_re;
  wire [4*14-1:0] m_trk_im;
  wire eq_lock;
  wire eq_lock_valid;
  wire [7:0] eq_lock_tag;

  rk_mimo #(
      .LANE_SAMPLES(LANE_SAMPLES),
      .BLOCK_BEATS (BLOCK_BEATS)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_valid           (s_valid),
      .s_beat            (s_beat),
      .s_tag             (s_tag),
      .s_x_re            (s_x_re),
      .s_x_im            (s_x_im),
      .s_y_re            (s_y_re),
      .s_y_im            (s_y_im),
      .cfg_qam16         (cfg_qam16),
      .cfg_fft_scale     (cfg_fft_scale),
      .cfg_trk_shift     (cfg_trk_shift),
      .cfg_eq_lock_thresh(cfg_eq_lock_thresh),
      .commit_pend       (commit_pend),
      .commit_tag        (commit_tag),
      .freeze            (freeze),
      .exchange_valid    (exchange_valid),
      .exchange_tag      (exchange_tag),
      .det_valid         (det_valid),
      .det_confirm       (det_confirm),
      .det_tag           (det_tag),
      .det_frame_valid   (det_frame_valid),
      .det_frame_tag     (det_frame_tag),
      .det_frame         (det_frame),
      .w_wr_valid        (w_wr_valid),
      .w_wr_entry        (w_wr_entry),
      .w_wr_beat         (w_wr_beat),
      .w_wr_re           (w_wr_re),
      .w_wr_im           (w_wr_im),
      .w_one_valid       (w_one_valid),
      .w_one_bin         (w_one_bin),
      .w_one_entry       (w_one_entry),
      .w_one_re          (w_one_re),
      .w_one_im          (w_one_im),
      .w_rd_entry        (w_rd_entry),
      .w_rd_beat         (w_rd_beat),
      .w_rd_re           (w_rd_re),
      .w_rd_im           (w_rd_im),
      .tap_rd_bin        (tap_rd_bin),
      .tap_rd_entry      (tap_rd_entry),
      .tap_rd_re         (tap_rd_re),
      .tap_rd_im         (tap_rd_im),
      .swap_pend         (swap_pend),
      .swap_tag          (swap_tag),
      .swap_train        (swap_train),
      .swap_done         (swap_done),
      .t_valid           (t_valid),
      .t_beat            (t_beat),
      .t_tag             (t_tag),
      .t_x_re            (t_x_re),
      .t_x_im            (t_x_im),
      .t_y_re            (t_y_re),
      .t_y_im            (t_y_im),
      .m_valid           (m_valid),
      .m_beat            (m_beat),
      .m_tag             (m_tag),
      .m_x_re            (m_x_re),
      .m_x_im            (m_x_im),
      .m_y_re            (m_y_re),
      .m_y_im            (m_y_im),
      .m_trk_re          (m_trk_re),
      .m_trk_im          (m_trk_im),
      .eq_lock           (eq_lock),
      .eq_lock_valid     (eq_lock_valid),
      .eq_lock_tag       (eq_lock_tag)
  );

  always #1 clk = ~clk;

  int stim[MAX_CYCLES][COLS];
  int cycles;
  int blocks;
  int swaps_expected;
  int swaps_seen = 0;
  int t_blocks = 0;
  int m_blocks = 0;
  int out_file;
  string out_dir;

  // Load the stimulus
  task automatic load();
    int fd;
    int code;
    fd = $fopen({out_dir, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/stim.txt", out_dir);
    code = $fscanf(fd, "%d %d %d", cycles, blocks, swaps_expected);
    if (code != 3 || cycles > MAX_CYCLES) $fatal(1, "bad stim header");
    for (int row = 0; row < cycles; row++) begin
      for (int col = 0; col < COLS; col++) begin
        code = $fscanf(fd, "%d", stim[row][col]);
        if (code != 1) $fatal(1, "stim row %0d column %0d unreadable", row, col);
      end
    end
    $fclose(fd);
    $display("tb_mimo: %0d cycles, %0d blocks, %0d swaps", cycles, blocks, swaps_expected);
  endtask

  // Drive one cycle
  task automatic drive(int row);
    rst_n = stim[row][C_RST_N][0];
    s_valid = stim[row][C_VALID][0];
    s_beat = stim[row][C_BEAT][1:0];
    s_tag = stim[row][C_TAG][7:0];
    swap_pend = stim[row][C_SWAP_PEND][0];
    swap_tag = stim[row][C_SWAP_TAG][7:0];
    commit_pend = stim[row][C_COMMIT_PEND][0];
    commit_tag = stim[row][C_COMMIT_TAG][7:0];
    cfg_qam16 = stim[row][C_QAM16][0];
    cfg_fft_scale = stim[row][C_SCALE][7:0];
    freeze = stim[row][C_FREEZE][0];
    exchange_valid = stim[row][C_EXCHANGE_VALID][0];
    exchange_tag = stim[row][C_EXCHANGE_TAG][7:0];
    if (exchange_valid) $display("tb_mimo: row exchange requested for tag %0d", exchange_tag);
    swap_train = stim[row][C_SWAP_TRAIN][0];
    det_valid = stim[row][C_DET_VALID][0];
    det_confirm = stim[row][C_DET_CONFIRM][0];
    det_tag = stim[row][C_DET_TAG][7:0];
    if (det_valid) begin
      $display("tb_mimo: detection of tag %0d reported, confirm %0d", det_tag, det_confirm);
    end
    det_frame_valid = stim[row][C_FRAME_VALID][0];
    det_frame_tag = stim[row][C_FRAME_TAG][7:0];
    det_frame = stim[row][C_FRAME][10:0];
    if (det_frame_valid) begin
      $display("tb_mimo: blind response of tag %0d reported, crossed %0d angle %0d", det_frame_tag,
               det_frame[10], det_frame[9:0]);
    end
    cfg_trk_shift = stim[row][C_SHIFT][3:0];
    cfg_eq_lock_thresh = stim[row][C_THRESH][15:0];
    w_wr_valid = stim[row][C_WR_VALID][0];
    w_wr_entry = stim[row][C_WR_ENTRY][1:0];
    w_wr_beat = stim[row][C_WR_BEAT][1:0];
    w_one_valid = stim[row][C_ONE_VALID][0];
    w_one_bin = stim[row][C_ONE_BIN][7:0];
    w_one_entry = stim[row][C_ONE_ENTRY][1:0];
    w_one_re = stim[row][C_ONE_RE][13:0];
    w_one_im = stim[row][C_ONE_IM][13:0];
    w_rd_entry = stim[row][C_RD_ENTRY][1:0];
    w_rd_beat = stim[row][C_RD_BEAT][1:0];
    tap_rd_bin = stim[row][C_TAP_BIN][7:0];
    tap_rd_entry = stim[row][C_TAP_ENTRY][1:0];
    for (int k = 0; k < BF; k++) begin
      s_x_re[k*14+:14]  = stim[row][HEAD+0*BF+k][13:0];
      s_x_im[k*14+:14]  = stim[row][HEAD+1*BF+k][13:0];
      s_y_re[k*14+:14]  = stim[row][HEAD+2*BF+k][13:0];
      s_y_im[k*14+:14]  = stim[row][HEAD+3*BF+k][13:0];
      w_wr_re[k*14+:14] = stim[row][HEAD+4*BF+k][13:0];
      w_wr_im[k*14+:14] = stim[row][HEAD+5*BF+k][13:0];
    end
  endtask

  // Write a bus of signed words
  task automatic dump_words(logic [BF*14*4-1:0] bus, int count, int width);
    for (int k = 0; k < count; k++) begin
      logic [31:0] word;
      word = 32'(bus >> (k * width));
      word = word << (32 - width);
      $fwrite(out_file, " %0d", $signed(word) >>> (32 - width));
    end
  endtask

  // Check the timing of a beat against the input
  task automatic check_timing(string name, int row, int latency, logic [7:0] tag, logic [1:0] beat);
    int source;
    source = row - latency;
    if (source < 0 || stim[source][C_VALID] == 0)
      $fatal(1, "cycle %0d: %s beat without an input beat %0d cycles before", row, name, latency);
    if (stim[source][C_TAG][7:0] != tag || stim[source][C_BEAT][1:0] != beat)
      $fatal(
          1,
          "cycle %0d: %s tag %0d beat %0d, input had tag %0d beat %0d",
          row,
          name,
          tag,
          beat,
          stim[source][C_TAG],
          stim[source][C_BEAT]
      );
  endtask

  // Record and check the outputs of the current cycle
  task automatic observe(int row);
    int source_t;
    int source_m;
    bit expect_t;
    bit expect_m;
    source_t = row - LATENCY_T;
    source_m = row - LATENCY_M;
    expect_t = source_t >= 0 && stim[source_t][C_VALID] != 0 && stim[source_t][C_RST_N] != 0;
    expect_m = source_m >= 0 && stim[source_m][C_VALID] != 0 && stim[source_m][C_RST_N] != 0;
    if (t_valid !== expect_t)
      $fatal(1, "cycle %0d: t_valid %0b, expected %0b", row, t_valid, expect_t);
    if (m_valid !== expect_m)
      $fatal(1, "cycle %0d: m_valid %0b, expected %0b", row, m_valid, expect_m);
    if (t_valid) begin
      check_timing("t", row, LATENCY_T, t_tag, t_beat);
      $fwrite(out_file, "T %0d %0d %0d", row, t_tag, t_beat);
      dump_words({t_y_im, t_y_re, t_x_im, t_x_re}, 4 * SY, 12);
      $fwrite(out_file, "\n");
      if (t_beat == 2'(BLOCK_BEATS - 1)) t_blocks++;
    end
    if (m_valid) begin
      check_timing("m", row, LATENCY_M, m_tag, m_beat);
      $fwrite(out_file, "M %0d %0d %0d", row, m_tag, m_beat);
      dump_words({m_y_im, m_y_re, m_x_im, m_x_re}, 4 * SY, 12);
      dump_words({m_trk_im, m_trk_re}, 8, 14);
      $fwrite(out_file, "\n");
      if (m_beat == 2'(BLOCK_BEATS - 1)) begin
        m_blocks++;
        if (m_blocks % 25 == 0) $display("tb_mimo: cycle %0d, %0d blocks out", row, m_blocks);
      end
    end
    if (swap_done) begin
      swaps_seen++;
      $fwrite(out_file, "S %0d\n", row);
    end
    $fwrite(out_file, "E %0d %0d\n", row, eq_lock);
    if (eq_lock_valid) $fwrite(out_file, "L %0d %0d %0d\n", row, eq_lock_tag, eq_lock);
    if (row >= 1 && stim[row-1][C_RD_VALID] != 0) begin
      $fwrite(out_file, "R %0d", row);
      dump_words({w_rd_im, w_rd_re}, 2 * BF, 14);
      $fwrite(out_file, "\n");
    end
    if (row >= 2 && stim[row-2][C_TAP_VALID] != 0)
      $fwrite(out_file, "P %0d %0d %0d\n", row, $signed(tap_rd_re), $signed(tap_rd_im));

    // Probe the butterfly and the fold
    if (dut.bfly_ctl[dut.CTL_W-1]) begin
      $fwrite(out_file, "U %0d %0d", row, dut.bfly_ctl[dut.CTL_W-2-:2]);
      dump_words({dut.u_y_im, dut.u_y_re, dut.u_x_im, dut.u_x_re}, 4 * BF, 14);
      $fwrite(out_file, "\n");
    end
    if (dut.fold_valid) begin
      $fwrite(out_file, "F %0d %0d", row, dut.fold_beat);
      dump_words(dut.folded_reg, 4 * BI, 14);
      $fwrite(out_file, "\n");
    end
  endtask

  initial begin
    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "missing +out=DIR");
    load();
    out_file = $fopen({out_dir, "/out.txt"}, "w");
    for (int row = 0; row < cycles; row++) begin
      @(negedge clk);
      observe(row);
      drive(row);
    end
    @(negedge clk);
    $fclose(out_file);
    if (t_blocks != blocks || m_blocks != blocks)
      $fatal(1, "%0d t blocks and %0d m blocks, expected %0d", t_blocks, m_blocks, blocks);
    if (swaps_seen != swaps_expected)
      $fatal(1, "%0d swap_done pulses, expected %0d", swaps_seen, swaps_expected);
    $display("tb_mimo: %0d blocks through t and m, %0d swaps", m_blocks, swaps_seen);
    $display("PASS tb_mimo LANE_SAMPLES=%0d BLOCK_BEATS=%0d (values checked by check.py)",
             LANE_SAMPLES, BLOCK_BEATS);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
