// Transform testbench

module tb_fft #(
    parameter LANE_SAMPLES = 16,
    parameter BLOCK_BEATS  = 4
);

  localparam int B = BLOCK_BEATS;
  localparam int WORD_W = 14;
  localparam int FWD_POINTS = 256;
  localparam int INV_POINTS = 192;
  localparam int FWD_ELEMS = FWD_POINTS / B;
  localparam int INV_ELEMS = INV_POINTS / B;
  localparam int FWD_LATENCY = (B == 1) ? 18 : 22;
  localparam int INV_LATENCY = (B == 1) ? 19 : 23;
  localparam int WATCHDOG_CYCLES = 40000;
  localparam int BACK_TO_BACK = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  string out_dir;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  // Forward and inverse instances
  logic [7:0] fwd_scale;
  logic fwd_s_valid;
  logic [1:0] fwd_s_beat;
  logic [7:0] fwd_s_tag;
  logic [FWD_ELEMS*WORD_W-1:0] fwd_s_re;
  logic [FWD_ELEMS*WORD_W-1:0] fwd_s_im;
  logic fwd_m_valid;
  logic [1:0] fwd_m_beat;
  logic [7:0] fwd_m_tag;
  logic [FWD_ELEMS*WORD_W-1:0] fwd_m_re;
  logic [FWD_ELEMS*WORD_W-1:0] fwd_m_im;
  logic fwd_ovf;

  logic [7:0] inv_scale;
  logic inv_s_valid;
  logic [1:0] inv_s_beat;
  logic [7:0] inv_s_tag;
  logic [INV_ELEMS*WORD_W-1:0] inv_s_re;
  logic [INV_ELEMS*WORD_W-1:0] inv_s_im;
  logic inv_m_valid;
  logic [1:0] inv_m_beat;
  logic [7:0] inv_m_tag;
  logic [INV_ELEMS*WORD_W-1:0] inv_m_re;
  logic [INV_ELEMS*WORD_W-1:0] inv_m_im;
  logic inv_ovf;

  rk_fft #(
      .BLOCK_BEATS(B),
      .INVERSE    (0),
      .IN_W       (WORD_W),
      .OUT_W      (WORD_W)
  ) u_fwd (
      .clk    (clk),
      .rst_n  (rst_n),
      .scale  (fwd_scale),
      .s_valid(fwd_s_valid),
      .s_beat (fwd_s_beat),
      .s_tag  (fwd_s_tag),
      .s_re   (fwd_s_re),
      .s_im   (fwd_s_im),
      .m_valid(fwd_m_valid),
      .m_beat (fwd_m_beat),
      .m_tag  (fwd_m_tag),
      .m_re   (fwd_m_re),
      .m_im   (fwd_m_im),
      .ovf    (fwd_ovf)
  );

  rk_fft #(
      .BLOCK_BEATS(B),
      .INVERSE    (1),
      .IN_W       (WORD_W),
      .OUT_W      (WORD_W)
  ) u_inv (
      .clk    (clk),
      .rst_n  (rst_n),
      .scale  (inv_scale),
      .s_valid(inv_s_valid),
      .s_beat (inv_s_beat),
      .s_tag  (inv_s_tag),
      .s_re   (inv_s_re),
      .s_im   (inv_s_im),
      .m_valid(inv_m_valid),
      .m_beat (inv_m_beat),
      .m_tag  (inv_m_tag),
      .m_re   (inv_m_re),
      .m_im   (inv_m_im),
      .ovf    (inv_ovf)
  );

  // Element views of the buses, packed with constant indices only because wide
  // variable part-selects misbehaved in the full-width build
  logic [WORD_W-1:0] fwd_in_re[FWD_ELEMS];
  logic [WORD_W-1:0] fwd_in_im[FWD_ELEMS];
  logic [WORD_W-1:0] inv_in_re[INV_ELEMS];
  logic [WORD_W-1:0] inv_in_im[INV_ELEMS];
  logic signed [WORD_W-1:0] fwd_out_re[FWD_ELEMS];
  logic signed [WORD_W-1:0] fwd_out_im[FWD_ELEMS];
  logic signed [WORD_W-1:0] inv_out_re[INV_ELEMS];
  logic signed [WORD_W-1:0] inv_out_im[INV_ELEMS];

  for (genvar i = 0; i < FWD_ELEMS; i++) begin : g_fwd_elem
    assign fwd_s_re[i*WORD_W+:WORD_W] = fwd_in_re[i];
    assign fwd_s_im[i*WORD_W+:WORD_W] = fwd_in_im[i];
    assign fwd_out_re[i] = fwd_m_re[i*WORD_W+:WORD_W];
    assign fwd_out_im[i] = fwd_m_im[i*WORD_W+:WORD_W];
  end

  for (genvar i = 0; i < INV_ELEMS; i++) begin : g_inv_elem
    assign inv_s_re[i*WORD_W+:WORD_W] = inv_in_re[i];
    assign inv_s_im[i*WORD_W+:WORD_W] = inv_in_im[i];
    assign inv_out_re[i] = inv_m_re[i*WORD_W+:WORD_W];
    assign inv_out_im[i] = inv_m_im[i*WORD_W+:WORD_W];
  end

  // Vectors, one block is the scale then the real and imaginary parts
  int fwd_data[$];
  int inv_data[$];
  int fwd_blocks;
  int inv_blocks;
  int fwd_start[256];
  int inv_start[256];
  int fwd_seen = 0;
  int inv_seen = 0;
  int fwd_flags = 0;
  int inv_flags = 0;

  task automatic load(input string path, ref int data[$]);
    int fd;
    int value;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(fd, "%d", value) == 1) data.push_back(value);
    $fclose(fd);
  endtask

  // Drive a block, bins or samples in the order of the stream
  task automatic drive_fwd(input int block);
    int base;
    base = block * (1 + 2 * FWD_POINTS);
    for (int beat = 0; beat < B; beat++) begin
      fwd_s_valid <= 1'b1;
      fwd_s_beat  <= beat[1:0];
      fwd_s_tag   <= block[7:0];
      fwd_scale   <= (beat == 0) ? fwd_data[base][7:0] : ~fwd_data[base][7:0];
      for (int i = 0; i < FWD_ELEMS; i++) begin
        fwd_in_re[i] <= fwd_data[base+1+beat*FWD_ELEMS+i][WORD_W-1:0];
        fwd_in_im[i] <= fwd_data[base+1+FWD_POINTS+beat*FWD_ELEMS+i][WORD_W-1:0];
      end
      if (beat == 0) fwd_start[block] = cycle + 1;
      @(posedge clk);
    end
  endtask

  task automatic drive_inv(input int block);
    int base;
    base = block * (1 + 2 * INV_POINTS);
    for (int beat = 0; beat < B; beat++) begin
      inv_s_valid <= 1'b1;
      inv_s_beat  <= beat[1:0];
      inv_s_tag   <= block[7:0];
      inv_scale   <= (beat == 0) ? inv_data[base][7:0] : ~inv_data[base][7:0];
      for (int i = 0; i < INV_ELEMS; i++) begin
        inv_in_re[i] <= inv_data[base+1+i*B+beat][WORD_W-1:0];
        inv_in_im[i] <= inv_data[base+1+INV_POINTS+i*B+beat][WORD_W-1:0];
      end
      if (beat == 0) inv_start[block] = cycle + 1;
      @(posedge clk);
    end
  endtask

  // Collect output blocks in natural order and write them out
  int fwd_fd;
  int inv_fd;
  int fwd_re_out[FWD_POINTS];
  int fwd_im_out[FWD_POINTS];
  int inv_re_out[INV_POINTS];
  int inv_im_out[INV_POINTS];
  logic [1:0] fwd_expect_beat = 2'd0;
  logic [1:0] inv_expect_beat = 2'd0;

  always @(posedge clk) begin
    if (rst_n && fwd_m_valid) begin
      if (fwd_m_beat != fwd_expect_beat)
        $fatal(1, "forward: beat %0d, expected %0d", fwd_m_beat, fwd_expect_beat);
      if (fwd_m_tag != fwd_seen[7:0])
        $fatal(1, "forward: tag %0d, expected %0d", fwd_m_tag, fwd_seen);
      if (fwd_m_beat == 2'd0 && cycle - fwd_start[fwd_seen] != FWD_LATENCY)
        $fatal(
            1,
            "forward: block %0d latency %0d, expected %0d",
            fwd_seen,
            cycle - fwd_start[fwd_seen],
            FWD_LATENCY
        );
      if (fwd_ovf && fwd_m_beat != 2'(B - 1)) $fatal(1, "forward: ovf away from the last beat");
      for (int i = 0; i < FWD_ELEMS; i++) begin
        fwd_re_out[i*B+fwd_m_beat] = fwd_out_re[i];
        fwd_im_out[i*B+fwd_m_beat] = fwd_out_im[i];
      end
      fwd_expect_beat <= (fwd_m_beat == 2'(B - 1)) ? 2'd0 : fwd_m_beat + 2'd1;
      if (fwd_m_beat == 2'(B - 1)) begin
        $fwrite(fwd_fd, "%0d %0d", fwd_m_tag, fwd_ovf);
        for (int k = 0; k < FWD_POINTS; k++) $fwrite(fwd_fd, " %0d", fwd_re_out[k]);
        for (int k = 0; k < FWD_POINTS; k++) $fwrite(fwd_fd, " %0d", fwd_im_out[k]);
        $fwrite(fwd_fd, "\n");
        fwd_flags += fwd_ovf;
        fwd_seen++;
        if (fwd_seen % 10 == 0)
          $display("[%0d] forward: %0d of %0d blocks out", cycle, fwd_seen, fwd_blocks);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && inv_m_valid) begin
      if (inv_m_beat != inv_expect_beat)
        $fatal(1, "inverse: beat %0d, expected %0d", inv_m_beat, inv_expect_beat);
      if (inv_m_tag != inv_seen[7:0])
        $fatal(1, "inverse: tag %0d, expected %0d", inv_m_tag, inv_seen);
      if (inv_m_beat == 2'd0 && cycle - inv_start[inv_seen] != INV_LATENCY)
        $fatal(
            1,
            "inverse: block %0d latency %0d, expected %0d",
            inv_seen,
            cycle - inv_start[inv_seen],
            INV_LATENCY
        );
      if (inv_ovf && inv_m_beat != 2'(B - 1)) $fatal(1, "inverse: ovf away from the last beat");
      for (int i = 0; i < INV_ELEMS; i++) begin
        inv_re_out[inv_m_beat*INV_ELEMS+i] = inv_out_re[i];
        inv_im_out[inv_m_beat*INV_ELEMS+i] = inv_out_im[i];
      end
      inv_expect_beat <= (inv_m_beat == 2'(B - 1)) ? 2'd0 : inv_m_beat + 2'd1;
      if (inv_m_beat == 2'(B - 1)) begin
        $fwrite(inv_fd, "%0d %0d", inv_m_tag, inv_ovf);
        for (int k = 0; k < INV_POINTS; k++) $fwrite(inv_fd, " %0d", inv_re_out[k]);
        for (int k = 0; k < INV_POINTS; k++) $fwrite(inv_fd, " %0d", inv_im_out[k]);
        $fwrite(inv_fd, "\n");
        inv_flags += inv_ovf;
        inv_seen++;
        if (inv_seen % 10 == 0)
          $display("[%0d] inverse: %0d of %0d blocks out", cycle, inv_seen, inv_blocks);
      end
    end
  end

  // Back-to-back blocks first, then random gaps
  // Valid drops only where a gap follows, so one process owns each edge
  task automatic run_fwd();
    int gap;
    for (int block = 0; block < fwd_blocks; block++) begin
      gap = (block >= BACK_TO_BACK) ? $urandom_range(0, 6) : 0;
      if (gap > 0) begin
        fwd_s_valid <= 1'b0;
        fwd_scale   <= 8'hA5;
        repeat (gap) @(posedge clk);
      end
      drive_fwd(block);
    end
    fwd_s_valid <= 1'b0;
  endtask

  task automatic run_inv();
    int gap;
    for (int block = 0; block < inv_blocks; block++) begin
      gap = (block >= BACK_TO_BACK) ? $urandom_range(0, 6) : 0;
      if (gap > 0) begin
        inv_s_valid <= 1'b0;
        inv_scale   <= 8'h5A;
        repeat (gap) @(posedge clk);
      end
      drive_inv(block);
    end
    inv_s_valid <= 1'b0;
  endtask

  initial begin
    void'($urandom(7));
    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    load({out_dir, "/fwd_in.txt"}, fwd_data);
    load({out_dir, "/inv_in.txt"}, inv_data);
    fwd_blocks = fwd_data.size() / (1 + 2 * FWD_POINTS);
    inv_blocks = inv_data.size() / (1 + 2 * INV_POINTS);
    if (fwd_blocks == 0 || inv_blocks == 0) $fatal(1, "no vectors in %s", out_dir);
    $display("loaded %0d forward and %0d inverse blocks, BLOCK_BEATS=%0d", fwd_blocks, inv_blocks,
             B);
    fwd_fd = $fopen({out_dir, "/fwd_out.txt"}, "w");
    inv_fd = $fopen({out_dir, "/inv_out.txt"}, "w");

    fwd_s_valid = 1'b0;
    inv_s_valid = 1'b0;
    fwd_s_beat = 2'd0;
    inv_s_beat = 2'd0;
    fwd_s_tag = 8'd0;
    inv_s_tag = 8'd0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    $display("[%0d] reset released, driving blocks", cycle);

    fork
      run_fwd();
      run_inv();
    join

    wait (fwd_seen == fwd_blocks && inv_seen == inv_blocks);
    repeat (30) @(posedge clk);
    if (fwd_m_valid || inv_m_valid) $fatal(1, "output after the last block");
    $fclose(fwd_fd);
    $fclose(inv_fd);
    $display("forward: %0d blocks, %0d with ovf; inverse: %0d blocks, %0d with ovf", fwd_seen,
             fwd_flags, inv_seen, inv_flags);
    $display("PASS tb_fft BLOCK_BEATS=%0d (numeric checks follow in check.py)", B);
    $finish;
  end

endmodule
