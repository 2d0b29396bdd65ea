// CD filter testbench

module tb_cdc #(
    parameter LANE_SAMPLES = 16,
    parameter BLOCK_BEATS  = 4
);

  localparam int B = BLOCK_BEATS;
  localparam int INT_W = 12;
  localparam int SPEC_W = 14;
  localparam int COEF_W = 14;
  localparam int NEW = 160;
  localparam int POINTS = 256;
  localparam int IP = NEW / B;
  localparam int BF = POINTS / B;
  localparam int LATENCY = (B == 1) ? 22 : 27;
  localparam int CTL_DELAY = 6;
  localparam int WATCHDOG_CYCLES = 20000;
  localparam int ROW = 5 + 4 * NEW;
  localparam int RESET_CYCLES = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  string out_dir;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  logic s_valid = 1'b0;
  logic [1:0] s_beat = 2'd0;
  logic [7:0] s_tag = 8'd0;
  logic [IP*INT_W-1:0] s_x_re;
  logic [IP*INT_W-1:0] s_x_im;
  logic [IP*INT_W-1:0] s_y_re;
  logic [IP*INT_W-1:0] s_y_im;
  logic [7:0] cfg_fft_scale = 8'h55;
  logic commit_pend = 1'b0;
  logic [7:0] commit_tag = 8'd0;
  logic [POINTS*COEF_W-1:0] cd_coef0_re;
  logic [POINTS*COEF_W-1:0] cd_coef0_im;
  logic [POINTS*COEF_W-1:0] cd_coef1_re;
  logic [POINTS*COEF_W-1:0] cd_coef1_im;
  logic cd_bank_sel = 1'b0;
  logic cd_swap_pend = 1'b0;
  logic [7:0] cd_swap_tag = 8'd0;
  logic cd_swap_done;
  logic m_valid;
  logic [1:0] m_beat;
  logic [7:0] m_tag;
  logic [BF*SPEC_W-1:0] m_x_re;
  logic [BF*SPEC_W-1:0] m_x_im;
  logic [BF*SPEC_W-1:0] m_y_re;
  logic [BF*SPEC_W-1:0] m_y_im;

  rk_cdc #(
      .LANE_SAMPLES(LANE_SAMPLES),
      .BLOCK_BEATS (B)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (s_valid),
      .s_beat       (s_beat),
      .s_tag        (s_tag),
      .s_x_re       (s_x_re),
      .s_x_im       (s_x_im),
      .s_y_re       (s_y_re),
      .s_y_im       (s_y_im),
      .cfg_fft_scale(cfg_fft_scale),
      .commit_pend  (commit_pend),
      .commit_tag   (commit_tag),
      .cd_coef0_re  (cd_coef0_re),
      .cd_coef0_im  (cd_coef0_im),
      .cd_coef1_re  (cd_coef1_re),
      .cd_coef1_im  (cd_coef1_im),
      .cd_bank_sel  (cd_bank_sel),
      .cd_swap_pend (cd_swap_pend),
      .cd_swap_tag  (cd_swap_tag),
      .cd_swap_done (cd_swap_done),
      .m_valid      (m_valid),
      .m_beat       (m_beat),
      .m_tag        (m_tag),
      .m_x_re       (m_x_re),
      .m_x_im       (m_x_im),
      .m_y_re       (m_y_re),
      .m_y_im       (m_y_im)
  );

  // Element views of the buses, packed with constant indices only because wide
  // variable part-selects misbehaved in the full-width build
  logic [INT_W-1:0] in_elem[4][IP];
  logic [COEF_W-1:0] coef_elem[4][POINTS];
  logic signed [SPEC_W-1:0] out_elem[4][BF];

  for (genvar i = 0; i < IP; i++) begin : g_in_elem
    assign s_x_re[i*INT_W+:INT_W] = in_elem[0][i];
    assign s_x_im[i*INT_W+:INT_W] = in_elem[1][i];
    assign s_y_re[i*INT_W+:INT_W] = in_elem[2][i];
    assign s_y_im[i*INT_W+:INT_W] = in_elem[3][i];
  end

  for (genvar k = 0; k < POINTS; k++) begin : g_coef_elem
    assign cd_coef0_re[k*COEF_W+:COEF_W] = coef_elem[0][k];
    assign cd_coef0_im[k*COEF_W+:COEF_W] = coef_elem[1][k];
    assign cd_coef1_re[k*COEF_W+:COEF_W] = coef_elem[2][k];
    assign cd_coef1_im[k*COEF_W+:COEF_W] = coef_elem[3][k];
  end

  for (genvar i = 0; i < BF; i++) begin : g_out_elem
    assign out_elem[0][i] = m_x_re[i*SPEC_W+:SPEC_W];
    assign out_elem[1][i] = m_x_im[i*SPEC_W+:SPEC_W];
    assign out_elem[2][i] = m_y_re[i*SPEC_W+:SPEC_W];
    assign out_elem[3][i] = m_y_im[i*SPEC_W+:SPEC_W];
  end

  int block_data[$];
  int bank_data[$];
  int blocks;
  int expected_blocks;
  int pending_tag[$];
  int pending_start[$];
  int sent = 0;
  int seen = 0;
  int swaps_done = 0;
  int out_fd;

  task automatic load(input string path, ref int data[$]);
    int fd;
    int value;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(fd, "%d", value) == 1) data.push_back(value);
    $fclose(fd);
  endtask

  // Put the coefficient banks of a phase on the buses
  task automatic load_banks(input int phase);
    int base;
    for (int bank = 0; bank < 2; bank++) begin
      base = (phase * 2 + bank) * (2 + 2 * POINTS);
      if (bank_data[base] != phase || bank_data[base+1] != bank)
        $fatal(1, "banks.txt out of order");
      for (int k = 0; k < POINTS; k++) begin
        coef_elem[2*bank][k]   = bank_data[base+2+k][COEF_W-1:0];
        coef_elem[2*bank+1][k] = bank_data[base+2+POINTS+k][COEF_W-1:0];
      end
    end
    $display("[%0d] banks of phase %0d loaded", cycle, phase);
  endtask

  task automatic drive_block(input int block);
    int base;
    base = block * ROW;
    for (int beat = 0; beat < B; beat++) begin
      s_valid <= 1'b1;
      s_beat  <= beat[1:0];
      s_tag   <= block_data[base+1][7:0];
      for (int part = 0; part < 4; part++)
      for (int i = 0; i < IP; i++)
      in_elem[part][i] <= block_data[base+5+part*NEW+beat*IP+i][INT_W-1:0];
      if (beat == 0) begin
        pending_tag.push_back(block_data[base+1]);
        pending_start.push_back(cycle + 1);
      end
      @(posedge clk);
    end
    sent++;
  endtask

  // Stand in for the controller: take swap requests, flip the bank some cycles after the pulse
  int swap_requests = 0;
  int swaps_taken = 0;
  int swap_request_tag = 0;
  int flip_countdown = 0;

  always @(posedge clk) begin
    if (swap_requests != swaps_taken) begin
      if (cd_swap_pend) $fatal(1, "swap requested while one is pending");
      cd_swap_pend <= 1'b1;
      cd_swap_tag  <= swap_request_tag[7:0];
      swaps_taken  <= swaps_taken + 1;
    end
    if (rst_n && cd_swap_done) begin
      if (!cd_swap_pend) $fatal(1, "cd_swap_done without a pending swap");
      swaps_done <= swaps_done + 1;
      flip_countdown <= CTL_DELAY;
      $display("[%0d] cd_swap_done for tag %0d", cycle, cd_swap_tag);
    end else if (flip_countdown > 0) begin
      flip_countdown <= flip_countdown - 1;
      if (flip_countdown == 1) begin
        cd_bank_sel  <= ~cd_bank_sel;
        cd_swap_pend <= 1'b0;
      end
    end
  end

  // Collect output blocks in bin order
  int out_re[4][POINTS];
  logic [1:0] expect_beat = 2'd0;

  always @(posedge clk) begin
    if (rst_n && m_valid) begin
      if (m_beat != expect_beat) $fatal(1, "beat %0d, expected %0d", m_beat, expect_beat);
      if (pending_tag.size() == 0) $fatal(1, "output block %0d that was never sent", m_tag);
      if (m_tag != pending_tag[0][7:0]) $fatal(1, "tag %0d, expected %0d", m_tag, pending_tag[0]);
      if (m_beat == 2'd0 && cycle - pending_start[0] != LATENCY)
        $fatal(1, "block %0d latency %0d, expected %0d", m_tag, cycle - pending_start[0], LATENCY);
      for (int part = 0; part < 4; part++)
      for (int i = 0; i < BF; i++) out_re[part][i*B+m_beat] = out_elem[part][i];
      expect_beat <= (m_beat == 2'(B - 1)) ? 2'd0 : m_beat + 2'd1;
      if (m_beat == 2'(B - 1)) begin
        $fwrite(out_fd, "%0d", m_tag);
        for (int part = 0; part < 4; part++)
        for (int k = 0; k < POINTS; k++) $fwrite(out_fd, " %0d", out_re[part][k]);
        $fwrite(out_fd, "\n");
        void'(pending_tag.pop_front());
        void'(pending_start.pop_front());
        seen++;
        if (seen % 4 == 0) $display("[%0d] %0d of %0d blocks out", cycle, seen, expected_blocks);
      end
    end
  end

  initial begin
    int phase;
    int base;
    int gap;
    void'($urandom(11));
    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    load({out_dir, "/blocks.txt"}, block_data);
    load({out_dir, "/banks.txt"}, bank_data);
    blocks = block_data.size() / ROW;
    if (blocks == 0) $fatal(1, "no vectors in %s", out_dir);
    expected_blocks = 0;
    for (int block = 0; block < blocks; block++) expected_blocks += (block_data[block*ROW] != 2);
    out_fd = $fopen({out_dir, "/cdc_out.txt"}, "w");
    $display("loaded %0d blocks, BLOCK_BEATS=%0d", blocks, B);

    phase = -1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    $display("[%0d] reset released", cycle);

    for (int block = 0; block < blocks; block++) begin
      base = block * ROW;

      // Change banks only while the pipeline is empty
      if (block_data[base] <= 1 && block_data[base] != phase) begin
        s_valid <= 1'b0;
        wait (seen == sent);
        @(posedge clk);
        load_banks(block_data[base]);
        @(posedge clk);
      end

      // Start the reset phase from an empty pipeline
      if (block_data[base] == 2 && phase != 2) begin
        s_valid <= 1'b0;
        wait (seen == sent);
        @(posedge clk);
      end

      // Datapath reset with the dropped blocks still in flight, then send in the first cycle after it
      if (phase == 2 && block_data[base] == 3) begin
        s_valid <= 1'b0;
        rst_n   <= 1'b0;
        $display("[%0d] datapath reset with %0d blocks in flight", cycle, pending_tag.size());
        repeat (RESET_CYCLES) @(posedge clk);
        if (pending_tag.size() != 2)
          $fatal(1, "%0d blocks in flight at the reset, expected 2", pending_tag.size());
        seen += pending_tag.size();
        pending_tag.delete();
        pending_start.delete();
        rst_n <= 1'b1;
      end
      phase = block_data[base];

      // Requests that the block carries
      if (block_data[base+2] >= 0) begin
        swap_request_tag = block_data[base+2];
        swap_requests++;
        $display("[%0d] swap requested for tag %0d", cycle, block_data[base+2]);
      end
      if (block_data[base+3] >= 0) begin
        commit_pend   <= 1'b1;
        commit_tag    <= block_data[base+3][7:0];
        cfg_fft_scale <= block_data[base+4][7:0];
        $display("[%0d] commit of scale %02x for tag %0d", cycle, block_data[base+4],
                 block_data[base+3]);
      end
      if (commit_pend && block == commit_tag + 2) commit_pend <= 1'b0;

      gap = (phase == 1) ? $urandom_range(0, 3) : 0;
      if (gap > 0) begin
        s_valid <= 1'b0;
        repeat (gap) @(posedge clk);
      end
      drive_block(block);
    end
    s_valid <= 1'b0;

    wait (seen == sent);
    repeat (40) @(posedge clk);
    if (m_valid) $fatal(1, "output after the last block");
    $fclose(out_fd);
    if (swaps_done != 2) $fatal(1, "%0d swap pulses, expected 2", swaps_done);
    if (seen != sent || sent - expected_blocks != 2)
      $fatal(1, "%0d blocks out of %0d sent", seen, sent);
    $display("%0d blocks out, %0d dropped by the reset, %0d swaps done", expected_blocks,
             sent - expected_blocks, swaps_done);
    $display("PASS tb_cdc BLOCK_BEATS=%0d (spectra checked in check.py)", B);
    $finish;
  end

endmodule
