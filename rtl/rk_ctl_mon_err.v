// Decision error power of one beat

`include "rk_defs.vh"

module rk_ctl_mon_err #(
    parameter SYMBOLS = 30
) (
    input  wire                         clk,
    input  wire [SYMBOLS*`RK_SYM_W-1:0] sym_re,
    input  wire [SYMBOLS*`RK_SYM_W-1:0] sym_im,
    input  wire [        SYMBOLS*4-1:0] dec,
    input  wire [          SYMBOLS-1:0] known,
    input  wire                         qam16,
    output wire [                 29:0] power
);

  localparam SYM_W = `RK_SYM_W;
  localparam ERR_W = 12;
  localparam SQ_W = 23;
  localparam TERMS = 2 * SYMBOLS;
  localparam LEVELS = (TERMS > 128) ? 8 : ((TERMS > 64) ? 7 : 6);
  localparam signed [ERR_W:0] ERR_MAX = 2047;
  localparam signed [ERR_W:0] ERR_MIN = -2048;

  genvar term;
  genvar level;
  genvar node;

  // Error and square per dimension
  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_term
      localparam SYMBOL = term / 2;
      localparam PART = term % 2;

      wire signed [SYM_W-1:0] value = (PART == 1) ? sym_im[SYMBOL*SYM_W+:SYM_W] :
          sym_re[SYMBOL*SYM_W+:SYM_W];
      wire [1:0] code = dec[SYMBOL*4+2*PART+:2];
      reg signed [ERR_W:0] target;
      wire signed [ERR_W:0] error = {value[SYM_W-1], value} - target;

      reg signed [ERR_W-1:0] error_reg;
      reg [SQ_W-1:0] square_reg;

      // Decide the level, QPSK for training and pilots in both modes
      always @(*) begin
        if (!qam16 || known[SYMBOL]) begin
          target = code[1] ? 13'sd572 : -13'sd572;
        end else begin
          case (code)
            2'd0: target = -13'sd768;
            2'd1: target = -13'sd256;
            2'd2: target = 13'sd256;
            default: target = 13'sd768;
          endcase
        end
      end

      always @(posedge clk) begin
        if (error > ERR_MAX) begin
          error_reg <= ERR_MAX[ERR_W-1:0];
        end else if (error < ERR_MIN) begin
          error_reg <= ERR_MIN[ERR_W-1:0];
        end else begin
          error_reg <= error[ERR_W-1:0];
        end
      end

      // Square on registered operands
      // Only bit 22 of the product can be set above the magnitude bits, at -2048 squared
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [2*ERR_W-1:0] product = error_reg * error_reg;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        square_reg <= product[SQ_W-1:0];
      end
    end
  endgenerate

  // Sum the squares, one adder level per stage
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam COUNT = (TERMS + (1 << level) - 1) >> level;
      localparam LW = SQ_W + level;

      wire [COUNT*LW-1:0] sums;

      if (level == 0) begin : g_leaf
        for (node = 0; node < COUNT; node = node + 1) begin : g_node
          assign sums[node*LW+:LW] = g_term[node].square_reg;
        end
      end else begin : g_add
        reg [COUNT*LW-1:0] sum_reg;
        localparam IN_COUNT = (TERMS + (1 << (level - 1)) - 1) >> (level - 1);
        localparam IW = LW - 1;

        for (node = 0; node < COUNT; node = node + 1) begin : g_node
          if (2 * node + 1 < IN_COUNT) begin : g_pair
            always @(posedge clk) begin
              sum_reg[node*LW+:LW] <= {1'b0, g_level[level-1].sums[2*node*IW+:IW]} +
                  {1'b0, g_level[level-1].sums[(2*node+1)*IW+:IW]};
            end
          end else begin : g_pass
            always @(posedge clk) begin
              sum_reg[node*LW+:LW] <= {1'b0, g_level[level-1].sums[2*node*IW+:IW]};
            end
          end
        end

        assign sums = sum_reg;
      end
    end
  endgenerate

  // The sum of at most 240 squares of 2^22 fits 30 bits
  localparam TOTAL_W = SQ_W + LEVELS;

  generate
    if (TOTAL_W >= 30) begin : g_wide
      // The sum of 240 squares of at most 2^22 leaves the top bit clear
      /* verilator lint_off UNUSEDSIGNAL */
      wire [TOTAL_W-1:0] total = g_level[LEVELS].sums;
      /* verilator lint_on UNUSEDSIGNAL */
      assign power = total[29:0];
    end else begin : g_narrow
      assign power = {{(30 - TOTAL_W) {1'b0}}, g_level[LEVELS].sums};
    end
  endgenerate

endmodule
