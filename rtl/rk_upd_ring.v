// H estimation ring of CD spectra

`include "rk_defs.vh"

module rk_upd_ring #(
    parameter BLOCK_BEATS = 4
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          cd_valid,
    input  wire [                   1:0] cd_beat,
    input  wire [                   7:0] cd_tag,
    input  wire [256/BLOCK_BEATS*14-1:0] cd_x_re,
    input  wire [256/BLOCK_BEATS*14-1:0] cd_x_im,
    input  wire [256/BLOCK_BEATS*14-1:0] cd_y_re,
    input  wire [256/BLOCK_BEATS*14-1:0] cd_y_im,
    input  wire                          abort,
    input  wire                          rd_start,
    input  wire [                   7:0] rd_tag,
    output wire                          rd_busy,
    output wire                          m_valid,
    output wire [                   1:0] m_block,
    output wire                          m_pol,
    output wire [                   1:0] m_beat,
    output wire                          m_hit,
    output wire [256/BLOCK_BEATS*14-1:0] m_re,
    output wire [256/BLOCK_BEATS*14-1:0] m_im
);

  localparam TAG_W = `RK_TAG_W;
  localparam BF = 256 / BLOCK_BEATS;
  localparam LANE_W = BF * 14;
  localparam SLOT_W = (BLOCK_BEATS == 1) ? 7 : 6;
  localparam SLOTS = 1 << SLOT_W;
  localparam BEAT_BITS = (BLOCK_BEATS == 1) ? 0 : 2;
  localparam ADDR_W = SLOT_W + BEAT_BITS;
  localparam LAST_BEAT_INT = BLOCK_BEATS - 1;
  localparam [1:0] LAST_BEAT = LAST_BEAT_INT[1:0];
  localparam [1:0] LAST_BLOCK = 2'd2;

  // Slot tags
  reg  [   TAG_W-1:0] slot_tag_reg   [0:SLOTS-1];
  reg  [   SLOTS-1:0] slot_full_reg;
  wire [  SLOT_W-1:0] wr_slot;
  wire [  ADDR_W-1:0] wr_addr;

  // Read sequence
  reg                 run_reg;
  reg  [         1:0] block_reg;
  reg                 pol_reg;
  reg  [         1:0] beat_reg;
  wire [4*LANE_W-1:0] rd_data;
  reg                 read_valid_reg;
  reg  [         1:0] read_block_reg;
  reg                 read_pol_reg;
  reg  [         1:0] read_beat_reg;
  reg                 read_hit_reg;
  wire [  LANE_W-1:0] read_re;
  wire [  LANE_W-1:0] read_im;
  reg  [   TAG_W-1:0] base_reg;
  wire [   TAG_W-1:0] want_tag;
  wire [  SLOT_W-1:0] rd_slot;
  wire [  ADDR_W-1:0] rd_addr;
  wire                last_read;

  assign wr_slot   = cd_tag[SLOT_W-1:0];
  assign want_tag  = base_reg + {6'd0, block_reg};
  assign rd_slot   = want_tag[SLOT_W-1:0];
  assign last_read = (block_reg == LAST_BLOCK) && pol_reg && (beat_reg == LAST_BEAT);
  assign rd_busy   = run_reg;

  generate
    if (BLOCK_BEATS == 1) begin : g_one_beat
      assign wr_addr = wr_slot;
      assign rd_addr = rd_slot;
    end else begin : g_beats
      assign wr_addr = {wr_slot, cd_beat};
      assign rd_addr = {rd_slot, beat_reg};
    end
  endgenerate

  // Mark the slot being written, and full after its last beat
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_full_reg <= {SLOTS{1'b0}};
    end else if (cd_valid) begin
      slot_full_reg[wr_slot] <= (cd_beat == LAST_BEAT);
    end
  end

  always @(posedge clk) begin
    if (cd_valid && cd_beat == 2'd0) begin
      slot_tag_reg[wr_slot] <= cd_tag;
    end
  end

  // Step through three blocks, X then Y, beat by beat
  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg   <= 1'b0;
      block_reg <= 2'd0;
      pol_reg   <= 1'b0;
      beat_reg  <= 2'd0;
    end else if (abort) begin
      run_reg <= 1'b0;
    end else if (rd_start && !run_reg) begin
      run_reg   <= 1'b1;
      block_reg <= 2'd0;
      pol_reg   <= 1'b0;
      beat_reg  <= 2'd0;
    end else if (run_reg) begin
      if (last_read) begin
        run_reg <= 1'b0;
      end
      if (beat_reg == LAST_BEAT) begin
        beat_reg <= 2'd0;
        pol_reg  <= !pol_reg;
        if (pol_reg) begin
          block_reg <= block_reg + 2'd1;
        end
      end else begin
        beat_reg <= beat_reg + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_start && !run_reg) begin
      base_reg <= rd_tag;
    end
  end

  // Read control, aligned with the RAM read
  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
      read_block_reg <= 2'd0;
      read_pol_reg   <= 1'b0;
      read_beat_reg  <= 2'd0;
      read_hit_reg   <= 1'b0;
    end else begin
      read_valid_reg <= run_reg;
      read_block_reg <= block_reg;
      read_pol_reg   <= pol_reg;
      read_beat_reg  <= beat_reg;
      read_hit_reg   <= slot_full_reg[rd_slot] && (slot_tag_reg[rd_slot] == want_tag);
    end
  end

  // Spectra of both polarizations in one word
  rk_ram #(
      .WIDTH (4 * LANE_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (cd_valid),
      .wr_addr(wr_addr),
      .wr_data({cd_y_im, cd_y_re, cd_x_im, cd_x_re}),
      .rd_en  (run_reg),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  assign read_re = read_pol_reg ? rd_data[2*LANE_W+:LANE_W] : rd_data[0+:LANE_W];
  assign read_im = read_pol_reg ? rd_data[3*LANE_W+:LANE_W] : rd_data[LANE_W+:LANE_W];

  // Put the bins in natural order for the transform input
  rk_upd_turn #(
      .BLOCK_BEATS(BLOCK_BEATS),
      .TAG_W      (4)
  ) u_turn (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(read_valid_reg),
      .s_beat (read_beat_reg),
      .s_tag  ({read_hit_reg, read_pol_reg, read_block_reg}),
      .s_re   (read_re),
      .s_im   (read_im),
      .m_valid(m_valid),
      .m_beat (m_beat),
      .m_tag  ({m_hit, m_pol, m_block}),
      .m_re   (m_re),
      .m_im   (m_im)
  );

endmodule
