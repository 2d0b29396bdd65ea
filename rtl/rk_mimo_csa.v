// Carry-save reduction tree

module rk_mimo_csa #(
    parameter COUNT       = 5,
    parameter WIDTH       = 30,
    parameter SPLIT_LEVEL = 0
) (
    // The clock is used only when a split level is set
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                   clk,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [COUNT*WIDTH-1:0] in_terms,
    output wire [      WIDTH-1:0] out_sum,
    output wire [      WIDTH-1:0] out_carry
);

  // Count terms left after a number of 3:2 levels
  function integer terms_after;
    input integer count;
    input integer levels;
    integer level;
    integer left;
    begin
      left = count;
      for (level = 0; level < levels; level = level + 1) begin
        if (left > 2) begin
          left = left - left / 3;
        end
      end
      terms_after = left;
    end
  endfunction

  // Count 3:2 levels down to two terms
  function integer level_count;
    input integer count;
    integer level;
    integer left;
    begin
      left = count;
      level_count = 0;
      for (level = 0; level < 64; level = level + 1) begin
        if (left > 2) begin
          left = left - left / 3;
          level_count = level_count + 1;
        end
      end
    end
  endfunction

  localparam LEVELS = level_count(COUNT);

  wire [COUNT*WIDTH-1:0] level_terms[0:LEVELS];

  genvar level;
  genvar term;

  assign level_terms[0] = in_terms;

  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam IN_COUNT = terms_after(COUNT, level);
      localparam GROUPS = IN_COUNT / 3;
      localparam REST = IN_COUNT - 3 * GROUPS;
      localparam OUT_COUNT = 2 * GROUPS + REST;

      // The top carry bit and the padding above the live terms are dropped
      /* verilator lint_off UNUSEDSIGNAL */
      wire [COUNT*WIDTH-1:0] reduced;
      /* verilator lint_on UNUSEDSIGNAL */

      // Compress groups of three
      for (term = 0; term < GROUPS; term = term + 1) begin : g_group
        wire [WIDTH-1:0] a = level_terms[level][(3*term)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] b = level_terms[level][(3*term+1)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] c = level_terms[level][(3*term+2)*WIDTH+:WIDTH];
        /* verilator lint_off UNUSEDSIGNAL */
        wire [WIDTH-1:0] majority = (a & b) | (a & c) | (b & c);
        /* verilator lint_on UNUSEDSIGNAL */

        assign reduced[(2*term)*WIDTH+:WIDTH]   = a ^ b ^ c;
        assign reduced[(2*term+1)*WIDTH+:WIDTH] = {majority[WIDTH-2:0], 1'b0};
      end

      // Pass the remainder
      for (term = 0; term < REST; term = term + 1) begin : g_rest
        assign reduced[(2*GROUPS+term)*WIDTH+:WIDTH] =
            level_terms[level][(3*GROUPS+term)*WIDTH+:WIDTH];
      end

      if (OUT_COUNT < COUNT) begin : g_pad
        assign reduced[COUNT*WIDTH-1:OUT_COUNT*WIDTH] = {(COUNT - OUT_COUNT) * WIDTH{1'b0}};
      end

      // Register after the split level
      if (level + 1 == SPLIT_LEVEL) begin : g_reg
        reg [OUT_COUNT*WIDTH-1:0] reduced_reg;

        always @(posedge clk) begin
          reduced_reg <= reduced[OUT_COUNT*WIDTH-1:0];
        end

        if (OUT_COUNT < COUNT) begin : g_reg_pad
          assign level_terms[level+1] = {{(COUNT - OUT_COUNT) * WIDTH{1'b0}}, reduced_reg};
        end else begin : g_reg_full
          assign level_terms[level+1] = reduced_reg;
        end
      end else begin : g_wire
        assign level_terms[level+1] = reduced;
      end
    end
  endgenerate

  // Two terms remain
  generate
    if (COUNT >= 2) begin : g_two
      assign out_sum   = level_terms[LEVELS][WIDTH-1:0];
      assign out_carry = level_terms[LEVELS][2*WIDTH-1:WIDTH];
    end else begin : g_one
      assign out_sum   = level_terms[LEVELS][WIDTH-1:0];
      assign out_carry = {WIDTH{1'b0}};
    end
  endgenerate

endmodule
