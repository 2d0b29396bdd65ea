// Registered eight-to-one adder stage

module rk_tr_sum8 #(
    parameter N_IN  = 64,
    parameter IN_W  = 28,
    parameter OUT_W = 31
) (
    input  wire                          clk,
    input  wire [         N_IN*IN_W-1:0] in_data,
    output wire [((N_IN+7)/8)*OUT_W-1:0] out_data
);

  localparam N_OUT = (N_IN + 7) / 8;

  genvar group;

  generate
    for (group = 0; group < N_OUT; group = group + 1) begin : g_group
      integer term;
      reg signed [OUT_W-1:0] sum_next;
      reg signed [OUT_W-1:0] sum_reg;

      // Sum up to eight sign-extended terms
      always @* begin
        sum_next = {OUT_W{1'b0}};
        for (term = 0; term < 8; term = term + 1) begin
          if (group * 8 + term < N_IN) begin
            sum_next = sum_next + {{(OUT_W - IN_W) {in_data[(group*8+term)*IN_W+IN_W-1]}},
                                   in_data[(group*8+term)*IN_W+:IN_W]};
          end
        end
      end

      always @(posedge clk) begin
        sum_reg <= sum_next;
      end

      assign out_data[group*OUT_W+:OUT_W] = sum_reg;
    end
  endgenerate

endmodule
