// Block re-beating buffer

`include "rk_defs.vh"

module rk_rebeat #(
    parameter WIDTH       = 8,
    parameter BLOCK_BEATS = 4,
    parameter DEPTH_LOG2  = 3
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  in_valid,
    input  wire [`RK_BEAT_W-1:0] in_beat,
    input  wire [     WIDTH-1:0] in_data,
    output wire                  out_valid,
    output wire [`RK_BEAT_W-1:0] out_beat,
    output wire [     WIDTH-1:0] out_data
);

  generate
    if (BLOCK_BEATS == 1) begin : g_pass
      // A block is one beat at full width, so the clock and reset go unused
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_clock = clk ^ rst_n;
      /* verilator lint_on UNUSEDSIGNAL */

      assign out_valid = in_valid;
      assign out_beat  = in_beat;
      assign out_data  = in_data;
    end else begin : g_buffer
      localparam DEPTH = 1 << DEPTH_LOG2;
      localparam [`RK_BEAT_W-1:0] LAST_BEAT = BLOCK_BEATS[`RK_BEAT_W-1:0] - 1'b1;

      reg  [     WIDTH-1:0] store_reg        [0:DEPTH-1];
      reg  [DEPTH_LOG2-1:0] write_ptr_reg;
      reg  [DEPTH_LOG2-1:0] read_ptr_reg;
      reg  [  DEPTH_LOG2:0] ready_blocks_reg;
      reg  [`RK_BEAT_W-1:0] emit_beat_reg;
      reg                   emitting_reg;
      reg                   out_valid_reg;
      reg  [`RK_BEAT_W-1:0] out_beat_reg;
      reg  [     WIDTH-1:0] out_data_reg;

      wire                  block_in;
      wire                  start;
      wire                  emit;
      wire                  emit_last;

      assign block_in  = in_valid && in_beat == LAST_BEAT;
      assign start     = !emitting_reg && ready_blocks_reg != {(DEPTH_LOG2 + 1) {1'b0}};
      assign emit      = emitting_reg || start;
      assign emit_last = emit && emit_beat_reg == LAST_BEAT;

      // Store beats as they arrive
      always @(posedge clk) begin
        if (in_valid) begin
          store_reg[write_ptr_reg] <= in_data;
        end
      end

      // Count complete blocks and emit each on consecutive cycles
      always @(posedge clk) begin
        if (!rst_n) begin
          write_ptr_reg    <= {DEPTH_LOG2{1'b0}};
          read_ptr_reg     <= {DEPTH_LOG2{1'b0}};
          ready_blocks_reg <= {(DEPTH_LOG2 + 1) {1'b0}};
          emit_beat_reg    <= {`RK_BEAT_W{1'b0}};
          emitting_reg     <= 1'b0;
          out_valid_reg    <= 1'b0;
          out_beat_reg     <= {`RK_BEAT_W{1'b0}};
        end else begin
          if (in_valid) begin
            write_ptr_reg <= write_ptr_reg + 1'b1;
          end
          ready_blocks_reg <= ready_blocks_reg + {{DEPTH_LOG2{1'b0}}, block_in} -
              {{DEPTH_LOG2{1'b0}}, start};
          if (emit) begin
            read_ptr_reg <= read_ptr_reg + 1'b1;
          end
          emitting_reg <= emit && !emit_last;
          emit_beat_reg <= emit_last ? {`RK_BEAT_W{1'b0}} : emit_beat_reg + {{(`RK_BEAT_W - 1) {1'b0}}, emit};
          out_valid_reg <= emit;
          out_beat_reg <= emit_beat_reg;
        end
      end

      always @(posedge clk) begin
        out_data_reg <= store_reg[read_ptr_reg];
      end

      assign out_valid = out_valid_reg;
      assign out_beat  = out_beat_reg;
      assign out_data  = out_data_reg;
    end
  endgenerate

endmodule
