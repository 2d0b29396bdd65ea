// H estimation unit testbench

`timescale 1ns / 1ps
`include "rk_defs.vh"

module tb_hest #(
    parameter LANE_SAMPLES = 16,
    parameter BLOCK_BEATS  = 4
);

  localparam B = BLOCK_BEATS;
  localparam BF = 256 / B;
  localparam W = 14;
  localparam SLOTS = (B == 1) ? 128 : 64;
  localparam RING_BLOCKS = 1500;
  localparam REQUEST_EVERY = 37;
  localparam WATCHDOG = 80000;
  localparam STORED_BLOCKS = 7;
  localparam EFFECT = `RK_EP_HEST;
  localparam EST_BLOCKS = EFFECT + 144;
  localparam Y_LAG = (B == 1) ? 31 : 37;
  localparam LOCK_LAG = Y_LAG + B - 1 + 9;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  // Ring ports
  reg cd_valid;
  reg [1:0] cd_beat;
  reg [7:0] cd_tag;
  reg [BF*W-1:0] cd_x_re, cd_x_im, cd_y_re, cd_y_im;
  reg rd_start;
  reg [7:0] rd_tag;
  wire rd_busy;
  wire m_valid;
  wire [1:0] m_block, m_beat;
  wire m_pol;
  wire m_hit;
  wire [BF*W-1:0] m_re, m_im;

  rk_upd_ring #(
      .BLOCK_BEATS(B)
  ) u_ring (
      .clk     (clk),
      .rst_n   (rst_n),
      .abort   (1'b0),
      .cd_valid(cd_valid),
      .cd_beat (cd_beat),
      .cd_tag  (cd_tag),
      .cd_x_re (cd_x_re),
      .cd_x_im (cd_x_im),
      .cd_y_re (cd_y_re),
      .cd_y_im (cd_y_im),
      .rd_start(rd_start),
      .rd_tag  (rd_tag),
      .rd_busy (rd_busy),
      .m_valid (m_valid),
      .m_block (m_block),
      .m_pol   (m_pol),
      .m_beat  (m_beat),
      .m_hit   (m_hit),
      .m_re    (m_re),
      .m_im    (m_im)
  );


  // H path with its own transform and inversion
  reg p_valid;
  reg [1:0] p_beat;
  reg frame_lock;
  reg [3:0] lock_results;
  reg blk_valid;
  reg [7:0] blk_tag;
  reg blk_conf;
  reg lock_valid;
  reg [7:0] lock_tag;
  reg eq_lock;
  reg det_valid;
  reg [6:0] det_sym;
  reg [7:0] det_tag;
  reg det_drop;
  reg det_peak_valid;
  reg [7:0] det_peak_tag;
  reg [25:0] det_peak;
  reg phase_valid;
  reg [7:0] phase_tag;
  reg [19:0] phase;
  reg hest_en;
  reg freeze;
  reg swap_pend;
  wire fft_req;
  wire fft_s_valid;
  wire [1:0] fft_s_beat;
  wire [7:0] fft_s_tag;
  wire [7:0] fft_s_scale;
  wire [BF*W-1:0] fft_s_re, fft_s_im;
  wire fft_m_valid;
  wire [1:0] fft_m_beat;
  wire [7:0] fft_m_tag;
  wire [BF*W-1:0] fft_m_re, fft_m_im;
  wire [1:0] h_valid;
  wire [15:0] h_id;
  wire [8*W-1:0] h_re, h_im;
  wire [1:0] hi_valid;
  wire [15:0] hi_id;
  wire [1:0] hi_singular;
  wire [8*W-1:0] hi_re, hi_im;
  wire w_active;
  wire [1:0] w_rd_entry, w_rd_beat;
  reg [BF*W-1:0] w_rd_re, w_rd_im;
  wire w_wr_valid;
  wire [1:0] w_wr_entry, w_wr_beat;
  wire [BF*W-1:0] w_wr_re, w_wr_im;
  wire swap_req, swap_train, hold, drop;
  wire [1:0] singular;

  rk_upd_hest #(
      .BLOCK_BEATS(B)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_hest_en  (hest_en),
      .freeze       (freeze),
      .report_freeze(freeze),
      .cd_valid     (cd_valid),
      .cd_beat      (cd_beat),
      .cd_tag       (cd_tag),
      .cd_x_re      (cd_x_re),
      .cd_x_im      (cd_x_im),
      .cd_y_re      (cd_y_re),
      .cd_y_im      (cd_y_im),
      .p_valid      (p_valid),
      .p_beat       (p_beat),
      .frame_lock   (frame_lock),
      .lock_results (lock_results),
      .blk_valid    (blk_valid),
      .blk_tag      (blk_tag),
      .blk_conf     (blk_conf),
      .lock_valid   (lock_valid),
      .lock_tag     (lock_tag),
      .eq_lock      (eq_lock),
      .det_valid    (det_valid),
      .det_sym      (det_sym),
      .det_tag      (det_tag),
      .det_drop     (det_drop),
      .det_peak_valid(det_peak_valid),
      .det_peak_tag (det_peak_tag),
      .det_peak     (det_peak),
      .tr_phase_valid(phase_valid),
      .tr_phase_tag (phase_tag),
      .tr_phase     (phase),
      .fft_req      (fft_req),
      .fft_grant    (1'b1),
      .fft_s_valid  (fft_s_valid),
      .fft_s_beat   (fft_s_beat),
      .fft_s_tag    (fft_s_tag),
      .fft_s_scale  (fft_s_scale),
      .fft_s_re     (fft_s_re),
      .fft_s_im     (fft_s_im),
      .fft_m_valid  (fft_m_valid),
      .fft_m_beat   (fft_m_beat),
      .fft_m_tag    (fft_m_tag),
      .fft_m_re     (fft_m_re),
      .fft_m_im     (fft_m_im),
      .h_valid      (h_valid),
      .h_id         (h_id),
      .h_re         (h_re),
      .h_im         (h_im),
      .hi_valid     (hi_valid),
      .hi_id        (hi_id),
      .hi_singular  (hi_singular),
      .hi_re        (hi_re),
      .hi_im        (hi_im),
      .swap_pend    (swap_pend),
      .w_active     (w_active),
      .w_rd_entry   (w_rd_entry),
      .w_rd_beat    (w_rd_beat),
      .w_rd_re      (w_rd_re),
      .w_rd_im      (w_rd_im),
      .w_wr_valid   (w_wr_valid),
      .w_wr_entry   (w_wr_entry),
      .w_wr_beat    (w_wr_beat),
      .w_wr_re      (w_wr_re),
      .w_wr_im      (w_wr_im),
      .swap_req     (swap_req),
      .swap_train   (swap_train),
      .hold         (hold),
      .drop         (drop),
      .singular     (singular)
  );

  rk_fft #(
      .BLOCK_BEATS(B),
      .INVERSE    (0),
      .IN_W       (W),
      .OUT_W      (W)
  ) u_fft (
      .clk    (clk),
      .rst_n  (rst_n),
      .scale  (fft_s_scale),
      .s_valid(fft_s_valid),
      .s_beat (fft_s_beat),
      .s_tag  (fft_s_tag),
      .s_re   (fft_s_re),
      .s_im   (fft_s_im),
      .m_valid(fft_m_valid),
      .m_beat (fft_m_beat),
      .m_tag  (fft_m_tag),
      .m_re   (fft_m_re),
      .m_im   (fft_m_im),
      .ovf    ()
  );

  rk_cdiv #(
      .LANE_SAMPLES(LANE_SAMPLES),
      .BLOCK_BEATS (B)
  ) u_cdiv (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_valid   (h_valid),
      .s_id      (h_id),
      .s_re      (h_re),
      .s_im      (h_im),
      .m_valid   (hi_valid),
      .m_id      (hi_id),
      .m_re      (hi_re),
      .m_im      (hi_im),
      .m_singular(hi_singular)
  );

  // Record H, the shadow writes and the swap
  integer mode;
  integer est_sym;
  integer est_word;
  integer ref_tag;
  integer first_block;
  integer report_distance;
  integer drop_distance;
  integer peak_distance;
  integer peak_re;
  integer peak_im;
  integer ready_block;
  integer false_back;
  integer false_sym;
  integer false_tag;
  integer drop_base;
  integer phase_base;
  integer phase_slope;
  integer phase_missing;
  integer report_lag;
  integer reports_sent;
  integer turn_cycle;
  integer window_cycle;
  int report_block_q[$];
  int report_cycle_q[$];
  int blk_block_q[$];
  int blk_cycle_q[$];
  int lock_block_q[$];
  int lock_cycle_q[$];
  integer blk_sent;
  integer lock_sent;
  reg last_conf;
  reg last_eq;
  integer window_end;
  integer refused;
  integer restart;
  integer probe_report;
  integer probe_drop;
  integer probe_drops;
  string search;
  integer end_block;
  integer hold_start;
  integer hold_stop;
  integer hold_end;
  integer drop_block;
  integer drop_cycle;
  integer end_cycle;
  integer clock_count;
  integer block_cycle;
  integer hold_checked;
  reg recording;
  integer h_file;
  integer w_file;
  integer h_count;
  integer w_count;
  integer swap_count;
  integer train_count;
  integer drop_count;
  integer flag_count;
  integer flag_file;
  integer swap_tag;
  reg [55:0] cd_mem[0:STORED_BLOCKS*256-1];
  reg [3:0] window_mem[0:1023];
  reg [1:0] record_mem[0:1023];
  string out_dir;

  always @(posedge clk) begin
    integer engine;
    integer entry;
    integer element;
    reg signed [W-1:0] word_re;
    reg signed [W-1:0] word_im;
    if (rst_n && mode == 1) begin
      for (engine = 0; engine < 2; engine = engine + 1) begin
        if (h_valid[engine] && recording) begin
          $fwrite(h_file, "%0d", h_id[engine*8+:8]);
          for (entry = 0; entry < 4; entry = entry + 1) begin
            word_re = h_re[(engine*4+entry)*W+:W];
            word_im = h_im[(engine*4+entry)*W+:W];
            $fwrite(h_file, " %0d %0d", word_re, word_im);
          end
          $fwrite(h_file, "\n");
          h_count = h_count + 1;
        end
      end
      if (w_wr_valid) begin
        for (element = 0; element < BF; element = element + 1) begin
          word_re = w_wr_re[element*W+:W];
          word_im = w_wr_im[element*W+:W];
          $fwrite(w_file, "%0d %0d %0d %0d %0d\n", w_wr_entry, w_wr_beat, element, word_re,
                  word_im);
        end
        w_count = w_count + 1;
      end
      flag_count = flag_count + singular[0] + singular[1];
      if (swap_req) begin
        swap_count = swap_count + 1;
        train_count = train_count + swap_train;
        swap_tag = cd_tag;
        if (!swap_train) $fatal(1, "tb_hest: swap request without swap_train");
        $display("tb_hest: swap request on block %0d", cd_tag);
      end
      clock_count = clock_count + 1;
      if (cd_valid && cd_beat == 2'd0) block_cycle = clock_count;
      if (cd_valid && cd_beat == 2'd0 && block_count == end_block) end_cycle = clock_count;
      if (drop && restart >= 0 && block_count >= probe_report) begin
        probe_drops = probe_drops + 1;
        $display("tb_hest: second estimate dropped at block %0d", block_count);
      end else if (drop) begin
        drop_count = drop_count + 1;
        if (drop_count == 1) begin
          drop_block = block_count;
          drop_cycle = clock_count;
        end
        if (end_cycle >= 0) begin
          $display("tb_hest: estimate dropped %0d cycles after beat 0 of block %0d", clock_count - end_cycle,
                   end_block);
        end else begin
          $display("tb_hest: estimate dropped at block %0d, cycle %0d of the block", block_count,
                   clock_count - block_cycle);
        end
      end

      // Blind snapshots wait for blocks r + P_H - 127 to r + P_H - 1 of a live estimate
      if (cd_valid && cd_beat == 2'd0 && block_count % 8 == 0) begin
        if (hold !== (block_count >= hold_start && block_count <= hold_stop && block_count < hold_end)) begin
          $fatal(1, "tb_hest: hold %0d with beat 0 of snapshot block %0d, expected %0d", hold,
                 block_count, !hold);
        end
        hold_checked = hold_checked + 1;
      end
      if (hold && block_count >= hold_end) begin
        $fatal(1, "tb_hest: hold high on block %0d, after the estimate ended at block %0d", block_count,
               hold_end);
      end

      // The hold may change in any cycle after the beat 0 of the block before its range, because the
      // intake reads it only with beat 0
      if (hold && (block_count < hold_start - 1 || block_count > hold_stop + 1)) begin
        $fatal(1, "tb_hest: hold high on block %0d, outside blocks %0d to %0d", block_count, hold_start,
               hold_stop);
      end

      // Stop when the block that must end the estimate has passed without hest_drop
      if (end_cycle >= 0 && clock_count == end_cycle + 2 && drop_cycle < end_cycle) begin
        $fatal(1, "tb_hest: no hest_drop in beat 0 of block %0d or the cycle after", end_block);
      end
      if (dut.u_advance.wr_valid && !dut.turned && turn_cycle < 0 &&
          dut.u_advance.wr_group == dut.u_advance.LAST_GROUP) begin
        turn_cycle = cycle;
        $display("tb_hest: timing turn written back on block %0d", block_count);
      end
      if (dut.window_block) begin
        window_cycle = cycle;
      end
      if (dut.state_reg == dut.INVERT && dut.comb_done) begin
        ready_block = block_count;
        $display("tb_hest: weights ready on block %0d, %0d blocks after the training block",
                 block_count, block_count - ref_tag);
      end
    end
  end

  // Word of a block, beat, bus and element, from a fixed hash
  function automatic [W-1:0] pattern(input integer block, input integer beat, input integer bus,
                                     input integer element);
    reg [31:0] mix;
    begin
      mix = block * 32'h9E3779B1 + beat * 32'h85EBCA77 + bus * 32'hC2B2AE3D + element * 32'h27D4EB2F;
      mix = mix ^ (mix >> 15);
      mix = mix * 32'h2C1B3C6D;
      mix = mix ^ (mix >> 12);
      pattern = mix[W-1:0];
    end
  endfunction

  task automatic fill_beat(input integer block, input integer beat);
    integer element;
    begin
      for (element = 0; element < BF; element = element + 1) begin
        cd_x_re[element*W+:W] = pattern(block, beat, 0, element);
        cd_x_im[element*W+:W] = pattern(block, beat, 1, element);
        cd_y_re[element*W+:W] = pattern(block, beat, 2, element);
        cd_y_im[element*W+:W] = pattern(block, beat, 3, element);
      end
    end
  endtask

  // Distances of the requests from the block being written
  integer distances[0:5];
  integer expect_hit[0:5];

  integer block_count;
  integer request_base;
  integer request_distance;
  integer request_index;
  integer reads_checked;
  integer hits_seen;
  integer misses_seen;
  integer cycle;
  integer seed;

  // Blind bank of the swap at block r + P_H - 8, from a fixed rule
  function automatic [W-1:0] blind_word(input integer entry, input integer bin, input integer part);
    begin
      if (part == 0) blind_word = (entry == 0 || entry == 3) ? 14'(3000 + bin) : 14'(bin - 128);
      else blind_word = 14'((bin * 7) % 64 - 32 + entry);
    end
  endfunction

  // Active bank model: identity until the blind swap, read one cycle after the address
  reg blind_swap;
  reg blind_active;
  reg blind_swap_done;
  reg read_blind;

  always @(posedge clk) begin
    integer element;
    integer bin;
    read_blind <= blind_active;
    for (element = 0; element < BF; element = element + 1) begin
      bin = element * B + w_rd_beat;
      if (blind_active) begin
        w_rd_re[element*W+:W] <= blind_word(w_rd_entry, bin, 0);
        w_rd_im[element*W+:W] <= blind_word(w_rd_entry, bin, 1);
      end else begin
        w_rd_re[element*W+:W] <= (w_rd_entry == 2'd0 || w_rd_entry == 2'd3) ? 14'd4096 : 14'd0;
        w_rd_im[element*W+:W] <= 14'd0;
      end
    end
  end

  // Request the blind swap with block r + P_H - 9 and swap at beat 0 of the next block. swap_pend
  // falls two cycles after the swap, as rk_ctl clears it.
  always @(posedge clk) begin
    if (!rst_n) begin
      swap_pend       <= 1'b0;
      blind_active    <= 1'b0;
      blind_swap_done <= 1'b0;
    end else begin
      blind_swap_done <= 1'b0;
      if (blind_swap && cd_valid && cd_beat == 2'd0 && block_count == ref_tag + EFFECT - 9) begin
        swap_pend <= 1'b1;
      end else if (blind_swap_done) begin
        swap_pend <= 1'b0;
      end
      if (swap_pend && cd_valid && cd_beat == 2'd0 && block_count == ref_tag + EFFECT - 8) begin
        blind_active    <= 1'b1;
        blind_swap_done <= 1'b1;
        $display("tb_hest: blind swap on block %0d", cd_tag);
      end
      if (w_wr_valid && swap_pend) $fatal(1, "tb_hest: shadow write while swap_pend is high");
      if (blind_swap && w_wr_valid && !read_blind) begin
        $fatal(1, "tb_hest: shadow write from a read made before the blind swap");
      end
    end
  end

  // Check every beat that leaves the ring
  always @(posedge clk) begin
    integer element;
    integer block;
    integer bin;
    if (rst_n && m_valid) begin
      block = request_base + m_block;
      if (m_hit !== expect_hit[request_index]) begin
        $fatal(1, "tb_hest: block %0d (distance %0d) hit %0d, expected %0d", block,
               request_distance, m_hit, expect_hit[request_index]);
      end
      if (m_hit) begin
        hits_seen = hits_seen + 1;
        for (element = 0; element < BF; element = element + 1) begin
          bin = m_beat * BF + element;
          if (m_re[element*W+:W] !== pattern(block, bin % B, 2 * m_pol, bin / B) ||
              m_im[element*W+:W] !== pattern(block, bin % B, 2 * m_pol + 1, bin / B)) begin
            $fatal(1, "tb_hest: block %0d pol %0d beat %0d element %0d read back %h, expected %h",
                   block, m_pol, m_beat, element, m_re[element*W+:W],
                   pattern(block, bin % B, 2 * m_pol, bin / B));
          end
        end
      end else begin
        misses_seen = misses_seen + 1;
      end
      reads_checked = reads_checked + 1;
    end
  end

  // Send the timing phase report of each block a fixed number of cycles after its beat 0
  always @(negedge clk) begin
    integer block;
    phase_valid = 1'b0;
    if (report_cycle_q.size() > 0 && report_cycle_q[0] <= cycle) begin
      block = report_block_q.pop_front();
      void'(report_cycle_q.pop_front());
      if (block != phase_missing) begin
        phase_valid = 1'b1;
        phase_tag = block[7:0];
        phase = 20'(phase_base + phase_slope * block);
        reports_sent = reports_sent + 1;
      end
    end
  end

  // Send each block's confirmed lock with its beat 0 on y_*, and its equalizer lock 9 cycles after its
  // last beat on y_*, as rk_upd and rk_mimo present them
  always @(negedge clk) begin
    integer block;
    blk_valid  = 1'b0;
    lock_valid = 1'b0;
    if (blk_cycle_q.size() > 0 && blk_cycle_q[0] <= cycle) begin
      block = blk_block_q.pop_front();
      void'(blk_cycle_q.pop_front());
      blk_valid = 1'b1;
      blk_tag = block[7:0];
      blk_conf = record_mem[block][0];
      if (blk_conf !== last_conf) begin
        $display("tb_hest: confirmed frame lock %0d from block %0d", blk_conf, block);
      end
      last_conf = blk_conf;
      blk_sent = blk_sent + 1;
    end
    if (lock_cycle_q.size() > 0 && lock_cycle_q[0] <= cycle) begin
      block = lock_block_q.pop_front();
      void'(lock_cycle_q.pop_front());
      lock_valid = 1'b1;
      lock_tag = block[7:0];
      eq_lock = record_mem[block][1];
      if (eq_lock !== last_eq) $display("tb_hest: equalizer lock %0d from block %0d", eq_lock, block);
      last_eq = eq_lock;
      lock_sent = lock_sent + 1;
    end
  end

  always @(posedge clk) begin
    cycle = cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_hest: watchdog at cycle %0d", cycle);
  end

  // Spectrum beat of a stored block, zero elsewhere
  task automatic fill_stored(input integer block, input integer beat);
    integer element;
    integer slot;
    reg [55:0] word;
    begin
      slot = block - first_block;
      for (element = 0; element < BF; element = element + 1) begin
        word = (slot >= 0 && slot < STORED_BLOCKS) ? cd_mem[slot*256+element*B+beat] : 56'd0;
        cd_x_re[element*W+:W] = word[0+:W];
        cd_x_im[element*W+:W] = word[W+:W];
        cd_y_re[element*W+:W] = word[2*W+:W];
        cd_y_im[element*W+:W] = word[3*W+:W];
      end
    end
  endtask

  task automatic run_ring;
    integer beat;
    integer gap;
    begin
      // Hit distances up to the worst report latency, then two beyond the ring
      if (B == 1) begin
        distances[0] = 3;
        distances[1] = 50;
        distances[2] = 99;
        distances[3] = 120;
      end else begin
        distances[0] = 3;
        distances[1] = 30;
        distances[2] = 52;
        distances[3] = 56;
      end
      distances[4] = SLOTS + 3;
      distances[5] = SLOTS + 60;
      for (int index = 0; index < 6; index++) expect_hit[index] = (index < 4);
      $display("tb_hest: ring case, %0d slots, B=%0d, %0d blocks", SLOTS, B, RING_BLOCKS);

      // Stream blocks with random gaps and request reads on a fixed schedule
      for (block_count = 0; block_count < RING_BLOCKS; block_count = block_count + 1) begin
        for (beat = 0; beat < B; beat = beat + 1) begin
          cd_valid = 1'b1;
          cd_beat  = beat[1:0];
          cd_tag   = block_count[7:0];
          fill_beat(block_count, beat);
          rd_start = 1'b0;
          if (beat == 0 && block_count % REQUEST_EVERY == 0 && block_count >= SLOTS + 64) begin
            request_index = (block_count / REQUEST_EVERY) % 6;
            request_distance = distances[request_index];
            request_base = block_count - request_distance;
            rd_start = 1'b1;
            rd_tag = request_base[7:0];
          end
          @(negedge clk);
        end
        cd_valid = 1'b0;
        rd_start = 1'b0;
        gap = (B == 1) ? (($urandom(seed) % 37 == 0) ? 1 : 0) : $urandom(seed) % 7;
        seed = seed + 1;
        repeat (gap) @(negedge clk);
        if (block_count % 300 == 0) begin
          $display("tb_hest: block %0d, %0d beats read (%0d hits, %0d misses)", block_count,
                   reads_checked, hits_seen, misses_seen);
        end
      end
      repeat (16) @(negedge clk);

      // Every distance must have been read
      if (hits_seen < 4 * 6 * B || misses_seen < 2 * B) begin
        $fatal(1, "tb_hest: too few reads (%0d hits, %0d misses)", hits_seen, misses_seen);
      end
      $display("PASS tb_hest: ring, %0d beats read back (%0d hits, %0d misses)", reads_checked,
               hits_seen, misses_seen);
    end
  endtask

  task automatic run_estimate;
    integer beat;
    integer gap;
    integer last_block;
    begin
      $readmemh({out_dir, "/cd.hex"}, cd_mem);
      $readmemh({out_dir, "/windows.hex"}, window_mem);
      $readmemh({out_dir, "/blocks.hex"}, record_mem);
      h_file = $fopen({out_dir, "/h.txt"}, "w");
      w_file = $fopen({out_dir, "/w.txt"}, "w");
      last_block = ref_tag + EST_BLOCKS;
      false_tag = ref_tag - false_back;
      drop_base = (false_back > 0) ? false_tag : ref_tag;
      recording = false_back == 0;
      $display("tb_hest: estimate case, frame_sym %0d, word %0d, training block %0d, report at %0d",
               est_sym, est_word, ref_tag, ref_tag + report_distance);
      $display("tb_hest: peak at block %0d", ref_tag + peak_distance);
      if (false_back > 0) begin
        $display("tb_hest: false detection at block %0d, its peak at %0d, dropped at %0d", false_tag,
                 false_tag + peak_distance, drop_base + drop_distance);
      end
      hest_en = 1'b1;

      // Blocks every cycle at full width with a gap every 37, every 10 cycles at reduced width
      for (block_count = 0; block_count < last_block; block_count = block_count + 1) begin
        for (beat = 0; beat < B; beat = beat + 1) begin
          cd_valid = 1'b1;
          cd_beat  = beat[1:0];
          cd_tag   = block_count[7:0];
          fill_stored(block_count, beat);
          if (beat == 0) begin
            report_block_q.push_back(block_count);
            report_cycle_q.push_back(cycle + report_lag);
            blk_block_q.push_back(block_count);
            blk_cycle_q.push_back(cycle + Y_LAG);
            lock_block_q.push_back(block_count);
            lock_cycle_q.push_back(cycle + LOCK_LAG);
          end
          p_valid = 1'b1;
          p_beat  = beat[1:0];

          // Change the window results only with beat 0, as rk_upd_carrier presents them per block
          if (beat == 0) lock_results = window_mem[block_count];
          det_valid = beat == 0 && block_count == ref_tag + report_distance;
          det_drop = beat == 0 && drop_distance > 0 && block_count == drop_base + drop_distance;
          if (det_valid) begin
            det_sym = est_sym[6:0];
            det_tag = ref_tag[7:0];
            recording = 1'b1;
          end

          // Report again after the estimate has ended, and withdraw that report
          if (restart >= 0 && beat == 0 && block_count == probe_report) begin
            det_valid = 1'b1;
            det_sym = est_sym[6:0];
            det_tag = 8'(probe_report - report_distance);
          end
          if (restart >= 0 && beat == 0 && block_count == probe_drop) det_drop = 1'b1;

          // Report a false detection over blocks without a training, and its own peak
          if (false_back > 0 && beat == 0 && block_count == false_tag + report_distance) begin
            det_valid = 1'b1;
            det_sym = false_sym[6:0];
            det_tag = false_tag[7:0];
          end
          if (false_back > 0 && beat == 0 && block_count == false_tag + peak_distance) begin
            det_peak_valid = 1'b1;
            det_peak_tag = false_tag[7:0];
            det_peak = {peak_re[12:0], peak_im[12:0]};
          end

          // Send the peak late, just after a stray peak of another detection
          if (beat == 0 && block_count == ref_tag + peak_distance - 1) begin
            det_peak_valid = 1'b1;
            det_peak_tag = ref_tag[7:0] + 8'd1;
            det_peak = {peak_im[12:0], peak_re[12:0]};
          end
          if (beat == 0 && block_count == ref_tag + peak_distance) begin
            det_peak_valid = 1'b1;
            det_peak_tag = ref_tag[7:0];
            det_peak = {peak_re[12:0], peak_im[12:0]};
          end
          @(negedge clk);
          det_valid = 1'b0;
          det_drop  = 1'b0;
          det_peak_valid = 1'b0;
        end
        cd_valid = 1'b0;
        p_valid = 1'b0;
        gap = (B == 1) ? ((block_count % 37 == 36) ? 1 : 0) : 10 - B;
        repeat (gap) @(negedge clk);
        if (block_count % 100 == 0) begin
          $display("tb_hest: block %0d, hold %0d, %0d H bins, %0d writes", block_count, hold,
                   h_count, w_count);
        end
      end
      repeat (8) @(negedge clk);
      $fclose(h_file);
      $fclose(w_file);

      // Keep the counts for the model comparison
      flag_file = $fopen({out_dir, "/counts.txt"}, "w");
      $fdisplay(flag_file, "%0d %0d", flag_count, train_count);
      $fclose(flag_file);
      $display("tb_hest: %0d flagged bins, %0d training swaps", flag_count, train_count);

      $display("tb_hest: %0d timing reports sent", reports_sent);
      $display("tb_hest: block record sent for %0d blocks on y_* and %0d equalizer lock results", blk_sent,
               lock_sent);

      $display("tb_hest: hold checked with beat 0 of %0d snapshot blocks", hold_checked);

      // The block start or det_drop that ends the estimate raises hest_drop in its cycle or the next
      if (end_block >= 0 && (end_cycle < 0 || drop_cycle < end_cycle || drop_cycle > end_cycle + 1)) begin
        $fatal(1, "tb_hest: estimate dropped at block %0d, expected in beat 0 of block %0d or the cycle after",
               drop_block, end_block);
      end

      // A locked window, the equalizer lock or a fall of the confirmed lock ends the estimate without a swap
      if (window_end != 0) begin
        if (drop_count != 1) $fatal(1, "tb_hest: %0d drops on the reads, expected 1", drop_count);
        if (swap_count != 0 || w_count != 0 || flag_count != 0) begin
          $fatal(1, "tb_hest: estimate ended on the reads made %0d swaps, %0d writes and %0d flags",
                 swap_count, w_count, flag_count);
        end
        if (hold) $fatal(1, "tb_hest: blind snapshots still held after the estimate ended");

        // Only a drop starts the search again, so only then is the second report taken
        search = restart ? "on" : "off";
        if (probe_drops != restart) begin
          $fatal(1, "tb_hest: %0d hest_drop on the det_drop of block %0d, expected %0d (search %s)", probe_drops,
                 probe_drop, restart, search);
        end
        $display("PASS tb_hest: estimate %s at block %0d, no write and no swap, search %s after block %0d",
                 refused ? "refused" : "dropped", end_block, search, ref_tag + EFFECT - 1);
      end else if ((drop_distance > 0 && false_back == 0) || phase_missing >= 0) begin
        if (drop_count != 1) $fatal(1, "tb_hest: %0d drops, expected 1", drop_count);
        if (swap_count != 0 || w_count != 0) begin
          $fatal(1, "tb_hest: dropped estimate made %0d swaps and %0d writes", swap_count, w_count);
        end
        if (phase_missing >= 0) begin
          if (turn_cycle >= 0) $fatal(1, "tb_hest: timing turn ran without the report of block %0d",
                                      phase_missing);
          $display("PASS tb_hest: estimate dropped without the report of block %0d, no write and no swap",
                   phase_missing);
        end else begin
          $display("PASS tb_hest: estimate dropped on the report at block %0d, no write and no swap",
                   ref_tag + drop_distance);
        end
      end else begin

      // Check that the turn was written back ahead of the write block
      if (turn_cycle < 0) $fatal(1, "tb_hest: no timing turn");
      if (turn_cycle >= window_cycle) begin
        $fatal(1, "tb_hest: timing turn written back in cycle %0d, not before the write block in cycle %0d",
               turn_cycle, window_cycle);
      end
      $display("tb_hest: timing turn done %0d cycles before the write block", window_cycle - turn_cycle);

      // One swap on block r + P - 1, all bins sent and all writes done
      if (drop_count != (false_back > 0 ? 1 : 0)) begin
        $fatal(1, "tb_hest: %0d drops, expected %0d", drop_count, false_back > 0 ? 1 : 0);
      end
      if (swap_count != 1) $fatal(1, "tb_hest: %0d swap requests, expected 1", swap_count);
      if (swap_tag != (ref_tag + EFFECT - 1) % 256) begin
        $fatal(1, "tb_hest: swap requested on block %0d, expected %0d", swap_tag,
               (ref_tag + EFFECT - 1) % 256);
      end
      if (h_count != 256) $fatal(1, "tb_hest: %0d bins sent to rk_cdiv, expected 256", h_count);
      if (w_count != 4 * B) $fatal(1, "tb_hest: %0d shadow writes, expected %0d", w_count, 4 * B);
      $display("PASS tb_hest: estimate, swap on block %0d, %0d bins, %0d writes", swap_tag,
               h_count, w_count);
      end
    end
  endtask

  initial begin
    integer params;
    integer status;
    integer blind_flag;
    seed = 7;
    cycle = 0;
    reads_checked = 0;
    hits_seen = 0;
    misses_seen = 0;
    request_index = 0;
    request_base = 0;
    request_distance = 0;
    h_count = 0;
    w_count = 0;
    swap_count = 0;
    train_count = 0;
    drop_count = 0;
    flag_count = 0;
    swap_tag = -1;
    mode = 0;
    reports_sent = 0;
    turn_cycle = -1;
    window_cycle = -1;

    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    params = $fopen({out_dir, "/params.txt"}, "r");
    if (params == 0) $fatal(1, "tb_hest: no params.txt in %s", out_dir);
    status = $fscanf(params, "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d", mode,
                     est_sym, est_word, ref_tag, first_block, report_distance, drop_distance, peak_re,
                     peak_im, peak_distance, false_back, false_sym, blind_flag, window_end, refused, restart,
                     probe_report, probe_drop, phase_base, phase_slope, phase_missing, report_lag, end_block);
    if (status != 23) $fatal(1, "tb_hest: params.txt has %0d fields", status);
    blind_swap = blind_flag != 0;
    $fclose(params);

    cd_valid = 1'b0;
    cd_beat = 2'd0;
    cd_tag = 8'd0;
    rd_start = 1'b0;
    rd_tag = 8'd0;
    p_valid = 1'b0;
    p_beat = 2'd0;
    frame_lock = 1'b0;

    // Leave every window unlocked until the estimate blocks set one
    lock_results = 4'd0;
    blk_valid = 1'b0;
    blk_tag = 8'd0;
    blk_conf = 1'b0;
    lock_valid = 1'b0;
    lock_tag = 8'd0;
    eq_lock = 1'b0;
    blk_sent = 0;
    lock_sent = 0;
    last_conf = 1'b0;
    last_eq = 1'b0;
    probe_drops = 0;
    hold_start = ref_tag + EFFECT - 127;
    hold_stop = ref_tag + EFFECT - 1;
    hold_end = (end_block >= 0 && false_back == 0) ? end_block : hold_stop + 1;
    drop_block = -1;
    drop_cycle = -1;
    end_cycle = -1;
    clock_count = 0;
    block_cycle = 0;
    hold_checked = 0;
    det_valid = 1'b0;
    det_sym = 7'd0;
    det_tag = 8'd0;
    det_drop = 1'b0;
    det_peak_valid = 1'b0;
    det_peak_tag = 8'd0;
    det_peak = 26'd0;
    phase_valid = 1'b0;
    phase_tag = 8'd0;
    phase = 20'd0;
    ready_block = -1;
    recording = 1'b0;
    hest_en = 1'b0;
    freeze = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    if (mode == 0) run_ring;
    else run_estimate;
    $finish;
  end

endmodule
