// Simple dual-port RAM

module rk_ram #(
    parameter WIDTH  = 8,
    parameter ADDR_W = 4,
    parameter DEPTH  = 1 << ADDR_W
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data
);

  // Flip-flop array; a memory macro with the same ports can replace it
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  // Read one cycle after the address. A read of the address written in the
  // same cycle returns the old word, so a macro must be read-first.
  always @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem[rd_addr];
    end
  end

endmodule
