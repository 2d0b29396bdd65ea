// rk_upd_ring proof harness

module upd_ring #(
    parameter BLOCK_BEATS = 4
) (
    input wire       clk,
    input wire       rst_n,
    input wire       cd_valid,
    input wire [1:0] cd_beat,
    input wire [7:0] cd_tag,
    input wire       abort,
    input wire       rd_start,
    input wire [7:0] rd_tag
);

  localparam LANE_W = 256 / BLOCK_BEATS * 14;
  localparam ADDR_W = (BLOCK_BEATS == 1) ? 7 : 8;

  rk_upd_ring #(
      .BLOCK_BEATS(BLOCK_BEATS)
  ) u_ring (
      .clk     (clk),
      .rst_n   (rst_n),
      .cd_valid(cd_valid),
      .cd_beat (cd_beat),
      .cd_tag  (cd_tag),
      .cd_x_re ({LANE_W{1'b0}}),
      .cd_x_im ({LANE_W{1'b0}}),
      .cd_y_re ({LANE_W{1'b0}}),
      .cd_y_im ({LANE_W{1'b0}}),
      .abort   (abort),
      .rd_start(rd_start),
      .rd_tag  (rd_tag),
      .rd_busy (),
      .m_valid (),
      .m_block (),
      .m_pol   (),
      .m_beat  (),
      .m_hit   (),
      .m_re    (),
      .m_im    ()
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

  // Blocks arrive whole, as rk_cdc_chk asserts on the rk_cdc output
  localparam [1:0] LAST_BEAT = BLOCK_BEATS - 1;

  reg       in_block_reg;
  reg [1:0] next_beat_reg;
  reg [7:0] block_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_block_reg  <= 1'b0;
      next_beat_reg <= 2'd0;
    end else if (cd_valid) begin
      in_block_reg  <= cd_beat != LAST_BEAT;
      next_beat_reg <= cd_beat + 2'd1;
      block_tag_reg <= cd_tag;
    end
  end

  always @(*) begin
    if (started_reg && rst_n && in_block_reg) begin
      assume (cd_valid && cd_beat == next_beat_reg && cd_tag == block_tag_reg);
    end
    if (started_reg && rst_n && !in_block_reg && cd_valid) begin
      assume (cd_beat == 2'd0);
    end
  end

  // Record the tag of the last write to one address, chosen freely at the start
  reg [ADDR_W-1:0] watched;

  always @(posedge clk) begin
    watched <= watched;
  end

  reg       written_reg;
  reg [7:0] written_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg <= 1'b0;
    end else if (cd_valid && u_ring.wr_addr == watched) begin
      written_reg     <= 1'b1;
      written_tag_reg <= cd_tag;
    end
  end

  // A hit reads the word written for the wanted tag, reading first
  reg read_reg;
  reg right_reg;

  always @(posedge clk) begin
    read_reg  <= rst_n && u_ring.run_reg && u_ring.rd_addr == watched;
    right_reg <= written_reg && written_tag_reg == u_ring.want_tag;
  end

  always @(*) begin
    if (started_reg && rst_n && read_reg && u_ring.read_valid_reg && u_ring.read_hit_reg) begin
      assert (right_reg);
    end
  end

endmodule
