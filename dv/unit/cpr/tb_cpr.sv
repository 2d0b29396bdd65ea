// rk_cpr unit testbench

`include "rk_defs.vh"

module tb_cpr #(
    parameter LANE_SAMPLES = 16,
    parameter BLOCK_BEATS  = 4
);

  localparam SY = 120 / BLOCK_BEATS;
  localparam BUS_W = SY * 12;
  localparam MAX_BEATS = 65536;
  localparam WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic s_valid = 1'b0;
  logic [1:0] s_beat = '0;
  logic [7:0] s_tag = '0;
  logic [BUS_W-1:0] s_x_re = '0;
  logic [BUS_W-1:0] s_x_im = '0;
  logic [BUS_W-1:0] s_y_re = '0;
  logic [BUS_W-1:0] s_y_im = '0;
  logic [20:0] freq_word = '0;
  logic [7:0] freq_tag = '0;
  logic freq_upd = 1'b0;
  logic frame_lock = 1'b0;
  logic [6:0] frame_sym = '0;
  logic [7:0] frame_ref_tag = '0;
  logic cfg_qam16 = 1'b0;
  logic [3:0] cfg_slip_blocks_log2 = 4'd3;
  logic commit_pend = 1'b0;
  logic [7:0] commit_tag = '0;

  wire m_valid;
  wire [1:0] m_beat;
  wire [7:0] m_tag;
  wire [BUS_W-1:0] m_x_re;
  wire [BUS_W-1:0] m_x_im;
  wire [BUS_W-1:0] m_y_re;
  wire [BUS_W-1:0] m_y_im;
  wire [SY*16-1:0] m_phase_x;
  wire [SY*16-1:0] m_phase_y;
  wire [SY*4-1:0] m_dec_x;
  wire [SY*4-1:0] m_dec_y;
  wire [1:0] slip_event;
  wire [15:0] phase_mon;

  logic [4*BUS_W-1:0] beats_mem[MAX_BEATS];
  logic [31:0] params[16];
  string out_dir;
  int out_file;
  int slip_file;
  int total_beats;
  int beats_out = 0;
  int slips_x = 0;
  int slips_y = 0;
  int expected_tag = 0;
  int expected_beat = 0;
  longint cycle = 0;
  longint in_cycle[MAX_BEATS];
  int beats_in = 0;
  int latency = -1;
  longint last_out_cycle = 0;
  localparam DELAY_BLOCKS = 28;
  localparam LAG = ((BLOCK_BEATS == 1) ? 1 : 2) + DELAY_BLOCKS * BLOCK_BEATS;

  rk_cpr #(
      .LANE_SAMPLES(LANE_SAMPLES),
      .BLOCK_BEATS (BLOCK_BEATS)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_valid             (s_valid),
      .s_beat              (s_beat),
      .s_tag               (s_tag),
      .s_x_re              (s_x_re),
      .s_x_im              (s_x_im),
      .s_y_re              (s_y_re),
      .s_y_im              (s_y_im),
      .freq_word           (freq_word),
      .freq_tag            (freq_tag),
      .freq_upd            (freq_upd),
      .frame_lock          (frame_lock),
      .frame_conf          (frame_lock),
      .frame_sym           (frame_sym),
      .frame_ref_tag       (frame_ref_tag),
      .cfg_qam16           (cfg_qam16),
      .cfg_slip_blocks_log2(cfg_slip_blocks_log2),
      .commit_pend         (commit_pend),
      .commit_tag          (commit_tag),
      .m_valid             (m_valid),
      .m_beat              (m_beat),
      .m_tag               (m_tag),
      .m_x_re              (m_x_re),
      .m_x_im              (m_x_im),
      .m_y_re              (m_y_re),
      .m_y_im              (m_y_im),
      .m_phase_x           (m_phase_x),
      .m_phase_y           (m_phase_y),
      .m_dec_x             (m_dec_x),
      .m_dec_y             (m_dec_y),
      .slip_event          (slip_event),
      .phase_mon           (phase_mon)
  );

  always #1 clk = ~clk;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "FAIL watchdog at cycle %0d, %0d beats out", cycle, beats_out);
    end
  end

  // Record output beats and slips
  always @(posedge clk) begin
    if (rst_n && s_valid) begin
      in_cycle[beats_in] = cycle;
      beats_in <= beats_in + 1;
    end
    if (rst_n && m_valid) begin
      // The last beat of a block has a fixed latency, the others follow it back to back
      if (int'(m_beat) == BLOCK_BEATS - 1) begin
        if (latency < 0) begin
          latency = int'(cycle - in_cycle[beats_out+LAG]);
        end else if (latency != int'(cycle - in_cycle[beats_out+LAG])) begin
          $fatal(1, "FAIL latency of output beat %0d is %0d cycles, earlier %0d", beats_out,
                 cycle - in_cycle[beats_out+LAG], latency);
        end
      end
      if (m_beat != 2'd0 && cycle != last_out_cycle + 1) begin
        $fatal(1, "FAIL output beat %0d does not follow the previous beat of its block", beats_out);
      end
      last_out_cycle = cycle;
      if (m_tag != expected_tag[7:0] || m_beat != expected_beat[1:0]) begin
        $fatal(1, "FAIL output beat %0d carries tag %0d beat %0d, expected %0d %0d", beats_out,
               m_tag, m_beat, expected_tag[7:0], expected_beat);
      end
      $fwrite(out_file, "%0d %0d", m_tag, m_beat);
      for (int n = 0; n < SY; n++) begin
        logic signed [11:0] x_re, x_im, y_re, y_im;
        logic [15:0] phase_x, phase_y;
        logic [3:0] dec_x, dec_y;
        x_re = m_x_re[n*12+:12];
        x_im = m_x_im[n*12+:12];
        y_re = m_y_re[n*12+:12];
        y_im = m_y_im[n*12+:12];
        phase_x = m_phase_x[n*16+:16];
        phase_y = m_phase_y[n*16+:16];
        dec_x = m_dec_x[n*4+:4];
        dec_y = m_dec_y[n*4+:4];
        $fwrite(out_file, " %0d %0d %0d %0d %0d %0d %0d %0d", x_re, x_im, y_re, y_im, phase_x,
                phase_y, dec_x, dec_y);
      end
      $fwrite(out_file, "\n");
      beats_out <= beats_out + 1;
      if (expected_beat == BLOCK_BEATS - 1) begin
        expected_beat <= 0;
        expected_tag  <= expected_tag + 1;
      end else begin
        expected_beat <= expected_beat + 1;
      end
    end
    if (rst_n && slip_event[0]) begin
      slips_x <= slips_x + 1;
      $fwrite(slip_file, "x %0d %0d\n", beats_out, 8'(dut.u_slip_x.offset_tag - `RK_EP_SLIP));
      $display("tb_cpr: slip on X decided on tag %0d, near output beat %0d",
               8'(dut.u_slip_x.offset_tag - `RK_EP_SLIP), beats_out);
    end
    if (rst_n && slip_event[1]) begin
      slips_y <= slips_y + 1;
      $fwrite(slip_file, "y %0d %0d\n", beats_out, 8'(dut.u_slip_y.offset_tag - `RK_EP_SLIP));
      $display("tb_cpr: slip on Y decided on tag %0d, near output beat %0d",
               8'(dut.u_slip_y.offset_tag - `RK_EP_SLIP), beats_out);
    end
  end

  // Drive one beat, then a gap of random length
  task automatic drive_beat(input int index);
    int block;
    block = index / BLOCK_BEATS;
    @(negedge clk);
    s_valid = 1'b1;
    s_beat = 2'(index % BLOCK_BEATS);
    s_tag = 8'(block);
    {s_x_re, s_x_im, s_y_re, s_y_im} = beats_mem[index];
    frame_lock = (block >= int'(params[3])) &&
        !(block >= int'(params[11]) && block < int'(params[12]));
    freq_upd = (index == int'(params[5]) * BLOCK_BEATS);
    if (index == int'(params[11]) * BLOCK_BEATS) begin
      $display("tb_cpr: frame lock off from block %0d", block);
    end
    if (index == int'(params[12]) * BLOCK_BEATS) begin
      $display("tb_cpr: frame lock back from block %0d", block);
    end
    if (index == int'(params[13]) * BLOCK_BEATS) begin
      commit_tag = 8'(block);
      cfg_slip_blocks_log2 = params[14][3:0];
      $display("tb_cpr: pilot sum of 2^%0d blocks from block %0d", cfg_slip_blocks_log2, block);
    end
    if (index == int'(params[9]) * BLOCK_BEATS) begin
      commit_tag = 8'(block);
      cfg_qam16  = params[10][0];
      $display("tb_cpr: mode %0d from block %0d", cfg_qam16, block);
    end
    if (params[15][0]) begin
      // Leave s_valid high into the next beat, as the top level drives it
      if ($urandom_range(15, 0) == 0) begin
        @(negedge clk);
        s_valid  = 1'b0;
        freq_upd = 1'b0;
      end
    end else begin
      @(negedge clk);
      s_valid  = 1'b0;
      freq_upd = 1'b0;
      if (BLOCK_BEATS > 1) begin
        repeat ($urandom_range(2, 0)) @(negedge clk);
      end else if ($urandom_range(15, 0) == 0) begin
        @(negedge clk);
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    $readmemh({out_dir, "/params.hex"}, params);
    $readmemh({out_dir, "/in.hex"}, beats_mem);
    total_beats = int'(params[0]);
    frame_sym = params[1][6:0];
    frame_ref_tag = params[2][7:0];
    freq_word = params[4][20:0];
    freq_tag = params[6][7:0];
    cfg_qam16 = params[7][0];
    cfg_slip_blocks_log2 = params[8][3:0];
    commit_pend = 1'b1;
    commit_tag = 8'd0;
    out_file = $fopen({out_dir, "/out.txt"}, "w");
    slip_file = $fopen({out_dir, "/slips.txt"}, "w");
    $display("tb_cpr: %0d beats, SY=%0d, qam16=%0d%s", total_beats, SY, cfg_qam16,
             params[15][0] ? ", beats back to back" : "");

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    for (int index = 0; index < total_beats; index++) begin
      drive_beat(index);
      if (index % (BLOCK_BEATS * 128) == 0) begin
        $display("tb_cpr: frame %0d in, %0d beats out, slips %0d/%0d", index / (BLOCK_BEATS * 128),
                 beats_out, slips_x, slips_y);
      end
    end
    @(negedge clk);
    s_valid  = 1'b0;
    freq_upd = 1'b0;
    repeat (100) @(negedge clk);
    $fclose(out_file);
    $fclose(slip_file);

    // Beats still inside wait for lookahead that never comes, and at reduced
    // width the block they belong to waits with them. The delay line holds
    // its own blocks on top.
    if (beats_out != total_beats - ((BLOCK_BEATS == 1) ? 1 : BLOCK_BEATS) -
        DELAY_BLOCKS * BLOCK_BEATS) begin
      $fatal(1, "FAIL %0d beats out of %0d in", beats_out, total_beats);
    end
    $display("tb_cpr: the last beat of a block leaves %0d cycles after input beat b+%0d", latency,
             LAG);
    $display("PASS tb_cpr: %0d beats, slips %0d/%0d", beats_out, slips_x, slips_y);
    $finish;
  end

endmodule
