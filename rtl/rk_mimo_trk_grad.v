// Tracker gradient sums

module rk_mimo_trk_grad #(
    parameter SY = 30
) (
    input  wire                clk,
    input  wire [SY*16*34-1:0] gradient,
    input  wire                first,
    input  wire                qam16,
    input  wire [         3:0] shift,
    input  wire                qam16_late,
    input  wire [         3:0] shift_late,
    output wire [    8*24-1:0] step
);

  localparam COMPONENTS = 8;
  localparam GRAD_W = 34;
  localparam STEP_BASE = 10;
  localparam STEP_W = GRAD_W - STEP_BASE;
  localparam GRAD_TERMS = 2 * SY;

  wire [                  4:0] start_shift = {1'b0, shift} + STEP_BASE[4:0];
  wire [                  4:0] late_shift = {1'b0, shift_late} + STEP_BASE[4:0];
  wire [           GRAD_W-1:0] grad_half = {{(GRAD_W - 1) {1'b0}}, 1'b1} << (start_shift - 5'd1);
  wire [           GRAD_W-1:0] grad_pair_half = {{(GRAD_W - 1) {1'b0}}, 1'b1} << start_shift;

  wire [COMPONENTS*GRAD_W-1:0] grad_sum;
  wire [COMPONENTS*GRAD_W-1:0] grad_carry;
  reg  [COMPONENTS*GRAD_W-1:0] acc_sum_reg;
  reg  [COMPONENTS*GRAD_W-1:0] acc_carry_reg;
  reg  [COMPONENTS*GRAD_W-1:0] total_reg;
  reg  [COMPONENTS*STEP_W-1:0] step_reg;

  genvar component;

  generate
    for (component = 0; component < COMPONENTS; component = component + 1) begin : g_grad
      localparam ENTRY = component / 2;
      localparam IMAG = component % 2;

      // In 16QAM xy re and xy im gather the skew pair a and b, which also take the yx sums
      localparam PAIR = (component == 2) || (component == 3);
      localparam PARTNER = component + 2;
      localparam NEGATE_PARTNER = (component == 2);

      wire [GRAD_TERMS*GRAD_W-1:0] terms;
      wire [GRAD_W-1:0] acc_sum;
      wire [GRAD_W-1:0] acc_carry;
      wire pair_mode = PAIR && qam16;
      wire [GRAD_W-1:0] start_sum = !first ? acc_sum_reg[component*GRAD_W+:GRAD_W] :
          (pair_mode ? grad_pair_half : grad_half);
      wire [GRAD_W-1:0] start_carry = !first ? acc_carry_reg[component*GRAD_W+:GRAD_W] :
          {GRAD_W{1'b0}};
      wire signed [GRAD_W-1:0] total = total_reg[component*GRAD_W+:GRAD_W];
      wire [4:0] total_shift = late_shift + {4'd0, PAIR && qam16_late};
      // The step fits its word after the smallest shift
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [GRAD_W-1:0] shifted = total >>> total_shift;
      /* verilator lint_on UNUSEDSIGNAL */

      genvar term;
      for (term = 0; term < SY; term = term + 1) begin : g_term
        assign terms[(2*term)*GRAD_W+:GRAD_W] = gradient[(term*16+ENTRY*4+2*IMAG)*GRAD_W+:GRAD_W];
        assign terms[(2*term+1)*GRAD_W+:GRAD_W] =
            gradient[(term*16+ENTRY*4+2*IMAG+1)*GRAD_W+:GRAD_W];
      end

      // Reduce the beat
      rk_mimo_csa #(
          .COUNT      (GRAD_TERMS),
          .WIDTH      (GRAD_W),
          .SPLIT_LEVEL(0)
      ) u_csa (
          .clk      (clk),
          .in_terms (terms),
          .out_sum  (grad_sum[component*GRAD_W+:GRAD_W]),
          .out_carry(grad_carry[component*GRAD_W+:GRAD_W])
      );

      // Accumulate the beats in carry-save form, starting from the rounding half
      if (PAIR) begin : g_pair
        wire [GRAD_W-1:0] partner_sum = grad_sum[PARTNER*GRAD_W+:GRAD_W];
        wire [GRAD_W-1:0] partner_carry = grad_carry[PARTNER*GRAD_W+:GRAD_W];
        wire [GRAD_W-1:0] extra_sum = !qam16 ? {GRAD_W{1'b0}} :
            (NEGATE_PARTNER ? ~partner_sum : partner_sum);
        wire [GRAD_W-1:0] extra_carry = !qam16 ? {GRAD_W{1'b0}} :
            (NEGATE_PARTNER ? ~partner_carry : partner_carry);
        wire [GRAD_W-1:0] extra_one = {{(GRAD_W - 2) {1'b0}}, qam16 && NEGATE_PARTNER, 1'b0};

        // Subtract the partner as ~sum + ~carry + 2
        rk_mimo_csa #(
            .COUNT      (7),
            .WIDTH      (GRAD_W),
            .SPLIT_LEVEL(0)
        ) u_acc_csa (
            .clk(clk),
            .in_terms({
              extra_one,
              extra_carry,
              extra_sum,
              start_carry,
              start_sum,
              grad_carry[component*GRAD_W+:GRAD_W],
              grad_sum[component*GRAD_W+:GRAD_W]
            }),
            .out_sum(acc_sum),
            .out_carry(acc_carry)
        );
      end else begin : g_single
        rk_mimo_csa #(
            .COUNT      (4),
            .WIDTH      (GRAD_W),
            .SPLIT_LEVEL(0)
        ) u_acc_csa (
            .clk(clk),
            .in_terms({
              start_carry,
              start_sum,
              grad_carry[component*GRAD_W+:GRAD_W],
              grad_sum[component*GRAD_W+:GRAD_W]
            }),
            .out_sum(acc_sum),
            .out_carry(acc_carry)
        );
      end

      // Resolve the sum, then shift it in a stage of its own
      always @(posedge clk) begin
        acc_sum_reg[component*GRAD_W+:GRAD_W] <= acc_sum;
        acc_carry_reg[component*GRAD_W+:GRAD_W] <= acc_carry;
        total_reg[component*GRAD_W+:GRAD_W] <= acc_sum_reg[component*GRAD_W+:GRAD_W] +
            acc_carry_reg[component*GRAD_W+:GRAD_W];
        step_reg[component*STEP_W+:STEP_W] <= shifted[STEP_W-1:0];
      end
    end
  endgenerate

  assign step = step_reg;

endmodule
