// rk_rx top-level testbench

// Testbench state starts from its declared value at time 0, before any task call
// verilator lint_off PROCASSINIT

`include "rk_regs.vh"

module tb_rk_rx #(
    parameter int LANE_SAMPLES = 16,
    parameter int BLOCK_BEATS  = 4
);

  localparam int SY = 120 / BLOCK_BEATS;
  localparam int LLR_W = SY * 20;
  localparam logic [31:0] ID_VALUE = `RK_REG_ID_RESET;
  localparam longint unsigned SOFT_RESET_CYCLES = `RK_SOFT_RST_LEN;
  localparam longint unsigned COMMAND_LATENCY_BLOCKS = 255;
  localparam longint unsigned SLIP_START_REACH_BLOCKS = 15;
  localparam logic [11:0] UNMAPPED_ADDRESS = 12'h02C;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  // ADC to the rk_sync input at full width, in blocks: rk_ingest 9, rk_tr 10, rk_cdc 22, rk_mimo 29
  localparam longint unsigned FULL_WIDTH_LATENCY_BLOCKS = 70;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [LANE_SAMPLES*8-1:0] s_adc_xi;
  logic [LANE_SAMPLES*8-1:0] s_adc_xq;
  logic [LANE_SAMPLES*8-1:0] s_adc_yi;
  logic [LANE_SAMPLES*8-1:0] s_adc_yq;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [11:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [11:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic m_llr_valid;
  logic [LLR_W-1:0] m_llr_x;
  logic [LLR_W-1:0] m_llr_y;
  logic m_llr_sof;
  logic [6:0] m_llr_sof_pos;
  logic m_llr_qam16;
  logic st_frame_lock;
  logic st_eq_lock;
  logic st_slip;
  logic st_clip;
  logic st_los;
  logic irq;

  always #1 clk = ~clk;

  rk_rx #(
      .LANE_SAMPLES(LANE_SAMPLES),
      .BLOCK_BEATS (BLOCK_BEATS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_adc_xi      (s_adc_xi),
      .s_adc_xq      (s_adc_xq),
      .s_adc_yi      (s_adc_yi),
      .s_adc_yq      (s_adc_yq),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_llr_valid   (m_llr_valid),
      .m_llr_x       (m_llr_x),
      .m_llr_y       (m_llr_y),
      .m_llr_sof     (m_llr_sof),
      .m_llr_sof_pos (m_llr_sof_pos),
      .m_llr_qam16   (m_llr_qam16),
      .st_frame_lock (st_frame_lock),
      .st_eq_lock    (st_eq_lock),
      .st_slip       (st_slip),
      .st_clip       (st_clip),
      .st_los        (st_los),
      .irq           (irq)
  );

  rk_adc_driver #(
      .LANE_SAMPLES(LANE_SAMPLES)
  ) adc (
      .clk    (clk),
      .trigger(s_axil_bvalid),
      .xi     (s_adc_xi),
      .xq     (s_adc_xq),
      .yi     (s_adc_yi),
      .yq     (s_adc_yq)
  );

  rk_axil_master axi (
      .clk    (clk),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp)
  );

  rk_llr_sink #(
      .BLOCK_BEATS(BLOCK_BEATS)
  ) sink (
      .clk          (clk),
      .m_llr_valid  (m_llr_valid),
      .m_llr_x      (m_llr_x),
      .m_llr_y      (m_llr_y),
      .m_llr_sof    (m_llr_sof),
      .m_llr_sof_pos(m_llr_sof_pos),
      .m_llr_qam16  (m_llr_qam16)
  );

  // Run plan written by gen.py
  string out_dir;
  string case_name;
  longint unsigned plan_blocks = 0;
  longint unsigned plan_max_cycles = 200000;
  int plan_qam16 = 1;
  int plan_noise_scale = 'h100;
  int plan_lock = 1;
  int plan_freeze = 0;
  longint unsigned plan_event_block = 0;
  longint unsigned plan_progress = 2000;
  int plan_fft_scale = 'h5555;
  int plan_fft_scale_new = 'h5555;
  int plan_reset_cycles = 8;
  int plan_hest = 0;
  int plan_flow = 0;
  int plan_weights = 0;
  int plan_gear_blocks = 0;
  int plan_acq_log2 = 0;
  int plan_trk_shift = 0;
  int plan_err_mode = 0;
  int plan_err_mode_new = 0;
  int plan_eq_lock_thresh = 0;
  int plan_noise_ovr = 1;
  int plan_tap_read = 0;
  longint unsigned plan_freeze_blocks = 0;
  int plan_swap_cd = 0;
  int plan_swap_weight_re = 0;
  int plan_swap_weight_im = 4096;
  int plan_swap_cross = 0;
  int plan_unit_dump = 0;
  longint unsigned plan_mf_read_block = 0;
  int plan_miss_limit = 0;
  int plan_mf_freq_word = 0;
  int slips = 0;
  int slip_segment = -1;
  bit clip_seen = 1'b0;
  bit irq_seen = 1'b0;
  bit los_seen = 1'b0;
  int events = 0;

  // Cycle count, advanced at the falling edge so it names the current cycle
  longint unsigned cycle = 0;
  longint unsigned first_bvalid_cycle = 0;
  logic bvalid_seen = 1'b0;
  longint unsigned blocks_at_counter_reset = 0;
  longint unsigned blocks_after_command = 0;
  longint unsigned segment_start_cycle = 0;
  bit frame_lock_seen = 1'b0;
  longint unsigned last_lock_cycle = 0;
  bit eq_lock_seen = 1'b0;
  int segment = -1;
  int acq_segment = -1;
  longint unsigned sync_blocks = 0;
  bit frame_lock_timed = 1'b0;
  bit eq_lock_timed = 1'b0;
  bit frame_lock_armed = 1'b0;
  bit eq_lock_armed = 1'b0;

  // Count blocks at the rk_sync input and time the first locks of each segment
  always @(negedge clk) begin
    if (segment != acq_segment) begin
      acq_segment <= segment;
      sync_blocks <= 0;
      frame_lock_timed <= 1'b0;
      eq_lock_timed <= 1'b0;
      frame_lock_armed <= 1'b0;
      eq_lock_armed <= 1'b0;
    end else if (segment >= 0) begin
      // Time only a lock that rises in this segment, because a soft reset starts the segment
      // while the lock of the previous one is still asserted
      if (st_frame_lock !== 1'b1) frame_lock_armed <= 1'b1;
      if (st_eq_lock !== 1'b1) eq_lock_armed <= 1'b1;
      if (dut.eq_valid === 1'b1 && dut.eq_beat == 0) sync_blocks <= sync_blocks + 1;
      if (st_frame_lock === 1'b1 && frame_lock_armed && !frame_lock_timed) begin
        frame_lock_timed <= 1'b1;
        $display("acquisition: segment %0d frame lock after %0d blocks, %0d at full width",
                 segment, sync_blocks, sync_blocks + FULL_WIDTH_LATENCY_BLOCKS);
      end
      if (st_eq_lock === 1'b1 && eq_lock_armed && !eq_lock_timed) begin
        eq_lock_timed <= 1'b1;
        $display("acquisition: segment %0d equalizer lock after %0d blocks, %0d at full width",
                 segment, sync_blocks, sync_blocks + FULL_WIDTH_LATENCY_BLOCKS);
      end
    end
  end

  // Lock and loss-of-signal edges of the current segment, 0 while not seen
  localparam int FLOW_RUN = 0;
  localparam int FLOW_SOFT_RESET = 1;
  localparam int FLOW_JOINT_SWAP = 2;
  localparam int FLOW_LIVE_SWAP = 3;
  localparam int FLOW_MATCHED_SWAP = 4;
  localparam int FLOW_FREEZE = 5;
  localparam int FLOW_MODE_CHANGE = 6;
  longint unsigned watch_from = 1;
  longint unsigned frame_lock_at = 0;
  longint unsigned eq_lock_at = 0;
  longint unsigned los_start_at = 0;
  longint unsigned los_end_at = 0;
  longint unsigned frame_relock_at = 0;
  longint unsigned eq_relock_at = 0;
  logic frame_lock_last = 1'b0;
  logic eq_lock_last = 1'b0;
  logic los_last = 1'b0;

  always @(negedge clk) begin
    frame_lock_last <= st_frame_lock === 1'b1;
    eq_lock_last <= st_eq_lock === 1'b1;
    los_last <= st_los === 1'b1;
    if (segment >= 0 && cycle >= watch_from) begin
      if (st_frame_lock === 1'b1 && frame_lock_at < watch_from) frame_lock_at <= cycle;
      if ((st_frame_lock === 1'b1) != frame_lock_last)
        note($sformatf(
             "lock segment %0d frame %s cycle %0d",
             segment,
             frame_lock_last ? "fall" : "rise",
             cycle - segment_start_cycle
             ));
      if (st_eq_lock === 1'b1 && eq_lock_at < watch_from) eq_lock_at <= cycle;
      if (st_los === 1'b1 && !los_last && los_start_at < watch_from) los_start_at <= cycle;
      if (st_los !== 1'b1 && los_last) los_end_at <= cycle;
      if (st_frame_lock === 1'b1 && !frame_lock_last && los_end_at >= watch_from &&
          frame_relock_at < los_end_at)
        frame_relock_at <= cycle;
      if (st_eq_lock === 1'b1 && !eq_lock_last && los_end_at >= watch_from &&
          eq_relock_at < los_end_at)
        eq_relock_at <= cycle;
    end
  end

  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (s_axil_bvalid && !bvalid_seen) first_bvalid_cycle <= cycle;
    bvalid_seen <= s_axil_bvalid;
    // Watch the status port only once the datapath has been enabled
    if (segment >= 0) begin
      if (st_frame_lock === 1'b1) frame_lock_seen <= 1'b1;
      if (st_frame_lock === 1'b1) last_lock_cycle <= cycle;
      if (st_eq_lock === 1'b1) eq_lock_seen <= 1'b1;
      // Count the slips of the present segment only, as CNT_CYCLE_SLIP
      if (segment != slip_segment) begin
        slip_segment <= segment;
        slips <= (st_slip === 1'b1) ? 1 : 0;
      end else if (st_slip === 1'b1) begin
        slips <= slips + 1;
      end
      if (st_clip === 1'b1) clip_seen <= 1'b1;
      if (irq === 1'b1) irq_seen <= 1'b1;
      if (st_los === 1'b1) los_seen <= 1'b1;
    end
  end

  // Follow either reset from the bus and hold m_llr_valid low in every cycle of it. The datapath
  // reset starts in the first bvalid cycle of the CTRL write that clears DP_EN or sets SOFT_RST, and a
  // soft reset lasts SOFT_RESET_CYCLES from there (doc/ctl.rst).
  logic [11:0] write_addresses[$];
  logic [31:0] write_words[$];
  logic [3:0] write_strobes[$];
  bit dp_enabled = 1'b0;
  longint unsigned soft_reset_left = 0;
  bit response_last = 1'b0;
  bit reset_last = 1'b0;
  bit beat_last = 1'b0;
  longint unsigned reset_beats = 0;
  longint unsigned reset_cycles = 0;
  int resets_started = 0;
  int resets_under_traffic = 0;

  always @(negedge clk) begin
    bit in_reset;
    string cause;
    logic [11:0] address;
    logic [31:0] word;
    logic [3:0] strobe;

    // Take the CTRL write whose response starts in this cycle
    if (rst_n !== 1'b1) begin
      write_addresses.delete();
      write_words.delete();
      write_strobes.delete();
      dp_enabled = 1'b0;
      soft_reset_left = 0;
      in_reset = 1'b1;
    end else begin
      if (soft_reset_left != 0) soft_reset_left--;
      if (s_axil_bvalid === 1'b1 && !response_last) begin
        if (write_addresses.size() == 0 || write_words.size() == 0)
          $fatal(1, "reset monitor: write response in cycle %0d without a write taken", cycle);
        address = write_addresses.pop_front();
        word = write_words.pop_front();
        strobe = write_strobes.pop_front();
        if (address == `RK_REG_CTRL && s_axil_bresp == 2'b00 && strobe[0]) begin
          dp_enabled = word[`RK_CTRL_DP_EN_LSB];
          if (word[`RK_CTRL_SOFT_RST_LSB]) soft_reset_left = SOFT_RESET_CYCLES;
        end
      end
      in_reset = !dp_enabled || soft_reset_left != 0;
    end
    response_last = s_axil_bvalid === 1'b1;

    // Queue the halves taken at the coming edge
    if (s_axil_awvalid && s_axil_awready === 1'b1) write_addresses.push_back(s_axil_awaddr);
    if (s_axil_wvalid && s_axil_wready === 1'b1) begin
      write_words.push_back(s_axil_wdata);
      write_strobes.push_back(s_axil_wstrb);
    end

    // Check the cycle and note how each reset met the stream
    cause = rst_n !== 1'b1 ? "rst_n" : "datapath reset";
    if (in_reset) begin
      reset_cycles++;
      if (m_llr_valid === 1'b1) begin
        reset_beats++;
        if (reset_beats <= 4)
          $display("reset monitor: m_llr_valid high in reset cycle %0d (%s)", cycle, cause);
      end
    end
    if (in_reset && !reset_last && cycle != 0) begin
      resets_started++;
      if (beat_last) resets_under_traffic++;
      note($sformatf("reset start cycle %0d by %s, beat in the cycle before %0d", cycle, cause, beat_last));
    end
    reset_last = in_reset;
    beat_last = m_llr_valid === 1'b1 && (BLOCK_BEATS == 1 || sink.beat != BLOCK_BEATS - 1);
  end

  // Unit streams of the datapath, with +dump_units, for tracing a mismatch to its unit
  int unit_dump = 0;

  always @(posedge clk) begin
    if (unit_dump != 0 && rst_n === 1'b1) begin
      if (dut.tr_valid === 1'b1)
        $fdisplay(
            unit_dump,
            "tr %0d %0d %0d %0d %0d %0d %h %h %h %h",
            dut.tr_tag,
            dut.tr_beat,
            dut.tr_stuff_event,
            dut.tr_slip_event,
            dut.tr_los,
            $signed(
                dut.tr_nco_step
            ),
            dut.tr_x_re,
            dut.tr_x_im,
            dut.tr_y_re,
            dut.tr_y_im
        );
      if (dut.cdc_valid === 1'b1)
        $fdisplay(
            unit_dump,
            "cd %0d %0d %0d %h %h %h %h",
            dut.cdc_tag,
            dut.cdc_beat,
            dut.cd_flags,
            dut.cdc_x_re,
            dut.cdc_x_im,
            dut.cdc_y_re,
            dut.cdc_y_im
        );
      if (dut.trk_in_valid === 1'b1)
        $fdisplay(
            unit_dump,
            "ti %0d %0d %0d %h %h %h %h",
            dut.trk_in_tag,
            dut.trk_in_beat,
            dut.trk_flags,
            dut.trk_in_x_re,
            dut.trk_in_x_im,
            dut.trk_in_y_re,
            dut.trk_in_y_im
        );
      if (dut.eq_valid === 1'b1)
        $fdisplay(
            unit_dump,
            "eq %0d %0d %0d %0d %h %h %h %h %h %h",
            dut.eq_tag,
            dut.eq_beat,
            dut.eq_flags,
            dut.eq_lock,
            dut.eq_x_re,
            dut.eq_x_im,
            dut.eq_y_re,
            dut.eq_y_im,
            dut.eq_trk_re,
            dut.eq_trk_im
        );
      if (dut.cpr_valid === 1'b1)
        $fdisplay(
            unit_dump,
            "cp %0d %0d %0d %0d %0d %0d %h %h %h %h",
            dut.cpr_tag,
            dut.cpr_beat,
            dut.cpr_frame_lock,
            dut.cpr_frame_sym,
            dut.cpr_frame_ref_tag,
            dut.cpr_slip_event,
            dut.cpr_x_re,
            dut.cpr_x_im,
            dut.cpr_y_re,
            dut.cpr_y_im
        );
      if (dut.sync_frame_event === 1'b1 || dut.sync_frame_miss_event === 1'b1 ||
          dut.sync_frame_loss_event === 1'b1)
        $fdisplay(
            unit_dump,
            "fr %0d %0d %0d %0d %0d %0d %0d",
            cycle,
            dut.sync_frame_event,
            dut.sync_frame_miss_event,
            dut.sync_frame_loss_event,
            dut.sync_frame_lock,
            dut.sync_frame_sym,
            dut.sync_frame_ref_tag
        );
      if (dut.sync_det_valid === 1'b1)
        $fdisplay(
            unit_dump,
            "dt %0d %0d %0d %0d %0d",
            cycle,
            dut.sync_det_tag,
            dut.sync_det_sym,
            dut.sync_det_confirm,
            dut.sync_det_drop
        );
      if (dut.sync_det_drop === 1'b1 && dut.sync_det_valid !== 1'b1)
        $fdisplay(unit_dump, "dd %0d", cycle);
      if (dut.sync_det_peak_valid === 1'b1)
        $fdisplay(unit_dump, "pk %0d %0d %0d", cycle, dut.sync_det_peak_tag, dut.sync_det_peak);
      if (dut.sync_freq_upd === 1'b1)
        $fdisplay(
            unit_dump, "fq %0d %0d %0d", cycle, dut.sync_freq_tag, $signed(dut.sync_freq_word)
        );
      if (dut.upd_swap_req === 1'b1) $fdisplay(unit_dump, "sr %0d %0d", cycle, dut.upd_swap_train);
      if (dut.mimo_swap_done === 1'b1) $fdisplay(unit_dump, "sd %0d %0d", cycle, dut.mimo_swap_tag);
      if (dut.upd_update_event === 1'b1) $fdisplay(unit_dump, "ue %0d", cycle);
      if (dut.cpr_slip_event !== '0) $fdisplay(unit_dump, "sl %0d %0d", cycle, dut.cpr_slip_event);
    end
  end

  // Print the wall-clock time since gen.py started the case
  task automatic report_run_time();
    $fflush();
    void'($system(
        $sformatf(
            "test -f %s/started.txt && echo \"run time $(( $(date +%%s) - $(cat %s/started.txt) )) s\"",
            out_dir,
            out_dir
        )
    ));
  endtask

  // Watchdog and progress
  always @(posedge clk) begin
    if (cycle >= plan_max_cycles) begin
      report_run_time();
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
    if (cycle != 0 && cycle % plan_progress == 0)
      $display(
          "cycle %0d: segment %0d blocks %0d compared %0d frame_lock %b eq_lock %b irq %b",
          cycle,
          sink.segment,
          sink.blocks,
          sink.compared_blocks,
          st_frame_lock,
          st_eq_lock,
          irq
      );
  end

  task automatic read_plan();
    int file;
    string key;
    longint value;

    file = $fopen({out_dir, "/plan.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/plan.txt", out_dir);
    while ($fscanf(
        file, "%s %d\n", key, value
    ) == 2) begin
      case (key)
        "blocks": plan_blocks = value;
        "max_cycles": plan_max_cycles = value;
        "qam16": plan_qam16 = int'(value);
        "noise_scale": plan_noise_scale = int'(value);
        "lock": plan_lock = int'(value);
        "freeze": plan_freeze = int'(value);
        "event_block": plan_event_block = value;
        "progress": plan_progress = value;
        "fft_scale": plan_fft_scale = int'(value);
        "fft_scale_new": plan_fft_scale_new = int'(value);
        "reset_cycles": plan_reset_cycles = int'(value);
        "hest": plan_hest = int'(value);
        "flow": plan_flow = int'(value);
        "weights": plan_weights = int'(value);
        "gear_blocks": plan_gear_blocks = int'(value);
        "acq_log2": plan_acq_log2 = int'(value);
        "trk_shift": plan_trk_shift = int'(value);
        "err_mode": plan_err_mode = int'(value);
        "err_mode_new": plan_err_mode_new = int'(value);
        "eq_lock_thresh": plan_eq_lock_thresh = int'(value);
        "noise_ovr": plan_noise_ovr = int'(value);
        "tap_read": plan_tap_read = int'(value);
        "freeze_blocks": plan_freeze_blocks = value;
        "swap_cd": plan_swap_cd = int'(value);
        "swap_weight_re": plan_swap_weight_re = int'(value);
        "swap_weight_im": plan_swap_weight_im = int'(value);
        "swap_cross": plan_swap_cross = int'(value);
        "unit_dump": plan_unit_dump = int'(value);
        "mf_read_block": plan_mf_read_block = value;
        "mf_freq_word": plan_mf_freq_word = int'(value);
        "miss_limit": plan_miss_limit = int'(value);
        default: $fatal(1, "plan.txt: unknown key %s", key);
      endcase
    end
    $fclose(file);
    if (plan_blocks <= 0) $fatal(1, "plan.txt gives no block count");
    $display("plan: %0d blocks, qam16 %0d, freeze %0d, event at block %0d, watchdog %0d cycles",
             plan_blocks, plan_qam16, plan_freeze, plan_event_block, plan_max_cycles);
  endtask

  task automatic note(string line);
    $fdisplay(events, "%s", line);
    $display("event: %s", line);
  endtask

  // Checks that let the run go on, reported together at the end
  string failures[$];

  task automatic fail(string text);
    failures.push_back(text);
    note($sformatf("FAIL %s", text));
  endtask

  function automatic string path(string name);
    return {out_dir, "/", name};
  endfunction

  // Hardware reset, released with a read in the first cycle after it
  task automatic hardware_reset(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    adc.stop();
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    axi.check(`RK_REG_ID, ID_VALUE);
    note($sformatf("rst_n released cycle %0d", cycle));
    axi.check(`RK_REG_CTRL, `RK_REG_CTRL_RESET);
    axi.check(`RK_REG_STATUS, `RK_REG_STATUS_RESET);
    blocks_at_counter_reset = sink.total_blocks;
  endtask

  task automatic load_cd_bank(string name, int delay = 1);
    int file;
    logic [31:0] word;
    int count;
    int saved;

    file = $fopen(path(name), "r");
    if (file == 0) $fatal(1, "cannot open %s", path(name));
    saved = axi.max_delay;
    axi.max_delay = delay;
    axi.write(`RK_REG_CD_ADDR, 32'h0);
    count = 0;
    while ($fscanf(
        file, "%h\n", word
    ) == 1) begin
      axi.write(`RK_REG_CD_DATA, word);
      count++;
    end
    $fclose(file);
    axi.max_delay = saved;
    if (count != 256) $fatal(1, "%s holds %0d coefficients, 256 expected", name, count);
    axi.check(`RK_REG_CD_ADDR, 32'h0, 32'hFF);
    note($sformatf("cd bank loaded from %s cycle %0d", name, cycle));
  endtask

  // Load j*I into the shadow weights once the freeze has covered the last 8 blocks
  task automatic load_weights(logic [13:0] scale_re, logic [13:0] scale_im, logic [13:0] cross_weight = '0);
    int saved;
    wait_live_set(32'h1 << `RK_LIVE_UPD_FROZEN_LSB, "upd frozen for W_DATA");
    saved = axi.max_delay;
    axi.max_delay = 1;
    for (int entry = 0; entry < 4; entry++) begin
      logic [31:0] word;
      // Put the real cross weight on xy and its negative on yx
      case (entry)
        1: word = {18'd0, cross_weight};
        2: word = {18'd0, 14'(-cross_weight)};
        default: word = {2'b00, scale_im, 2'b00, scale_re};
      endcase
      axi.write(`RK_REG_W_ADDR, 32'(entry) << 8);
      for (int bin = 0; bin < 256; bin++) axi.write(`RK_REG_W_DATA, word);
    end
    axi.max_delay = saved;
    note($sformatf("weights loaded cycle %0d", cycle));
  endtask

  function automatic logic [31:0] ctrl_word(bit enable, bit restart);
    return (32'(enable) << `RK_CTRL_DP_EN_LSB) | (32'(restart) << `RK_CTRL_SOFT_RST_LSB) |
        (32'(plan_freeze) << `RK_CTRL_UPD_FREEZE_LSB);
  endfunction

  // Put the fields that the plan sets over the reset values
  function automatic logic [31:0] upd_cfg_word(int err_mode);
    logic [31:0] word = `RK_REG_UPD_CFG_RESET | (32'(plan_hest) << `RK_UPD_CFG_HEST_EN_LSB) |
        (32'(err_mode) << `RK_UPD_CFG_ERR_MODE_LSB);
    if (plan_trk_shift != 0)
      word = (word & ~(32'hF << `RK_UPD_CFG_TRK_SHIFT_LSB)) |
          (32'(plan_trk_shift) << `RK_UPD_CFG_TRK_SHIFT_LSB);
    if (plan_eq_lock_thresh != 0)
      word = (word & ~(32'hFFFF << `RK_UPD_CFG_EQ_LOCK_THRESH_LSB)) |
          (32'(plan_eq_lock_thresh) << `RK_UPD_CFG_EQ_LOCK_THRESH_LSB);
    return word;
  endfunction

  function automatic logic [31:0] tr_cfg_word();
    logic [31:0] word = `RK_REG_TR_CFG_RESET;
    if (plan_gear_blocks != 0)
      word = (word & ~(32'hFF << `RK_TR_CFG_GEAR_BLOCKS_LSB)) |
          (32'(plan_gear_blocks) << `RK_TR_CFG_GEAR_BLOCKS_LSB);
    if (plan_acq_log2 != 0)
      word = (word & ~(32'hF << `RK_TR_CFG_ACQ_LOG2_LSB)) | (32'(plan_acq_log2) << `RK_TR_CFG_ACQ_LOG2_LSB);
    return word;
  endfunction

  task automatic configure(int qam16);
    axi.check(`RK_REG_BUILD, (32'(BLOCK_BEATS) << `RK_BUILD_BLOCK_BEATS_LSB) | 32'(LANE_SAMPLES),
              32'hFFF);
    axi.write(`RK_REG_CTRL, ctrl_word(0, 0));
    axi.write(`RK_REG_MODE, (32'(qam16) << `RK_MODE_QAM16_LSB) |
              (32'(plan_noise_ovr) << `RK_MODE_NOISE_OVR_LSB));
    axi.write(`RK_REG_NOISE_SCALE, 32'(plan_noise_scale));
    axi.write(`RK_REG_FFT_SCALE, 32'(plan_fft_scale));
    axi.write(`RK_REG_IRQ_EN, 32'h1 << `RK_STATUS_FRAME_LOCK_LSB);
    axi.write(`RK_REG_UPD_CFG, upd_cfg_word(plan_err_mode));
    if (plan_gear_blocks != 0 || plan_acq_log2 != 0) axi.write(`RK_REG_TR_CFG, tr_cfg_word());
    if (plan_miss_limit != 0)
      axi.write(`RK_REG_SYNC_CFG, (`RK_REG_SYNC_CFG_RESET & ~(32'hF << `RK_SYNC_CFG_MISS_LIMIT_LSB)) |
                (32'(plan_miss_limit) << `RK_SYNC_CFG_MISS_LIMIT_LSB));
    axi.check(`RK_REG_MODE, (32'(qam16) << `RK_MODE_QAM16_LSB) |
              (32'(plan_noise_ovr) << `RK_MODE_NOISE_OVR_LSB), 32'h3);
  endtask

  // Commands written while the datapath is in reset apply to block 0
  task automatic command(logic [31:0] bits, output logic [31:0] tags);
    axi.write(`RK_REG_CMD, bits);
    axi.read(`RK_REG_CMD_TAG, tags);
  endtask

  task automatic enable_datapath();
    segment++;
    sink.start_segment(path("expect.hex"));
    adc.arm(path("adc.hex"), 0);
    // Read ID in the first cycle out of the datapath reset, which is the first cycle of bvalid
    fork
      axi.write(`RK_REG_CTRL, ctrl_word(1, 0));
      begin
        do @(negedge clk); while (!s_axil_bvalid);
        axi.check(`RK_REG_ID, ID_VALUE);
      end
    join
    segment_start_cycle = first_bvalid_cycle;
    watch_from = segment_start_cycle + 1;
    note($sformatf("segment %0d dp_start cycle %0d", segment, segment_start_cycle));
    axi.check(`RK_REG_LIVE, 32'h0, 32'h1 << `RK_LIVE_SOFT_RST_LSB);
  endtask

  task automatic bring_up(int qam16);
    logic [31:0] tags;
    configure(qam16);
    load_cd_bank("cd_table.hex");
    command(32'h1 << `RK_CMD_COMMIT_LSB | 32'h1 << `RK_CMD_CD_SWAP_LSB, tags);
    note($sformatf("command commit+cd_swap segment %0d tags %08h block reset", segment + 1, tags));
    if (tags[7:0] != 0 || tags[23:16] != 0)
      $fatal(1, "commands during the datapath reset must take tag 0");
    enable_datapath();
  endtask

  task automatic soft_reset(bit under_traffic = 1'b0, bit weight_read = 1'b0);
    int traffic;
    int saved;

    segment++;
    adc.arm(path("adc.hex"), `RK_SOFT_RST_LEN);
    traffic = resets_under_traffic;
    saved = axi.max_delay;
    if (under_traffic) begin
      wait_block_start();
      @(posedge clk);
      axi.max_delay = 0;
    end
    axi.write(`RK_REG_CTRL, ctrl_word(1, 1));
    axi.max_delay = saved;
    if (under_traffic && resets_under_traffic == traffic)
      fail("the soft reset did not start while an LLR block was leaving");
    sink.start_segment(path("expect.hex"));
    segment_start_cycle = first_bvalid_cycle + SOFT_RESET_CYCLES;
    watch_from = segment_start_cycle + 1;
    note($sformatf("segment %0d dp_start cycle %0d", segment, segment_start_cycle));

    // Clear the counters while no block moves, so they count this segment alone
    axi.write(`RK_REG_CMD, 32'h1 << `RK_CMD_CNT_CLEAR_LSB);
    if (cycle >= segment_start_cycle)
      $fatal(1, "CNT_CLEAR ended in cycle %0d, after the soft reset", cycle);
    blocks_at_counter_reset = sink.total_blocks;
    note($sformatf("counters cleared cycle %0d", cycle));
    if (weight_read) begin
      weight_read_in_reset("soft reset");
      if (cycle >= segment_start_cycle)
        $fatal(1, "the W_DATA read ended in cycle %0d, after the soft reset", cycle);
    end

    // Access in the first cycle after the soft reset ends
    while (cycle + 1 < segment_start_cycle) @(negedge clk);
    @(posedge clk);
    axi.check(`RK_REG_LIVE, 32'h0, 32'h1 << `RK_LIVE_SOFT_RST_LSB);
    note($sformatf("read after soft reset cycle %0d", cycle));
    axi.check(`RK_REG_LIVE, 32'h1 << `RK_LIVE_CD_BANK_LSB, 32'h1 << `RK_LIVE_CD_BANK_LSB);
  endtask

  // Wait in the cycle of the first beat of a block, so that a reset started at the next edge meets its other beats
  task automatic wait_block_start();
    do @(negedge clk); while (!(m_llr_valid === 1'b1 && sink.beat == 0));
  endtask

  // Hardware reset started while an LLR block is leaving
  task automatic hardware_reset_under_traffic(int cycles);
    int traffic;

    traffic = resets_under_traffic;
    wait_block_start();
    hardware_reset(cycles);
    if (resets_under_traffic == traffic) fail("rst_n did not fall while an LLR block was leaving");
  endtask

  // Read W_DATA with the datapath in reset, which must be refused with W_ADDR left as it was
  task automatic weight_read_in_reset(string when);
    logic [31:0] value;
    logic [ 1:0] resp;
    int saved;

    saved = axi.max_delay;
    axi.max_delay = 0;
    axi.write(`RK_REG_W_ADDR, 32'd5);
    axi.read_response(`RK_REG_W_DATA, value, resp);
    if (resp !== SLVERR || value !== 32'h0)
      fail($sformatf("W_DATA read during the %s: response %0d data %08h, SLVERR and 0 expected", when, resp,
                     value));
    axi.read(`RK_REG_W_ADDR, value);
    if (value !== 32'd5)
      fail($sformatf("W_ADDR reads %08h after the W_DATA read during the %s, 00000005 expected", value,
                     when));
    axi.max_delay = saved;
    note($sformatf("W_DATA read during the %s cycle %0d", when, cycle));
  endtask

  // Two reads and then two writes in flight together, each answered for its own access
  task automatic access_in_flight();
    logic [31:0] data[2];
    logic [ 1:0] resp[2];
    logic [31:0] value;
    bit overlapped;
    int saved;

    // Leave the random delays of the later accesses as they were, so the run keeps its own timing
    saved = axi.max_delay;
    axi.max_delay = 0;
    axi.read_pair(`RK_REG_ID, UNMAPPED_ADDRESS, data, resp, overlapped);
    note($sformatf("read pair: responses %0d %0d data %08h %08h, second address taken during the first read %0d",
                   resp[0], resp[1], data[0], data[1], overlapped));
    if (!overlapped) fail("the second read address was not taken while the first read ran");
    if (resp[0] !== OKAY || data[0] !== ID_VALUE)
      fail($sformatf("first read of the pair (ID): response %0d data %08h, OKAY and %08h expected", resp[0],
                     data[0], ID_VALUE));
    if (resp[1] !== SLVERR || data[1] !== 32'h0)
      fail($sformatf("second read of the pair (0x%03h): response %0d data %08h, SLVERR and 0 expected",
                     UNMAPPED_ADDRESS, resp[1], data[1]));

    axi.write_pair(`RK_REG_IRQ_EN, 32'h0, `RK_REG_ID, 32'h0, resp, overlapped);
    note($sformatf("write pair: responses %0d %0d, second write taken while the first response waited %0d",
                   resp[0], resp[1], overlapped));
    if (!overlapped) fail("the second write was not taken while the first write response waited");
    if (resp[0] !== OKAY) fail($sformatf("first write of the pair (IRQ_EN): response %0d, OKAY expected", resp[0]));
    if (resp[1] !== SLVERR)
      fail($sformatf("second write of the pair (ID, read-only): response %0d, SLVERR expected", resp[1]));
    axi.read(`RK_REG_IRQ_EN, value);
    if (value !== 32'h0) fail($sformatf("IRQ_EN reads %08h after the write pair, 0 expected", value));
    axi.check(`RK_REG_ID, ID_VALUE);

    // Put back the interrupt that check_irq expects
    axi.write(`RK_REG_IRQ_EN, 32'h1 << `RK_STATUS_FRAME_LOCK_LSB);
    axi.max_delay = saved;
  endtask

  // Poll LIVE until the masked bits clear
  task automatic wait_live_clear(logic [31:0] mask, string what);
    logic [31:0] value;
    do begin
      axi.read(`RK_REG_LIVE, value);
      if ((value & mask) != 0) axi.idle(50);
    end while ((value & mask) != 0);
    note($sformatf("%s cleared cycle %0d", what, cycle));
  endtask

  // Poll LIVE until the masked bits are set
  task automatic wait_live_set(logic [31:0] mask, string what);
    logic [31:0] value;
    do begin
      axi.read(`RK_REG_LIVE, value);
      if ((value & mask) != mask) axi.idle(50);
    end while ((value & mask) != mask);
    note($sformatf("%s set cycle %0d", what, cycle));
  endtask

  task automatic wait_blocks(longint unsigned count);
    while (sink.blocks < count) @(posedge clk);
  endtask

  // Tagged command in mid-traffic, checked from its block on by check.py
  task automatic tagged_command(string name, logic [31:0] bits, logic [4:0] field_lsb);
    logic [31:0] tags;
    longint unsigned seen;

    seen = sink.blocks;
    command(bits, tags);
    if (bits[`RK_CMD_CD_SWAP_LSB] && bits[`RK_CMD_MIMO_SWAP_LSB] && tags[7:0] != tags[15:8])
      $fatal(1, "%s: CD swap tag %0d and weight swap tag %0d differ", name, tags[7:0], tags[15:8]);
    log_command(name, tags, tags[field_lsb+:8], seen);
  endtask

  // Freeze or resume adaptation in mid-traffic, from the tag in CMD_TAG.FREEZE
  task automatic tagged_freeze(string name, bit value);
    logic [31:0] tags;
    longint unsigned seen;

    seen = sink.blocks;
    axi.write(`RK_REG_CTRL, (ctrl_word(1, 0) & ~(32'h1 << `RK_CTRL_UPD_FREEZE_LSB)) |
              (32'(value) << `RK_CTRL_UPD_FREEZE_LSB));
    axi.read(`RK_REG_CMD_TAG, tags);
    log_command(name, tags, tags[`RK_CMD_TAG_FREEZE_LSB+:8], seen);
  endtask

  // Log a tagged request for check.py, and stop the comparison in simulation ahead of its block
  task automatic log_command(string name, logic [31:0] tags, logic [7:0] tag,
                             longint unsigned seen);
    longint unsigned block;

    block = seen;
    while (block[7:0] != tag) block++;
    if (block - seen > COMMAND_LATENCY_BLOCKS)
      $fatal(1, "%s tag %0d lies too far ahead", name, tag);
    // Stop 15 blocks ahead of the tag, because rk_cpr can place the start of a slip that the
    // command causes up to 15 blocks before the block that decides it (doc/cpr.rst)
    if (block - SLIP_START_REACH_BLOCKS < sink.compare_limit)
      sink.limit(block - SLIP_START_REACH_BLOCKS);
    blocks_after_command = block + 2 * 128;
    note($sformatf(
         "command %s segment %0d tags %08h block %0d seen %0d at %0d",
         name,
         segment,
         tags,
         block,
         seen,
         (first_bvalid_cycle - segment_start_cycle) * LANE_SAMPLES
         ));
  endtask

  // Read the carrier offset after frame lock and swap in the matched filter moved to it
  task automatic matched_filter_swap();
    logic [31:0] value;
    logic [20:0] planned;

    wait_blocks(plan_mf_read_block);
    wait_live_set(32'h1 << `RK_LIVE_FRAME_LOCK_LSB, "frame lock");
    axi.read(`RK_REG_FREQ, value);
    planned = 21'(plan_mf_freq_word);
    note($sformatf("FREQ read block %0d word %0d planned %0d cycle %0d", sink.blocks,
                   $signed(value[`RK_FREQ_WORD_MSB:`RK_FREQ_WORD_LSB]), $signed(planned), cycle));
    if (value[`RK_FREQ_WORD_MSB:`RK_FREQ_WORD_LSB] !== planned)
      $fatal(1, "FREQ.WORD %0d differs from the word %0d that the table was built from",
             $signed(value[`RK_FREQ_WORD_MSB:`RK_FREQ_WORD_LSB]), $signed(planned));

    // Write the idle bank without AXI delays, so that the swap lands well before block 512
    wait_live_clear(32'h1 << `RK_LIVE_CD_SWAP_PEND_LSB, "bring-up cd swap");
    load_cd_bank("cd_table_alt.hex", 0);
    note($sformatf("cd bank written by block %0d", sink.blocks));
    tagged_command("cd_swap", 32'h1 << `RK_CMD_CD_SWAP_LSB, 0);
  endtask

  // Hold the datapath in reset so that the counters stand still while they are read
  task automatic stop_datapath(bit under_traffic = 1'b0);
    int traffic;
    int saved;

    traffic = resets_under_traffic;
    saved = axi.max_delay;
    if (under_traffic) begin
      wait_block_start();
      @(posedge clk);
      axi.max_delay = 0;
    end
    axi.write(`RK_REG_CTRL, ctrl_word(0, 0));
    axi.max_delay = saved;
    if (under_traffic && resets_under_traffic == traffic)
      fail("the datapath stop did not start while an LLR block was leaving");
    axi.idle(8);
    note($sformatf("datapath stopped cycle %0d", cycle));
  endtask

  // Every block out of timing recovery leaves as one LLR block, a pipeline later
  task automatic read_counters();
    logic [31:0] value;
    longint unsigned blocks_since_counter_reset;
    blocks_since_counter_reset = sink.total_blocks - blocks_at_counter_reset;
    axi.read(`RK_REG_CNT_BLOCK, value);
    note($sformatf("counter block %0d", value));
    note($sformatf("blocks in flight %0d", longint'(value) - longint'(blocks_since_counter_reset)));
    if (longint'(value) < blocks_since_counter_reset)
      $fatal(1, "CNT_BLOCK %0d below the %0d LLR blocks seen", value, blocks_since_counter_reset);
    if (longint'(value) > blocks_since_counter_reset + COMMAND_LATENCY_BLOCKS + 1)
      $fatal(
          1,
          "CNT_BLOCK %0d exceeds the %0d LLR blocks seen by more than a pipeline",
          value,
          blocks_since_counter_reset
      );
    axi.read(`RK_REG_CNT_STUFF, value);
    note($sformatf("counter stuff %0d", value));
    axi.read(`RK_REG_CNT_TR_SLIP, value);
    note($sformatf("counter tr_slip %0d", value));
    axi.read(`RK_REG_CNT_OVF, value);
    note($sformatf("counter ovf %0d", value));
    if (value != 0) $fatal(1, "elastic stage overflowed %0d times", value);
    axi.read(`RK_REG_STATUS, value);
    note($sformatf("status %02h", value[7:0]));
    axi.read(`RK_REG_FRAME_POS, value);
    note($sformatf("frame_pos symbol %0d block %0d", value[6:0], value[14:8]));
    read_event_counters();
  endtask

  // Read the event counters that check.py compares with the model
  task automatic read_event_counters();
    logic [31:0] value;
    string names[$] = '{
        "cycle_slip",
        "clip_xi",
        "clip_xq",
        "clip_yi",
        "clip_yq",
        "los",
        "cd_swap",
        "mimo_swap",
        "frame",
        "frame_miss",
        "update",
        "frame_loss",
        "eq_loss",
        "tr_repeat"
    };
    logic [11:0] addrs[$] = '{
        `RK_REG_CNT_CYCLE_SLIP,
        `RK_REG_CNT_CLIP_XI,
        `RK_REG_CNT_CLIP_XQ,
        `RK_REG_CNT_CLIP_YI,
        `RK_REG_CNT_CLIP_YQ,
        `RK_REG_CNT_LOS,
        `RK_REG_CNT_CD_SWAP,
        `RK_REG_CNT_MIMO_SWAP,
        `RK_REG_CNT_FRAME,
        `RK_REG_CNT_FRAME_MISS,
        `RK_REG_CNT_UPDATE,
        `RK_REG_CNT_FRAME_LOSS,
        `RK_REG_CNT_EQ_LOSS,
        `RK_REG_CNT_TR_REPEAT
    };
    for (int index = 0; index < names.size(); index++) begin
      axi.read(addrs[index], value);
      note($sformatf("counter %s %0d", names[index], value));
    end
  endtask

  // Read the monitor registers, which keep their values through the datapath reset
  task automatic read_monitor();
    logic [31:0] value;
    string names[$] = '{
        "MON_SNR_X",
        "MON_SNR_Y",
        "MON_NOISE_X",
        "MON_NOISE_Y",
        "MON_SCALE",
        "MON_PILOT_X",
        "MON_PILOT_Y",
        "MON_WIN",
        "CNT_PILOT_ERR_X",
        "CNT_PILOT_ERR_Y",
        "CNT_LLR_BLOCK",
        "CNT_SWAP_BLIND",
        "CNT_MIMO_SWAP",
        "CNT_SWAP_TRAIN",
        "CNT_SINGULAR",
        "LIVE"
    };
    logic [11:0] addrs[$] = '{
        `RK_REG_MON_SNR_X,
        `RK_REG_MON_SNR_Y,
        `RK_REG_MON_NOISE_X,
        `RK_REG_MON_NOISE_Y,
        `RK_REG_MON_SCALE,
        `RK_REG_MON_PILOT_X,
        `RK_REG_MON_PILOT_Y,
        `RK_REG_MON_WIN,
        `RK_REG_CNT_PILOT_ERR_X,
        `RK_REG_CNT_PILOT_ERR_Y,
        `RK_REG_CNT_LLR_BLOCK,
        `RK_REG_CNT_SWAP_BLIND,
        `RK_REG_CNT_MIMO_SWAP,
        `RK_REG_CNT_SWAP_TRAIN,
        `RK_REG_CNT_SINGULAR,
        `RK_REG_LIVE
    };
    for (int index = 0; index < names.size(); index++) begin
      axi.read(addrs[index], value);
      note($sformatf("monitor %s %0d", names[index], value));
    end
    axi.read(`RK_REG_STATUS, value);
    note($sformatf("monitor STATUS %0d", value));
  endtask

  // Read every tap under traffic, the weights in batches of 16 with the swap generation around each
  task automatic tap_readout();
    int file;
    logic [31:0] value;
    logic [31:0] stat;
    logic [31:0] stat_before;

    file = $fopen(path("taps.txt"), "w");
    axi.max_delay = 0;
    note($sformatf("tap readout starts cycle %0d block %0d", cycle, sink.blocks));
    for (int bank = 0; bank < 2; bank++) begin
      axi.write(`RK_REG_TAP_ADDR, 32'(bank + 1) << `RK_TAP_ADDR_SPACE_LSB);
      for (int bin = 0; bin < 256; bin++) begin
        axi.read(`RK_REG_TAP_DATA, value);
        $fdisplay(file, "cd %0d %0d %08h", bank, bin, value);
      end
    end
    axi.write(`RK_REG_TAP_ADDR, 32'h3 << `RK_TAP_ADDR_SPACE_LSB);
    for (int entry = 0; entry < 4; entry++) begin
      axi.read(`RK_REG_TAP_DATA, value);
      $fdisplay(file, "trk %0d %08h", entry, value);
    end
    axi.read(`RK_REG_TAP_STAT, stat);
    $fdisplay(file, "trk_tag %0d %0d", stat[15:8], sink.blocks);
    axi.write(`RK_REG_TAP_ADDR, 32'h0);
    axi.read(`RK_REG_TAP_STAT, stat_before);
    for (int batch = 0; batch < 64; batch++) begin
      for (int entry = 0; entry < 16; entry++) begin
        axi.read(`RK_REG_TAP_DATA, value);
        $fdisplay(file, "w %0d %08h", batch * 16 + entry, value);
      end
      axi.read(`RK_REG_TAP_STAT, stat);
      $fdisplay(file, "gen %0d %0d %0d %0d", batch, stat_before[7:0], stat[7:0], stat[16]);
      stat_before = stat;
    end
    axi.read(`RK_REG_TAP_ADDR, value);
    if (value != 0) $fatal(1, "TAP_ADDR reads %08h after 1024 weights, 0 expected", value);
    $fclose(file);
    axi.max_delay = 3;
    note($sformatf("tap readout ends cycle %0d block %0d", cycle, sink.blocks));
  endtask

  // Run at least two frames past the last tagged block as well
  task automatic run_segment(longint unsigned count);
    wait_blocks(count > blocks_after_command ? count : blocks_after_command);
    note($sformatf("segment %0d reached block %0d cycle %0d", segment, sink.blocks, cycle));
  endtask

  function automatic string since_start(longint unsigned at);
    if (at < watch_from) return "never";
    return $sformatf("cycle %0d", at - segment_start_cycle);
  endfunction

  // Cycles from the datapath enable of the last segment, converted to blocks by check.py
  task automatic report_acquisition();
    string frame_lock;
    string eq_lock;
    string los_start;
    string los_end;
    string frame_relock;
    string eq_relock;

    frame_lock = since_start(frame_lock_at);
    eq_lock = since_start(eq_lock_at);
    note($sformatf(
         "acquisition segment %0d lanes %0d frame_lock %s eq_lock %s",
         segment,
         LANE_SAMPLES,
         frame_lock,
         eq_lock
         ));
    if (los_start_at < watch_from && los_end_at < watch_from) return;
    los_start = since_start(los_start_at);
    los_end = since_start(los_end_at);
    frame_relock = since_start(frame_relock_at);
    eq_relock = since_start(eq_relock_at);
    note($sformatf(
         "los segment %0d start %s end %s frame_relock %s eq_relock %s",
         segment,
         los_start,
         los_end,
         frame_relock,
         eq_relock
         ));
  endtask

  // Freeze adaptation, stop the comparison there and read every active weight
  task automatic read_weights();
    int file;
    logic [31:0] value;
    int saved;

    sink.limit(sink.blocks);
    note($sformatf("compare limit segment %0d block %0d", segment, sink.blocks));
    axi.write(`RK_REG_CTRL, ctrl_word(1, 0) | (32'h1 << `RK_CTRL_UPD_FREEZE_LSB));
    wait_blocks(sink.blocks + 64);
    file = $fopen(path("weights.txt"), "w");
    saved = axi.max_delay;
    axi.max_delay = 1;
    for (int entry = 0; entry < 4; entry++) begin
      axi.write(`RK_REG_W_ADDR, 32'(entry) << 8);
      for (int bin = 0; bin < 256; bin++) begin
        axi.read(`RK_REG_W_DATA, value);
        $fdisplay(file, "%0d %0d %08h", entry, bin, value);
      end
    end
    axi.max_delay = saved;
    $fclose(file);
    note($sformatf("weights read block %0d cycle %0d", sink.blocks, cycle));
  endtask

  // Clear the sticky frame lock and see irq fall, since lock gives no new edge while held
  task automatic check_irq();
    if (!frame_lock_seen) return;
    axi.idle(4);
    if (!irq_seen) $fatal(1, "frame lock was reached but irq never rose");
    axi.check(`RK_REG_STATUS, 32'h1 << `RK_STATUS_FRAME_LOCK_LSB,
              32'h1 << `RK_STATUS_FRAME_LOCK_LSB);
    axi.write(`RK_REG_STATUS, 32'h1 << `RK_STATUS_FRAME_LOCK_LSB);
    axi.idle(2);
    if (irq !== 1'b0) $fatal(1, "irq still high after STATUS.FRAME_LOCK was cleared");
    note($sformatf("irq followed STATUS.FRAME_LOCK cycle %0d", cycle));
  endtask

  task automatic finish();
    report_acquisition();
    if (plan_weights != 0) read_weights();
    stop_datapath(case_name == "rst_mid" || case_name == "dprst_mid" || case_name == "dprst_wide");
    read_counters();
    read_monitor();
    check_irq();
    sink.close();
    if (unit_dump != 0) $fclose(unit_dump);
    note($sformatf("status port: %0d slips, clip %0d, los %0d", slips, clip_seen, los_seen));
    note($sformatf(
         "blocks total %0d beats %0d cut %0d compared %0d mismatched beats %0d unexpected beats %0d",
         sink.total_blocks,
         sink.total_beats,
         sink.cut_beats,
         sink.compared_blocks,
         sink.mismatched_beats,
         sink.unexpected_beats
         ));
    note($sformatf("reset monitor: %0d resets, %0d of them while a block was leaving, %0d reset cycles, %0d beats",
                   resets_started, resets_under_traffic, reset_cycles, reset_beats));
    if (reset_beats != 0) fail($sformatf("m_llr_valid was high in %0d reset cycles", reset_beats));
    $fclose(events);
    report_run_time();
    if (sink.unexpected_beats != 0)
      $fatal(1, "%0d LLR beats left after the model's blocks ended", sink.unexpected_beats);
    if (!sink.clean()) $fatal(1, "%0d LLR beats differ from the model", sink.mismatched_beats);
    if (sink.compared_blocks == 0) $fatal(1, "no LLR block was compared");
    if (failures.size() != 0) begin
      foreach (failures[index]) $display("FAIL %s", failures[index]);
      $fatal(1, "%0d checks failed", failures.size());
    end
    if (plan_lock != 0 && !frame_lock_seen) $fatal(1, "frame lock was never reached");
    if (plan_lock != 0 && last_lock_cycle < segment_start_cycle)
      $fatal(
          1,
          "frame lock was not regained after the datapath reset of cycle %0d",
          segment_start_cycle
      );
    $display(
        "PASS %s LANE_SAMPLES=%0d BLOCK_BEATS=%0d: %0d blocks, %0d compared, frame lock %0d, eq lock %0d",
        case_name, LANE_SAMPLES, BLOCK_BEATS, sink.total_blocks, sink.compared_blocks,
        frame_lock_seen, eq_lock_seen);
    $finish;
  endtask

  initial begin
    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    if (!$value$plusargs("case=%s", case_name)) case_name = "awgn_16qam";
    read_plan();
    events = $fopen(path("events.txt"), "w");
    sink.open_dump(path("llr.hex"));
    if ($test$plusargs("dump_units") || plan_unit_dump != 0) unit_dump = $fopen(path("units.txt"), "w");
    $display("case %s LANE_SAMPLES=%0d BLOCK_BEATS=%0d out %s", case_name, LANE_SAMPLES,
             BLOCK_BEATS, out_dir);

    hardware_reset(plan_reset_cycles);
    bring_up(plan_qam16);

    case (case_name)
      "awgn_16qam", "awgn_qpsk", "full_width", "stuff_train", "mon_snr9": begin
        run_segment(plan_blocks);
      end

      "mon_snr12": begin
        access_in_flight();
        run_segment(plan_blocks);
      end

      "tap_read": begin
        wait_live_clear(32'h1 << `RK_LIVE_CD_SWAP_PEND_LSB, "bring-up cd swap");
        load_cd_bank("cd_table_alt.hex");
        run_segment(plan_event_block);
        tap_readout();
        run_segment(plan_blocks);
      end

      "rst_mid": begin
        run_segment(plan_event_block);
        hardware_reset_under_traffic(plan_reset_cycles);
        weight_read_in_reset("reset after rst_n");
        bring_up(plan_qam16);
        run_segment(plan_blocks);
      end

      "dprst_mid", "dprst_wide": begin
        run_segment(plan_event_block);
        soft_reset(1'b1, case_name == "dprst_mid");
        run_segment(plan_blocks);
      end

      "cd_swap": begin
        wait_live_clear(32'h1 << `RK_LIVE_CD_SWAP_PEND_LSB, "bring-up cd swap");
        load_cd_bank("cd_table_alt.hex");
        run_segment(plan_event_block);
        tagged_command("cd_swap", 32'h1 << `RK_CMD_CD_SWAP_LSB, 0);
        run_segment(plan_blocks);
      end

      "mimo_swap": begin
        load_weights(0, 4096);
        run_segment(plan_event_block);
        tagged_command("mimo_swap", 32'h1 << `RK_CMD_MIMO_SWAP_LSB, 8);
        run_segment(plan_blocks);
      end

      "joint_swap": begin
        load_weights(0, 4096);
        wait_live_clear(32'h1 << `RK_LIVE_CD_SWAP_PEND_LSB, "bring-up cd swap");
        load_cd_bank("cd_table_alt.hex");
        run_segment(plan_event_block);
        tagged_command("joint_swap", 32'h1 << `RK_CMD_CD_SWAP_LSB | 32'h1 << `RK_CMD_MIMO_SWAP_LSB,
                       0);
        run_segment(plan_blocks);
      end

      "commit": begin
        run_segment(plan_event_block);
        axi.write(`RK_REG_FFT_SCALE, 32'(plan_fft_scale_new));
        tagged_command("commit", 32'h1 << `RK_CMD_COMMIT_LSB, 16);
        run_segment(plan_blocks);
      end

      "freeze_mid": begin
        run_segment(plan_event_block);
        tagged_freeze("freeze", 1'b1);
        wait_blocks(plan_event_block + plan_freeze_blocks);
        tagged_freeze("unfreeze", 1'b0);
        run_segment(plan_blocks);
      end

      "err_commit", "dd_commit": begin
        run_segment(plan_event_block);
        axi.write(`RK_REG_UPD_CFG, upd_cfg_word(plan_err_mode_new));
        tagged_command("commit", 32'h1 << `RK_CMD_COMMIT_LSB, 16);
        run_segment(plan_blocks);
      end

      "mode_change": begin
        run_segment(plan_event_block);
        axi.write(`RK_REG_MODE, (32'h1 << `RK_MODE_QAM16_LSB) |
                  (32'(plan_noise_ovr) << `RK_MODE_NOISE_OVR_LSB));
        tagged_command("commit", 32'h1 << `RK_CMD_COMMIT_LSB, 16);
        run_segment(plan_blocks);
      end

      default: begin
        case (plan_flow)
          FLOW_RUN: run_segment(plan_blocks);
          FLOW_SOFT_RESET: begin
            run_segment(plan_event_block);
            soft_reset();
            run_segment(plan_blocks);
          end
          FLOW_JOINT_SWAP: begin
            load_weights(0, 4096);
            wait_live_clear(32'h1 << `RK_LIVE_CD_SWAP_PEND_LSB, "bring-up cd swap");
            load_cd_bank("cd_table_alt.hex");
            run_segment(plan_event_block);
            tagged_command("joint_swap",
                           32'h1 << `RK_CMD_CD_SWAP_LSB | 32'h1 << `RK_CMD_MIMO_SWAP_LSB, 0);
            run_segment(plan_blocks);
          end
          FLOW_LIVE_SWAP: begin
            if (plan_swap_cd != 0) begin
              wait_live_clear(32'h1 << `RK_LIVE_CD_SWAP_PEND_LSB, "bring-up cd swap");
              load_cd_bank("cd_table_alt.hex");
            end
            run_segment(plan_event_block);

            // Replace the weights under the firmware freeze, then let adaptation resume
            tagged_freeze("freeze", 1'b1);
            wait_live_set(32'h1 << `RK_LIVE_UPD_FROZEN_LSB, "upd frozen");
            load_weights(14'(plan_swap_weight_re), 14'(plan_swap_weight_im), 14'(plan_swap_cross));
            if (plan_swap_cd != 0)
              tagged_command("joint_swap",
                             32'h1 << `RK_CMD_CD_SWAP_LSB | 32'h1 << `RK_CMD_MIMO_SWAP_LSB, 0);
            else tagged_command("mimo_swap", 32'h1 << `RK_CMD_MIMO_SWAP_LSB, 8);
            tagged_freeze("unfreeze", 1'b0);
            run_segment(plan_blocks);
          end
          FLOW_MATCHED_SWAP: begin
            matched_filter_swap();
            run_segment(plan_blocks);
          end
          FLOW_FREEZE: begin
            run_segment(plan_event_block);
            tagged_freeze("freeze", 1'b1);
            wait_blocks(plan_event_block + plan_freeze_blocks);
            tagged_freeze("unfreeze", 1'b0);
            run_segment(plan_blocks);
          end
          FLOW_MODE_CHANGE: begin
            run_segment(plan_event_block);
            axi.write(`RK_REG_MODE, (32'h1 << `RK_MODE_QAM16_LSB) |
                      (32'(plan_noise_ovr) << `RK_MODE_NOISE_OVR_LSB));
            tagged_command("commit", 32'h1 << `RK_CMD_COMMIT_LSB, 16);
            run_segment(plan_blocks);
          end
          default:  $fatal(1, "case %s: unknown flow %0d", case_name, plan_flow);
        endcase
      end
    endcase

    finish();
  end

endmodule
