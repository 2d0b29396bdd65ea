// rk_upd unit testbench

`timescale 1ns / 1ps

module tb_upd #(
    parameter LANE_SAMPLES = 16,
    parameter BLOCK_BEATS  = 4
);

  localparam B = BLOCK_BEATS;
  localparam BF = 256 / B;
  localparam SY = 120 / B;
  localparam W = 14;
  localparam MIMO_LATENCY = (B == 1) ? 31 : 37;
  localparam BLOCK_CYCLES = (B == 1) ? 1 : 10;
  localparam STUFF_EVERY = 37;
  localparam MAX_BLOCKS = 1200;
  localparam CMA_RADIUS = 654368.0;
  localparam WATCHDOG = 40000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  // Plan and vectors
  reg [55:0] cd_mem[0:MAX_BLOCKS*256-1];
  reg [79:0] c_mem[0:MAX_BLOCKS*120-1];
  reg [3:0] lock_mem[0:MAX_BLOCKS-1];
  integer route;
  integer frame_sym;
  integer frame_ref_tag;
  integer cpr_delay;
  integer plan_blocks;
  integer mu_shift;
  integer freeze_first;
  integer freeze_last;
  integer inject_after;
  integer cost_first_lo;
  integer cost_first_hi;
  integer cost_last_lo;
  integer cost_last_hi;
  integer qam16;
  integer err_mode;
  integer trk_re[0:3];
  integer trk_im[0:3];
  string out_dir;

  // DUT ports
  reg cd_valid;
  reg [1:0] cd_beat;
  reg [7:0] cd_tag;
  reg [BF*W-1:0] cd_x_re, cd_x_im, cd_y_re, cd_y_im;
  reg t_valid;
  reg [1:0] t_beat;
  reg [7:0] t_tag;
  reg [SY*12-1:0] t_x_re, t_x_im, t_y_re, t_y_im;
  reg y_valid;
  reg [1:0] y_beat;
  reg [7:0] y_tag;
  reg [SY*12-1:0] y_x_re, y_x_im, y_y_re, y_y_im;
  reg [4*W-1:0] y_trk_re, y_trk_im;
  reg y_frame_lock;
  reg c_valid;
  reg [1:0] c_beat;
  reg [7:0] c_tag;
  reg c_frame_lock;
  reg c_frame_conf;
  reg [SY*12-1:0] c_x_re, c_x_im, c_y_re, c_y_im;
  reg [SY*16-1:0] c_phase_x, c_phase_y;
  reg  freeze;
  reg mimo_lock_valid;
  reg [7:0] mimo_lock_tag;
  wire w_wr_valid;
  wire [1:0] w_wr_entry, w_wr_beat;
  wire [BF*W-1:0] w_wr_re, w_wr_im;
  wire [1:0] w_rd_entry, w_rd_beat;
  reg [BF*W-1:0] w_rd_re, w_rd_im;
  wire swap_req;
  reg swap_pend;
  wire busy;
  wire update_event;
  wire [1:0] h_valid;
  wire [15:0] h_id;
  wire [2*4*W-1:0] h_re, h_im;

  rk_upd #(
      .LANE_SAMPLES(LANE_SAMPLES),
      .BLOCK_BEATS (BLOCK_BEATS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cd_valid     (cd_valid),
      .cd_beat      (cd_beat),
      .cd_tag       (cd_tag),
      .cd_x_re      (cd_x_re),
      .cd_x_im      (cd_x_im),
      .cd_y_re      (cd_y_re),
      .cd_y_im      (cd_y_im),
      .t_valid      (t_valid),
      .t_beat       (t_beat),
      .t_tag        (t_tag),
      .t_x_re       (t_x_re),
      .t_x_im       (t_x_im),
      .t_y_re       (t_y_re),
      .t_y_im       (t_y_im),
      .y_valid      (y_valid),
      .y_beat       (y_beat),
      .y_tag        (y_tag),
      .y_x_re       (y_x_re),
      .y_x_im       (y_x_im),
      .y_y_re       (y_y_re),
      .y_y_im       (y_y_im),
      .y_trk_re     (y_trk_re),
      .y_trk_im     (y_trk_im),
      .y_frame_lock (y_frame_lock),
      .c_valid      (c_valid),
      .c_beat       (c_beat),
      .c_tag        (c_tag),
      .c_frame_lock (c_frame_lock),
      .c_frame_conf (c_frame_conf),
      .c_frame_sym  (frame_sym[6:0]),
      .c_frame_ref_tag(frame_ref_tag[7:0]),
      .c_qam16      (qam16[0]),
      .c_x_re       (c_x_re),
      .c_x_im       (c_x_im),
      .c_y_re       (c_y_re),
      .c_y_im       (c_y_im),
      .c_phase_x    (c_phase_x),
      .c_phase_y    (c_phase_y),
      .p_valid      (1'b0),
      .p_beat       (2'd0),
      .p_tag        (8'd0),
      .p_phase_x    ('0),
      .p_phase_y    ('0),
      .p_dec_x      ('0),
      .p_dec_y      ('0),
      .freq_word    (21'd0),
      .frame_lock   (1'b0),
      .frame_sym    (7'd0),
      .frame_ref_tag(8'd0),
      .det_valid    (1'b0),
      .det_sym      (7'd0),
      .det_tag      (8'd0),
      .det_confirm  (1'b0),
      .det_drop     (1'b0),
      .det_peak_valid(1'b0),
      .det_peak_tag (8'd0),
      .det_peak     (26'd0),
      .tr_phase_valid(1'b0),
      .tr_phase_tag (8'd0),
      .tr_phase     (20'd0),
      .mimo_lock_valid(mimo_lock_valid),
      .mimo_lock_tag(mimo_lock_tag),
      .mimo_lock    (1'b0),
      .cfg_hest_en  (1'b0),
      .cfg_qam16    (qam16[0]),
      .cfg_mu_shift (mu_shift[3:0]),
      .cfg_err_mode (err_mode[2:0]),
      .freeze       (freeze),
      .report_freeze(freeze),
      .w_wr_valid   (w_wr_valid),
      .w_wr_entry   (w_wr_entry),
      .w_wr_beat    (w_wr_beat),
      .w_wr_re      (w_wr_re),
      .w_wr_im      (w_wr_im),
      .w_rd_entry   (w_rd_entry),
      .w_rd_beat    (w_rd_beat),
      .w_rd_re      (w_rd_re),
      .w_rd_im      (w_rd_im),
      .swap_req     (swap_req),
      .swap_train   (),
      .swap_pend    (swap_pend),
      .busy         (busy),
      .update_event (update_event),
      .hest_drop    (),
      .singular     (),
      .h_valid      (h_valid),
      .h_id         (h_id),
      .h_re         (h_re),
      .h_im         (h_im),
      .hi_valid     (2'b00),
      .hi_id        (16'd0),
      .hi_singular  (2'b00),
      .hi_re        ('0),
      .hi_im        ('0)
  );

  // Behavioural weight banks of rk_mimo, index [entry*256 + bin]
  integer active_re[0:1023];
  integer active_im[0:1023];
  integer shadow_re[0:1023];
  integer shadow_im[0:1023];
  reg identity_override;
  reg [7:0] swap_tag;
  reg swap_done;
  reg [7:0] last_tag;
  reg inject_req;

  // Equalizer tables
  real cos_tab[0:191];
  real sin_tab[0:191];

  // Tracker output per block, queued until its rk_mimo latency has passed
  integer z_re[0:MAX_BLOCKS-1][0:1][0:119];
  integer z_im[0:MAX_BLOCKS-1][0:1][0:119];
  integer y_due[0:MAX_BLOCKS-1];
  real block_cost[0:MAX_BLOCKS-1];

  // Scoreboard
  integer cycle;
  integer swaps;
  integer updates;
  integer writes;
  integer pend_writes;
  integer frozen_requests;
  integer frozen_updates;
  integer expected_swaps;
  integer first_update_done;
  integer injected;
  integer inject_block;
  integer blocks_sent;
  integer i;
  integer fd;

  function automatic integer sat(input integer value, input integer width);
    integer high;
    high = (1 << (width - 1)) - 1;
    if (value > high) return high;
    if (value < -high - 1) return -high - 1;
    return value;
  endfunction

  function automatic integer rnd12(input longint value);
    return int'((value + 2048) >>> 12);
  endfunction

  function automatic integer field(input [55:0] packed_word, input integer index);
    reg [13:0] bits;
    bits = packed_word[index*14+:14];
    return $signed(bits);
  endfunction

  // Equalize one block with the active bank: butterfly, fold, inverse 192, tracker
  task automatic equalize(input integer block);
    real u_re[0:1][0:255];
    real u_im[0:1][0:255];
    real f_re[0:1][0:191];
    real f_im[0:1][0:191];
    integer t_re_v[0:1][0:119];
    integer t_im_v[0:1][0:119];
    real acc_re;
    real acc_im;
    real cost;
    integer pol;
    integer k;
    integer n;
    integer m;
    integer entry;
    longint sum_re;
    longint sum_im;
    for (k = 0; k < 256; k++) begin
      real s_re[0:1];
      real s_im[0:1];
      s_re[0] = field(cd_mem[block*256+k], 3);
      s_im[0] = field(cd_mem[block*256+k], 2);
      s_re[1] = field(cd_mem[block*256+k], 1);
      s_im[1] = field(cd_mem[block*256+k], 0);
      for (pol = 0; pol < 2; pol++) begin
        u_re[pol][k] = 0.0;
        u_im[pol][k] = 0.0;
        for (m = 0; m < 2; m++) begin
          real w_re;
          real w_im;
          entry = pol * 2 + m;
          if (identity_override) begin
            w_re = (pol == m) ? 1.0 : 0.0;
            w_im = 0.0;
          end else begin
            w_re = active_re[entry*256+k] / 4096.0;
            w_im = active_im[entry*256+k] / 4096.0;
          end
          u_re[pol][k] += w_re * s_re[m] - w_im * s_im[m];
          u_im[pol][k] += w_re * s_im[m] + w_im * s_re[m];
        end
      end
    end
    for (pol = 0; pol < 2; pol++) begin
      for (m = 0; m < 192; m++) begin
        f_re[pol][m] = 0.0;
        f_im[pol][m] = 0.0;
      end
      for (k = 0; k < 256; k++) begin
        m = (k < 128) ? k : k - 64;
        f_re[pol][m] += u_re[pol][k];
        f_im[pol][m] += u_im[pol][k];
      end
      for (n = 0; n < 120; n++) begin
        acc_re = 0.0;
        acc_im = 0.0;
        for (m = 0; m < 192; m++) begin
          integer phase;
          phase = (m * (n + 36)) % 192;
          acc_re += f_re[pol][m] * cos_tab[phase] - f_im[pol][m] * sin_tab[phase];
          acc_im += f_re[pol][m] * sin_tab[phase] + f_im[pol][m] * cos_tab[phase];
        end
        t_re_v[pol][n] = sat(int'($floor(acc_re / 16.0 + 0.5)), 12);
        t_im_v[pol][n] = sat(int'($floor(acc_im / 16.0 + 0.5)), 12);
      end
    end
    cost = 0.0;
    for (pol = 0; pol < 2; pol++) begin
      for (n = 0; n < 120; n++) begin
        integer r0;
        integer r1;
        r0 = pol * 2;
        r1 = pol * 2 + 1;
        sum_re = longint'(trk_re[r0]) * t_re_v[0][n] - longint'(trk_im[r0]) * t_im_v[0][n] +
            longint'(trk_re[r1]) * t_re_v[1][n] - longint'(trk_im[r1]) * t_im_v[1][n];
        sum_im = longint'(trk_re[r0]) * t_im_v[0][n] + longint'(trk_im[r0]) * t_re_v[0][n] +
            longint'(trk_re[r1]) * t_im_v[1][n] + longint'(trk_im[r1]) * t_re_v[1][n];
        z_re[block][pol][n] = sat(rnd12(sum_re), 12);
        z_im[block][pol][n] = sat(rnd12(sum_im), 12);
        cost += (z_re[block][pol][n] * z_re[block][pol][n] +
                 z_im[block][pol][n] * z_im[block][pol][n] - CMA_RADIUS) >= 0.0 ?
            (z_re[block][pol][n] * z_re[block][pol][n] +
             z_im[block][pol][n] * z_im[block][pol][n] - CMA_RADIUS) :
            (CMA_RADIUS - z_re[block][pol][n] * z_re[block][pol][n] -
             z_im[block][pol][n] * z_im[block][pol][n]);
      end
    end
    block_cost[block] = cost / 240.0 / CMA_RADIUS;
  endtask

  // Block stream on cd_*, nominal pacing with an occasional stuff at full width
  integer send_block;
  integer send_beat;
  integer gap;
  integer cd_block;

  task automatic drive_cd(input integer block, input integer beat);
    integer index;
    integer bin;
    cd_valid <= 1'b1;
    cd_beat  <= beat[1:0];
    cd_tag   <= block[7:0];
    for (index = 0; index < BF; index++) begin
      bin = index * B + beat;
      cd_x_re[index*W+:W] <= cd_mem[block*256+bin][55:42];
      cd_x_im[index*W+:W] <= cd_mem[block*256+bin][41:28];
      cd_y_re[index*W+:W] <= cd_mem[block*256+bin][27:14];
      cd_y_im[index*W+:W] <= cd_mem[block*256+bin][13:0];
    end
  endtask

  // Tracker streams, y one beat after t
  integer y_block;
  integer y_next;
  integer y_beat_count;

  initial begin
    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    $readmemh({out_dir, "/cd.hex"}, cd_mem);
    fd = $fopen({out_dir, "/plan.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/plan.txt", out_dir);
    void'($fscanf(fd, "%d", plan_blocks));
    void'($fscanf(fd, "%d", mu_shift));
    void'($fscanf(fd, "%d", freeze_first));
    void'($fscanf(fd, "%d", freeze_last));
    void'($fscanf(fd, "%d", inject_after));
    void'($fscanf(fd, "%d", cost_first_lo));
    void'($fscanf(fd, "%d", cost_first_hi));
    void'($fscanf(fd, "%d", cost_last_lo));
    void'($fscanf(fd, "%d", cost_last_hi));
    void'($fscanf(fd, "%d", qam16));
    void'($fscanf(fd, "%d", err_mode));
    for (i = 0; i < 4; i++) void'($fscanf(fd, "%d %d", trk_re[i], trk_im[i]));
    void'($fscanf(fd, "%d", route));
    void'($fscanf(fd, "%d", frame_sym));
    void'($fscanf(fd, "%d", frame_ref_tag));
    if ($fscanf(fd, "%d", cpr_delay) != 1) $fatal(1, "plan.txt has no rk_cpr delay");
    $fclose(fd);
    $readmemh({out_dir, "/c.hex"}, c_mem);
    $readmemh({out_dir, "/lock.hex"}, lock_mem);
    if (plan_blocks > MAX_BLOCKS) $fatal(1, "plan has too many blocks");
    for (i = 0; i < 4; i++) begin
      y_trk_re[i*W+:W] = trk_re[i][W-1:0];
      y_trk_im[i*W+:W] = trk_im[i][W-1:0];
    end
    for (i = 0; i < 192; i++) begin
      cos_tab[i] = $cos(2.0 * 3.14159265358979 * i / 192.0);
      sin_tab[i] = $sin(2.0 * 3.14159265358979 * i / 192.0);
    end
    $display("tb_upd: L=%0d B=%0d, %0s, error mode %0d, %0d blocks, mu %0d, freeze %0d..%0d", LANE_SAMPLES, B,
             qam16 ? "16QAM" : "QPSK", err_mode, plan_blocks, mu_shift, freeze_first, freeze_last);
  end

  // Stimulus and behavioural rk_mimo and rk_ctl
  always @(posedge clk) begin
    if (!rst_n) begin
      cd_valid <= 1'b0;
      t_valid  <= 1'b0;
      y_valid  <= 1'b0;
      c_valid  <= 1'b0;
      freeze   <= 1'b0;
      c_next = 0;
      c_beat_count = 0;
      send_block = 0;
      send_beat = 0;
      gap = 0;
      y_next = 0;
      y_beat_count = 0;
      swap_pend <= 1'b0;
      swap_done <= 1'b0;
      identity_override = 1'b1;
      last_tag   <= 8'hFF;
      inject_req <= 1'b0;
    end else begin
      // Bank access as it stands before this edge
      integer index;
      integer bin;
      reg do_swap;
      do_swap = cd_valid && (cd_beat == 2'd0) && swap_pend && (cd_tag == swap_tag);
      for (index = 0; index < BF; index++) begin
        bin = index * B + w_rd_beat;
        if (identity_override) begin
          w_rd_re[index*W+:W] <= (w_rd_entry == 0 || w_rd_entry == 3) ? 14'd4096 : 14'd0;
          w_rd_im[index*W+:W] <= 14'd0;
        end else begin
          w_rd_re[index*W+:W] <= active_re[w_rd_entry*256+bin][W-1:0];
          w_rd_im[index*W+:W] <= active_im[w_rd_entry*256+bin][W-1:0];
        end
      end
      if (do_swap) begin
        for (index = 0; index < 1024; index++) begin
          active_re[index] = shadow_re[index];
          active_im[index] = shadow_im[index];
        end
        identity_override = 1'b0;
        swaps++;
        swap_blocks[cd_block] = 1;
      end

      // Equalize the block now entering, with the bank it uses
      if (cd_valid && cd_beat == 2'd0) begin
        if (cd_block % 8 == 0) begin
          equalize(cd_block);
        end else begin
          block_cost[cd_block] = -1.0;
        end
        y_due[cd_block] = cycle + MIMO_LATENCY - 1;
      end
      swap_done <= do_swap;
      if (w_wr_valid) begin
        writes++;
        if (swap_pend) pend_writes++;
        for (index = 0; index < BF; index++) begin
          bin = index * B + w_wr_beat;
          shadow_re[w_wr_entry*256+bin] = $signed(w_wr_re[index*W+:W]);
          shadow_im[w_wr_entry*256+bin] = $signed(w_wr_im[index*W+:W]);
        end
      end

      // Swap requests take the tag of the next block
      if (swap_req || inject_req) begin
        if (swap_pend) $fatal(1, "swap request while a swap is pending at cycle %0d", cycle);
        swap_pend <= 1'b1;
        swap_tag  <= (cd_valid && cd_beat == 2'd0) ? cd_tag + 8'd1 : last_tag + 8'd1;
        if (swap_req && freeze) frozen_requests++;
      end else if (swap_done) begin
        swap_pend <= 1'b0;
      end
      inject_req <= 1'b0;
      if (cd_valid && cd_beat == 2'd0) last_tag <= cd_tag;

      // A firmware-style swap in the middle of one update's writes
      if (busy && !injected && send_block > inject_after && !swap_pend && !swap_req) begin
        injected = 1;
        inject_block = send_block;
        inject_req <= 1'b1;
        $display("tb_upd: cycle %0d: firmware swap injected while an update writes", cycle);
      end

      // Next cd beat
      if (send_block < plan_blocks && gap == 0) begin
        if (send_beat == 0) begin
          freeze <= (send_block >= freeze_first) && (send_block <= freeze_last);
        end
        drive_cd(send_block, send_beat);
        cd_block <= send_block;
        if (send_beat == B - 1) begin
          if (send_block % 100 == 0) begin
            $display("tb_upd: cycle %0d: block %0d sent, %0d swaps, %0d updates so far", cycle,
                     send_block, swaps, updates);
          end
          send_block++;
          send_beat = 0;
          gap = BLOCK_CYCLES - B;
          if (B == 1 && (send_block % STUFF_EVERY) == 0) gap = 1;
        end else begin
          send_beat++;
        end
      end else begin
        cd_valid <= 1'b0;
        if (gap > 0) gap--;
      end

      // Corrected stream of rk_cpr ahead of its line
      c_valid <= 1'b0;
      if (route != 0 && c_next < plan_blocks && y_due[c_next] >= 0 && cycle >= y_due[c_next] + cpr_delay) begin
        drive_c(c_next, c_beat_count);
        if (c_beat_count == B - 1) begin
          c_beat_count = 0;
          c_next++;
        end else begin
          c_beat_count++;
        end
      end

      // Tracker streams after the rk_mimo latency
      y_valid <= 1'b0;
      t_valid <= 1'b0;
      if (y_next < plan_blocks && y_due[y_next] >= 0 && cycle >= y_due[y_next]) begin
        drive_y(y_next, y_beat_count);
        if (y_beat_count == B - 1) begin
          y_beat_count = 0;
          y_next++;
        end else begin
          y_beat_count++;
        end
      end
    end
  end

  integer c_next;
  integer c_beat_count;

  task automatic drive_c(input integer block, input integer beat);
    integer index;
    integer n;
    c_valid      <= 1'b1;
    c_beat       <= beat[1:0];
    c_tag        <= block[7:0];
    c_frame_lock <= lock_mem[block][0];
    c_frame_conf <= lock_mem[block][1];
    for (index = 0; index < SY; index++) begin
      n = beat * SY + index;
      c_x_re[index*12+:12]    <= c_mem[block*120+n][79:68];
      c_x_im[index*12+:12]    <= c_mem[block*120+n][67:56];
      c_y_re[index*12+:12]    <= c_mem[block*120+n][55:44];
      c_y_im[index*12+:12]    <= c_mem[block*120+n][43:32];
      c_phase_x[index*16+:16] <= c_mem[block*120+n][31:16];
      c_phase_y[index*16+:16] <= c_mem[block*120+n][15:0];
    end
  endtask

  task automatic drive_y(input integer block, input integer beat);
    integer index;
    integer n;
    y_valid <= 1'b1;
    y_frame_lock <= (route != 0) && lock_mem[block][1];
    y_beat  <= beat[1:0];
    y_tag   <= block[7:0];
    t_valid <= 1'b1;
    t_beat  <= beat[1:0];
    t_tag   <= block[7:0];
    for (index = 0; index < SY; index++) begin
      n = beat * SY + index;
      if (block % 8 == 0) begin
        y_x_re[index*12+:12] <= z_re[block][0][n][11:0];
        y_x_im[index*12+:12] <= z_im[block][0][n][11:0];
        y_y_re[index*12+:12] <= z_re[block][1][n][11:0];
        y_y_im[index*12+:12] <= z_im[block][1][n][11:0];
      end else begin
        y_x_re[index*12+:12] <= 12'd0;
        y_x_im[index*12+:12] <= 12'd0;
        y_y_re[index*12+:12] <= 12'd0;
        y_y_im[index*12+:12] <= 12'd0;
      end
    end
  endtask

  // Equalizer lock of every block after its last beat on y_*, never locked here
  always @(posedge clk) begin
    mimo_lock_valid <= rst_n && y_valid && (y_beat == B - 1);
    mimo_lock_tag   <= y_tag;
  end

  // Checks that run every cycle
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (w_wr_valid && swap_pend)
        $fatal(1, "shadow write while a swap is pending, cycle %0d", cycle);
      if (swap_req && freeze) $fatal(1, "swap request while frozen, cycle %0d", cycle);
      if (h_valid != 2'b00) $fatal(1, "h_valid raised");
      if (update_event) begin
        updates++;
        if (freeze) frozen_updates++;
        if (first_update_done == 0) begin
          first_update_done = 1;
          dump_first_update();
        end
        if (route != 0) dump_update();
      end
      if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);
    end else begin
      cycle <= 0;
    end
  end

  // First update and its inputs for check.py
  task automatic dump_first_update();
    integer entry;
    integer bin;
    integer pol;
    integer n;
    fd = $fopen({out_dir, "/first_update.txt"}, "w");
    for (entry = 0; entry < 4; entry++)
      for (bin = 0; bin < 256; bin++)
        $fdisplay(fd, "%0d %0d", shadow_re[entry*256+bin], shadow_im[entry*256+bin]);
    $fclose(fd);
    fd = $fopen({out_dir, "/first_symbols.txt"}, "w");
    for (pol = 0; pol < 2; pol++)
      for (n = 0; n < 120; n++) $fdisplay(fd, "%0d %0d", z_re[0][pol][n], z_im[0][pol][n]);
    $fclose(fd);
    $display("tb_upd: cycle %0d: first update written, dumped for check.py", cycle);
  endtask

  // Every update with the active bank it was formed on, for the model comparison of the route cases
  integer update_fd;

  task automatic dump_update();
    integer index;
    if (update_fd == 0) update_fd = $fopen({out_dir, "/updates.txt"}, "w");
    $fdisplay(update_fd, "update %0d", last_tag);
    for (index = 0; index < 1024; index++) begin
      $fdisplay(update_fd, "%0d %0d %0d %0d", identity_override ? ((index < 256 || index >= 768) ? 4096 : 0) :
                active_re[index], identity_override ? 0 : active_im[index], shadow_re[index], shadow_im[index]);
    end
  endtask

  task automatic dump_route();
    integer block;
    integer pol;
    integer n;
    fd = $fopen({out_dir, "/swaps.txt"}, "w");
    for (block = 0; block < plan_blocks; block++) if (swap_seen(block)) $fdisplay(fd, "%0d", block);
    $fclose(fd);
    fd = $fopen({out_dir, "/z.txt"}, "w");
    for (block = 0; block < plan_blocks; block += 8)
      for (pol = 0; pol < 2; pol++)
        for (n = 0; n < 120; n++) $fdisplay(fd, "%0d %0d", z_re[block][pol][n], z_im[block][pol][n]);
    $fclose(fd);
    if (update_fd != 0) $fclose(update_fd);
    $display("tb_upd: %0d swaps, %0d updates, %0d writes, dumped for the model comparison", swaps, updates,
             writes);
    if (pend_writes != 0) $fatal(1, "%0d writes while a swap was pending", pend_writes);
    if (frozen_requests != 0) $fatal(1, "swap requested while frozen");
    if (first_update_done == 0) $fatal(1, "no update written");
  endtask

  // Run and judge
  real cost_first;
  real cost_last;
  integer count_first;
  integer count_last;
  integer missing;
  integer tag_index;

  initial begin
    cycle = 0;
    swaps = 0;
    updates = 0;
    writes = 0;
    pend_writes = 0;
    frozen_requests = 0;
    frozen_updates = 0;
    first_update_done = 0;
    update_fd = 0;
    injected = 0;
    inject_block = -1;
    for (i = 0; i < MAX_BLOCKS; i++) y_due[i] = -1;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    $display("tb_upd: reset released");
    wait (send_block >= plan_blocks);
    repeat (200) @(posedge clk);
    if (route != 0) begin
      dump_route();
      $display("PASS tb_upd L=%0d B=%0d, updates and swaps go to check.py", LANE_SAMPLES, B);
      $finish;
    end

    // Convergence on the static channel
    cost_first  = 0.0;
    cost_last   = 0.0;
    count_first = 0;
    count_last  = 0;
    for (i = 0; i < plan_blocks; i += 8) begin
      if (i % 80 == 0) $display("tb_upd: block %0d cost %0.4f", i, block_cost[i]);
      if (i >= cost_first_lo && i < cost_first_hi) begin
        cost_first += block_cost[i];
        count_first++;
      end
      if (i >= cost_last_lo && i < cost_last_hi) begin
        cost_last += block_cost[i];
        count_last++;
      end
    end
    cost_first /= count_first;
    cost_last /= count_last;
    $display("tb_upd: mean cost %0.4f at blocks %0d..%0d, %0.4f at blocks %0d..%0d", cost_first,
             cost_first_lo, cost_first_hi - 1, cost_last, cost_last_lo, cost_last_hi - 1);
    if (qam16 != 0) begin
      $display("tb_upd: convergence is not judged in 16QAM, whose cost here is the CMA distance");
    end else if (!(cost_last < 0.25 * cost_first)) begin
      $fatal(1, "no convergence");
    end

    // One update per eight blocks up to the freeze, none from the freeze, and again after it
    missing = 0;
    expected_swaps = 0;
    for (i = 0; i + 120 < plan_blocks; i += 8) begin
      reg expect_swap;
      expect_swap = !frozen(i) && !frozen(i + 112) && !frozen(i + 119);
      tag_index   = (i + 120) % 256;
      if (expect_swap) begin
        expected_swaps++;
        if (!swap_seen(i + 120)) begin
          if (inject_block >= 0 && i + 112 <= inject_block && inject_block <= i + 120) begin
            $display("tb_upd: update of block %0d dropped by the injected swap", i);
          end else begin
            $display("tb_upd: no swap at block %0d", i + 120);
            missing++;
          end
        end
      end else if (swap_seen(i + 120)) begin
        $fatal(1, "swap at block %0d from a frozen snapshot", i + 120);
      end
    end
    $display("tb_upd: %0d swaps, %0d updates, %0d writes, %0d expected swaps", swaps, updates,
             writes, expected_swaps);
    if (missing != 0) $fatal(1, "%0d updates missing", missing);
    if (pend_writes != 0) $fatal(1, "%0d writes while a swap was pending", pend_writes);
    if (frozen_requests != 0) $fatal(1, "swap requested while frozen");
    if (!injected) $fatal(1, "the firmware swap was never injected");
    $display("tb_upd: %0d updates finished their writes while frozen", frozen_updates);
    if (frozen_updates == 0) $fatal(1, "no update was caught writing by the freeze");
    if (first_update_done == 0) $fatal(1, "no update written");
    $display("PASS tb_upd L=%0d B=%0d", LANE_SAMPLES, B);
    $finish;
  end

  // Blocks that took a swap
  integer swap_blocks[0:MAX_BLOCKS-1];
  initial for (int b = 0; b < MAX_BLOCKS; b++) swap_blocks[b] = 0;

  function automatic bit frozen(input integer block);
    return block >= freeze_first && block <= freeze_last;
  endfunction

  function automatic bit swap_seen(input integer block);
    return swap_blocks[block] != 0;
  endfunction

endmodule
