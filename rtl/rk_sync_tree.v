// Pipelined adder tree

module rk_sync_tree #(
    parameter COUNT = 239,
    parameter IN_W  = 5,
    parameter OUT_W = 12
) (
    input  wire                  clk,
    input  wire [COUNT*IN_W-1:0] in_terms,
    output wire [     OUT_W-1:0] out_sum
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

  wire [COUNT*OUT_W-1:0] node[0:LEVELS];

  genvar level;
  genvar k;

  // Sign-extend the terms
  generate
    for (k = 0; k < COUNT; k = k + 1) begin : g_leaf
      assign node[0][k*OUT_W+:OUT_W] = {
        {(OUT_W - IN_W) {in_terms[k*IN_W+IN_W-1]}}, in_terms[k*IN_W+:IN_W]
      };
    end
  endgenerate

  // Register every second level
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam SIZE = level_size(level);
      localparam NEXT = level_size(level + 1);
      wire [NEXT*OUT_W-1:0] sum;

      for (k = 0; k < NEXT; k = k + 1) begin : g_node
        if (2 * k + 1 < SIZE) begin : g_pair
          assign sum[k*OUT_W+:OUT_W] = node[level][2*k*OUT_W+:OUT_W] +
              node[level][(2*k+1)*OUT_W+:OUT_W];
        end else begin : g_single
          assign sum[k*OUT_W+:OUT_W] = node[level][2*k*OUT_W+:OUT_W];
        end
      end

      if (level % 2 == 1 || level == LEVELS - 1) begin : g_register
        reg [NEXT*OUT_W-1:0] sum_reg;

        always @(posedge clk) begin
          sum_reg <= sum;
        end

        assign node[level+1][NEXT*OUT_W-1:0] = sum_reg;
      end else begin : g_wire
        assign node[level+1][NEXT*OUT_W-1:0] = sum;
      end

      if (NEXT < COUNT) begin : g_unused
        assign node[level+1][COUNT*OUT_W-1:NEXT*OUT_W] = {((COUNT - NEXT) * OUT_W) {1'b0}};
      end
    end
  endgenerate

  assign out_sum = node[LEVELS][OUT_W-1:0];

endmodule
