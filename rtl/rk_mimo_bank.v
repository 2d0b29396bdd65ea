// Equalizer weight banks

`include "rk_defs.vh"

module rk_mimo_bank #(
    parameter BLOCK_BEATS = 4
) (
    input  wire                                               clk,
    input  wire                                               rst_n,
    input  wire                                               swap,
    output reg                                                override,
    input  wire                                               w_wr_valid,
    input  wire [                                        1:0] w_wr_entry,
    input  wire [                             `RK_BEAT_W-1:0] w_wr_beat,
    input  wire [  `RK_FWD_POINTS/BLOCK_BEATS*`RK_COEF_W-1:0] w_wr_re,
    input  wire [  `RK_FWD_POINTS/BLOCK_BEATS*`RK_COEF_W-1:0] w_wr_im,
    input  wire                                               w_one_valid,
    input  wire [                                        7:0] w_one_bin,
    input  wire [                                        1:0] w_one_entry,
    input  wire [                             `RK_COEF_W-1:0] w_one_re,
    input  wire [                             `RK_COEF_W-1:0] w_one_im,
    input  wire [                                        1:0] w_rd_entry,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                             `RK_BEAT_W-1:0] w_rd_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg  [  `RK_FWD_POINTS/BLOCK_BEATS*`RK_COEF_W-1:0] w_rd_re,
    output reg  [  `RK_FWD_POINTS/BLOCK_BEATS*`RK_COEF_W-1:0] w_rd_im,
    input  wire [                                        7:0] tap_rd_bin,
    input  wire [                                        1:0] tap_rd_entry,
    output reg  [                             `RK_COEF_W-1:0] tap_rd_re,
    output reg  [                             `RK_COEF_W-1:0] tap_rd_im,
    // The full-width build has one beat per block
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                             `RK_BEAT_W-1:0] op_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [`RK_FWD_POINTS/BLOCK_BEATS*4*`RK_COEF_W-1:0] op_re,
    output wire [`RK_FWD_POINTS/BLOCK_BEATS*4*`RK_COEF_W-1:0] op_im
);

  localparam BINS = `RK_FWD_POINTS;
  localparam BF = BINS / BLOCK_BEATS;
  localparam COEF_W = `RK_COEF_W;
  localparam WORDS = 4 * BINS;
  localparam GROUPS = 32;
  localparam GROUP_WORDS = WORDS / GROUPS;
  localparam [COEF_W-1:0] ONE = 14'd4096;

  // Word w holds entry w % 4 of bin w / 4
  reg [WORDS*COEF_W-1:0] shadow_re_reg;
  reg [WORDS*COEF_W-1:0] shadow_im_reg;
  reg [WORDS*COEF_W-1:0] active_re_reg;
  reg [WORDS*COEF_W-1:0] active_im_reg;

  // Identity override
  always @(posedge clk) begin
    if (!rst_n) begin
      override <= 1'b1;
    end else if (swap) begin
      override <= 1'b0;
    end
  end

  // Shadow writes and the swap copy
  genvar word;

  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      localparam BIN = word / 4;
      localparam ENTRY = word % 4;
      localparam ELEMENT = BIN / BLOCK_BEATS;
      localparam BEAT = BIN % BLOCK_BEATS;
      localparam [7:0] BIN_CODE = BIN[7:0];
      localparam [1:0] ENTRY_CODE = ENTRY[1:0];
      localparam [`RK_BEAT_W-1:0] BEAT_CODE = BEAT[`RK_BEAT_W-1:0];

      wire wide_hit = w_wr_valid && (w_wr_entry == ENTRY_CODE) && (w_wr_beat == BEAT_CODE);
      wire one_hit = w_one_valid && (w_one_bin == BIN_CODE) && (w_one_entry == ENTRY_CODE);

      always @(posedge clk) begin
        if (rst_n) begin
          if (one_hit) begin
            shadow_re_reg[word*COEF_W+:COEF_W] <= w_one_re;
            shadow_im_reg[word*COEF_W+:COEF_W] <= w_one_im;
          end else if (wide_hit) begin
            shadow_re_reg[word*COEF_W+:COEF_W] <= w_wr_re[ELEMENT*COEF_W+:COEF_W];
            shadow_im_reg[word*COEF_W+:COEF_W] <= w_wr_im[ELEMENT*COEF_W+:COEF_W];
          end
        end
      end

      always @(posedge clk) begin
        if (swap) begin
          active_re_reg[word*COEF_W+:COEF_W] <= shadow_re_reg[word*COEF_W+:COEF_W];
          active_im_reg[word*COEF_W+:COEF_W] <= shadow_im_reg[word*COEF_W+:COEF_W];
        end
      end
    end
  endgenerate

  // Butterfly operands of one beat
  genvar element;
  genvar entry;

  generate
    for (element = 0; element < BF; element = element + 1) begin : g_op
      for (entry = 0; entry < 4; entry = entry + 1) begin : g_entry
        localparam DIAGONAL = (entry == 0) || (entry == 3);
        localparam FIRST = (element * BLOCK_BEATS * 4 + entry) * COEF_W;
        localparam STRIDE = 4 * COEF_W;

        wire [COEF_W-1:0] word_re;
        wire [COEF_W-1:0] word_im;

        if (BLOCK_BEATS == 1) begin : g_direct
          assign word_re = active_re_reg[FIRST+:COEF_W];
          assign word_im = active_im_reg[FIRST+:COEF_W];
        end else begin : g_select
          assign word_re = active_re_reg[FIRST+op_beat*STRIDE+:COEF_W];
          assign word_im = active_im_reg[FIRST+op_beat*STRIDE+:COEF_W];
        end

        assign op_re[(element*4+entry)*COEF_W+:COEF_W] =
            override ? (DIAGONAL ? ONE : {COEF_W{1'b0}}) : word_re;
        assign op_im[(element*4+entry)*COEF_W+:COEF_W] = override ? {COEF_W{1'b0}} : word_im;
      end
    end
  endgenerate

  // Wide read for the update
  generate
    for (element = 0; element < BF; element = element + 1) begin : g_read
      localparam FIRST = element * BLOCK_BEATS * 4 * COEF_W;

      wire [COEF_W-1:0] word_re;
      wire [COEF_W-1:0] word_im;
      wire              diagonal = (w_rd_entry == `RK_W_XX) || (w_rd_entry == `RK_W_YY);

      if (BLOCK_BEATS == 1) begin : g_direct
        assign word_re = active_re_reg[FIRST+w_rd_entry*COEF_W+:COEF_W];
        assign word_im = active_im_reg[FIRST+w_rd_entry*COEF_W+:COEF_W];
      end else begin : g_select
        wire [4:0] offset = {3'd0, w_rd_entry} + {1'b0, w_rd_beat, 2'b00};

        assign word_re = active_re_reg[FIRST+offset*COEF_W+:COEF_W];
        assign word_im = active_im_reg[FIRST+offset*COEF_W+:COEF_W];
      end

      always @(posedge clk) begin
        w_rd_re[element*COEF_W+:COEF_W] <= override ? (diagonal ? ONE : {COEF_W{1'b0}}) : word_re;
        w_rd_im[element*COEF_W+:COEF_W] <= override ? {COEF_W{1'b0}} : word_im;
      end
    end
  endgenerate

  // Tap read, first half of the selection
  reg  [GROUPS*COEF_W-1:0] tap_word_re_reg;
  reg  [GROUPS*COEF_W-1:0] tap_word_im_reg;
  reg  [              4:0] tap_group_reg;
  reg                      tap_override_reg;
  reg                      tap_diagonal_reg;
  wire [              4:0] tap_offset = {tap_rd_bin[2:0], tap_rd_entry};

  genvar group;

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_tap
      localparam FIRST = group * GROUP_WORDS * COEF_W;

      always @(posedge clk) begin
        tap_word_re_reg[group*COEF_W+:COEF_W] <= active_re_reg[FIRST+tap_offset*COEF_W+:COEF_W];
        tap_word_im_reg[group*COEF_W+:COEF_W] <= active_im_reg[FIRST+tap_offset*COEF_W+:COEF_W];
      end
    end
  endgenerate

  always @(posedge clk) begin
    tap_group_reg    <= tap_rd_bin[7:3];
    tap_override_reg <= override;
    tap_diagonal_reg <= (tap_rd_entry == `RK_W_XX) || (tap_rd_entry == `RK_W_YY);
  end

  // Tap read, second half
  always @(posedge clk) begin
    if (tap_override_reg) begin
      tap_rd_re <= tap_diagonal_reg ? ONE : {COEF_W{1'b0}};
      tap_rd_im <= {COEF_W{1'b0}};
    end else begin
      tap_rd_re <= tap_word_re_reg[tap_group_reg*COEF_W+:COEF_W];
      tap_rd_im <= tap_word_im_reg[tap_group_reg*COEF_W+:COEF_W];
    end
  end

endmodule
