// rk_sync_line proof harness

`include "rk_defs.vh"

module sync_line #(
    parameter SY = 1,
    parameter BLOCK_BEATS = 4
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    in_valid,
    input wire [             7:0] in_tag,
    input wire [             1:0] in_beat,
    input wire [SY*`RK_SYM_W-1:0] in_x_re,
    input wire [SY*`RK_SYM_W-1:0] in_x_im,
    input wire [SY*`RK_SYM_W-1:0] in_y_re,
    input wire [SY*`RK_SYM_W-1:0] in_y_im,
    input wire                    measure_valid,
    input wire [             7:0] measure_tag
);

  localparam ENTRY_W = SY * 32;
  localparam ADDR_W = (BLOCK_BEATS == 4) ? 7 : 5;

  wire               replay_valid;
  wire [        7:0] replay_tag;
  wire [        1:0] replay_beat;
  wire [ENTRY_W-1:0] replay_entries;
  wire [ENTRY_W-1:0] live_entries;

  rk_sync_line #(
      .SY         (SY),
      .BLOCK_BEATS(BLOCK_BEATS)
  ) u_line (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid),
      .in_tag        (in_tag),
      .in_beat       (in_beat),
      .in_x_re       (in_x_re),
      .in_x_im       (in_x_im),
      .in_y_re       (in_y_re),
      .in_y_im       (in_y_im),
      .measure_valid (measure_valid),
      .measure_tag   (measure_tag),
      .measure_index (7'd0),
      .measure_cross (1'b0),
      .measure_ref   (8'd0),
      .replay_valid  (replay_valid),
      .replay_tag    (replay_tag),
      .replay_beat   (replay_beat),
      .replay_entries(replay_entries),
      .live_entries  (live_entries),
      .watch_tag     (),
      .watch_index   (),
      .watch_cross   (),
      .watch_ref     ()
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

  // Beats stay in range, and a request never meets a replay, as rk_sync_line_chk asserts
  always @(*) begin
    if (started_reg && rst_n) begin
      assume (!in_valid || in_beat <= BLOCK_BEATS - 1);
      assume (!measure_valid || !u_line.read_busy_reg);
    end
  end

  // Record the last write to one address, chosen freely at the start
  reg [ADDR_W-1:0] watched;

  always @(posedge clk) begin
    watched <= watched;
  end

  reg               written_reg;
  reg [        7:0] written_tag_reg;
  reg [        1:0] written_beat_reg;
  reg [ENTRY_W-1:0] written_entries_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg <= 1'b0;
    end else if (in_valid && u_line.write_address == watched) begin
      written_reg         <= 1'b1;
      written_tag_reg     <= in_tag;
      written_beat_reg    <= in_beat;
      written_entries_reg <= live_entries;
    end
  end

  // Follow a read of that address to the replay, reading first
  reg               read_reg;
  reg               expect_valid_reg;
  reg [        7:0] expect_tag_reg;
  reg [        1:0] expect_beat_reg;
  reg [ENTRY_W-1:0] expect_entries_reg;
  reg               replay_reg;
  reg               replay_valid_reg;
  reg [        7:0] replay_tag_reg;
  reg [        1:0] replay_beat_reg;
  reg [ENTRY_W-1:0] replay_entries_reg;

  always @(posedge clk) begin
    read_reg           <= rst_n && u_line.read_busy_reg && u_line.read_address == watched;
    expect_valid_reg   <= written_reg;
    expect_tag_reg     <= written_tag_reg;
    expect_beat_reg    <= written_beat_reg;
    expect_entries_reg <= written_entries_reg;
    replay_reg         <= rst_n && read_reg;
    replay_valid_reg   <= expect_valid_reg;
    replay_tag_reg     <= expect_tag_reg;
    replay_beat_reg    <= expect_beat_reg;
    replay_entries_reg <= expect_entries_reg;
  end

  // A replayed beat is the one written for its tag and beat, or flagged stale
  reg running_reg = 1'b0;

  always @(posedge clk) begin
    running_reg <= started_reg && rst_n;
  end

  always @(*) begin
    if (running_reg && rst_n && replay_valid && replay_reg && replay_valid_reg &&
        !u_line.replay_stale) begin
      assert (replay_tag == replay_tag_reg);
      assert (BLOCK_BEATS == 1 || replay_beat == replay_beat_reg);
      assert (replay_entries == replay_entries_reg);
    end
  end

endmodule
