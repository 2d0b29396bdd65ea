// Twiddle rotation of one element

module rk_fft_twiddle #(
    parameter BLOCK_BEATS = 4,
    parameter TABLE       = 0,
    parameter EXP0        = 0,
    parameter EXP1        = 0,
    parameter EXP2        = 0,
    parameter EXP3        = 0
) (
    input  wire        clk,
    input  wire [ 1:0] beat_ahead,
    input  wire [13:0] in_re,
    input  wire [13:0] in_im,
    input  wire        in_ovf,
    output wire [13:0] out_re,
    output wire [13:0] out_im,
    output wire        out_ovf
);

  `include "rk_twiddle_tab.vh"

  localparam WORD_W = 14;
  localparam CMUL_LATENCY = 3;
  localparam [2*WORD_W-1:0] TW0 = (TABLE == 0) ? rk_tw256(EXP0) : rk_tw192i(EXP0);
  localparam [2*WORD_W-1:0] TW1 = (TABLE == 0) ? rk_tw256(EXP1) : rk_tw192i(EXP1);
  localparam [2*WORD_W-1:0] TW2 = (TABLE == 0) ? rk_tw256(EXP2) : rk_tw192i(EXP2);
  localparam [2*WORD_W-1:0] TW3 = (TABLE == 0) ? rk_tw256(EXP3) : rk_tw192i(EXP3);
  localparam TRIVIAL = (EXP0 == 0) && ((BLOCK_BEATS == 1) || ((EXP1 == 0) && (EXP2 == 0) && (EXP3 == 0)));

  generate
    if (TRIVIAL) begin : g_pass
      // A unit twiddle has no beat select
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_beat = |beat_ahead;
      /* verilator lint_on UNUSEDSIGNAL */

      // Unit twiddles leave the element exact, so only the latency is kept
      rk_delay #(
          .WIDTH(2 * WORD_W + 1),
          .DEPTH(CMUL_LATENCY)
      ) u_delay (
          .clk     (clk),
          .in_data ({in_ovf, in_re, in_im}),
          .out_data({out_ovf, out_re, out_im})
      );
    end else begin : g_rotate
      wire [2*WORD_W-1:0] twiddle;
      wire [         1:0] beat;

      if (BLOCK_BEATS == 1) begin : g_fixed
        // A full-width stage has one twiddle
        /* verilator lint_off UNUSEDSIGNAL */
        wire unused_beat = |beat_ahead;
        /* verilator lint_on UNUSEDSIGNAL */

        assign beat = 2'd0;
      end else begin : g_local
        // Copy the beat into every element, one cycle ahead of the data. One
        // beat decode shared by all elements drove over 200 twiddle registers.
        (* keep *)
        reg [1:0] beat_reg;

        always @(posedge clk) begin
          beat_reg <= beat_ahead;
        end

        assign beat = beat_reg;
      end

      // Select the twiddle of the beat
      assign twiddle = (beat == 2'd0) ? TW0 : (beat == 2'd1) ? TW1 : (beat == 2'd2) ? TW2 : TW3;

      rk_fft_cmul u_cmul (
          .clk  (clk),
          .a_re (in_re),
          .a_im (in_im),
          .a_ovf(in_ovf),
          .w_re (twiddle[2*WORD_W-1:WORD_W]),
          .w_im (twiddle[WORD_W-1:0]),
          .p_re (out_re),
          .p_im (out_im),
          .p_ovf(out_ovf)
      );
    end
  endgenerate

endmodule
