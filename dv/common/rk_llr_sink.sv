// LLR stream sink

// Testbench state starts from its declared value at time 0, before any task call
// verilator lint_off PROCASSINIT

module rk_llr_sink #(
    parameter int BLOCK_BEATS = 4,
    parameter int MAX_REPORTS = 10
) (
    input logic                            clk,
    input logic                            m_llr_valid,
    input logic [(120/BLOCK_BEATS)*20-1:0] m_llr_x,
    input logic [(120/BLOCK_BEATS)*20-1:0] m_llr_y,
    input logic                            m_llr_sof,
    input logic [                     6:0] m_llr_sof_pos,
    input logic                            m_llr_qam16
);

  localparam int SY = 120 / BLOCK_BEATS;
  localparam int BEAT_W = SY * 20;

  int expect_file = 0;
  int dump_file = 0;
  int segment = -1;
  longint unsigned blocks = 0;
  int unsigned beat = 0;
  longint unsigned compare_limit = 64'hFFFF_FFFF_FFFF_FFFF;
  longint unsigned compared_blocks = 0;
  longint unsigned total_blocks = 0;
  longint unsigned total_beats = 0;
  longint unsigned cut_beats = 0;
  longint unsigned mismatched_beats = 0;
  longint unsigned unexpected_beats = 0;
  int unsigned reports = 0;
  longint unsigned sof_seen = 0;
  bit expect_done = 1'b0;

  task automatic open_dump(string path);
    dump_file = $fopen(path, "w");
    if (dump_file == 0) $fatal(1, "llr sink: cannot open %s", path);
  endtask

  // Begin a segment after a reset and count a block cut short by it apart
  task automatic start_segment(string expect_path);
    if (beat != 0) cut_beats += longint'(beat);
    beat   = 0;
    blocks = 0;
    segment++;
    compare_limit = 64'hFFFF_FFFF_FFFF_FFFF;
    expect_done   = 1'b0;
    if (expect_file != 0) $fclose(expect_file);
    expect_file = 0;
    if (expect_path != "") begin
      expect_file = $fopen(expect_path, "r");
      if (expect_file == 0) $fatal(1, "llr sink: cannot open %s", expect_path);
    end
  endtask

  // Compare in simulation only the blocks below this one
  task automatic limit(longint unsigned block);
    compare_limit = block;
    $display("llr sink: segment %0d compared in simulation below block %0d", segment, block);
  endtask

  function automatic void report(string what, int symbol, logic [19:0] expected, logic [19:0] seen);
    if (reports < MAX_REPORTS)
      $display(
          "llr mismatch: segment %0d block %0d beat %0d symbol %0d %s expected %05h seen %05h",
          segment,
          blocks,
          beat,
          symbol,
          what,
          expected,
          seen
      );
    reports++;
  endfunction

  function automatic void compare();
    longint unsigned block;
    int unsigned expected_beat;
    int unsigned sof;
    int unsigned sof_pos;
    int unsigned qam16;
    logic [BEAT_W-1:0] x;
    logic [BEAT_W-1:0] y;
    bit bad;

    if ($fscanf(
            expect_file, "%d %d %d %d %d %h %h\n", block, expected_beat, sof, sof_pos, qam16, x, y
        ) != 7) begin
      expect_done = 1'b1;
      $display("llr sink: segment %0d expected values end at block %0d", segment, blocks);
      return;
    end
    if (block != blocks || expected_beat != beat)
      $fatal(
          1,
          "llr sink: expected file at block %0d beat %0d, stream at block %0d beat %0d",
          block,
          expected_beat,
          blocks,
          beat
      );

    bad = 1'b0;
    for (int s = 0; s < SY; s++) begin
      if (m_llr_x[20*s+:20] !== x[20*s+:20]) begin
        report("x", s, x[20*s+:20], m_llr_x[20*s+:20]);
        bad = 1'b1;
      end
      if (m_llr_y[20*s+:20] !== y[20*s+:20]) begin
        report("y", s, y[20*s+:20], m_llr_y[20*s+:20]);
        bad = 1'b1;
      end
    end
    if (m_llr_sof !== (sof != 0) || (sof != 0 && m_llr_sof_pos !== sof_pos[6:0])) begin
      report("sof", int'(sof_pos), 20'(sof != 0), 20'(m_llr_sof));
      bad = 1'b1;
    end
    if (m_llr_qam16 !== (qam16 != 0)) begin
      report("qam16", 0, 20'(qam16 != 0), 20'(m_llr_qam16));
      bad = 1'b1;
    end
    if (bad) mismatched_beats++;
    if (beat == BLOCK_BEATS - 1) compared_blocks++;
  endfunction

  initial
    forever begin
      @(posedge clk);
      if (m_llr_valid && segment >= 0) begin
        if (dump_file != 0)
          $fwrite(
              dump_file,
              "%0d %0d %0d %0d %0d %0d %h %h\n",
              segment,
              blocks,
              beat,
              m_llr_sof,
              m_llr_sof_pos,
              m_llr_qam16,
              m_llr_x,
              m_llr_y
          );
        if (expect_file != 0 && blocks < compare_limit) begin
          if (!expect_done) compare();
          if (expect_done) unexpected_beats++;
        end
        if (m_llr_sof) sof_seen++;
        total_beats++;
        if (beat == BLOCK_BEATS - 1) begin
          beat = 0;
          blocks++;
          total_blocks++;
        end else begin
          beat++;
        end
      end
    end

  function automatic bit clean();
    return mismatched_beats == 0 && unexpected_beats == 0;
  endfunction

  task automatic close();
    if (dump_file != 0) $fclose(dump_file);
    dump_file = 0;
  endtask

endmodule
