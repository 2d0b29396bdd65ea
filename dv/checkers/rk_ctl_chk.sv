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
  a_write_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      writes_out <= writes_in && writes_in <= writes_out + 1);

  a_read_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      reads_out <= reads_in && reads_in <= reads_out + 1);

  a_resp_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axil_bvalid |-> s_axil_bresp inside {2'b00, 2'b10}) and
      (s_axil_rvalid |-> s_axil_rresp inside {2'b00, 2'b10}));

  // Check the datapath stays in reset with the hardware reset
  a_dp_reset :
  assert property (@(posedge clk) !rst_n |=> !dp_rst_n);

  a_w_one_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) w_one_valid |=> !w_one_valid);

  // Check no tap read reaches rk_mimo or the tracker capture in the datapath reset
  a_tap_outside_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_read && (tap_space == 2'd0 || tap_space == 2'd3) |-> dp_rst_n);

  // Check an estimate is a single pulse from a running datapath
  a_estimate_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      mon_scale_valid |-> dp_rst_n ##1 !mon_scale_valid);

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
