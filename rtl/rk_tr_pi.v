// PI loop filter

module rk_tr_pi #(
    parameter GN_W    = 14,
    parameter DELTA_W = 15,
    parameter INTEG_W = 34,
    parameter RES     = 9
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       restart_req,
    input  wire                       wide_gear,
    input  wire        [         3:0] cfg_kp_wide,
    input  wire        [         3:0] cfg_ki_wide,
    input  wire        [         3:0] cfg_kp_narrow,
    input  wire        [         3:0] cfg_ki_narrow,
    input  wire signed [    GN_W-1:0] err,
    input  wire                       preset_load,
    input  wire                       track_update,
    input  wire signed [ DELTA_W-1:0] preset,
    output wire signed [INTEG_W-17:0] integ_held,
    output wire signed [ DELTA_W-1:0] track_delta
);

  localparam signed [DELTA_W-1:0] DELTA_MAX = 15'sd8389;
  localparam signed [INTEG_W-1:0] INTEG_MAX = 34'sd549781504;
  localparam signed [INTEG_W-17:0] LOOP_MAX = 18'sd8389;

  integer delta_stage;

  reg [3:0] kp_reg;
  reg [3:0] ki_reg;
  reg signed [INTEG_W-1:0] integ_reg;
  reg signed [INTEG_W-1:0] inc_reg;
  reg signed [INTEG_W-1:0] inc_high_reg;
  reg signed [INTEG_W-1:0] inc_low_reg;
  reg signed [INTEG_W-1:0] prop_reg[2:3];
  reg signed [DELTA_W-1:0] track_delta_reg[4:RES];

  wire signed [INTEG_W-1:0] err_ext = {{(INTEG_W - GN_W) {err[GN_W-1]}}, err};
  wire signed [INTEG_W-1:0] inc_next = err_ext <<< (5'd16 - {1'b0, ki_reg});
  wire signed [INTEG_W-1:0] integ_sum = integ_reg + inc_reg;
  wire signed [INTEG_W-1:0] integ_high = integ_reg + inc_high_reg;
  wire signed [INTEG_W-1:0] integ_low = integ_reg + inc_low_reg;
  // The low half of the sum is the integrator fraction
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [INTEG_W-1:0] loop_sum = integ_reg + prop_reg[3];
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [INTEG_W-17:0] loop_delta = loop_sum[INTEG_W-1:16];
  wire signed [INTEG_W-1:0] preset_integ = {
    {(INTEG_W - DELTA_W - 16) {preset[DELTA_W-1]}}, preset, 16'd0
  };

  // Pick the gear of the block
  always @(posedge clk) begin
    kp_reg <= wide_gear ? cfg_kp_wide : cfg_kp_narrow;
    ki_reg <= wide_gear ? cfg_ki_wide : cfg_ki_narrow;
  end

  // Scale the error by the gear shifts
  always @(posedge clk) begin
    inc_reg      <= inc_next;
    inc_high_reg <= inc_next - INTEG_MAX;
    inc_low_reg  <= inc_next + INTEG_MAX;
    prop_reg[2]  <= err_ext <<< (5'd19 - {1'b0, kp_reg});
    prop_reg[3]  <= prop_reg[2];
  end

  // Integrate with a clamp. A preset is loaded with its result, and a hold
  // keeps the integrator.
  always @(posedge clk) begin
    if (!rst_n || restart_req) begin
      integ_reg <= {INTEG_W{1'b0}};
    end else if (preset_load) begin
      integ_reg <= preset_integ;
    end else if (track_update) begin
      if (!integ_high[INTEG_W-1]) begin
        integ_reg <= INTEG_MAX;
      end else if (integ_low[INTEG_W-1]) begin
        integ_reg <= -INTEG_MAX;
      end else begin
        integ_reg <= integ_sum;
      end
    end
  end

  // Proportional plus integral, clamped
  always @(posedge clk) begin
    if (loop_delta > LOOP_MAX) begin
      track_delta_reg[4] <= DELTA_MAX;
    end else if (loop_delta < -LOOP_MAX) begin
      track_delta_reg[4] <= -DELTA_MAX;
    end else begin
      track_delta_reg[4] <= loop_delta[DELTA_W-1:0];
    end
    for (delta_stage = 5; delta_stage <= RES; delta_stage = delta_stage + 1) begin
      track_delta_reg[delta_stage] <= track_delta_reg[delta_stage-1];
    end
  end

  assign integ_held  = integ_reg[INTEG_W-1:16];
  assign track_delta = track_delta_reg[RES];

endmodule
