// Bin order to time order across the beats of a block

module rk_upd_turn #(
    parameter BLOCK_BEATS = 4,
    parameter TAG_W       = 4
) (
    // The full-width build is a wire
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                          clk,
    input  wire                          rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                          s_valid,
    input  wire [                   1:0] s_beat,
    input  wire [             TAG_W-1:0] s_tag,
    input  wire [256/BLOCK_BEATS*14-1:0] s_re,
    input  wire [256/BLOCK_BEATS*14-1:0] s_im,
    output wire                          m_valid,
    output wire [                   1:0] m_beat,
    output wire [             TAG_W-1:0] m_tag,
    output wire [256/BLOCK_BEATS*14-1:0] m_re,
    output wire [256/BLOCK_BEATS*14-1:0] m_im
);

  localparam WORD_W = 14;
  localparam BF = 256 / BLOCK_BEATS;
  localparam LAST_BEAT_INT = BLOCK_BEATS - 1;
  localparam [1:0] LAST_BEAT = LAST_BEAT_INT[1:0];

  genvar bin;

  generate
    if (BLOCK_BEATS == 1) begin : g_wire
      assign m_valid = s_valid;
      assign m_beat  = s_beat;
      assign m_tag   = s_tag;
      assign m_re    = s_re;
      assign m_im    = s_im;
    end else begin : g_turn
      reg  [256*WORD_W-1:0] gather_re_reg;
      reg  [256*WORD_W-1:0] gather_im_reg;
      reg  [256*WORD_W-1:0] hold_re_reg;
      reg  [256*WORD_W-1:0] hold_im_reg;
      reg  [     TAG_W-1:0] hold_tag_reg;
      reg                   out_run_reg;
      reg  [           1:0] out_beat_reg;
      wire                  block_in;

      assign block_in = s_valid && (s_beat == LAST_BEAT);

      // Gather bin i*B + beat from element i
      for (bin = 0; bin < 256; bin = bin + 1) begin : g_gather
        localparam integer BEAT_INT = bin % BLOCK_BEATS;
        localparam [1:0] BEAT = BEAT_INT[1:0];
        always @(posedge clk) begin
          if (s_valid && (s_beat == BEAT)) begin
            gather_re_reg[bin*WORD_W+:WORD_W] <= s_re[(bin/BLOCK_BEATS)*WORD_W+:WORD_W];
            gather_im_reg[bin*WORD_W+:WORD_W] <= s_im[(bin/BLOCK_BEATS)*WORD_W+:WORD_W];
          end
        end
      end

      // Hand the block over once its last beat is in; the last bins come straight from the input
      for (bin = 0; bin < 256; bin = bin + 1) begin : g_hold
        localparam integer BEAT_INT = bin % BLOCK_BEATS;
        localparam [1:0] BEAT = BEAT_INT[1:0];
        always @(posedge clk) begin
          if (block_in) begin
            if (BEAT == LAST_BEAT) begin
              hold_re_reg[bin*WORD_W+:WORD_W] <= s_re[(bin/BLOCK_BEATS)*WORD_W+:WORD_W];
              hold_im_reg[bin*WORD_W+:WORD_W] <= s_im[(bin/BLOCK_BEATS)*WORD_W+:WORD_W];
            end else begin
              hold_re_reg[bin*WORD_W+:WORD_W] <= gather_re_reg[bin*WORD_W+:WORD_W];
              hold_im_reg[bin*WORD_W+:WORD_W] <= gather_im_reg[bin*WORD_W+:WORD_W];
            end
          end
        end
      end

      always @(posedge clk) begin
        if (block_in) begin
          hold_tag_reg <= s_tag;
        end
      end

      // Emit four beats of consecutive bins
      always @(posedge clk) begin
        if (!rst_n) begin
          out_run_reg  <= 1'b0;
          out_beat_reg <= 2'd0;
        end else if (block_in) begin
          out_run_reg  <= 1'b1;
          out_beat_reg <= 2'd0;
        end else if (out_run_reg) begin
          out_run_reg  <= out_beat_reg != LAST_BEAT;
          out_beat_reg <= out_beat_reg + 2'd1;
        end
      end

      assign m_valid = out_run_reg;
      assign m_beat  = out_beat_reg;
      assign m_tag   = hold_tag_reg;
      assign m_re    = hold_re_reg[out_beat_reg*BF*WORD_W+:BF*WORD_W];
      assign m_im    = hold_im_reg[out_beat_reg*BF*WORD_W+:BF*WORD_W];
    end
  endgenerate

endmodule
