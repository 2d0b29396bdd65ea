// rk_sync_line assertions

module rk_sync_line_chk #(
    parameter ENTRY_W = 3840,
    parameter ADDR_W  = 5
) (
    input logic               clk,
    input logic               rst_n,
    input logic               measure_valid,
    input logic               read_busy_reg,
    input logic               replay_valid,
    input logic               replay_stale,
    input logic               in_valid,
    input logic [        7:0] in_tag,
    input logic [        1:0] in_beat,
    input logic [ADDR_W-1:0] write_address,
    input logic [ADDR_W-1:0] read_address,
    input logic [ENTRY_W-1:0] live_entries,
    input logic [        7:0] replay_tag,
    input logic [        1:0] replay_beat,
    input logic [ENTRY_W-1:0] replay_entries
);

  // Every replayed beat is the one that was written for its tag
  replay_in_line :
  assert property (@(posedge clk) disable iff (!rst_n) replay_valid |-> !replay_stale)
  else $error("rk_sync_line: replayed beat already overwritten");

  // A request never meets a replay in progress
  one_replay :
  assert property (@(posedge clk) disable iff (!rst_n) measure_valid |-> !read_busy_reg)
  else $error("rk_sync_line: measurement requested during a replay");

  // Keep a copy of the line and follow each read to its replay, reading first
  localparam int WORDS = 1 << ADDR_W;
  localparam logic [1:0] BEAT_MASK = (ADDR_W == 7) ? 2'b11 : 2'b00;

  logic               written [WORDS];
  logic [        9:0] label   [WORDS];
  logic [ENTRY_W-1:0] entries [WORDS];
  logic               read_first;
  logic               read_second;
  logic [        9:0] label_first;
  logic [        9:0] label_second;
  logic [ENTRY_W-1:0] entries_first;
  logic [ENTRY_W-1:0] entries_second;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int word = 0; word < WORDS; word++) written[word] <= 1'b0;
      read_first  <= 1'b0;
      read_second <= 1'b0;
    end else begin
      if (in_valid) begin
        written[write_address] <= 1'b1;
        label[write_address]   <= {in_tag, in_beat & BEAT_MASK};
        entries[write_address] <= live_entries;
      end
      read_first    <= read_busy_reg && written[read_address];
      label_first   <= label[read_address];
      entries_first <= entries[read_address];
      read_second   <= read_first;
      label_second  <= label_first;
      entries_second <= entries_first;
    end
  end

  // A replay returns the beat written for its tag and beat, or a miss
  replay_of_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_valid && read_second && !replay_stale |->
      label_second == {replay_tag, replay_beat & BEAT_MASK} && replay_entries == entries_second)
  else $error("rk_sync_line: replay of tag %0d is not the beat written for it", replay_tag);

endmodule

bind rk_sync_line rk_sync_line_chk #(
    .ENTRY_W(SY * 32),
    .ADDR_W (ADDR_W)
) u_rk_sync_line_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .measure_valid (measure_valid),
    .read_busy_reg (read_busy_reg),
    .replay_valid  (replay_valid),
    .replay_stale  (replay_stale),
    .in_valid      (in_valid),
    .in_tag        (in_tag),
    .in_beat       (in_beat),
    .write_address (write_address),
    .read_address  (read_address),
    .live_entries  (live_entries),
    .replay_tag    (replay_tag),
    .replay_beat   (replay_beat),
    .replay_entries(replay_entries)
);
