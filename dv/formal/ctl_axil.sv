// rk_ctl_axil proof harness

module ctl_axil (
    input wire        clk,
    input wire        rst_n,
    input wire        s_axil_awvalid,
    input wire [11:0] s_axil_awaddr,
    input wire [ 2:0] s_axil_awprot,
    input wire        s_axil_wvalid,
    input wire [31:0] s_axil_wdata,
    input wire [ 3:0] s_axil_wstrb,
    input wire        s_axil_bready,
    input wire        s_axil_arvalid,
    input wire [11:0] s_axil_araddr,
    input wire [ 2:0] s_axil_arprot,
    input wire        s_axil_rready,
    input wire        write_wait,
    input wire [ 1:0] write_resp,
    input wire [ 1:0] read_kind,
    input wire [31:0] read_value,
    input wire [ 1:0] read_resp,
    input wire [13:0] cd_rd_re,
    input wire [13:0] cd_rd_im,
    input wire [13:0] tap_rd_re,
    input wire [13:0] tap_rd_im,
    input wire [13:0] trk_rd_re,
    input wire [13:0] trk_rd_im
);

  wire        s_axil_awready;
  wire        s_axil_wready;
  wire        s_axil_bvalid;
  wire [ 1:0] s_axil_bresp;
  wire        s_axil_arready;
  wire        s_axil_rvalid;
  wire [31:0] s_axil_rdata;
  wire [ 1:0] s_axil_rresp;
  wire        write_fire;
  wire [11:0] write_addr;
  wire [31:0] write_data;
  wire [ 3:0] write_strobe;
  wire        read_fire;
  wire [11:0] read_addr;

  rk_ctl_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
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
      .write_wait    (write_wait),
      .write_resp    (write_resp),
      .write_fire    (write_fire),
      .write_addr    (write_addr),
      .write_data    (write_data),
      .write_strobe  (write_strobe),
      .read_fire     (read_fire),
      .read_addr     (read_addr),
      .read_kind     (read_kind),
      .read_value    (read_value),
      .read_resp     (read_resp),
      .cd_rd_re      (cd_rd_re),
      .cd_rd_im      (cd_rd_im),
      .tap_rd_re     (tap_rd_re),
      .tap_rd_im     (tap_rd_im),
      .trk_rd_re     (trk_rd_re),
      .trk_rd_im     (trk_rd_im)
  );

  // Start in reset
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
  end

  // Count handshakes, modulo 8
  reg [2:0] aw_count_reg;
  reg [2:0] w_count_reg;
  reg [2:0] b_count_reg;
  reg [2:0] ar_count_reg;
  reg [2:0] r_count_reg;
  reg       reset_seen_reg;
  reg       bvalid_past_reg;
  reg       bready_past_reg;
  reg [1:0] bresp_past_reg;
  reg       rvalid_past_reg;
  reg       rready_past_reg;
  reg [31:0] rdata_past_reg;
  reg [1:0] rresp_past_reg;
  reg       write_fire_past_reg;
  reg [1:0] write_resp_past_reg;
  reg [2:0] read_fire_past_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_count_reg <= 3'd0;
      w_count_reg  <= 3'd0;
      b_count_reg  <= 3'd0;
      ar_count_reg <= 3'd0;
      r_count_reg  <= 3'd0;
    end else begin
      aw_count_reg <= aw_count_reg + {2'd0, s_axil_awvalid & s_axil_awready};
      w_count_reg  <= w_count_reg + {2'd0, s_axil_wvalid & s_axil_wready};
      b_count_reg  <= b_count_reg + {2'd0, s_axil_bvalid & s_axil_bready};
      ar_count_reg <= ar_count_reg + {2'd0, s_axil_arvalid & s_axil_arready};
      r_count_reg  <= r_count_reg + {2'd0, s_axil_rvalid & s_axil_rready};
    end
  end

  // Keep the previous cycle
  always @(posedge clk) begin
    reset_seen_reg      <= !rst_n;
    bvalid_past_reg     <= rst_n & s_axil_bvalid;
    bready_past_reg     <= s_axil_bready;
    bresp_past_reg      <= s_axil_bresp;
    rvalid_past_reg     <= rst_n & s_axil_rvalid;
    rready_past_reg     <= s_axil_rready;
    rdata_past_reg      <= s_axil_rdata;
    rresp_past_reg      <= s_axil_rresp;
    write_fire_past_reg <= rst_n & write_fire;
    write_resp_past_reg <= write_resp;
    read_fire_past_reg  <= rst_n ? {read_fire_past_reg[1:0], read_fire} : 3'd0;
  end

  wire after_reset = started_reg && reset_seen_reg && rst_n;
  wire running = started_reg && !reset_seen_reg && rst_n;
  wire [2:0] aw_open = aw_count_reg - b_count_reg;
  wire [2:0] w_open = w_count_reg - b_count_reg;
  wire [2:0] ar_open = ar_count_reg - r_count_reg;
  wire read_busy = (|u_axil.read_pipe_reg) || s_axil_rvalid;

  // Ready outputs in and after reset
  always @(*) begin
    if (!rst_n) begin
      assert (!s_axil_awready && !s_axil_wready && !s_axil_arready);
    end
    if (after_reset) begin
      assert (s_axil_awready && s_axil_wready && s_axil_arready);
    end
  end

  // Every accepted access is held, answered now or answered once
  always @(*) begin
    if (started_reg && rst_n) begin
      assert (aw_open == {2'd0, u_axil.aw_full_reg} + {2'd0, s_axil_bvalid});
      assert (w_open == {2'd0, u_axil.w_full_reg} + {2'd0, s_axil_bvalid});
      assert (ar_open == {2'd0, u_axil.ar_full_reg} + {2'd0, read_busy});
      assert (!s_axil_awready || !u_axil.aw_full_reg);
      assert (!s_axil_wready || !u_axil.w_full_reg);
      assert (!s_axil_arready || !u_axil.ar_full_reg);
    end
  end

  // Responses hold until taken
  always @(*) begin
    if (running && bvalid_past_reg && !bready_past_reg) begin
      assert (s_axil_bvalid && s_axil_bresp == bresp_past_reg);
    end
    if (running && rvalid_past_reg && !rready_past_reg) begin
      assert (s_axil_rvalid && s_axil_rdata == rdata_past_reg && s_axil_rresp == rresp_past_reg);
    end
  end

  // A write acts in the cycle before its bvalid, a write goes before a read,
  // and a read is answered three cycles after it reaches the register map
  always @(*) begin
    if (started_reg && rst_n) begin
      assert (!(write_fire && read_fire));
    end
    if (running) begin
      assert ((s_axil_bvalid && !bvalid_past_reg) == write_fire_past_reg);
      assert (!write_fire_past_reg || s_axil_bresp == write_resp_past_reg);
      assert ((s_axil_rvalid && !rvalid_past_reg) == read_fire_past_reg[2]);
    end
  end

endmodule
