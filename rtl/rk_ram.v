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

  // Map a store of more than 4,096 bits to macros in layout, where the flow
  // refuses a larger flip-flop array
`ifdef RK_RAM_MACRO
  localparam MACRO = WIDTH * DEPTH > 4096;
`else
  localparam MACRO = 0;
`endif

  generate
    if (MACRO) begin : g_macro
`ifdef RK_RAM_MACRO
      // Tile the store with register-file macros of one read and one write
      // port. The macros must be read-first, as the flip-flop array is.
      localparam TILE_DEPTH = (DEPTH <= 32) ? 32 : ((DEPTH <= 64) ? 64 : 128);
      localparam TILE_WIDTH = (TILE_DEPTH == 32) ? 46 : 64;
      localparam TILE_ADDR_W = (TILE_DEPTH == 32) ? 5 : ((TILE_DEPTH == 64) ? 6 : 7);
      localparam COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam BANKS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam PAD_W = COLUMNS * TILE_WIDTH - WIDTH;
      localparam EXT_W = ADDR_W + TILE_ADDR_W;

      genvar bank;
      genvar column;

      wire [         EXT_W-1:0] write_ext;
      wire [         EXT_W-1:0] read_ext;
      wire [COLUMNS*TILE_WIDTH-1:0] write_word;
      wire [BANKS*COLUMNS*TILE_WIDTH-1:0] bank_words;
      reg  [        ADDR_W-1:0] read_bank_reg;

      assign write_ext  = {{TILE_ADDR_W{1'b0}}, wr_addr};
      assign read_ext   = {{TILE_ADDR_W{1'b0}}, rd_addr};
      assign write_word = {{PAD_W{1'b0}}, wr_data};

      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        wire bank_write;
        wire bank_read;

        assign bank_write = wr_en && (write_ext[EXT_W-1:TILE_ADDR_W] == bank);
        assign bank_read  = rd_en && (read_ext[EXT_W-1:TILE_ADDR_W] == bank);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          localparam LOW = (bank * COLUMNS + column) * TILE_WIDTH;

          if (TILE_DEPTH == 32) begin : g_32
            fakeregfile_32x46 u_tile (
                .rclk     (clk),
                .wclk     (clk),
                .wen_in   (bank_write),
                .ren_in   (bank_read),
                .waddr_in (write_ext[TILE_ADDR_W-1:0]),
                .raddr_in (read_ext[TILE_ADDR_W-1:0]),
                .wdata_in (write_word[column*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rdata_out(bank_words[LOW+:TILE_WIDTH])
            );
          end else if (TILE_DEPTH == 64) begin : g_64
            fakeregfile_64x64 u_tile (
                .rclk     (clk),
                .wclk     (clk),
                .wen_in   (bank_write),
                .ren_in   (bank_read),
                .waddr_in (write_ext[TILE_ADDR_W-1:0]),
                .raddr_in (read_ext[TILE_ADDR_W-1:0]),
                .wdata_in (write_word[column*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rdata_out(bank_words[LOW+:TILE_WIDTH])
            );
          end else begin : g_128
            fakeregfile_128x64 u_tile (
                .rclk     (clk),
                .wclk     (clk),
                .wen_in   (bank_write),
                .ren_in   (bank_read),
                .waddr_in (write_ext[TILE_ADDR_W-1:0]),
                .raddr_in (read_ext[TILE_ADDR_W-1:0]),
                .wdata_in (write_word[column*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rdata_out(bank_words[LOW+:TILE_WIDTH])
            );
          end
        end
      end

      // Keep the bank of the last read, as a macro keeps its word
      always @(posedge clk) begin
        if (rd_en) begin
          read_bank_reg <= read_ext[EXT_W-1:TILE_ADDR_W];
        end
      end

      always @(*) begin
        rd_data = bank_words[read_bank_reg*COLUMNS*TILE_WIDTH+:WIDTH];
      end
`endif
    end else begin : g_array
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
    end
  endgenerate

endmodule
