// rk_sync unit testbench


module tb_sync #(
    parameter LANE_SAMPLES = 16,
    parameter BLOCK_BEATS  = 4
);

  localparam SY = 120 / BLOCK_BEATS;
  localparam BUS_W = SY * 12;
  localparam MAX_BEATS = 32768;
  localparam WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic s_valid = 1'b0;
  logic [1:0] s_beat = '0;
  logic [7:0] s_tag = '0;
  logic [BUS_W-1:0] s_x_re = '0;
  logic [BUS_W-1:0] s_x_im = '0;
  logic [BUS_W-1:0] s_y_re = '0;
  logic [BUS_W-1:0] s_y_im = '0;
  logic [15:0] cfg_thresh = 16'h0400;
  logic [3:0] cfg_miss_limit = 4'd3;
  logic s_restart = 1'b0;
  logic s_hold = 1'b0;

  wire frame_lock;
  wire frame_conf;
  wire [6:0] frame_sym;
  wire [7:0] frame_ref_tag;
  wire frame_event;
  wire frame_miss_event;
  wire frame_loss_event;
  wire det_valid;
  wire [6:0] det_sym;
  wire [7:0] det_tag;
  wire det_confirm;
  wire det_drop;
  wire exchange_valid;
  wire [7:0] exchange_tag;
  wire det_peak_valid;
  wire [7:0] det_peak_tag;
  wire [25:0] det_peak;
  wire det_frame_valid;
  wire [7:0] det_frame_tag;
  wire [10:0] det_frame;
  wire [20:0] freq_word;
  wire [7:0] freq_tag;
  wire freq_upd;

  // Decode a 13-bit part by masking and subtracting, because this Verilator prints a positive
  // $signed part-select of det_peak with the bits above it
  function automatic int peak_part(input logic [25:0] peak, input int shift);
    int value;
    value = int'((peak >> shift) & 26'h1FFF);
    return (value >= 4096) ? value - 8192 : value;
  endfunction

  logic [4*BUS_W-1:0] beats_mem[MAX_BEATS];
  logic [31:0] params[16];
  int restart_block[$];
  int hold_first = 0;
  int hold_end = 0;
  string out_dir;
  int event_file;
  int total_beats;
  int block_in = 0;
  int locks = 0;
  logic lock_seen = 1'b0;
  logic conf_seen = 1'b0;
  longint cycle = 0;

  rk_sync #(
      .LANE_SAMPLES(LANE_SAMPLES),
      .BLOCK_BEATS (BLOCK_BEATS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_valid         (s_valid),
      .s_beat          (s_beat),
      .s_tag           (s_tag),
      .s_x_re          (s_x_re),
      .s_x_im          (s_x_im),
      .s_y_re          (s_y_re),
      .s_y_im          (s_y_im),
      .cfg_thresh      (cfg_thresh),
      .cfg_miss_limit  (cfg_miss_limit),
      .s_restart       (s_restart),
      .s_hold          (s_hold),
      .frame_lock      (frame_lock),
      .frame_conf      (frame_conf),
      .frame_sym       (frame_sym),
      .frame_ref_tag   (frame_ref_tag),
      .frame_event     (frame_event),
      .frame_miss_event(frame_miss_event),
      .frame_loss_event(frame_loss_event),
      .det_valid       (det_valid),
      .det_sym         (det_sym),
      .det_tag         (det_tag),
      .det_confirm     (det_confirm),
      .det_drop        (det_drop),
      .exchange_valid  (exchange_valid),
      .exchange_tag    (exchange_tag),
      .det_peak_valid  (det_peak_valid),
      .det_peak_tag    (det_peak_tag),
      .det_peak        (det_peak),
      .det_frame_valid (det_frame_valid),
      .det_frame_tag   (det_frame_tag),
      .det_frame       (det_frame),
      .freq_word       (freq_word),
      .freq_tag        (freq_tag),
      .freq_upd        (freq_upd)
  );

  always #1 clk = ~clk;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "FAIL watchdog at cycle %0d, block %0d", cycle, block_in);
    end
  end

  // Log lock changes and events against the input block
  always @(posedge clk) begin
    if (rst_n) begin
      if (frame_lock !== lock_seen) begin
        $fwrite(event_file, "lock %0d %0d %0d %0d\n", frame_lock, block_in, frame_sym,
                frame_ref_tag);
        $display("tb_sync: frame_lock %0d at block %0d, sym %0d, ref %0d", frame_lock, block_in,
                 frame_sym, frame_ref_tag);
        if (frame_lock && frame_sym > 7'd119) begin
          $fatal(1, "FAIL frame_sym %0d out of range", frame_sym);
        end
        lock_seen <= frame_lock;
      end
      if (frame_conf !== conf_seen) begin
        $fwrite(event_file, "conf %0d %0d %0d %0d\n", frame_conf, block_in, frame_sym,
                frame_ref_tag);
        $display("tb_sync: frame_conf %0d at block %0d, sym %0d, ref %0d", frame_conf, block_in,
                 frame_sym, frame_ref_tag);
        conf_seen <= frame_conf;
      end
      if (frame_event) $fwrite(event_file, "frame %0d\n", block_in);
      if (frame_miss_event) $fwrite(event_file, "miss %0d\n", block_in);
      if (frame_loss_event) $fwrite(event_file, "loss %0d\n", block_in);
      if (det_valid) begin
        $fwrite(event_file, "det %0d %0d %0d %0d %0d\n", det_sym, det_tag, det_confirm, block_in,
                cycle);
        $display("tb_sync: detection sym %0d tag %0d confirm %0d at block %0d", det_sym, det_tag,
                 det_confirm, block_in);
      end
      if (det_peak_valid) begin
        $fwrite(event_file, "peak %0d %0d %0d %0d %0d\n", det_peak_tag, peak_part(det_peak, 13),
                peak_part(det_peak, 0), block_in, cycle);
        $display("tb_sync: detection peak tag %0d (%0d, %0d) at block %0d", det_peak_tag,
                 peak_part(det_peak, 13), peak_part(det_peak, 0), block_in);
      end
      if (det_frame_valid) begin
        $fwrite(event_file, "response %0d %0d %0d %0d %0d\n", det_frame_tag, det_frame[10],
                det_frame[9:0], block_in, cycle);
        $display("tb_sync: blind response tag %0d crossed %0d angle %0d at block %0d",
                 det_frame_tag, det_frame[10], det_frame[9:0], block_in);
      end
      if (exchange_valid) begin
        $fwrite(event_file, "exchange %0d %0d\n", exchange_tag, block_in);
        $display("tb_sync: row exchange for tag %0d at block %0d", exchange_tag, block_in);
      end
      if (det_drop) begin
        $fwrite(event_file, "drop %0d %0d\n", block_in, cycle);
        $display("tb_sync: detection dropped at block %0d", block_in);
      end
      if (freq_upd) begin
        $fwrite(event_file, "freq %0d %0d %0d\n", $signed(freq_word), freq_tag, block_in);
        $display("tb_sync: freq_word %0d for tag %0d at block %0d", $signed(freq_word), freq_tag,
                 block_in);
      end
    end
  end

  task automatic drive_beat(input int index);
    @(negedge clk);

    // Flag the block with beat 0
    s_restart = 1'b0;
    s_hold = 1'b0;
    if (index % BLOCK_BEATS == 0) begin
      if (restart_block.size() > 0 && restart_block[0] == index / BLOCK_BEATS) begin
        void'(restart_block.pop_front());
        s_restart = 1'b1;
        $display("tb_sync: restart flag on block %0d", index / BLOCK_BEATS);
      end
      if (index / BLOCK_BEATS >= hold_first && index / BLOCK_BEATS < hold_end) begin
        s_hold = 1'b1;
        if (index / BLOCK_BEATS == hold_first)
          $display("tb_sync: hold flag on blocks %0d to %0d", hold_first, hold_end - 1);
      end
    end
    s_valid = 1'b1;
    s_beat = 2'(index % BLOCK_BEATS);
    s_tag = 8'(index / BLOCK_BEATS);
    block_in = index / BLOCK_BEATS;
    {s_x_re, s_x_im, s_y_re, s_y_im} = beats_mem[index];
    if (index % BLOCK_BEATS == BLOCK_BEATS - 1) begin
      $fwrite(event_file, "end %0d %0d\n", index / BLOCK_BEATS, cycle);
    end
    @(negedge clk);
    s_valid = 1'b0;
    if (BLOCK_BEATS > 1) begin
      repeat ($urandom_range(2, 0)) @(negedge clk);
    end else if ($urandom_range(15, 0) == 0) begin
      @(negedge clk);
    end
  endtask

  initial begin
    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    $readmemh({out_dir, "/params.hex"}, params);
    $readmemh({out_dir, "/in.hex"}, beats_mem);
    total_beats = int'(params[0]);
    cfg_thresh = params[1][15:0];
    cfg_miss_limit = params[2][3:0];
    for (int k = 0; k < int'(params[3]); k++) restart_block.push_back(int'(params[4+k]));
    hold_first = int'(params[4+int'(params[3])]);
    hold_end   = int'(params[5+int'(params[3])]);
    event_file = $fopen({out_dir, "/events.txt"}, "w");
    $display("tb_sync: %0d beats, SY=%0d", total_beats, SY);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    for (int index = 0; index < total_beats; index++) begin
      drive_beat(index);
      if (index % (BLOCK_BEATS * 128) == 0) begin
        $display("tb_sync: frame %0d in, lock %0d", index / (BLOCK_BEATS * 128), frame_lock);
      end
    end
    repeat (200) @(negedge clk);
    $fclose(event_file);
    $display("PASS tb_sync: %0d beats driven, events in events.txt", total_beats);
    $finish;
  end

endmodule
