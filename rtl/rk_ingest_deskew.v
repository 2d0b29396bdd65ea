// Lane deskew, integer and fractional

module rk_ingest_deskew #(
    parameter LANE_SAMPLES = 16,
    parameter HISTORY      = 32
) (
    input  wire                                clk,
    input  wire [(HISTORY+LANE_SAMPLES)*8-1:0] window,
    input  wire [                         4:0] delay,
    input  wire [                         3:0] fraction,
    output wire [         LANE_SAMPLES*12-1:0] s
);

  localparam ADC_W = 8;

  genvar lane;

  generate
    for (lane = 0; lane < LANE_SAMPLES; lane = lane + 1) begin : g_lane
      reg        [ADC_W-1:0] a;
      reg        [ADC_W-1:0] b;
      reg signed [  ADC_W:0] diff_reg;
      reg        [ADC_W-1:0] a_reg;
      reg        [      4:0] fraction_reg;
      reg        [     11:0] product_reg;
      reg        [ADC_W-1:0] a_d1_reg;
      reg        [     11:0] s_reg;

      wire       [     31:0] a_index = HISTORY + lane - {27'd0, delay};

      // The sum wraps to 12 bits, which holds the exact result
      wire       [     11:0] diff_wide = {{3{diff_reg[ADC_W]}}, diff_reg};
      wire       [     11:0] fraction_wide = {7'd0, fraction_reg};
      wire       [     11:0] a_scaled = {a_d1_reg, 4'd0};

      // Pick the delayed sample and its older neighbour
      always @* begin
        a = window[a_index*ADC_W+:ADC_W];
        b = window[(a_index-1)*ADC_W+:ADC_W];
      end

      always @(posedge clk) begin
        a_reg        <= a;
        diff_reg     <= $signed({b[ADC_W-1], b}) - $signed({a[ADC_W-1], a});
        fraction_reg <= {1'b0, fraction};
      end

      // Weight the difference by the fraction
      always @(posedge clk) begin
        product_reg <= diff_wide * fraction_wide;
        a_d1_reg    <= a_reg;
      end

      always @(posedge clk) begin
        s_reg <= a_scaled + product_reg;
      end

      assign s[lane*12+:12] = s_reg;
    end
  endgenerate

endmodule
