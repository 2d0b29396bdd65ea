// rk_cdiv testbench

`timescale 1ns / 1ps

module tb_cdiv #(
    parameter LANE_SAMPLES = 160,
    parameter BLOCK_BEATS  = 1
);

  localparam LATENCY = 24;
  localparam WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [1:0] s_valid;
  logic [15:0] s_id;
  logic [111:0] s_re;
  logic [111:0] s_im;
  wire [1:0] m_valid;
  wire [15:0] m_id;
  wire [111:0] m_re;
  wire [111:0] m_im;
  wire [1:0] m_singular;

  rk_cdiv #(
      .LANE_SAMPLES(LANE_SAMPLES),
      .BLOCK_BEATS (BLOCK_BEATS)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_valid   (s_valid),
      .s_id      (s_id),
      .s_re      (s_re),
      .s_im      (s_im),
      .m_valid   (m_valid),
      .m_id      (m_id),
      .m_re      (m_re),
      .m_im      (m_im),
      .m_singular(m_singular)
  );

  always #1 clk = ~clk;

  // Reciprocal on its own, every operand against the closed form
  localparam RECIP_LATENCY = 7;
  logic [13:0] recip_in = 14'h2000;
  wire [13:0] recip_out;
  logic [13:0] recip_sent[$];
  int recip_checked = 0;
  longint recip_worst = 0;

  rk_recip u_recip_probe (
      .clk      (clk),
      .in_value (recip_in),
      .out_value(recip_out)
  );

  int recip_cycles = 0;

  always @(posedge clk) begin
    longint error;
    logic [13:0] operand;
    recip_cycles++;
    recip_sent.push_back(recip_in);
    if (recip_sent.size() > RECIP_LATENCY) begin
      operand = recip_sent.pop_front();
      // |y - 2^27/x| <= 1 is |x y - 2^27| <= x
      error   = longint'(operand) * longint'(recip_out) - (longint'(1) << 27);
      if (error < 0) error = -error;
      if (recip_cycles > 2 * RECIP_LATENCY) begin
        if (error > recip_worst) recip_worst = error;
        if (error > longint'(operand))
          $fatal(1, "recip(%0d) = %0d, more than one LSB from 2^27/x", operand, recip_out);
        recip_checked++;
      end
    end
    recip_in <= (recip_in == 14'h3FFF) ? 14'h2000 : recip_in + 1'b1;
  end

  string out_dir;
  int in_file;
  int out_file;
  longint cycle = 0;
  int sent[2] = '{0, 0};
  int received[2] = '{0, 0};
  longint sent_cycle[2][$];
  int sent_id[2][$];
  bit done = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  // Check latency and order, log every result
  always @(posedge clk) begin
    if (rst_n) begin
      for (int engine = 0; engine < 2; engine++) begin
        if (m_valid[engine]) begin
          longint start;
          int ident;
          if (sent_cycle[engine].size() == 0)
            $fatal(1, "engine %0d: result without a matrix", engine);
          start = sent_cycle[engine].pop_front();
          ident = sent_id[engine].pop_front();
          if (cycle - start != LATENCY)
            $fatal(1, "engine %0d: latency %0d, expected %0d", engine, cycle - start, LATENCY);
          if (m_id[engine*8+:8] != ident[7:0])
            $fatal(1, "engine %0d: id %0h, expected %0h", engine, m_id[engine*8+:8], ident);
          $fwrite(out_file, "%0d %0d %0d", engine, received[engine], m_singular[engine]);
          for (int entry = 0; entry < 4; entry++) begin
            logic signed [13:0] value_re;
            logic signed [13:0] value_im;
            value_re = m_re[engine*56+entry*14+:14];
            value_im = m_im[engine*56+entry*14+:14];
            $fwrite(out_file, " %0d %0d", int'(value_re), int'(value_im));
          end
          $fwrite(out_file, "\n");
          received[engine]++;
        end
      end
    end
  end

  initial begin
    int lines;
    int valid;
    int ident [2];
    int words [2] [8];
    int count;

    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    in_file = $fopen({out_dir, "/cdiv_in.txt"}, "r");
    if (in_file == 0) $fatal(1, "cannot open %s/cdiv_in.txt", out_dir);
    out_file = $fopen({out_dir, "/cdiv_out.txt"}, "w");
    if (out_file == 0) $fatal(1, "cannot open %s/cdiv_out.txt", out_dir);
    count = $fscanf(in_file, "%d", lines);
    if (count != 1) $fatal(1, "bad vector header");
    $display("tb_cdiv: %0d cycles of matrices, LANE_SAMPLES=%0d BLOCK_BEATS=%0d", lines,
             LANE_SAMPLES, BLOCK_BEATS);

    s_valid = 2'b00;
    s_id = '0;
    s_re = '0;
    s_im = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Drive one line per cycle
    for (int line = 0; line < lines; line++) begin
      count = $fscanf(
          in_file,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          valid,
          ident[0],
          words[0][0],
          words[0][1],
          words[0][2],
          words[0][3],
          words[0][4],
          words[0][5],
          words[0][6],
          words[0][7],
          ident[1],
          words[1][0],
          words[1][1],
          words[1][2],
          words[1][3],
          words[1][4],
          words[1][5],
          words[1][6],
          words[1][7]
      );
      if (count != 19) $fatal(1, "bad vector line %0d", line);
      s_valid <= valid[1:0];
      for (int engine = 0; engine < 2; engine++) begin
        s_id[engine*8+:8] <= ident[engine][7:0];
        for (int entry = 0; entry < 4; entry++) begin
          s_re[engine*56+entry*14+:14] <= words[engine][2*entry][13:0];
          s_im[engine*56+entry*14+:14] <= words[engine][2*entry+1][13:0];
        end
        if (valid[engine]) begin
          sent_cycle[engine].push_back(cycle + 1);
          sent_id[engine].push_back(ident[engine]);
          sent[engine]++;
        end
      end
      @(posedge clk);
      if (line % 1000 == 0)
        $display("tb_cdiv: cycle %0d, %0d + %0d matrices sent", cycle, sent[0], sent[1]);
    end
    s_valid <= 2'b00;

    repeat (LATENCY + 4) @(posedge clk);
    while (recip_checked < 8192) @(posedge clk);
    $display("tb_cdiv: rk_recip checked on all 8192 operands, worst |xy - 2^27| = %0d",
             recip_worst);
    if (received[0] != sent[0] || received[1] != sent[1])
      $fatal(
          1, "results %0d + %0d, matrices %0d + %0d", received[0], received[1], sent[0], sent[1]
      );
    $fclose(out_file);
    $display("PASS tb_cdiv: %0d + %0d inversions, latency %0d", received[0], received[1], LATENCY);
    done = 1'b1;
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

endmodule
