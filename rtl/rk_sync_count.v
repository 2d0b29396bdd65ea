// Pipelined bit count

module rk_sync_count #(
    parameter COUNT = 239,
    parameter OUT_W = 8
) (
    input  wire             clk,
    input  wire [COUNT-1:0] in_bits,
    output wire [OUT_W-1:0] out_count
);

  function integer clog2;
    input integer value;
    integer shifted;
    begin
      clog2   = 0;
      shifted = value - 1;
      while (shifted > 0) begin
        clog2   = clog2 + 1;
        shifted = shifted >> 1;
      end
    end
  endfunction

  function integer level_size;
    input integer level;
    begin
      level_size = ((COUNT - 1) >> level) + 1;
    end
  endfunction

  localparam LEVELS = clog2(COUNT);

  genvar level;
  genvar k;

  // Add pairs with one more bit per level and register every second level
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam SIZE = level_size(level);
      localparam NEXT = level_size(level + 1);
      localparam IN_W = level + 1;
      localparam SUM_W = level + 2;

      wire [ SIZE*IN_W-1:0] terms;
      wire [NEXT*SUM_W-1:0] sum;
      wire [NEXT*SUM_W-1:0] value;

      if (level == 0) begin : g_first
        assign terms = in_bits;
      end else begin : g_next
        assign terms = g_level[level-1].value;
      end

      for (k = 0; k < NEXT; k = k + 1) begin : g_node
        if (2 * k + 1 < SIZE) begin : g_pair
          assign sum[k*SUM_W+:SUM_W] = {1'b0, terms[2*k*IN_W+:IN_W]} +
              {1'b0, terms[(2*k+1)*IN_W+:IN_W]};
        end else begin : g_single
          assign sum[k*SUM_W+:SUM_W] = {1'b0, terms[2*k*IN_W+:IN_W]};
        end
      end

      if (level % 2 == 1 || level == LEVELS - 1) begin : g_register
        reg [NEXT*SUM_W-1:0] sum_reg;

        always @(posedge clk) begin
          sum_reg <= sum;
        end

        assign value = sum_reg;
      end else begin : g_wire
        assign value = sum;
      end
    end
  endgenerate

  // The count never exceeds COUNT, so the bits above OUT_W stay clear
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LEVELS:0] total = g_level[LEVELS-1].value;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_count = total[OUT_W-1:0];

endmodule
