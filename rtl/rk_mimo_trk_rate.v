// Tracker rate and update

`include "rk_defs.vh"

module rk_mimo_trk_rate (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    last,
    input  wire                    qam16,
    input  wire                    freeze,
    input  wire                    exchange,
    input  wire                    preset,
    input  wire [        8*24-1:0] preset_rate,
    input  wire [        4*24-1:0] preset_skew,
    input  wire                    qam16_late,
    input  wire [        8*24-1:0] step,
    input  wire [        8*12-1:0] leak,
    input  wire [4*`RK_COEF_W-1:0] r_re,
    input  wire [4*`RK_COEF_W-1:0] r_im,
    output wire [        8*24-1:0] current_rate,
    output wire [        8*20-1:0] update
);

  localparam COMPONENTS = 8;
  localparam COEF_W = `RK_COEF_W;
  localparam STEP_W = 24;
  localparam LEAK_W = 12;
  localparam RATE_W = 24;
  localparam RATE_SHIFT = 8;
  localparam ROUNDED_W = RATE_W - RATE_SHIFT;
  localparam ACC_W = 20;
  localparam RATE_SUM_W = RATE_W + 2;
  localparam UPD_W = STEP_W + 3;
  localparam PRODUCT_W = STEP_W + COEF_W;
  localparam TURN_W = PRODUCT_W + 2;
  localparam TURN_FRACTION = 12;
  localparam TURN_TERMS = 6 * COEF_W + 6;
  localparam [TURN_W-1:0] TURN_BIAS = (1 << TURN_FRACTION) + (1 << (TURN_FRACTION - 1)) - 1;

  // Places of the 16QAM skew values in the step and the rate
  localparam STEP_P = 1;
  localparam STEP_A = 2;
  localparam STEP_B = 3;
  localparam STEP_Q = 7;

  reg  [COMPONENTS*RATE_W-1:0] rate_reg;

  wire [           RATE_W-1:0] rate     [0:COMPONENTS-1];

  genvar component;

  generate
    for (component = 0; component < COMPONENTS; component = component + 1) begin : g_rate_word
      assign rate[component] = rate_reg[component*RATE_W+:RATE_W];
    end
  endgenerate

  // Rate as the block uses it, after an exchange or a preset of the block
  // The 16QAM exchange negates a. sat_24(-a) is ~a + 1 except at the most negative a, and the
  // rounding of -a by 8 is ~(a >> 8) + 1 less the carry of a + 127, which a compare gives.
  wire [RATE_W-1:0] rate_p = preset ? preset_skew[0*RATE_W+:RATE_W] :
      (exchange ? rate[STEP_Q] : rate[STEP_P]);
  wire [RATE_W-1:0] rate_q = preset ? preset_skew[3*RATE_W+:RATE_W] :
      (exchange ? rate[STEP_P] : rate[STEP_Q]);
  wire [RATE_W-1:0] rate_a = preset ? preset_skew[1*RATE_W+:RATE_W] : rate[STEP_A];
  wire [RATE_W-1:0] rate_b = preset ? preset_skew[2*RATE_W+:RATE_W] : rate[STEP_B];
  wire negate_a = exchange && qam16;
  wire rate_a_most_negative = rate_a == {1'b1, {(RATE_W - 1) {1'b0}}};
  wire rate_a_low_half = rate_a[RATE_SHIFT-1:0] <= 8'd128;

  wire [ROUNDED_W-1:0] rounded_p = rate_p[RATE_W-1:RATE_SHIFT];
  wire [ROUNDED_W-1:0] rounded_q = rate_q[RATE_W-1:RATE_SHIFT];
  wire [ROUNDED_W-1:0] rounded_a = negate_a ? ~rate_a[RATE_W-1:RATE_SHIFT] :
      rate_a[RATE_W-1:RATE_SHIFT];
  wire [ROUNDED_W-1:0] rounded_b = rate_b[RATE_W-1:RATE_SHIFT];
  wire round_p = rate_p[RATE_SHIFT-1];
  wire round_q = rate_q[RATE_SHIFT-1];
  wire round_a = negate_a ? rate_a_low_half : rate_a[RATE_SHIFT-1];
  wire round_b = rate_b[RATE_SHIFT-1];

  // Update the rate on the last beat of a block
  wire [COMPONENTS*RATE_W-1:0] rate_next;
  wire [COMPONENTS*ACC_W-1:0] qpsk_update;

  generate
    for (component = 0; component < COMPONENTS; component = component + 1) begin : g_rate
      localparam SKEW = (component == STEP_P) || (component == STEP_A) || (component == STEP_B) ||
          (component == STEP_Q);

      wire signed [STEP_W-1:0] step_value = step[component*STEP_W+:STEP_W];
      wire signed [LEAK_W-1:0] leak_value = leak[component*LEAK_W+:LEAK_W];
      wire [RATE_W-1:0] qpsk_rate = preset ? preset_rate[component*RATE_W+:RATE_W] :
          (exchange ? rate[component^4] : rate[component]);
      wire [RATE_W-1:0] skew_rate = (component == STEP_P) ? rate_p :
          ((component == STEP_Q) ? rate_q : ((component == STEP_A) ? rate_a :
          ((component == STEP_B) ? rate_b : rate[component])));
      wire negate = (component == STEP_A) && negate_a;
      wire [RATE_W-1:0] base = qam16 ? (negate ? ~skew_rate : skew_rate) : qpsk_rate;
      wire base_one = negate && !rate_a_most_negative;
      wire take_step = !freeze && (!qam16 || SKEW);
      wire take_leak = !freeze && !qam16;
      wire [RATE_SUM_W-1:0] step_term = take_step ?
          {{(RATE_SUM_W - STEP_W) {step_value[STEP_W-1]}}, step_value} : {RATE_SUM_W{1'b0}};
      wire [RATE_SUM_W-1:0] leak_term = take_leak ?
          {{(RATE_SUM_W - LEAK_W) {leak_value[LEAK_W-1]}}, leak_value} : {RATE_SUM_W{1'b0}};
      wire [RATE_SUM_W-1:0] rate_sum;
      wire [RATE_SUM_W-1:0] rate_carry;
      wire [RATE_SUM_W-1:0] rate_total = rate_sum + rate_carry;

      rk_mimo_csa #(
          .COUNT      (4),
          .WIDTH      (RATE_SUM_W),
          .SPLIT_LEVEL(0)
      ) u_rate_csa (
          .clk(clk),
          .in_terms({
            {{(RATE_SUM_W - 1) {1'b0}}, base_one},
            leak_term,
            step_term,
            {{(RATE_SUM_W - RATE_W) {base[RATE_W-1]}}, base}
          }),
          .out_sum(rate_sum),
          .out_carry(rate_carry)
      );

      rk_rsat #(
          .IN_W (RATE_SUM_W),
          .OUT_W(RATE_W),
          .SHIFT(0)
      ) u_rate_sat (
          .in_value (rate_total),
          .out_value(rate_next[component*RATE_W+:RATE_W]),
          .overflow ()
      );

      // Negate the QPSK step, the leak and the rounded rate as inverted terms and a constant
      wire [ROUNDED_W-1:0] rate_rounded = qpsk_rate[RATE_W-1:RATE_SHIFT];
      wire [UPD_W-1:0] negate_sum;
      wire [UPD_W-1:0] negate_carry;
      wire [UPD_W-1:0] negated = negate_sum + negate_carry;

      rk_mimo_csa #(
          .COUNT      (4),
          .WIDTH      (UPD_W),
          .SPLIT_LEVEL(0)
      ) u_negate (
          .clk(clk),
          .in_terms({
            {{(UPD_W - 2) {1'b0}}, 1'b1, !qpsk_rate[RATE_SHIFT-1]},
            ~{{(UPD_W - ROUNDED_W) {rate_rounded[ROUNDED_W-1]}}, rate_rounded},
            ~{{(UPD_W - LEAK_W) {leak_value[LEAK_W-1]}}, leak_value},
            ~{{(UPD_W - STEP_W) {step_value[STEP_W-1]}}, step_value}
          }),
          .out_sum(negate_sum),
          .out_carry(negate_carry)
      );

      rk_rsat #(
          .IN_W (UPD_W),
          .OUT_W(ACC_W),
          .SHIFT(0)
      ) u_update_sat (
          .in_value (negated),
          .out_value(qpsk_update[component*ACC_W+:ACC_W]),
          .overflow ()
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      rate_reg <= {COMPONENTS * RATE_W{1'b0}};
    end else if (last) begin
      rate_reg <= rate_next;
    end
  end

  // Turn the 16QAM step and rate by the matrix of the block
  // With S' = [jp', a' + jb'; -a' + jb', jq'] and each value v' = v + rnd_8(w), the product S' R
  // is formed as the rows of S R, of (w >> 8) R and of the rounding bit times R.
  reg  [COMPONENTS*TURN_W-1:0] turn_sum_reg;
  reg  [COMPONENTS*TURN_W-1:0] turn_carry_reg;
  reg  [ COMPONENTS*ACC_W-1:0] qpsk_update_reg;
  reg  [ COMPONENTS*ACC_W-1:0] update_reg;
  wire [ COMPONENTS*ACC_W-1:0] turn_update;

  generate
    for (component = 0; component < COMPONENTS; component = component + 1) begin : g_turn
      localparam ENTRY = component / 2;
      localparam IMAG = component % 2;
      localparam ROW = ENTRY / 2;
      localparam COLUMN = ENTRY % 2;
      localparam DIAGONAL_ENTRY = 2 * ROW + COLUMN;
      localparam OTHER_ENTRY = 2 * (1 - ROW) + COLUMN;
      localparam DIAGONAL_STEP = (ROW == 0) ? STEP_P : STEP_Q;

      wire signed [COEF_W-1:0] diagonal_re = r_re[DIAGONAL_ENTRY*COEF_W+:COEF_W];
      wire signed [COEF_W-1:0] diagonal_im = r_im[DIAGONAL_ENTRY*COEF_W+:COEF_W];
      wire signed [COEF_W-1:0] other_re = r_re[OTHER_ENTRY*COEF_W+:COEF_W];
      wire signed [COEF_W-1:0] other_im = r_im[OTHER_ENTRY*COEF_W+:COEF_W];

      // Products of the real part take R im for jp and b, and R re for a
      wire signed [COEF_W-1:0] diagonal_coef = (IMAG == 1) ? diagonal_re : diagonal_im;
      wire signed [COEF_W-1:0] a_coef = (IMAG == 1) ? other_im : other_re;
      wire signed [COEF_W-1:0] b_coef = (IMAG == 1) ? other_re : other_im;

      wire [TURN_TERMS*TURN_W-1:0] terms;
      wire [TURN_W-1:0] turn_sum;
      wire [TURN_W-1:0] turn_carry;
      wire [2:0] rounding_ones;

      genvar product;

      // Form -(S' R), with jp R and b R inverted in the imaginary part and a R in row x
      for (product = 0; product < 3; product = product + 1) begin : g_product
        localparam INVERT = (product == 1) ? (ROW == 0) : (IMAG == 1);

        wire [STEP_W-1:0] step_value = (product == 0) ? step[DIAGONAL_STEP*STEP_W+:STEP_W] :
            ((product == 1) ? step[STEP_A*STEP_W+:STEP_W] : step[STEP_B*STEP_W+:STEP_W]);
        wire [ROUNDED_W-1:0] rate_value = (product == 0) ? ((ROW == 0) ? rounded_p : rounded_q) :
            ((product == 1) ? rounded_a : rounded_b);
        wire rate_round = (product == 0) ? ((ROW == 0) ? round_p : round_q) :
            ((product == 1) ? round_a : round_b);
        wire [COEF_W-1:0] coef = (product == 0) ? diagonal_coef :
            ((product == 1) ? a_coef : b_coef);
        wire [TURN_W-1:0] coef_term = {{(TURN_W - COEF_W) {coef[COEF_W-1]}}, coef};

        rk_mimo_trk_rows #(
            .X_W   (STEP_W),
            .M_W   (COEF_W),
            .OUT_W (TURN_W),
            .INVERT(INVERT)
        ) u_step_rows (
            .multiplicand(step_value),
            .multiplier  (coef),
            .rows        (terms[(2*product)*COEF_W*TURN_W+:COEF_W*TURN_W])
        );

        rk_mimo_trk_rows #(
            .X_W   (ROUNDED_W),
            .M_W   (COEF_W),
            .OUT_W (TURN_W),
            .INVERT(INVERT)
        ) u_rate_rows (
            .multiplicand(rate_value),
            .multiplier  (coef),
            .rows        (terms[(2*product+1)*COEF_W*TURN_W+:COEF_W*TURN_W])
        );

        // Add the rounding bit of the rate times R, negated as ~R + 1
        assign terms[(6*COEF_W+product)*TURN_W+:TURN_W] = !rate_round ? {TURN_W{1'b0}} :
            ((INVERT == 1) ? ~coef_term : coef_term);
        assign rounding_ones[product] = rate_round && (INVERT == 1);
      end

      // Add -4096 L and the bias
      // Rounding the negated sum down by 12 with a half less one gives -(rnd_12(S' R) + L). The
      // bias also holds the one that completes the inverted leak above the fraction.
      wire signed [LEAK_W-1:0] leak_value = leak[component*LEAK_W+:LEAK_W];

      assign terms[(6*COEF_W+3)*TURN_W+:TURN_W] = {
        ~{{(TURN_W - TURN_FRACTION - LEAK_W) {leak_value[LEAK_W-1]}}, leak_value},
        {TURN_FRACTION{1'b0}}
      };
      assign terms[(6*COEF_W+4)*TURN_W+:TURN_W] = TURN_BIAS;
      assign terms[(6*COEF_W+5)*TURN_W+:TURN_W] = {
        {(TURN_W - 2) {1'b0}},
        {1'b0, rounding_ones[0]} + {1'b0, rounding_ones[1]} + {1'b0, rounding_ones[2]}
      };

      rk_mimo_csa #(
          .COUNT      (TURN_TERMS),
          .WIDTH      (TURN_W),
          .SPLIT_LEVEL(0)
      ) u_turn_csa (
          .clk      (clk),
          .in_terms (terms),
          .out_sum  (turn_sum),
          .out_carry(turn_carry)
      );

      always @(posedge clk) begin
        turn_sum_reg[component*TURN_W+:TURN_W]   <= turn_sum;
        turn_carry_reg[component*TURN_W+:TURN_W] <= turn_carry;
      end

      // Resolve and saturate the 16QAM update
      // The fraction below the rounding point is dropped
      /* verilator lint_off UNUSEDSIGNAL */
      wire [TURN_W-1:0] turned = turn_sum_reg[component*TURN_W+:TURN_W] +
          turn_carry_reg[component*TURN_W+:TURN_W];
      /* verilator lint_on UNUSEDSIGNAL */

      rk_rsat #(
          .IN_W (TURN_W - TURN_FRACTION),
          .OUT_W(ACC_W),
          .SHIFT(0)
      ) u_turn_sat (
          .in_value (turned[TURN_W-1:TURN_FRACTION]),
          .out_value(turn_update[component*ACC_W+:ACC_W]),
          .overflow ()
      );
    end
  endgenerate

  // Pick the update of the block format
  always @(posedge clk) begin
    qpsk_update_reg <= qpsk_update;
    update_reg <= qam16_late ? turn_update : qpsk_update_reg;
  end

  assign update = update_reg;
  assign current_rate = rate_reg;

endmodule
