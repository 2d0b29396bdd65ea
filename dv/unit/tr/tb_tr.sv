// rk_tr unit testbench

`timescale 1ns / 1ps
`include "rk_defs.vh"

module tb_tr #(
    parameter LANE_SAMPLES = 16,
    parameter BLOCK_BEATS  = 4
);

  localparam L = LANE_SAMPLES;
  localparam B = BLOCK_BEATS;
  localparam IP = 160 / B;
  localparam BF = 256 / B;
  localparam SMP_W = `RK_SMP_W;
  localparam INT_W = `RK_INT_W;
  localparam SPEC_W = `RK_SPEC_W;

  // TR_CFG reset values
  localparam logic [3:0] KP_WIDE = 4'd8;
  localparam logic [3:0] KI_WIDE = 4'd13;
  localparam logic [3:0] KP_NARROW = 4'd8;
  localparam logic [3:0] KI_NARROW = 4'd15;
  localparam logic [3:0] ACQ_LOG2 = 4'd5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  logic s_valid;
  logic [L*SMP_W-1:0] s_x_re, s_x_im, s_y_re, s_y_im;
  logic cd_valid, syn_valid, cdc_valid;
  logic [1:0] cd_beat, syn_beat, cdc_beat;
  logic [7:0] cd_tag, syn_tag, cdc_tag;
  logic [BF*SPEC_W-1:0] cd_x_re, cd_x_im, cd_y_re, cd_y_im;
  logic [BF*SPEC_W-1:0] syn_x_re, syn_x_im, cdc_x_re, cdc_x_im, cdc_y_re, cdc_y_im;
  logic hold;
  logic s_los;
  logic m_los;
  logic m_valid;
  logic [1:0] m_beat;
  logic [7:0] m_tag;
  logic [IP*INT_W-1:0] m_x_re, m_x_im, m_y_re, m_y_im;
  logic stuff_event, slip_event, block_event, ovf_event, restart, repeat_event;
  logic [31:0] nco_step;
  logic phase_valid;
  logic [7:0] phase_tag;
  logic [19:0] phase;

  rk_tr #(
      .LANE_SAMPLES(LANE_SAMPLES),
      .BLOCK_BEATS (BLOCK_BEATS)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_valid        (s_valid),
      .s_group_first  (1'b0),
      .s_los          (s_los),
      .s_x_re         (s_x_re),
      .s_x_im         (s_x_im),
      .s_y_re         (s_y_re),
      .s_y_im         (s_y_im),
      .cd_valid       (cd_valid),
      .cd_beat        (cd_beat),
      .cd_tag         (cd_tag),
      .cd_x_re        (cd_x_re),
      .cd_x_im        (cd_x_im),
      .cd_y_re        (cd_y_re),
      .cd_y_im        (cd_y_im),
      .cfg_kp_wide    (KP_WIDE),
      .cfg_ki_wide    (KI_WIDE),
      .cfg_kp_narrow  (KP_NARROW),
      .cfg_ki_narrow  (KI_NARROW),
      .cfg_acq_log2   (ACQ_LOG2),
      .cfg_gear_blocks(8'(gear_blocks)),
      .hold           (hold),
      .m_valid        (m_valid),
      .m_beat         (m_beat),
      .m_tag          (m_tag),
      .m_los          (m_los),
      .m_x_re         (m_x_re),
      .m_x_im         (m_x_im),
      .m_y_re         (m_y_re),
      .m_y_im         (m_y_im),
      .stuff_event    (stuff_event),
      .slip_event     (slip_event),
      .block_event    (block_event),
      .ovf_event      (ovf_event),
      .restart        (restart),
      .repeat_event   (repeat_event),
      .nco_step       (nco_step),
      .phase_valid    (phase_valid),
      .phase_tag      (phase_tag),
      .phase          (phase)
  );

  // Vectors
  string out_dir;
  logic [40:0] in_mem[];
  logic [47:0] expect_mem[];
  logic [1:0] move_mem[];
  logic los_mem[];
  logic [13:0] cd_re[], cd_im[], cd_ref[];
  logic cd_hold[];
  int n_samples, n_blocks, n_check, cd_latency, use_cd, expect_ovf, gear_blocks, expect_repeats;

  task automatic load_vectors();
    int fd, count;
    logic [63:0] word;
    logic [13:0] a, b, c;
    logic [3:0] h;
    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "no +out");
    fd = $fopen({out_dir, "/params.txt"}, "r");
    if (fd == 0) $fatal(1, "no params.txt");
    count = $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d",
        n_samples,
        n_blocks,
        n_check,
        cd_latency,
        use_cd,
        expect_ovf,
        expect_delta,
        delta_tol,
        final_tol,
        gear_blocks,
        expect_repeats
    );
    if (count != 11) $fatal(1, "bad params.txt");
    $fclose(fd);
    in_mem = new[n_samples];
    fd = $fopen({out_dir, "/input.hex"}, "r");
    for (int i = 0; i < n_samples; i++) begin
      if ($fscanf(fd, "%h", word) != 1) $fatal(1, "short input.hex");
      in_mem[i] = word[40:0];
    end
    $fclose(fd);
    expect_mem = new[n_check * 160];
    fd = $fopen({out_dir, "/expect.hex"}, "r");
    for (int i = 0; i < n_check * 160; i++) begin
      if ($fscanf(fd, "%h", word) != 1) $fatal(1, "short expect.hex");
      expect_mem[i] = word[47:0];
    end
    $fclose(fd);
    move_mem = new[n_blocks];
    los_mem = new[n_blocks];
    fd = $fopen({out_dir, "/moves.hex"}, "r");
    for (int i = 0; i < n_blocks; i++) begin
      if ($fscanf(fd, "%h", h) != 1) $fatal(1, "short moves.hex");
      move_mem[i] = h[1:0];
      los_mem[i]  = h[2];
    end
    $fclose(fd);
    cd_re = new[n_samples / 160 + 2];
    cd_im = new[n_samples / 160 + 2];
    cd_ref = new[n_samples / 160 + 2];
    cd_hold = new[n_samples / 160 + 2];
    fd = $fopen({out_dir, "/cd.hex"}, "r");
    for (int i = 0; i < n_samples / 160 + 2; i++) begin
      if ($fscanf(fd, "%h %h %h %h", a, b, c, h) != 4) begin
        cd_re[i]   = 0;
        cd_im[i]   = 0;
        cd_ref[i]  = 0;
        cd_hold[i] = 1'b1;
      end else begin
        cd_re[i]   = a;
        cd_im[i]   = b;
        cd_ref[i]  = c;
        cd_hold[i] = h[0];
      end
    end
    $fclose(fd);
    $display("tb_tr: %0d samples, %0d model blocks, %0d checked bit for bit, cd %0d", n_samples,
             n_blocks, n_check, use_cd);
  endtask

  // Input driver: one beat per cycle until the samples run out
  int in_pos = 0;
  longint cycle = 0;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && in_pos + L <= n_samples) begin
      s_valid <= 1'b1;
      s_los   <= in_mem[in_pos][40];
      for (int i = 0; i < L; i++) begin
        s_x_re[i*SMP_W+:SMP_W] <= in_mem[in_pos+i][39:30];
        s_x_im[i*SMP_W+:SMP_W] <= in_mem[in_pos+i][29:20];
        s_y_re[i*SMP_W+:SMP_W] <= in_mem[in_pos+i][19:10];
        s_y_im[i*SMP_W+:SMP_W] <= in_mem[in_pos+i][9:0];
      end
      in_pos <= in_pos + L;
    end else begin
      s_valid <= 1'b0;
    end
  end

  // CD spectrum driver, a fixed latency after each output block
  longint cd_start[$];
  int cd_block[$];
  int cd_phase = -1;
  int cd_index;
  int out_blocks = 0;

  always_ff @(posedge clk) begin
    if (m_valid && m_beat == 0 && use_cd == 1) begin
      cd_start.push_back(cycle + cd_latency - 1);
      cd_block.push_back(out_blocks);
    end
  end

  always_ff @(posedge clk) begin
    syn_valid <= 1'b0;
    if (cd_phase >= 0 && cd_phase < B - 1) begin
      cd_phase  <= cd_phase + 1;
      syn_valid <= 1'b1;
      syn_beat  <= 2'(cd_phase + 1);
      syn_x_re  <= '0;
      syn_x_im  <= '0;
    end else begin
      cd_phase <= -1;
      if (cd_start.size() > 0 && cd_start[0] <= cycle) begin
        cd_index = cd_block.pop_front();
        void'(cd_start.pop_front());
        cd_phase                         <= 0;
        syn_valid                        <= 1'b1;
        syn_beat                         <= 2'd0;
        syn_tag                          <= 8'(cd_index);
        hold                             <= cd_hold[cd_index];
        syn_x_re                         <= '0;
        syn_x_im                         <= '0;
        syn_x_re[(128/B)*SPEC_W+:SPEC_W] <= cd_re[cd_index];
        syn_x_im[(128/B)*SPEC_W+:SPEC_W] <= cd_im[cd_index];
        syn_x_re[(64/B)*SPEC_W+:SPEC_W]  <= cd_ref[cd_index];
      end
    end
  end

  // CD spectrum from rk_cdc with identity coefficients, for the closed loop.
  // Only the reduced build carries it, because the full-width transforms take
  // too long to build for every case; the synthetic driver keeps rk_cdc's
  // full-width latency of 22 cycles instead.
  generate
    if (BLOCK_BEATS == 4) begin : g_cdc
      rk_cdc #(
          .LANE_SAMPLES(LANE_SAMPLES),
          .BLOCK_BEATS (BLOCK_BEATS)
      ) u_cdc (
          .clk          (clk),
          .rst_n        (rst_n),
          .s_valid      (m_valid),
          .s_beat       (m_beat),
          .s_tag        (m_tag),
          .s_x_re       (m_x_re),
          .s_x_im       (m_x_im),
          .s_y_re       (m_y_re),
          .s_y_im       (m_y_im),
          .cfg_fft_scale(8'h55),
          .commit_pend  (1'b0),
          .commit_tag   (8'd0),
          .cd_coef0_re  ({256{14'd4096}}),
          .cd_coef0_im  ('0),
          .cd_coef1_re  ({256{14'd4096}}),
          .cd_coef1_im  ('0),
          .cd_bank_sel  (1'b0),
          .cd_swap_pend (1'b0),
          .cd_swap_tag  (8'd0),
          .cd_swap_done (),
          .m_valid      (cdc_valid),
          .m_beat       (cdc_beat),
          .m_tag        (cdc_tag),
          .m_x_re       (cdc_x_re),
          .m_x_im       (cdc_x_im),
          .m_y_re       (cdc_y_re),
          .m_y_im       (cdc_y_im)
      );
    end else begin : g_no_cdc
      assign cdc_valid = 1'b0;
      assign cdc_beat  = '0;
      assign cdc_tag   = '0;
      assign cdc_x_re  = '0;
      assign cdc_x_im  = '0;
      assign cdc_y_re  = '0;
      assign cdc_y_im  = '0;
    end
  endgenerate

  always_comb begin
    if (use_cd == 2) begin
      cd_valid = cdc_valid;
      cd_beat  = cdc_beat;
      cd_tag   = cdc_tag;
      cd_x_re  = cdc_x_re;
      cd_x_im  = cdc_x_im;
      cd_y_re  = cdc_y_re;
      cd_y_im  = cdc_y_im;
    end else begin
      cd_valid = syn_valid;
      cd_beat  = syn_beat;
      cd_tag   = syn_tag;
      cd_x_re  = syn_x_re;
      cd_x_im  = syn_x_im;
      cd_y_re  = '0;
      cd_y_im  = '0;
    end
  end

  // Pull-in: the step averaged over 64 blocks must sit near the line offset
  // from the first frame on, and closer once the loop has settled
  int expect_delta, delta_tol, final_tol;
  longint window_sum = 0;
  int window_count = 0;
  int window_index = 0;
  int last_mean = 0;

  always_ff @(posedge clk) begin
    if (rst_n && m_valid && m_beat == 0 && use_cd == 2 && out_blocks % 16 == 0)
      $display(
          "tb_tr: block %0d nco_step %0d (line %0d)", out_blocks, $signed(nco_step), expect_delta
      );
    if (rst_n && m_valid && m_beat == 0 && use_cd == 2 && out_blocks >= 128) begin
      int mean;
      if (window_count == 63) begin
        mean = int'((window_sum + $signed(nco_step) - expect_delta) / 64);
        $display("tb_tr: blocks %0d to %0d, mean step error %0d", out_blocks - 63, out_blocks,
                 mean);
        if (window_index == 0 && (mean > delta_tol || mean < -delta_tol))
          $fatal(1, "first frame: mean step error %0d beyond %0d", mean, delta_tol);
        last_mean <= mean;
        window_index <= window_index + 1;
        window_sum <= 0;
        window_count <= 0;
      end else begin
        window_sum   <= window_sum + $signed(nco_step) - expect_delta;
        window_count <= window_count + 1;
      end
    end
  end

  // Output checks
  int expect_beat = 0;
  int interpolants = 0;
  int stuffs = 0, slips = 0, overflows = 0, restarts = 0, mismatches = 0, los_blocks = 0;
  int block_move = 0;
  longint consumed = 0;

  always_ff @(posedge clk) begin
    if (rst_n && m_valid) begin
      if (m_beat != 2'(expect_beat)) $fatal(1, "beat %0d, expected %0d", m_beat, expect_beat);
      if (m_tag != 8'(out_blocks)) $fatal(1, "tag %0d, expected %0d", m_tag, 8'(out_blocks));
      if (block_event != (m_beat == 0)) $fatal(1, "block_event off beat 0");
      if (stuff_event && slip_event) $fatal(1, "stuff and slip in one beat");
      if (restart != ovf_event) $fatal(1, "restart without overflow");
      if (ovf_event) begin
        overflows++;
        consumed += 2 * L;
        $display("tb_tr: overflow flagged with block %0d at cycle %0d", out_blocks, cycle);
      end
      if (restart) restarts++;
      if (expect_ovf == 0 && out_blocks < n_blocks && m_los !== los_mem[out_blocks])
        $fatal(1, "block %0d m_los %b, model %b", out_blocks, m_los, los_mem[out_blocks]);
      if (m_los && m_beat == 0) los_blocks++;
      for (int j = 0; j < IP; j++) begin
        int k;
        logic [47:0] got;
        k = out_blocks * 160 + expect_beat * IP + j;
        got = {
          m_x_re[j*INT_W+:INT_W],
          m_x_im[j*INT_W+:INT_W],
          m_y_re[j*INT_W+:INT_W],
          m_y_im[j*INT_W+:INT_W]
        };
        if (out_blocks < n_check && got !== expect_mem[k]) begin
          mismatches++;
          if (mismatches < 10)
            $display(
                "tb_tr: block %0d interpolant %0d got %h expected %h",
                out_blocks,
                expect_beat * IP + j,
                got,
                expect_mem[k]
            );
        end
      end
      interpolants += IP;
      if (stuff_event) begin
        stuffs++;
        block_move = 1;
      end
      if (slip_event) begin
        slips++;
        block_move = -1;
      end
      if (expect_beat == B - 1) begin
        if (expect_ovf == 0 && out_blocks < n_blocks &&
            2'(stuff_event ? 1 : slip_event ? -1 : block_move) != move_mem[out_blocks])
          $fatal(
              1,
              "block %0d moved %0d, model %0d",
              out_blocks,
              stuff_event ? 1 : slip_event ? -1 : block_move,
              $signed(
                  move_mem[out_blocks]
              )
          );
        consumed += 160 + (stuff_event ? 1 : slip_event ? -1 : block_move);
        block_move = 0;
        out_blocks <= out_blocks + 1;
        if ((out_blocks + 1) % 1000 == 0)
          $display(
              "tb_tr: %0d blocks out, %0d stuffs, %0d slips, nco_step %0d",
              out_blocks + 1,
              stuffs,
              slips,
              $signed(
                  nco_step
              )
          );
        expect_beat <= 0;
      end else begin
        expect_beat <= expect_beat + 1;
      end
    end
  end



  // Compare the timing phase reports with the model, in order
  logic [27:0] phase_mem[$];
  int phase_seen = 0;

  task automatic load_phase();
    int fd;
    logic [7:0] tag;
    logic [19:0] value;
    fd = $fopen({out_dir, "/phase.hex"}, "r");
    if (fd == 0) $fatal(1, "no phase.hex");
    while ($fscanf(fd, "%h %h", tag, value) == 2) phase_mem.push_back({tag, value});
    $fclose(fd);
  endtask

  always @(posedge clk) begin
    if (rst_n && phase_valid) begin
      if (phase_seen < phase_mem.size() && {phase_tag, phase} != phase_mem[phase_seen])
        $fatal(1, "timing phase report %0d: tag %0d value %0d, model tag %0d value %0d", phase_seen,
               phase_tag, phase, phase_mem[phase_seen][27:20], phase_mem[phase_seen][19:0]);
      phase_seen <= phase_seen + 1;
    end
  end

  // Count repeated presets
  int repeats = 0;
  always @(posedge clk) begin
    if (rst_n && repeat_event) begin
      repeats <= repeats + 1;
      $display("tb_tr: preset repeated at cycle %0d", cycle);
    end
  end

  // Sequence and final accounting
  initial begin
    s_valid = 1'b0;
    s_los = 1'b0;
    syn_valid = 1'b0;
    hold = 1'b0;
    load_vectors();
    load_phase();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    $display("tb_tr: reset released, LANE_SAMPLES %0d BLOCK_BEATS %0d", L, B);
    while (in_pos + L <= n_samples) begin
      @(posedge clk);
      if (cycle > n_samples / L + 200) $fatal(1, "watchdog: input stalled");
    end
    repeat (200) @(posedge clk);
    $display(
        "tb_tr: %0d blocks, %0d interpolants, %0d stuffs, %0d slips, %0d overflows, %0d flagged",
        out_blocks, interpolants, stuffs, slips, overflows, los_blocks);
    if (mismatches != 0) $fatal(1, "%0d interpolants differ from the model", mismatches);
    if (interpolants != out_blocks * 160) $fatal(1, "interpolant count is not 160 per block");
    if (expect_ovf != 0) begin
      if (overflows == 0) $fatal(1, "no overflow flagged");
      if (restarts != overflows) $fatal(1, "restart count %0d, overflows %0d", restarts, overflows);
    end else begin
      if (overflows != 0) $fatal(1, "unexpected overflow");
      if (use_cd != 2 && out_blocks != n_blocks)
        $fatal(1, "%0d blocks out, model %0d", out_blocks, n_blocks);
    end
    if (repeats != expect_repeats)
      $fatal(1, "%0d presets repeated, model %0d", repeats, expect_repeats);
    if (phase_seen < phase_mem.size())
      $fatal(1, "%0d timing phase reports, model %0d", phase_seen, phase_mem.size());
    if (phase_mem.size() > 0)
      $display("tb_tr: %0d timing phase reports equal to the model", phase_mem.size());
    else $display("tb_tr: timing phase reports not compared, the case has no model CD stream");
    if (use_cd == 2) begin
      if (out_blocks < 256) $fatal(1, "closed loop ran only %0d blocks", out_blocks);
      if (last_mean > final_tol || last_mean < -final_tol)
        $fatal(1, "last window: mean step error %0d beyond %0d", last_mean, final_tol);
      $display("tb_tr: closed loop, last mean step error %0d (limit %0d)", last_mean, final_tol);
    end
    // Every written sample was consumed, dropped or is still waiting
    if (consumed + u_dut.backlog_reg - 2 != in_pos)
      $fatal(
          1,
          "accounting: consumed %0d + backlog %0d - 2 != written %0d",
          consumed,
          u_dut.backlog_reg,
          in_pos
      );
    $display("PASS tb_tr: %0d blocks, %0d samples consumed, %0d in the backlog", out_blocks,
             consumed, u_dut.backlog_reg - 2);
    $finish;
  end

endmodule
