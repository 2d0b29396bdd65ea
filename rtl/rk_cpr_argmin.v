// Smallest window sum per symbol

module rk_cpr_argmin #(
    parameter COUNT = 120,
    parameter CANDIDATES = 16,
    parameter INDEX_W = 4,
    parameter SUM_W = 13,
    parameter CENTRE = 0
) (
    input  wire                              clk,
    input  wire [COUNT*CANDIDATES*SUM_W-1:0] in_sum,
    output reg  [         COUNT*INDEX_W-1:0] out_index
);

  localparam GROUPS = CANDIDATES / 4;

  reg [  COUNT*GROUPS*SUM_W-1:0] group_sum_reg;
  reg [COUNT*GROUPS*INDEX_W-1:0] group_index_reg;
  reg [COUNT*GROUPS*INDEX_W-1:0] group_last_reg;

  genvar n;
  genvar g;

  // Lowest index wins a tie because the left operand is kept on equality.
  // With CENTRE set, the highest tied index is tracked as well and the
  // result is the middle of the two, which removes the bias of a one-sided
  // tie rule on clean points.
  generate
    for (n = 0; n < COUNT; n = n + 1) begin : g_symbol
      for (g = 0; g < GROUPS; g = g + 1) begin : g_group
        wire [SUM_W-1:0] sum0 = in_sum[((n*CANDIDATES)+4*g+0)*SUM_W+:SUM_W];
        wire [SUM_W-1:0] sum1 = in_sum[((n*CANDIDATES)+4*g+1)*SUM_W+:SUM_W];
        wire [SUM_W-1:0] sum2 = in_sum[((n*CANDIDATES)+4*g+2)*SUM_W+:SUM_W];
        wire [SUM_W-1:0] sum3 = in_sum[((n*CANDIDATES)+4*g+3)*SUM_W+:SUM_W];
        wire take1 = sum1 < sum0;
        wire take3 = sum3 < sum2;
        wire [SUM_W-1:0] low_sum = take1 ? sum1 : sum0;
        wire [SUM_W-1:0] high_sum = take3 ? sum3 : sum2;
        wire [1:0] low_index = {1'b0, take1};
        wire [1:0] high_index = {1'b1, take3};
        wire take_high = high_sum < low_sum;
        wire last1 = sum1 <= sum0;
        wire last3 = sum3 <= sum2;
        wire last_high = high_sum <= low_sum;
        wire [1:0] last_index = last_high ? {1'b1, last3} : {1'b0, last1};
        localparam [INDEX_W-1:0] BASE = g * 4;

        // Compare the first two levels
        always @(posedge clk) begin
          group_sum_reg[(n*GROUPS+g)*SUM_W+:SUM_W] <= take_high ? high_sum : low_sum;
          group_index_reg[(n*GROUPS+g)*INDEX_W+:INDEX_W] <=
              BASE + {{(INDEX_W - 2) {1'b0}}, take_high ? high_index : low_index};
          group_last_reg[(n*GROUPS+g)*INDEX_W+:INDEX_W] <=
              BASE + {{(INDEX_W - 2) {1'b0}}, last_index};
        end
      end

      // Compare the remaining levels
      if (GROUPS == 4) begin : g_four
        wire [SUM_W-1:0] sum0 = group_sum_reg[(n*GROUPS+0)*SUM_W+:SUM_W];
        wire [SUM_W-1:0] sum1 = group_sum_reg[(n*GROUPS+1)*SUM_W+:SUM_W];
        wire [SUM_W-1:0] sum2 = group_sum_reg[(n*GROUPS+2)*SUM_W+:SUM_W];
        wire [SUM_W-1:0] sum3 = group_sum_reg[(n*GROUPS+3)*SUM_W+:SUM_W];
        wire [INDEX_W-1:0] index0 = group_index_reg[(n*GROUPS+0)*INDEX_W+:INDEX_W];
        wire [INDEX_W-1:0] index1 = group_index_reg[(n*GROUPS+1)*INDEX_W+:INDEX_W];
        wire [INDEX_W-1:0] index2 = group_index_reg[(n*GROUPS+2)*INDEX_W+:INDEX_W];
        wire [INDEX_W-1:0] index3 = group_index_reg[(n*GROUPS+3)*INDEX_W+:INDEX_W];
        wire take1 = sum1 < sum0;
        wire take3 = sum3 < sum2;
        wire [SUM_W-1:0] low_sum = take1 ? sum1 : sum0;
        wire [SUM_W-1:0] high_sum = take3 ? sum3 : sum2;
        wire take_high = high_sum < low_sum;
        wire [INDEX_W-1:0] first = take_high ? (take3 ? index3 : index2) : (take1 ? index1 : index0);
        wire [INDEX_W-1:0] last0 = group_last_reg[(n*GROUPS+0)*INDEX_W+:INDEX_W];
        wire [INDEX_W-1:0] last1 = group_last_reg[(n*GROUPS+1)*INDEX_W+:INDEX_W];
        wire [INDEX_W-1:0] last2 = group_last_reg[(n*GROUPS+2)*INDEX_W+:INDEX_W];
        wire [INDEX_W-1:0] last3 = group_last_reg[(n*GROUPS+3)*INDEX_W+:INDEX_W];
        wire [INDEX_W-1:0] last = (high_sum <= low_sum) ? ((sum3 <= sum2) ? last3 : last2) :
            ((sum1 <= sum0) ? last1 : last0);
        // The halving drops the low bit
        /* verilator lint_off UNUSEDSIGNAL */
        wire [INDEX_W:0] middle = {1'b0, first} + {1'b0, last} + 1'b1;
        /* verilator lint_on UNUSEDSIGNAL */

        always @(posedge clk) begin
          out_index[n*INDEX_W+:INDEX_W] <= CENTRE ? middle[INDEX_W:1] : first;
        end
      end else begin : g_two
        wire [  SUM_W-1:0] sum0 = group_sum_reg[(n*GROUPS+0)*SUM_W+:SUM_W];
        wire [  SUM_W-1:0] sum1 = group_sum_reg[(n*GROUPS+1)*SUM_W+:SUM_W];
        wire [INDEX_W-1:0] index0 = group_index_reg[(n*GROUPS+0)*INDEX_W+:INDEX_W];
        wire [INDEX_W-1:0] index1 = group_index_reg[(n*GROUPS+1)*INDEX_W+:INDEX_W];
        wire [INDEX_W-1:0] last0 = group_last_reg[(n*GROUPS+0)*INDEX_W+:INDEX_W];
        wire [INDEX_W-1:0] last1 = group_last_reg[(n*GROUPS+1)*INDEX_W+:INDEX_W];
        wire [INDEX_W-1:0] first = sum1 < sum0 ? index1 : index0;
        wire [INDEX_W-1:0] last = sum1 <= sum0 ? last1 : last0;
        // The halving drops the low bit
        /* verilator lint_off UNUSEDSIGNAL */
        wire [  INDEX_W:0] middle = {1'b0, first} + {1'b0, last} + 1'b1;
        /* verilator lint_on UNUSEDSIGNAL */

        always @(posedge clk) begin
          out_index[n*INDEX_W+:INDEX_W] <= CENTRE ? middle[INDEX_W:1] : first;
        end
      end
    end
  endgenerate

endmodule
