// Delay line of the reduced symbols

`include "rk_defs.vh"

module rk_sync_line #(
    parameter SY = 120,
    parameter BLOCK_BEATS = 1
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    in_valid,
    input  wire [   `RK_TAG_W-1:0] in_tag,
    input  wire [             1:0] in_beat,
    input  wire [SY*`RK_SYM_W-1:0] in_x_re,
    input  wire [SY*`RK_SYM_W-1:0] in_x_im,
    input  wire [SY*`RK_SYM_W-1:0] in_y_re,
    input  wire [SY*`RK_SYM_W-1:0] in_y_im,
    input  wire                    measure_valid,
    input  wire [   `RK_TAG_W-1:0] measure_tag,
    input  wire [             6:0] measure_index,
    input  wire                    measure_cross,
    input  wire [   `RK_TAG_W-1:0] measure_ref,
    output reg                     replay_valid,
    output reg  [   `RK_TAG_W-1:0] replay_tag,
    output reg  [             1:0] replay_beat,
    output wire [       SY*32-1:0] replay_entries,
    output wire [       SY*32-1:0] live_entries,
    output reg  [   `RK_TAG_W-1:0] watch_tag,
    output reg  [             6:0] watch_index,
    output reg                     watch_cross,
    output reg  [   `RK_TAG_W-1:0] watch_ref
);

  localparam SYM_W = `RK_SYM_W;
  localparam TAG_W = `RK_TAG_W;
  localparam R_W = 8;
  localparam ENTRY_W = 4 * R_W;
  localparam SLOT_W = 5;
  localparam BEAT_BITS = (BLOCK_BEATS == 4) ? 2 : 0;
  localparam ADDR_W = SLOT_W + BEAT_BITS;
  localparam WORD_W = SY * ENTRY_W + TAG_W;
  localparam [3:0] LAST_READ = (BLOCK_BEATS == 4) ? 4'd11 : 4'd2;
  localparam [1:0] LAST_BEAT = (BLOCK_BEATS == 4) ? 2'd3 : 2'd0;

  genvar n;

  // Reduce the symbols to eight bits
  wire [SY*ENTRY_W-1:0] beat_entries;

  generate
    for (n = 0; n < SY; n = n + 1) begin : g_reduce
      rk_rsat #(
          .IN_W (SYM_W),
          .OUT_W(R_W),
          .SHIFT(4)
      ) u_x_re (
          .in_value (in_x_re[n*SYM_W+:SYM_W]),
          .out_value(beat_entries[n*ENTRY_W+3*R_W+:R_W]),
          .overflow ()
      );

      rk_rsat #(
          .IN_W (SYM_W),
          .OUT_W(R_W),
          .SHIFT(4)
      ) u_x_im (
          .in_value (in_x_im[n*SYM_W+:SYM_W]),
          .out_value(beat_entries[n*ENTRY_W+2*R_W+:R_W]),
          .overflow ()
      );

      rk_rsat #(
          .IN_W (SYM_W),
          .OUT_W(R_W),
          .SHIFT(4)
      ) u_y_re (
          .in_value (in_y_re[n*SYM_W+:SYM_W]),
          .out_value(beat_entries[n*ENTRY_W+R_W+:R_W]),
          .overflow ()
      );

      rk_rsat #(
          .IN_W (SYM_W),
          .OUT_W(R_W),
          .SHIFT(4)
      ) u_y_im (
          .in_value (in_y_im[n*SYM_W+:SYM_W]),
          .out_value(beat_entries[n*ENTRY_W+:R_W]),
          .overflow ()
      );
    end
  endgenerate

  // Read the three blocks that end with the measured block, oldest beat first
  reg               read_busy_reg;
  reg  [       3:0] read_count_reg;
  reg  [ TAG_W-1:0] read_tag_reg;
  reg  [       1:0] read_beat_reg;
  reg               read_valid_reg;
  reg  [ TAG_W-1:0] read_label_tag_reg;
  reg  [       1:0] read_label_beat_reg;
  wire [WORD_W-1:0] read_word;

  // Address a beat by the low five tag bits and the beat
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOT_W+1:0] write_full = {in_tag[SLOT_W-1:0], in_beat};
  wire [SLOT_W+1:0] read_full = {read_tag_reg[SLOT_W-1:0], read_beat_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ADDR_W-1:0] write_address;
  wire [ADDR_W-1:0] read_address;

  generate
    if (BLOCK_BEATS == 4) begin : g_beat_address
      assign write_address = write_full;
      assign read_address  = read_full;
    end else begin : g_block_address
      assign write_address = write_full[SLOT_W+1:2];
      assign read_address  = read_full[SLOT_W+1:2];
    end
  endgenerate

  rk_ram #(
      .WIDTH (WORD_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (in_valid),
      .wr_addr(write_address),
      .wr_data({in_tag, beat_entries}),
      .rd_en  (read_busy_reg),
      .rd_addr(read_address),
      .rd_data(read_word)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      read_busy_reg  <= 1'b0;
      read_count_reg <= 4'd0;
      read_tag_reg   <= {TAG_W{1'b0}};
      read_beat_reg  <= 2'd0;
      read_valid_reg <= 1'b0;
      replay_valid   <= 1'b0;
    end else begin
      read_valid_reg <= read_busy_reg;
      replay_valid   <= read_valid_reg;
      if (measure_valid) begin
        read_busy_reg  <= 1'b1;
        read_count_reg <= 4'd0;
        read_tag_reg   <= measure_tag - 8'd2;
        read_beat_reg  <= 2'd0;
      end else if (read_busy_reg) begin
        read_count_reg <= read_count_reg + 4'd1;
        if (read_count_reg == LAST_READ) begin
          read_busy_reg <= 1'b0;
        end
        if (read_beat_reg == LAST_BEAT) begin
          read_beat_reg <= 2'd0;
          read_tag_reg  <= read_tag_reg + 8'd1;
        end else begin
          read_beat_reg <= read_beat_reg + 2'd1;
        end
      end
    end
  end

  // Label the words as they leave the RAM
  reg [SY*ENTRY_W-1:0] replay_entries_reg;
  reg [     TAG_W-1:0] replay_stored_reg;

  always @(posedge clk) begin
    read_label_tag_reg  <= read_tag_reg;
    read_label_beat_reg <= read_beat_reg;
    replay_tag          <= read_label_tag_reg;
    replay_beat         <= read_label_beat_reg;
    replay_entries_reg  <= read_word[SY*ENTRY_W-1:0];
    replay_stored_reg   <= read_word[WORD_W-1-:TAG_W];
  end

  assign replay_entries = replay_entries_reg;
  assign live_entries   = beat_entries;
  // Flag a replayed beat that was overwritten, for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire replay_stale = replay_valid & (replay_stored_reg != replay_tag);
  /* verilator lint_on UNUSEDSIGNAL */

  // Hold the request for the correlation and the report
  always @(posedge clk) begin
    if (!rst_n) begin
      watch_tag   <= {TAG_W{1'b0}};
      watch_index <= 7'd0;
      watch_cross <= 1'b0;
      watch_ref   <= {TAG_W{1'b0}};
    end else if (measure_valid) begin
      watch_tag   <= measure_tag;
      watch_index <= measure_index;
      watch_cross <= measure_cross;
      watch_ref   <= measure_ref;
    end
  end

endmodule
