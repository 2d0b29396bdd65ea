// Snapshot spectra and gradient products

module rk_upd_grad #(
    parameter BLOCK_BEATS = 4,
    parameter SLOTS       = 8
) (
    input  wire                          clk,
    input  wire                          wr_enable,
    input  wire [                   3:0] wr_slot,
    input  wire [                   1:0] wr_beat,
    input  wire [256/BLOCK_BEATS*14-1:0] wr_x_re,
    input  wire [256/BLOCK_BEATS*14-1:0] wr_x_im,
    input  wire [256/BLOCK_BEATS*14-1:0] wr_y_re,
    input  wire [256/BLOCK_BEATS*14-1:0] wr_y_im,
    // Slot bits above the ring size and the beat at full width are unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                   3:0] rd_slot,
    input  wire                          rd_pol,
    input  wire [                   1:0] rd_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [256/BLOCK_BEATS*14-1:0] err_re,
    input  wire [256/BLOCK_BEATS*14-1:0] err_im,
    output wire [256/BLOCK_BEATS*14-1:0] h_re,
    output wire [256/BLOCK_BEATS*14-1:0] h_im
);

  localparam WORD_W = 14;
  localparam BINS = 256;
  localparam BF = BINS / BLOCK_BEATS;
  localparam PROD_W = 2 * WORD_W;
  localparam SUM_W = PROD_W + 1;
  localparam GRAD_SHIFT = 9;
  localparam signed [SUM_W-1:0] HALF = 1 << (GRAD_SHIFT - 1);

  genvar slot;
  genvar pol;
  genvar bin;
  genvar beat;

  // Spectra, index [(slot*2 + pol)*BINS + bin] in natural bin order
  reg [WORD_W-1:0] ring_re[0:SLOTS*2*BINS-1];
  reg [WORD_W-1:0] ring_im[0:SLOTS*2*BINS-1];

  localparam SLOT_W = $clog2(SLOTS);
  localparam SELECT_W = SLOT_W + 1 + ((BLOCK_BEATS == 1) ? 0 : 2);

  wire [SELECT_W-1:0] read_select;

  // Store bin i*B + beat from element i
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_ring_slot
      for (pol = 0; pol < 2; pol = pol + 1) begin : g_ring_pol
        for (bin = 0; bin < BINS; bin = bin + 1) begin : g_ring
          localparam [3:0] SLOT = slot;
          localparam integer BEAT_INDEX = bin % BLOCK_BEATS;
          localparam [1:0] BEAT = BEAT_INDEX[1:0];
          always @(posedge clk) begin
            if (wr_enable && (wr_slot == SLOT) && (wr_beat == BEAT)) begin
              ring_re[(slot*2+pol)*BINS+bin] <= (pol == 0) ?
                  wr_x_re[(bin/BLOCK_BEATS)*WORD_W+:WORD_W] :
                  wr_y_re[(bin/BLOCK_BEATS)*WORD_W+:WORD_W];
              ring_im[(slot*2+pol)*BINS+bin] <= (pol == 0) ?
                  wr_x_im[(bin/BLOCK_BEATS)*WORD_W+:WORD_W] :
                  wr_y_im[(bin/BLOCK_BEATS)*WORD_W+:WORD_W];
            end
          end
        end
      end
    end
  endgenerate

  generate
    if (BLOCK_BEATS == 1) begin : g_select_full
      assign read_select = {rd_slot[SLOT_W-1:0], rd_pol};
    end else begin : g_select_reduced
      assign read_select = {rd_slot[SLOT_W-1:0], rd_pol, rd_beat};
    end
  endgenerate

  // Multiply the error bin by the spectrum bin, bins BF*beat onwards
  generate
    for (bin = 0; bin < BF; bin = bin + 1) begin : g_bin
      wire        [WORD_W-1:0] spec_re_sel[0:SLOTS*2*BLOCK_BEATS-1];
      wire        [WORD_W-1:0] spec_im_sel[0:SLOTS*2*BLOCK_BEATS-1];
      reg signed  [WORD_W-1:0] o_re_reg;
      reg signed  [WORD_W-1:0] o_im_reg;
      reg signed  [WORD_W-1:0] s_re_reg;
      reg signed  [WORD_W-1:0] s_im_reg;
      reg signed  [PROD_W-1:0] rr_reg;
      reg signed  [PROD_W-1:0] ii_reg;
      reg signed  [PROD_W-1:0] ri_reg;
      reg signed  [PROD_W-1:0] ir_reg;
      // The low bits go in the shift
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [ SUM_W-1:0] re_sum;
      wire signed [ SUM_W-1:0] im_sum;
      /* verilator lint_on UNUSEDSIGNAL */
      wire        [WORD_W-1:0] re_round;
      wire        [WORD_W-1:0] im_round;
      reg         [WORD_W-1:0] h_re_reg;
      reg         [WORD_W-1:0] h_im_reg;

      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_sel_slot
        for (pol = 0; pol < 2; pol = pol + 1) begin : g_sel_pol
          for (beat = 0; beat < BLOCK_BEATS; beat = beat + 1) begin : g_sel_beat
            assign spec_re_sel[(slot*2+pol)*BLOCK_BEATS+beat] =
                ring_re[(slot*2+pol)*BINS+beat*BF+bin];
            assign spec_im_sel[(slot*2+pol)*BLOCK_BEATS+beat] =
                ring_im[(slot*2+pol)*BINS+beat*BF+bin];
          end
        end
      end

      // Operands
      always @(posedge clk) begin
        o_re_reg <= err_re[bin*WORD_W+:WORD_W];
        o_im_reg <= err_im[bin*WORD_W+:WORD_W];
        s_re_reg <= spec_re_sel[read_select];
        s_im_reg <= spec_im_sel[read_select];
      end

      // Products
      always @(posedge clk) begin
        rr_reg <= o_re_reg * s_re_reg;
        ii_reg <= o_im_reg * s_im_reg;
        ri_reg <= o_re_reg * s_im_reg;
        ir_reg <= o_im_reg * s_re_reg;
      end

      // Combine with the rounding half in one carry-save add, then shift and saturate
      assign re_sum = {rr_reg[PROD_W-1], rr_reg} - {ii_reg[PROD_W-1], ii_reg} + HALF;
      assign im_sum = {ri_reg[PROD_W-1], ri_reg} + {ir_reg[PROD_W-1], ir_reg} + HALF;

      rk_rsat #(
          .IN_W (SUM_W - GRAD_SHIFT),
          .OUT_W(WORD_W),
          .SHIFT(0)
      ) u_re (
          .in_value (re_sum[SUM_W-1:GRAD_SHIFT]),
          .out_value(re_round),
          .overflow ()
      );

      rk_rsat #(
          .IN_W (SUM_W - GRAD_SHIFT),
          .OUT_W(WORD_W),
          .SHIFT(0)
      ) u_im (
          .in_value (im_sum[SUM_W-1:GRAD_SHIFT]),
          .out_value(im_round),
          .overflow ()
      );

      always @(posedge clk) begin
        h_re_reg <= re_round;
        h_im_reg <= im_round;
      end

      assign h_re[bin*WORD_W+:WORD_W] = h_re_reg;
      assign h_im[bin*WORD_W+:WORD_W] = h_im_reg;
    end
  endgenerate

endmodule
