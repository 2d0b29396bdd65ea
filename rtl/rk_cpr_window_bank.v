// Window sums of several test phases

module rk_cpr_window_bank #(
    parameter COUNT = 120,
    parameter BANKS = 16,
    parameter IN_W  = 8,
    parameter OUT_W = 13
) (
    input  wire                             clk,
    input  wire [(COUNT+32)*BANKS*IN_W-1:0] in_metric,
    output wire [    COUNT*BANKS*OUT_W-1:0] out_sum
);

  genvar b;
  genvar n;

  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      wire [(COUNT+32)*IN_W-1:0] bank_in;
      wire [    COUNT*OUT_W-1:0] bank_out;

      // Gather one phase, sum it, scatter back
      for (n = 0; n < COUNT + 32; n = n + 1) begin : g_in
        assign bank_in[n*IN_W+:IN_W] = in_metric[(n*BANKS+b)*IN_W+:IN_W];
      end

      rk_cpr_window #(
          .COUNT(COUNT),
          .IN_W (IN_W),
          .OUT_W(OUT_W)
      ) u_window (
          .clk      (clk),
          .in_metric(bank_in),
          .out_sum  (bank_out)
      );

      for (n = 0; n < COUNT; n = n + 1) begin : g_out
        assign out_sum[(n*BANKS+b)*OUT_W+:OUT_W] = bank_out[n*OUT_W+:OUT_W];
      end
    end
  endgenerate

endmodule
