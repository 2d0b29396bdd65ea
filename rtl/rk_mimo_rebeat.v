// Discard and re-beat

`include "rk_defs.vh"

module rk_mimo_rebeat #(
    parameter BLOCK_BEATS = 4
) (
    input  wire                                               clk,
    input  wire                                               rst_n,
    input  wire                                               s_valid,
    input  wire [                             `RK_BEAT_W-1:0] s_beat,
    input  wire [                              `RK_TAG_W-1:0] s_tag,
    input  wire                                               s_qam16,
    input  wire [  `RK_INV_POINTS/BLOCK_BEATS*`RK_SPEC_W-1:0] s_x_re,
    input  wire [  `RK_INV_POINTS/BLOCK_BEATS*`RK_SPEC_W-1:0] s_x_im,
    input  wire [  `RK_INV_POINTS/BLOCK_BEATS*`RK_SPEC_W-1:0] s_y_re,
    input  wire [  `RK_INV_POINTS/BLOCK_BEATS*`RK_SPEC_W-1:0] s_y_im,
    output reg                                                m_valid,
    output reg  [                             `RK_BEAT_W-1:0] m_beat,
    output reg  [                              `RK_TAG_W-1:0] m_tag,
    output reg                                                m_qam16,
    output wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] m_x_re,
    output wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] m_x_im,
    output wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] m_y_re,
    output wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] m_y_im
);

  localparam BI = `RK_INV_POINTS / BLOCK_BEATS;
  localparam SY = `RK_BLOCK_SYMBOLS / BLOCK_BEATS;
  localparam SPEC_W = `RK_SPEC_W;
  localparam SYM_W = `RK_SYM_W;
  localparam FRONT = `RK_DISCARD_FRONT;
  localparam PARTS = 4;

  // Group the four parts as x_re x_im y_re y_im
  // The discarded points of the full-width beat are not read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PARTS*BI*SPEC_W-1:0] in_points = {s_y_im, s_y_re, s_x_im, s_x_re};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ PARTS*SY*SYM_W-1:0] out_symbols;
  wire [PARTS*SY*SPEC_W-1:0] kept;

  genvar part;
  genvar symbol;

  generate
    if (BLOCK_BEATS == 1) begin : g_full

      // Keep the middle points of the single beat
      for (part = 0; part < PARTS; part = part + 1) begin : g_part
        for (symbol = 0; symbol < SY; symbol = symbol + 1) begin : g_symbol
          assign kept[(part*SY+symbol)*SPEC_W+:SPEC_W] =
              in_points[(part*BI+FRONT+symbol)*SPEC_W+:SPEC_W];
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          m_valid <= 1'b0;
          m_beat  <= {`RK_BEAT_W{1'b0}};
          m_tag   <= {`RK_TAG_W{1'b0}};
          m_qam16 <= 1'b0;
        end else begin
          m_valid <= s_valid;
          m_beat  <= s_beat;
          m_tag   <= s_tag;
          m_qam16 <= s_qam16;
        end
      end

    end else begin : g_reduced
      localparam CTL_W = 1 + `RK_BEAT_W + `RK_TAG_W + 1;

      localparam SLOT_W = PARTS * BI * SPEC_W;

      // Points outside the kept range are stored but never read
      /* verilator lint_off UNUSEDSIGNAL */
      reg  [BLOCK_BEATS*SLOT_W-1:0] slot_data_reg;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [             CTL_W-1:0] ctl_late;
      wire                          late_valid;
      wire [        `RK_BEAT_W-1:0] late_beat;
      wire [         `RK_TAG_W-1:0] late_tag;
      wire                          late_qam16;

      // Hold every beat of the block
      genvar slot;
      for (slot = 0; slot < BLOCK_BEATS; slot = slot + 1) begin : g_slot
        always @(posedge clk) begin
          if (s_valid && (s_beat == slot)) begin
            slot_data_reg[slot*SLOT_W+:SLOT_W] <= in_points;
          end
        end
      end

      // Output beat q leaves two cycles after input beat q, when its points are all held
      rk_delay_ctl #(
          .WIDTH(CTL_W),
          .DEPTH(2)
      ) u_late (
          .clk     (clk),
          .rst_n   (rst_n),
          .in_data ({s_valid, s_beat, s_tag, s_qam16}),
          .out_data(ctl_late)
      );

      assign {late_valid, late_beat, late_tag, late_qam16} = ctl_late;

      // Pick each kept point from the slot that holds it
      for (part = 0; part < PARTS; part = part + 1) begin : g_part
        for (symbol = 0; symbol < SY; symbol = symbol + 1) begin : g_symbol
          localparam P0 = FRONT + symbol;
          localparam P1 = FRONT + SY + symbol;
          localparam P2 = FRONT + 2 * SY + symbol;
          localparam P3 = FRONT + 3 * SY + symbol;

          wire [SPEC_W-1:0] from0 = slot_data_reg[(P0/BI)*SLOT_W+(part*BI+P0%BI)*SPEC_W+:SPEC_W];
          wire [SPEC_W-1:0] from1 = slot_data_reg[(P1/BI)*SLOT_W+(part*BI+P1%BI)*SPEC_W+:SPEC_W];
          wire [SPEC_W-1:0] from2 = slot_data_reg[(P2/BI)*SLOT_W+(part*BI+P2%BI)*SPEC_W+:SPEC_W];
          wire [SPEC_W-1:0] from3 = slot_data_reg[(P3/BI)*SLOT_W+(part*BI+P3%BI)*SPEC_W+:SPEC_W];

          assign kept[(part*SY+symbol)*SPEC_W+:SPEC_W] =
              (late_beat == 2'd0) ? from0 :
              (late_beat == 2'd1) ? from1 :
              (late_beat == 2'd2) ? from2 : from3;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          m_valid <= 1'b0;
          m_beat  <= {`RK_BEAT_W{1'b0}};
          m_tag   <= {`RK_TAG_W{1'b0}};
          m_qam16 <= 1'b0;
        end else begin
          m_valid <= late_valid;
          m_beat  <= late_beat;
          m_tag   <= late_tag;
          m_qam16 <= late_qam16;
        end
      end
    end
  endgenerate

  // Saturate to the symbol word
  generate
    for (symbol = 0; symbol < PARTS * SY; symbol = symbol + 1) begin : g_sat
      wire [SYM_W-1:0] saturated;
      reg  [SYM_W-1:0] symbol_reg;

      rk_rsat #(
          .IN_W (SPEC_W),
          .OUT_W(SYM_W),
          .SHIFT(0)
      ) u_sat (
          .in_value (kept[symbol*SPEC_W+:SPEC_W]),
          .out_value(saturated),
          .overflow ()
      );

      always @(posedge clk) begin
        symbol_reg <= saturated;
      end

      assign out_symbols[symbol*SYM_W+:SYM_W] = symbol_reg;
    end
  endgenerate

  assign {m_y_im, m_y_re, m_x_im, m_x_re} = out_symbols;

endmodule
