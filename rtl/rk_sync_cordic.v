// Vectoring CORDIC angle

`include "rk_sync_tab.vh"

module rk_sync_cordic #(
    parameter IN_W = 26
) (
    input  wire            clk,
    input  wire            rst_n,
    input  wire            start,
    input  wire [IN_W-1:0] in_x,
    input  wire [IN_W-1:0] in_y,
    output reg             done,
    output reg  [    17:0] angle
);

  localparam W = 28;
  localparam STEPS = 18;
  localparam [STEPS*18-1:0] ATAN = `RK_SYNC_ATAN;
  localparam [17:0] HALF_TURN = 18'h20000;

  reg                 busy_reg;
  reg         [  4:0] step_reg;
  reg signed  [W-1:0] x_reg;
  reg signed  [W-1:0] y_reg;
  reg         [ 17:0] z_reg;

  wire signed [W-1:0] start_x = {{(W - IN_W) {in_x[IN_W-1]}}, in_x};
  wire signed [W-1:0] start_y = {{(W - IN_W) {in_y[IN_W-1]}}, in_y};
  wire signed [W-1:0] x_shift = x_reg >>> step_reg;
  wire signed [W-1:0] y_shift = y_reg >>> step_reg;
  wire        [ 17:0] step_angle = ATAN[step_reg*18+:18];

  // Rotate once per cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      step_reg <= 5'd0;
      done <= 1'b0;
      angle <= 18'd0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy_reg <= 1'b1;
        step_reg <= 5'd0;
      end else if (busy_reg) begin
        if (step_reg == STEPS - 1) begin
          busy_reg <= 1'b0;
          done <= 1'b1;
          angle <= y_reg[W-1] ? z_reg - step_angle : z_reg + step_angle;
        end
        step_reg <= step_reg + 5'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      x_reg <= start_x[W-1] ? -start_x : start_x;
      y_reg <= start_x[W-1] ? -start_y : start_y;
      z_reg <= start_x[W-1] ? HALF_TURN : 18'd0;
    end else if (busy_reg) begin
      if (!y_reg[W-1]) begin
        x_reg <= x_reg + y_shift;
        y_reg <= y_reg - x_shift;
        z_reg <= z_reg + step_angle;
      end else begin
        x_reg <= x_reg - y_shift;
        y_reg <= y_reg + x_shift;
        z_reg <= z_reg - step_angle;
      end
    end
  end

endmodule
