// rk_rx port checker

module rk_rx_chk #(
    // verilator lint_off UNUSEDPARAM
    // Kept so that the bind passes both parameters of the top
    parameter int LANE_SAMPLES = 16,
    // verilator lint_on UNUSEDPARAM
    parameter int BLOCK_BEATS    = 4,
    parameter int FLAG_RING_LOG2 = 6,
    parameter int REPORT_RING_LOG2 = 7
) (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [11:0] s_axil_awaddr,
    input logic [ 2:0] s_axil_awprot,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [11:0] s_axil_araddr,
    input logic [ 2:0] s_axil_arprot,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        m_llr_valid,
    input logic        m_llr_sof,
    input logic [ 6:0] m_llr_sof_pos,
    input logic        dp_rst_n,
    input logic        tr_valid,
    input logic [ 1:0] tr_beat,
    input logic [ 7:0] tr_tag,
    input logic        cdc_valid,
    input logic [ 7:0] cdc_tag,
    input logic        sync_det_valid,
    input logic [ 7:0] sync_det_tag,
    input logic        trk_in_valid,
    input logic [ 7:0] trk_in_tag,
    input logic        eq_valid,
    input logic [ 7:0] eq_tag
);

  localparam logic [11:0] CTRL_ADDR = 12'h008;
  localparam int SOFT_RESET_CYCLES = 64;
  localparam int SY = 120 / BLOCK_BEATS;

  // Write and read bookkeeping
  logic        [11:0] write_addr_queue                         [$];
  logic        [31:0] write_data_queue                         [$];
  logic        [ 3:0] write_strb_queue                         [$];
  int unsigned        aw_count;
  int unsigned        w_count;
  int unsigned        b_count;
  int unsigned        ar_count;
  int unsigned        r_count;
  logic               response_open;

  // Datapath reset as firmware sees it through CTRL
  logic               dp_enable;
  int unsigned        soft_remaining;
  logic               dp_active;
  logic               rst_low_prev;
  logic               rst_low_prev2;
  int unsigned        beat;

  // Check nothing until three reset cycles have set the design and this checker
  // verilator lint_off PROCASSINIT
  int unsigned        reset_cycles = 0;
  bit                 armed = 1'b0;
  // verilator lint_on PROCASSINIT

  wire                aw_hs = s_axil_awvalid && s_axil_awready;
  wire                w_hs = s_axil_wvalid && s_axil_wready;
  wire                b_hs = s_axil_bvalid && s_axil_bready;
  wire                ar_hs = s_axil_arvalid && s_axil_arready;
  wire                r_hs = s_axil_rvalid && s_axil_rready;

  // Datapath reset starting with this write response
  logic               stop_now;

  always_comb begin
    stop_now = 1'b0;
    if (s_axil_bvalid && !response_open && write_addr_queue.size() != 0 && write_data_queue.size() != 0) begin
      stop_now = write_addr_queue[0] == CTRL_ADDR && s_axil_bresp == 2'b00 && write_strb_queue[0][0] &&
          (!write_data_queue[0][0] || write_data_queue[0][1]);
    end
  end

  // dp_rst_n follows a CTRL write in the first cycle of its write response
  always @(posedge clk) begin
    logic first_response;
    logic active;

    first_response = s_axil_bvalid && !response_open;
    if (!rst_n) begin
      // dp_rst_n is registered, so the first cycle of rst_n keeps the previous state
      active = rst_low_prev || dp_active;
      write_addr_queue.delete();
      write_data_queue.delete();
      write_strb_queue.delete();
      aw_count <= 0;
      w_count <= 0;
      b_count <= 0;
      ar_count <= 0;
      r_count <= 0;
      response_open <= 1'b0;
      dp_enable <= 1'b0;
      soft_remaining <= 0;
      beat <= 0;
    end else begin
      int unsigned remaining;
      logic enable;

      if (aw_hs) write_addr_queue.push_back(s_axil_awaddr);
      if (w_hs) begin
        write_data_queue.push_back(s_axil_wdata);
        write_strb_queue.push_back(s_axil_wstrb);
      end
      aw_count <= aw_count + aw_hs;
      w_count <= w_count + w_hs;
      b_count <= b_count + b_hs;
      ar_count <= ar_count + ar_hs;
      r_count <= r_count + r_hs;
      response_open <= s_axil_bvalid && !s_axil_bready;

      remaining = soft_remaining;
      enable = dp_enable;
      if (first_response && write_addr_queue.size() != 0 && write_data_queue.size() != 0) begin
        if (write_addr_queue[0] == CTRL_ADDR && s_axil_bresp == 2'b00 && write_strb_queue[0][0]) begin
          enable = write_data_queue[0][0];
          if (write_data_queue[0][1]) remaining = SOFT_RESET_CYCLES;
        end
        void'(write_addr_queue.pop_front());
        void'(write_data_queue.pop_front());
        void'(write_strb_queue.pop_front());
      end
      active = !enable || remaining != 0;
      if (remaining != 0) remaining--;
      soft_remaining <= remaining;
      dp_enable <= enable;

      if (m_llr_valid) beat <= (beat == BLOCK_BEATS - 1) ? 0 : beat + 1;
      else if (dp_active) beat <= 0;
    end
    dp_active <= active;
    rst_low_prev <= !rst_n;
    rst_low_prev2 <= rst_low_prev;
    if (!rst_n && reset_cycles < 3) reset_cycles <= reset_cycles + 1;
    if (reset_cycles == 3) armed <= 1'b1;
  end

  // Nothing accepted during the hardware reset
  no_accept_in_reset :
  assert property (@(posedge clk) disable iff (!armed) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("AXI ready asserted during rst_n");

  no_response_after_reset :
  assert property (@(posedge clk) disable iff (!armed) rst_low_prev |-> !s_axil_bvalid && !s_axil_rvalid)
  else $error("AXI response in the cycle after rst_n");

  // No LLR beat from the first cycle of either reset
  no_llr_in_reset :
  assert property (@(posedge clk) disable iff (!armed) (!rst_n || rst_low_prev || dp_active || stop_now) |-> !m_llr_valid)
  else $error("m_llr_valid during a reset");

  // Valid held with stable payload until ready
  property held(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n || !armed) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  aw_held :
  assert property (held(s_axil_awvalid, s_axil_awready, {s_axil_awaddr, s_axil_awprot}))
  else $error("awvalid or awaddr changed before awready");

  w_held :
  assert property (held(s_axil_wvalid, s_axil_wready, {s_axil_wdata, s_axil_wstrb}))
  else $error("wvalid or wdata changed before wready");

  ar_held :
  assert property (held(s_axil_arvalid, s_axil_arready, {s_axil_araddr, s_axil_arprot}))
  else $error("arvalid or araddr changed before arready");

  b_held :
  assert property (held(s_axil_bvalid, s_axil_bready, s_axil_bresp))
  else $error("bvalid or bresp changed before bready");

  r_held :
  assert property (held(s_axil_rvalid, s_axil_rready, {s_axil_rdata, s_axil_rresp}))
  else $error("rvalid or rdata changed before rready");

  // One response per access
  b_has_access :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) s_axil_bvalid |-> aw_count > b_count && w_count > b_count)
  else $error("write response without an accepted write");

  r_has_access :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) s_axil_rvalid |-> ar_count > r_count)
  else $error("read response without an accepted read");

  // Beats of a block on consecutive cycles unless a reset cuts the block
  block_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n || !armed || dp_active || stop_now) beat != 0 |-> m_llr_valid)
  else $error("gap inside an LLR block at beat %0d", beat);

  sof_in_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) m_llr_valid && m_llr_sof |-> int'(m_llr_sof_pos) < SY)
  else $error("m_llr_sof_pos %0d outside the beat", m_llr_sof_pos);

  // Flag ring shadow
  localparam int RING_DEPTH = 1 << FLAG_RING_LOG2;

  logic        [           7:0] ring_tag         [0:RING_DEPTH-1];
  logic        [RING_DEPTH-1:0] ring_written;
  logic        [           7:0] newest_tag;
  // verilator lint_off PROCASSINIT
  int unsigned                  read_lag_max = 0;
  // verilator lint_on PROCASSINIT

  function automatic logic ring_current(logic [7:0] tag);
    return ring_written[tag[FLAG_RING_LOG2-1:0]] && ring_tag[tag[FLAG_RING_LOG2-1:0]] == tag;
  endfunction

  function automatic int unsigned read_lag(logic [7:0] tag);
    return int'(8'(newest_tag - tag));
  endfunction

  // Record the tag that each entry holds, as rk_tag_flags writes it
  always @(posedge clk) begin
    if (!dp_rst_n) begin
      ring_written <= '0;
    end else if (tr_valid && tr_beat == 2'd0) begin
      ring_tag[tr_tag[FLAG_RING_LOG2-1:0]] <= tr_tag;
      ring_written[tr_tag[FLAG_RING_LOG2-1:0]] <= 1'b1;
      newest_tag <= tr_tag;
    end
  end

  // Track the largest distance between the newest write and a read
  always @(posedge clk) begin
    if (dp_rst_n && armed) begin
      int unsigned lag;

      lag = read_lag_max;
      if (cdc_valid && read_lag(cdc_tag) > lag) lag = read_lag(cdc_tag);
      if (trk_in_valid && read_lag(trk_in_tag) > lag) lag = read_lag(trk_in_tag);
      if (eq_valid && read_lag(eq_tag) > lag) lag = read_lag(eq_tag);
      read_lag_max <= lag;
    end
  end

  final
    $display("rk_rx_chk: flag ring of %0d blocks, largest read lag %0d", RING_DEPTH, read_lag_max);

  // Report ring shadow
  localparam int REPORT_DEPTH = 1 << REPORT_RING_LOG2;

  logic [           7:0] report_tag    [0:REPORT_DEPTH-1];
  logic [REPORT_DEPTH-1:0] report_written;
  // verilator lint_off PROCASSINIT
  int unsigned           report_lag_max = 0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) begin
    if (!dp_rst_n) begin
      report_written <= '0;
    end else if (tr_valid && tr_beat == 2'd0) begin
      report_tag[tr_tag[REPORT_RING_LOG2-1:0]] <= tr_tag;
      report_written[tr_tag[REPORT_RING_LOG2-1:0]] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (dp_rst_n && armed && sync_det_valid && read_lag(sync_det_tag) > report_lag_max) begin
      report_lag_max <= read_lag(sync_det_tag);
    end
  end

  final
    $display("rk_rx_chk: report ring of %0d blocks, largest report lag %0d", REPORT_DEPTH,
             report_lag_max);

  // Every report finds the freeze of its own training block
  report_freeze_current :
  assert property (@(posedge clk) disable iff (!dp_rst_n || !armed)
      sync_det_valid |-> report_written[sync_det_tag[REPORT_RING_LOG2-1:0]] &&
      report_tag[sync_det_tag[REPORT_RING_LOG2-1:0]] == sync_det_tag)
  else $error("report ring entry of block %0d stale at the detection report", sync_det_tag);

  // Every flag read sees the entry of its own block
  property flags_current(valid, tag);
    @(posedge clk) disable iff (!dp_rst_n || !armed) valid |-> ring_current(
        tag
    );
  endproperty

  cdc_flags_current :
  assert property (flags_current(cdc_valid, cdc_tag))
  else $error("flag ring entry of block %0d stale at the rk_cdc read", cdc_tag);

  trk_flags_current :
  assert property (flags_current(trk_in_valid, trk_in_tag))
  else $error("flag ring entry of block %0d stale at the tracker read", trk_in_tag);

  eq_flags_current :
  assert property (flags_current(eq_valid, eq_tag))
  else $error("flag ring entry of block %0d stale at the rk_sync read", eq_tag);

endmodule

// The internal streams of rk_rx reach the checker by name through the wildcard
bind rk_rx rk_rx_chk #(
    .LANE_SAMPLES  (LANE_SAMPLES),
    .BLOCK_BEATS   (BLOCK_BEATS),
    .FLAG_RING_LOG2(FLAG_RING_LOG2),
    .REPORT_RING_LOG2(REPORT_RING_LOG2)
) rk_rx_chk_inst (.*);
