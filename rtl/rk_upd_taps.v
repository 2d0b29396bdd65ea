// Masked gradient taps

module rk_upd_taps #(
    parameter BLOCK_BEATS = 4
) (
    input  wire                          clk,
    input  wire                          in_valid,
    input  wire [                   3:0] in_slot,
    input  wire [                   1:0] in_entry,
    input  wire [                   1:0] in_beat,
    // Only the lags of the span are kept, and the beat is 0 at full width
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [256/BLOCK_BEATS*14-1:0] in_re,
    input  wire [256/BLOCK_BEATS*14-1:0] in_im,
    input  wire [                   3:0] rd_slot,
    input  wire [                   1:0] rd_entry,
    input  wire [                   1:0] rd_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [256/BLOCK_BEATS*14-1:0] rd_re,
    output wire [256/BLOCK_BEATS*14-1:0] rd_im
);

  localparam WORD_W = 14;
  localparam BINS = 256;
  localparam BF = BINS / BLOCK_BEATS;
  localparam SLOTS = 16;
  localparam LAGS = 13;
  localparam [WORD_W-1:0] MAX_WORD = {1'b0, {(WORD_W - 1) {1'b1}}};
  localparam [WORD_W-1:0] MIN_WORD = {1'b1, {(WORD_W - 1) {1'b0}}};

  genvar slot;
  genvar entry;
  genvar tap;
  genvar index;
  genvar beat;

  // Taps, index [(slot*4 + entry)*LAGS + tap]
  reg  [WORD_W-1:0] tap_re      [0:SLOTS*4*LAGS-1];
  reg  [WORD_W-1:0] tap_im      [0:SLOTS*4*LAGS-1];

  wire [       5:0] read_select;
  localparam BEAT_W = (BLOCK_BEATS == 1) ? 1 : 2;

  wire [BEAT_W-1:0] beat_select;

  // Keep lags 0 to 6 and 250 to 255, conjugated
  generate
    for (tap = 0; tap < LAGS; tap = tap + 1) begin : g_tap
      localparam LAG = (tap < 7) ? tap : tap + 243;
      localparam ELEMENT = LAG / BLOCK_BEATS;
      localparam integer BEAT_INDEX = LAG % BLOCK_BEATS;
      localparam [1:0] BEAT = BEAT_INDEX[1:0];
      wire [WORD_W-1:0] lag_re;
      wire [WORD_W-1:0] lag_im;
      wire [WORD_W-1:0] lag_im_neg;

      assign lag_re = in_re[ELEMENT*WORD_W+:WORD_W];
      assign lag_im = in_im[ELEMENT*WORD_W+:WORD_W];
      assign lag_im_neg = (lag_im == MIN_WORD) ? MAX_WORD : -lag_im;

      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
        for (entry = 0; entry < 4; entry = entry + 1) begin : g_entry
          localparam [5:0] WORD = slot * 4 + entry;
          always @(posedge clk) begin
            if (in_valid && ({in_slot, in_entry} == WORD) && (in_beat == BEAT)) begin
              tap_re[(slot*4+entry)*LAGS+tap] <= lag_re;
              tap_im[(slot*4+entry)*LAGS+tap] <= lag_im_neg;
            end
          end
        end
      end
    end
  endgenerate

  assign read_select = {rd_slot, rd_entry};
  assign beat_select = rd_beat[BEAT_W-1:0];

  // Present lag BF*beat + index as time sample, zero away from the span
  generate
    for (index = 0; index < BF; index = index + 1) begin : g_out
      wire [WORD_W-1:0] sample_re[0:BLOCK_BEATS-1];
      wire [WORD_W-1:0] sample_im[0:BLOCK_BEATS-1];
      for (beat = 0; beat < BLOCK_BEATS; beat = beat + 1) begin : g_beat
        localparam LAG = beat * BF + index;
        localparam TAP = (LAG < 7) ? LAG : LAG - 243;
        if ((LAG < 7) || (LAG >= 250)) begin : g_kept
          wire [WORD_W-1:0] slot_re[0:SLOTS*4-1];
          wire [WORD_W-1:0] slot_im[0:SLOTS*4-1];
          for (slot = 0; slot < SLOTS * 4; slot = slot + 1) begin : g_select
            assign slot_re[slot] = tap_re[slot*LAGS+TAP];
            assign slot_im[slot] = tap_im[slot*LAGS+TAP];
          end
          assign sample_re[beat] = slot_re[read_select];
          assign sample_im[beat] = slot_im[read_select];
        end else begin : g_zero
          assign sample_re[beat] = {WORD_W{1'b0}};
          assign sample_im[beat] = {WORD_W{1'b0}};
        end
      end
      assign rd_re[index*WORD_W+:WORD_W] = sample_re[beat_select];
      assign rd_im[index*WORD_W+:WORD_W] = sample_im[beat_select];
    end
  endgenerate

endmodule
