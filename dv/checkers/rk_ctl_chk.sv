// rk_ctl checker

module rk_ctl_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        dp_rst_n,
    input logic        w_one_valid,
    input logic        tap_read,
    input logic [ 1:0] tap_space,
    input logic        mon_scale_valid
);

  // Count accepted accesses against responses
  int unsigned writes_in;
  int unsigned writes_out;
  int unsigned reads_in;
  int unsigned reads_out;
  logic aw_seen;
  logic w_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_in <= 0;
      writes_out <= 0;
      reads_in <= 0;
      reads_out <= 0;
      aw_seen <= 1'b0;
      w_seen <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) aw_seen <= 1'b1;
      if (s_axil_wvalid && s_axil_wready) w_seen <= 1'b1;
      if ((aw_seen || (s_axil_awvalid && s_axil_awready)) &&
          (w_seen || (s_axil_wvalid && s_axil_wready))) begin
        writes_in <= writes_in + 1;
        aw_seen <= 1'b0;
        w_seen <= 1'b0;
      end
      if (s_axil_bvalid && s_axil_bready) writes_out <= writes_out + 1;
      if (s_axil_arvalid && s_axil_arready) reads_in <= reads_in + 1;
      if (s_axil_rvalid && s_axil_rready) reads_out <= reads_out + 1;
    end
  end

  // Check nothing is accepted in reset
  a_no_accept_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  // Check responses hold until taken
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // Check one response per access
  // An access is open from its acceptance to its response. The slave can hold one more access
  // while the last one runs or waits for its response, and it holds one while its readies are low.
  logic write_held;
  logic read_held;

  assign write_held = !s_axil_awready && !s_axil_wready;
  assign read_held  = !s_axil_arready;

  a_write_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      writes_in >= writes_out + 32'(write_held) && writes_in <= writes_out + 32'(write_held) + 1);

  a_read_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      reads_in >= reads_out + 32'(read_held) && reads_in <= reads_out + 32'(read_held) + 1);

  a_resp_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axil_bvalid |-> s_axil_bresp inside {2'b00, 2'b10}) and
      (s_axil_rvalid |-> s_axil_rresp inside {2'b00, 2'b10}));

  // Check the datapath is in reset from the first cycle of the hardware reset
  a_dp_reset :
  assert property (@(posedge clk) !rst_n |-> !dp_rst_n ##1 !dp_rst_n);

  a_w_one_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) w_one_valid |=> !w_one_valid);

  // Check no tap read reaches rk_mimo or the tracker capture in the datapath reset
  a_tap_outside_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_read && (tap_space == 2'd0 || tap_space == 2'd3) |-> dp_rst_n);

  // Check an estimate is a single pulse formed by a running datapath
  // The estimate formed in the last cycle before a datapath reset still shows in its first cycle,
  // where rk_demap is already in reset and drops it.
  a_estimate_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      mon_scale_valid |-> $past(dp_rst_n) ##1 !mon_scale_valid);

endmodule

bind rk_ctl rk_ctl_chk u_rk_ctl_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_awready (s_axil_awready),
    .s_axil_wvalid  (s_axil_wvalid),
    .s_axil_wready  (s_axil_wready),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_arvalid (s_axil_arvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .dp_rst_n       (dp_rst_n),
    .w_one_valid    (w_one_valid),
    .tap_read       (tap_read),
    .tap_space      (tap_space),
    .mon_scale_valid(mon_scale_valid)
);

// AXI4-Lite slave accounting and order
module rk_ctl_axil_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       s_axil_awvalid,
    input logic       s_axil_awready,
    input logic       s_axil_wvalid,
    input logic       s_axil_wready,
    input logic       s_axil_bvalid,
    input logic       s_axil_bready,
    input logic [1:0] s_axil_bresp,
    input logic       s_axil_arvalid,
    input logic       s_axil_arready,
    input logic       s_axil_rvalid,
    input logic       s_axil_rready,
    input logic       aw_full,
    input logic       w_full,
    input logic       ar_full,
    input logic [1:0] read_pipe,
    input logic       write_fire,
    input logic [1:0] write_resp,
    input logic       read_fire
);

  logic [2:0] aw_count;
  logic [2:0] w_count;
  logic [2:0] b_count;
  logic [2:0] ar_count;
  logic [2:0] r_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= '0;
      w_count  <= '0;
      b_count  <= '0;
      ar_count <= '0;
      r_count  <= '0;
    end else begin
      aw_count <= aw_count + 3'(s_axil_awvalid && s_axil_awready);
      w_count  <= w_count + 3'(s_axil_wvalid && s_axil_wready);
      b_count  <= b_count + 3'(s_axil_bvalid && s_axil_bready);
      ar_count <= ar_count + 3'(s_axil_arvalid && s_axil_arready);
      r_count  <= r_count + 3'(s_axil_rvalid && s_axil_rready);
    end
  end

  // Ready in the first cycle after reset
  a_ready_after_reset :
  assert property (@(posedge clk) !$past(rst_n) && rst_n |-> s_axil_awready && s_axil_wready && s_axil_arready);

  // Every accepted access is held, answered now or answered once
  a_write_address_held :
  assert property (@(posedge clk) disable iff (!rst_n) aw_count - b_count == 3'(aw_full) + 3'(s_axil_bvalid));

  a_write_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) w_count - b_count == 3'(w_full) + 3'(s_axil_bvalid));

  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_count - r_count == 3'(ar_full) + 3'((|read_pipe) || s_axil_rvalid));

  // A write goes first, acts in the cycle before its bvalid, and a read is answered three cycles later
  a_write_first :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_fire && read_fire));

  a_write_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> (s_axil_bvalid && !$past(s_axil_bvalid)) == $past(write_fire));

  a_write_response_code :
  assert property (@(posedge clk) disable iff (!rst_n) write_fire |=> s_axil_bresp == $past(write_resp));

  a_read_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n, 3) && $past(rst_n, 2) && $past(rst_n) |->
      (s_axil_rvalid && !$past(s_axil_rvalid)) == $past(read_fire, 3));

endmodule

bind rk_ctl_axil rk_ctl_axil_chk u_rk_ctl_axil_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .aw_full       (aw_full_reg),
    .w_full        (w_full_reg),
    .ar_full       (ar_full_reg),
    .read_pipe     (read_pipe_reg),
    .write_fire    (write_fire),
    .write_resp    (write_resp),
    .read_fire     (read_fire)
);
