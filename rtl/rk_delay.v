// Fixed data delay

module rk_delay #(
    parameter WIDTH = 1,
    parameter DEPTH = 1
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] in_data,
    output wire [WIDTH-1:0] out_data
);

  genvar stage;

  generate
    if (DEPTH == 0) begin : g_wire
      assign out_data = in_data;
    end else begin : g_regs
      reg [WIDTH-1:0] pipe_reg[0:DEPTH-1];

      always @(posedge clk) begin
        pipe_reg[0] <= in_data;
      end

      for (stage = 1; stage < DEPTH; stage = stage + 1) begin : g_stage
        always @(posedge clk) begin
          pipe_reg[stage] <= pipe_reg[stage-1];
        end
      end

      assign out_data = pipe_reg[DEPTH-1];
    end
  endgenerate

endmodule
