// Register-file macro models

// These stand for the ASAP7 fakeregfile macros, which come without a
// simulation model, in netlist runs. A read of the word written on the same
// edge returns the old word, as rk_ram requires.

module fakeregfile_32x46 (
    input  wire          rclk,
    input  wire          wclk,
    input  wire          wen_in,
    input  wire          ren_in,
    input  wire [4:0]  waddr_in,
    input  wire [4:0]  raddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in,
    output reg  [45:0] rdata_out
);

  reg [45:0] mem[0:31];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule

module fakeregfile_64x64 (
    input  wire          rclk,
    input  wire          wclk,
    input  wire          wen_in,
    input  wire          ren_in,
    input  wire [5:0]  waddr_in,
    input  wire [5:0]  raddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    output reg  [63:0] rdata_out
);

  reg [63:0] mem[0:63];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule

module fakeregfile_128x64 (
    input  wire          rclk,
    input  wire          wclk,
    input  wire          wen_in,
    input  wire          ren_in,
    input  wire [6:0]  waddr_in,
    input  wire [6:0]  raddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    output reg  [63:0] rdata_out
);

  reg [63:0] mem[0:127];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
