// Tracker preset product

`include "rk_defs.vh"

module rk_mimo_trk_turn #(
    parameter X_W   = 14,
    parameter SHIFT = 6,
    parameter OUT_W = 20
) (
    input  wire                    clk,
    input  wire                    sum_en,
    input  wire                    out_en,
    input  wire [       8*X_W-1:0] x,
    input  wire [8*`RK_COEF_W-1:0] n_x,
    input  wire [8*`RK_COEF_W-1:0] n_y,
    output reg  [     8*OUT_W-1:0] out
);

  localparam COEF_W = `RK_COEF_W;
  localparam COMPONENTS = 8;
  localparam SUM_W = X_W + COEF_W + 2;
  localparam TERMS = 4 * COEF_W + 1;
  localparam [SUM_W-1:0] HALF = 1 << (SHIFT - 1);

  reg [COMPONENTS*SUM_W-1:0] sum_reg;
  reg [COMPONENTS*SUM_W-1:0] carry_reg;

  genvar component;
  genvar product;

  generate
    for (component = 0; component < COMPONENTS; component = component + 1) begin : g_component
      localparam ENTRY = component / 2;
      localparam IMAG = component % 2;
      localparam ROW = ENTRY / 2;
      localparam COLUMN = ENTRY % 2;

      wire [TERMS*SUM_W-1:0] terms;
      wire [SUM_W-1:0] sum;
      wire [SUM_W-1:0] carry;

      // Form x(row, k) n(k, column) for k = 0 and 1, four real products per component, with
      // the inverse of the row
      for (product = 0; product < 4; product = product + 1) begin : g_product
        localparam K = product / 2;
        localparam X_IMAG = product % 2;
        localparam N_IMAG = (IMAG == 1) ? (1 - X_IMAG) : X_IMAG;
        localparam INVERT = (IMAG == 0) && (X_IMAG == 1);
        localparam X_INDEX = 2 * (2 * ROW + K) + X_IMAG;
        localparam N_INDEX = 2 * (2 * K + COLUMN) + N_IMAG;

        rk_mimo_trk_rows #(
            .X_W   (X_W),
            .M_W   (COEF_W),
            .OUT_W (SUM_W),
            .INVERT(INVERT ? 1 : 0)
        ) u_rows (
            .multiplicand(x[X_INDEX*X_W+:X_W]),
            .multiplier  ((ROW == 0) ? n_x[N_INDEX*COEF_W+:COEF_W] : n_y[N_INDEX*COEF_W+:COEF_W]),
            .rows        (terms[product*COEF_W*SUM_W+:COEF_W*SUM_W])
        );
      end

      assign terms[4*COEF_W*SUM_W+:SUM_W] = HALF;

      rk_mimo_csa #(
          .COUNT      (TERMS),
          .WIDTH      (SUM_W),
          .SPLIT_LEVEL(0)
      ) u_csa (
          .clk      (clk),
          .in_terms (terms),
          .out_sum  (sum),
          .out_carry(carry)
      );

      // Hold the sums until the next product is taken
      always @(posedge clk) begin
        if (sum_en) begin
          sum_reg[component*SUM_W+:SUM_W]   <= sum;
          carry_reg[component*SUM_W+:SUM_W] <= carry;
        end
      end

      // Resolve, drop the fraction and saturate
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SUM_W-1:0] total = sum_reg[component*SUM_W+:SUM_W] + carry_reg[component*SUM_W+:SUM_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [OUT_W-1:0] saturated;

      rk_rsat #(
          .IN_W (SUM_W - SHIFT),
          .OUT_W(OUT_W),
          .SHIFT(0)
      ) u_sat (
          .in_value (total[SUM_W-1:SHIFT]),
          .out_value(saturated),
          .overflow ()
      );

      always @(posedge clk) begin
        if (out_en) begin
          out[component*OUT_W+:OUT_W] <= saturated;
        end
      end
    end
  endgenerate

endmodule
