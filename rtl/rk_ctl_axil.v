// Control AXI4-Lite slave

`include "rk_defs.vh"

module rk_ctl_axil (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite slave
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [11:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [11:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    // Write towards the register map
    input  wire        write_wait,
    input  wire [ 1:0] write_resp,
    output wire        write_fire,
    output wire [11:0] write_addr,
    output wire [31:0] write_data,
    output wire [ 3:0] write_strobe,

    // Read from the register map
    output wire                  read_fire,
    output wire [          11:0] read_addr,
    input  wire [           1:0] read_kind,
    input  wire [          31:0] read_value,
    input  wire [           1:0] read_resp,
    input  wire [`RK_COEF_W-1:0] cd_rd_re,
    input  wire [`RK_COEF_W-1:0] cd_rd_im,
    input  wire [`RK_COEF_W-1:0] tap_rd_re,
    input  wire [`RK_COEF_W-1:0] tap_rd_im,
    input  wire [`RK_COEF_W-1:0] trk_rd_re,
    input  wire [`RK_COEF_W-1:0] trk_rd_im
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] READ_CD = 2'd1;
  localparam [1:0] READ_W = 2'd2;
  localparam [1:0] READ_TRK = 2'd3;

  // Write channels
  reg aw_full_reg;
  reg [11:0] aw_addr_reg;
  reg w_full_reg;
  reg [31:0] w_data_reg;
  reg [3:0] w_strb_reg;
  reg bvalid_reg;
  reg [1:0] bresp_reg;

  wire write_due;

  // Read channel
  reg ar_full_reg;
  reg [11:0] ar_addr_reg;
  reg [1:0] read_pipe_reg;
  reg [1:0] read_kind_reg;
  reg [31:0] read_value_reg;
  reg [1:0] read_resp_reg;
  reg rvalid_reg;
  reg [31:0] rdata_reg;
  reg [1:0] rresp_reg;

  // Protection bits carry no meaning here
  wire unused_prot = ^{s_axil_awprot, s_axil_arprot};

  // Drive the handshakes
  assign s_axil_awready = rst_n & ~aw_full_reg;
  assign s_axil_wready = rst_n & ~w_full_reg;
  assign s_axil_arready = rst_n & ~ar_full_reg;
  assign s_axil_bvalid = bvalid_reg;
  assign s_axil_bresp = bresp_reg;
  assign s_axil_rvalid = rvalid_reg;
  assign s_axil_rdata = rdata_reg;
  assign s_axil_rresp = rresp_reg;

  assign write_addr = aw_addr_reg;
  assign write_data = w_data_reg;
  assign write_strobe = w_strb_reg;
  assign read_addr = ar_addr_reg;

  // Schedule writes
  assign write_due = aw_full_reg & w_full_reg & ~bvalid_reg;
  assign write_fire = write_due & ~write_wait;

  // Schedule reads behind writes
  assign read_fire = ar_full_reg & ~(|read_pipe_reg) & ~rvalid_reg & ~write_fire;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_full_reg <= 1'b0;
      w_full_reg  <= 1'b0;
      ar_full_reg <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_full_reg <= 1'b1;
      end else if (write_fire) begin
        aw_full_reg <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_full_reg <= 1'b1;
      end else if (write_fire) begin
        w_full_reg <= 1'b0;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        ar_full_reg <= 1'b1;
      end else if (read_fire) begin
        ar_full_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_addr_reg <= s_axil_awaddr;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
    if (s_axil_arvalid && s_axil_arready) begin
      ar_addr_reg <= s_axil_araddr;
    end
  end

  // Return the write response
  always @(posedge clk) begin
    if (!rst_n) begin
      bvalid_reg <= 1'b0;
      bresp_reg  <= RESP_OKAY;
    end else if (write_fire) begin
      bvalid_reg <= 1'b1;
      bresp_reg  <= write_resp;
    end else if (s_axil_bready) begin
      bvalid_reg <= 1'b0;
    end
  end

  // Pipeline the read for the CD mux and tap latency
  always @(posedge clk) begin
    if (!rst_n) begin
      read_pipe_reg <= 2'b00;
      rvalid_reg    <= 1'b0;
      rresp_reg     <= RESP_OKAY;
    end else begin
      read_pipe_reg <= {read_pipe_reg[0], read_fire};
      if (read_pipe_reg[1]) begin
        rvalid_reg <= 1'b1;
        rresp_reg  <= read_resp_reg;
      end else if (s_axil_rready) begin
        rvalid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (read_fire) begin
      read_kind_reg  <= read_kind;
      read_value_reg <= read_value;
      read_resp_reg  <= read_resp;
    end
    if (read_pipe_reg[1]) begin
      case (read_kind_reg)
        READ_CD:  rdata_reg <= {2'b00, cd_rd_im, 2'b00, cd_rd_re};
        READ_W:   rdata_reg <= {2'b00, tap_rd_im, 2'b00, tap_rd_re};
        READ_TRK: rdata_reg <= {2'b00, trk_rd_im, 2'b00, trk_rd_re};
        default:  rdata_reg <= read_value_reg;
      endcase
    end
  end

endmodule
