// Sliding 33-symbol window sum

module rk_cpr_window #(
    parameter COUNT = 120,
    parameter IN_W  = 8,
    parameter OUT_W = 13
) (
    input  wire                       clk,
    input  wire [(COUNT+32)*IN_W-1:0] in_metric,
    output reg  [    COUNT*OUT_W-1:0] out_sum
);

  localparam N2 = COUNT + 30;
  localparam N4 = COUNT + 28;
  localparam N8 = COUNT + 24;
  localparam N16 = COUNT + 16;

  reg  [  N4*OUT_W-1:0] sum4_reg;
  reg  [ N16*OUT_W-1:0] sum16_reg;
  reg  [COUNT*IN_W-1:0] tail_reg;
  reg  [COUNT*IN_W-1:0] tail_late_reg;

  wire [  N2*OUT_W-1:0] sum2;
  wire [  N8*OUT_W-1:0] sum8;

  genvar k;

  // Add pairs and fours
  generate
    for (k = 0; k < N2; k = k + 1) begin : g_sum2
      assign sum2[k*OUT_W+:OUT_W] = {{(OUT_W - IN_W) {1'b0}}, in_metric[k*IN_W+:IN_W]} +
          {{(OUT_W - IN_W) {1'b0}}, in_metric[(k+1)*IN_W+:IN_W]};
    end
    for (k = 0; k < N4; k = k + 1) begin : g_sum4
      always @(posedge clk) begin
        sum4_reg[k*OUT_W+:OUT_W] <= sum2[k*OUT_W+:OUT_W] + sum2[(k+2)*OUT_W+:OUT_W];
      end
    end
  endgenerate

  // Add eights and sixteens
  generate
    for (k = 0; k < N8; k = k + 1) begin : g_sum8
      assign sum8[k*OUT_W+:OUT_W] = sum4_reg[k*OUT_W+:OUT_W] + sum4_reg[(k+4)*OUT_W+:OUT_W];
    end
    for (k = 0; k < N16; k = k + 1) begin : g_sum16
      always @(posedge clk) begin
        sum16_reg[k*OUT_W+:OUT_W] <= sum8[k*OUT_W+:OUT_W] + sum8[(k+8)*OUT_W+:OUT_W];
      end
    end
  endgenerate

  // Add thirty-two and the last symbol
  always @(posedge clk) begin
    tail_reg <= in_metric[(COUNT+32)*IN_W-1:32*IN_W];
    tail_late_reg <= tail_reg;
  end

  generate
    for (k = 0; k < COUNT; k = k + 1) begin : g_sum33
      always @(posedge clk) begin
        out_sum[k*OUT_W+:OUT_W] <= sum16_reg[k*OUT_W+:OUT_W] + sum16_reg[(k+16)*OUT_W+:OUT_W] +
            {{(OUT_W - IN_W) {1'b0}}, tail_late_reg[k*IN_W+:IN_W]};
      end
    end
  endgenerate

endmodule
