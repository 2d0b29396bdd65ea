// rk_demap testbench

`timescale 1ns / 1ps

module tb_demap #(
    parameter LANE_SAMPLES = 16,
    parameter BLOCK_BEATS  = 4
);

  localparam SY = 120 / BLOCK_BEATS;
  localparam LATENCY = 5;
  localparam STIM_HEAD = 17;
  localparam STIM_COLS = STIM_HEAD + 4 * SY;
  localparam EXP_COLS = 3 + 24 * SY;
  localparam MAX_CYCLES = 2000;
  localparam MAX_BEATS = 400;
  localparam WATCHDOG = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic s_valid = 1'b0;
  logic [1:0] s_beat = '0;
  logic [7:0] s_tag = '0;
  logic [SY*12-1:0] s_x_re = '0;
  logic [SY*12-1:0] s_x_im = '0;
  logic [SY*12-1:0] s_y_re = '0;
  logic [SY*12-1:0] s_y_im = '0;
  logic [15:0] noise_scale = 16'h100;
  logic cfg_qam16 = 1'b0;
  logic cfg_noise_ovr = 1'b1;
  logic mon_scale_valid = 1'b0;
  logic [7:0] mon_scale_tag = '0;
  logic [15:0] mon_scale_x = '0;
  logic [15:0] mon_scale_y = '0;
  wire beat_qam16;
  wire m_llr_block;
  int blocks_out = 0;
  logic commit_pend = 1'b0;
  logic [7:0] commit_tag = '0;
  logic frame_lock = 1'b0;
  logic [6:0] frame_sym = '0;
  logic [7:0] frame_ref_tag = '0;
  wire commit_done;
  wire m_llr_valid;
  wire [SY*20-1:0] m_llr_x;
  wire [SY*20-1:0] m_llr_y;
  wire m_llr_sof;
  wire [6:0] m_llr_sof_pos;
  wire m_llr_qam16;

  rk_demap #(
      .LANE_SAMPLES(LANE_SAMPLES),
      .BLOCK_BEATS (BLOCK_BEATS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_valid        (s_valid),
      .s_beat         (s_beat),
      .s_tag          (s_tag),
      .s_x_re         (s_x_re),
      .s_x_im         (s_x_im),
      .s_y_re         (s_y_re),
      .s_y_im         (s_y_im),
      .noise_scale    (noise_scale),
      .cfg_noise_ovr  (cfg_noise_ovr),
      .mon_scale_valid(mon_scale_valid),
      .mon_scale_tag  (mon_scale_tag),
      .mon_scale_x    (mon_scale_x),
      .mon_scale_y    (mon_scale_y),
      .cfg_qam16      (cfg_qam16),
      .beat_qam16     (beat_qam16),
      .commit_pend    (commit_pend),
      .commit_tag     (commit_tag),
      .commit_done    (commit_done),
      .frame_lock     (frame_lock),
      .frame_sym      (frame_sym),
      .frame_ref_tag  (frame_ref_tag),
      .m_llr_valid    (m_llr_valid),
      .m_llr_x        (m_llr_x),
      .m_llr_y        (m_llr_y),
      .m_llr_sof      (m_llr_sof),
      .m_llr_sof_pos  (m_llr_sof_pos),
      .m_llr_qam16    (m_llr_qam16),
      .m_llr_block    (m_llr_block)
  );

  always #1 clk = ~clk;

  int stim[MAX_CYCLES][STIM_COLS];
  int expect_beat[MAX_BEATS][EXP_COLS];
  int cycles;
  int reset_cycles;
  int beats;
  int checked = 0;
  int done_pulses = 0;
  int sof_beats = 0;
  int qam16_beats = 0;
  int saturated = 0;
  string out_dir;

  // Load the vectors
  task automatic load();
    int fd;
    int code;
    fd = $fopen({out_dir, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/stim.txt", out_dir);
    code = $fscanf(fd, "%d %d", cycles, reset_cycles);
    if (code != 2 || cycles > MAX_CYCLES) $fatal(1, "bad stim header");
    for (int row = 0; row < cycles; row++) begin
      for (int col = 0; col < STIM_COLS; col++) begin
        code = $fscanf(fd, "%d", stim[row][col]);
        if (code != 1) $fatal(1, "stim row %0d column %0d unreadable", row, col);
      end
    end
    $fclose(fd);
    fd = $fopen({out_dir, "/expect.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/expect.txt", out_dir);
    code = $fscanf(fd, "%d", beats);
    if (code != 1 || beats > MAX_BEATS) $fatal(1, "bad expect header");
    for (int row = 0; row < beats; row++) begin
      for (int col = 0; col < EXP_COLS; col++) begin
        code = $fscanf(fd, "%d", expect_beat[row][col]);
        if (code != 1) $fatal(1, "expect row %0d column %0d unreadable", row, col);
      end
    end
    $fclose(fd);
    $display("tb_demap: %0d cycles, %0d beats, %0d symbols per beat", cycles, beats, SY);
  endtask

  // Drive one cycle of stimulus
  task automatic drive(int row);
    rst_n = stim[row][11][0];
    s_valid = stim[row][0][0];
    s_beat = stim[row][1][1:0];
    s_tag = stim[row][2][7:0];
    noise_scale = stim[row][3][15:0];
    cfg_qam16 = stim[row][4][0];
    commit_pend = stim[row][5][0];
    commit_tag = stim[row][6][7:0];
    frame_lock = stim[row][7][0];
    frame_sym = stim[row][8][6:0];
    frame_ref_tag = stim[row][9][7:0];
    cfg_noise_ovr = stim[row][12][0];
    mon_scale_valid = stim[row][13][0];
    mon_scale_tag = stim[row][14][7:0];
    mon_scale_x = stim[row][15][15:0];
    mon_scale_y = stim[row][16][15:0];
    for (int sym = 0; sym < SY; sym++) begin
      s_x_re[sym*12+:12] = stim[row][STIM_HEAD+0*SY+sym][11:0];
      s_x_im[sym*12+:12] = stim[row][STIM_HEAD+1*SY+sym][11:0];
      s_y_re[sym*12+:12] = stim[row][STIM_HEAD+2*SY+sym][11:0];
      s_y_im[sym*12+:12] = stim[row][STIM_HEAD+3*SY+sym][11:0];
    end
  endtask

  // Check one LLR against the closed-form bounds and the model
  task automatic check_llr(int beat, string pol, int sym, int lane, logic [4:0] value, int lo,
                           int hi, int exact);
    int got;
    got = int'($signed(value));
    if (got < lo || got > hi)
      $fatal(
          1,
          "beat %0d %s symbol %0d llr %0d: got %0d, closed form %0d..%0d",
          beat,
          pol,
          sym,
          lane,
          got,
          lo,
          hi
      );
    if (got != exact)
      $fatal(
          1, "beat %0d %s symbol %0d llr %0d: got %0d, model %0d", beat, pol, sym, lane, got, exact
      );
    if (got == 15 || got == -15) saturated++;
    if (got == -16) $fatal(1, "beat %0d: llr of -16", beat);
  endtask

  // Compare the outputs of the current cycle, the reset of this cycle included
  task automatic check_outputs(int row);
    int source;
    bit expect_valid;
    bit expect_block;
    source = row - LATENCY;
    expect_valid = (source >= 0) && (stim[source][0] != 0);
    for (int step = 0; step <= LATENCY; step++) begin
      if (source >= 0 && stim[source+step][11] == 0) expect_valid = 1'b0;
    end
    expect_block = expect_valid && stim[source][1] == 0;
    if (m_llr_valid !== expect_valid)
      $fatal(1, "cycle %0d: m_llr_valid %0b, expected %0b", row, m_llr_valid, expect_valid);
    if (m_llr_block !== expect_block)
      $fatal(1, "cycle %0d: m_llr_block %0b, expected %0b", row, m_llr_block, expect_block);
    if (commit_done !== stim[row][10][0])
      $fatal(1, "cycle %0d: commit_done %0b, expected %0d", row, commit_done, stim[row][10]);
    if (commit_done) done_pulses++;
    if (m_llr_block) blocks_out++;
    if (!m_llr_valid) begin
      if (m_llr_sof !== 1'b0) $fatal(1, "cycle %0d: sof without valid", row);
      return;
    end
    if (checked >= beats) $fatal(1, "cycle %0d: more output beats than expected", row);
    if (m_llr_qam16 !== expect_beat[checked][0][0])
      $fatal(1, "beat %0d: mode %0b, expected %0d", checked, m_llr_qam16, expect_beat[checked][0]);
    if (m_llr_sof !== expect_beat[checked][1][0] || m_llr_sof_pos !== expect_beat[checked][2][6:0])
      $fatal(
          1,
          "beat %0d: sof %0b at %0d, expected %0d at %0d",
          checked,
          m_llr_sof,
          m_llr_sof_pos,
          expect_beat[checked][1],
          expect_beat[checked][2]
      );
    if (m_llr_sof) sof_beats++;
    if (m_llr_qam16) qam16_beats++;
    for (int sym = 0; sym < SY; sym++) begin
      for (int lane = 0; lane < 4; lane++) begin
        int at_x;
        int at_y;
        at_x = 3 + sym * 12 + lane * 3;
        at_y = 3 + (SY + sym) * 12 + lane * 3;
        check_llr(checked, "x", sym, lane, m_llr_x[sym*20+lane*5+:5], expect_beat[checked][at_x],
                  expect_beat[checked][at_x+1], expect_beat[checked][at_x+2]);
        check_llr(checked, "y", sym, lane, m_llr_y[sym*20+lane*5+:5], expect_beat[checked][at_y],
                  expect_beat[checked][at_y+1], expect_beat[checked][at_y+2]);
      end
    end
    checked++;
    if (checked % (10 * BLOCK_BEATS) == 0) $display("tb_demap: %0d beats checked", checked);
  endtask

  initial begin
    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "missing +out=DIR");
    load();
    for (int row = 0; row < cycles; row++) begin
      @(negedge clk);
      drive(row);
      #0.1;
      check_outputs(row);
    end
    @(negedge clk);
    if (checked != beats) $fatal(1, "checked %0d beats of %0d", checked, beats);
    if (done_pulses != 6) $fatal(1, "%0d commit_done pulses, expected 6", done_pulses);
    $display("tb_demap: %0d beats in %0d blocks, %0d in 16QAM, %0d with sof, %0d saturated LLRs",
             checked, blocks_out, qam16_beats, sof_beats, saturated);
    if (sof_beats == 0 || saturated == 0 || qam16_beats == 0)
      $fatal(1, "stimulus missed a case (sof, saturation or 16QAM)");
    $display("PASS tb_demap LANE_SAMPLES=%0d BLOCK_BEATS=%0d", LANE_SAMPLES, BLOCK_BEATS);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
