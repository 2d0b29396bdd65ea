// Frequency word from the measured angles

module rk_sync_word (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        coarse_start,
    input  wire        fine_start,
    input  wire [17:0] angle,
    input  wire [20:0] word_now,
    output reg         done,
    output reg  [20:0] word
);

  localparam T_W = 29;
  localparam ACC_W = 26;
  localparam [ACC_W-1:0] RECIP = 26'd2236962;

  localparam [2:0] IDLE = 3'd0;
  localparam [2:0] SCALE = 3'd1;
  localparam [2:0] CYCLES = 3'd2;
  localparam [2:0] TOTAL = 3'd3;
  localparam [2:0] MULTIPLY = 3'd4;
  localparam [2:0] ROUND = 3'd5;

  reg [2:0] state_reg;
  reg [4:0] count_reg;
  reg signed [T_W-1:0] scaled_reg;
  reg signed [T_W-1:0] cycles_reg;
  reg signed [T_W-1:0] total_reg;
  reg signed [ACC_W-1:0] acc_reg;
  // The last product bit below the rounding bit is never read
  /* verilator lint_off UNUSEDSIGNAL */
  reg [27:0] low_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [17:0] angle_reg;

  wire signed [T_W-1:0] word_wide = {{(T_W - 21) {word_now[20]}}, word_now};
  wire signed [T_W-1:0] angle_wide = {{(T_W - 23) {angle_reg[17]}}, angle_reg, 5'd0};
  wire signed [ACC_W-1:0] addend = !total_reg[count_reg] ? {ACC_W{1'b0}} :
      (count_reg == 5'd27 ? -RECIP : RECIP);
  wire signed [ACC_W-1:0] acc_sum = acc_reg + addend;
  wire signed [ACC_W-1:0] rounded = acc_reg + {{(ACC_W - 1) {1'b0}}, low_reg[27]};

  function [20:0] saturate;
    input signed [ACC_W-1:0] value;
    begin
      if (value > 26'sd1048575) begin
        saturate = 21'h0FFFFF;
      end else if (value < -26'sd1048576) begin
        saturate = 21'h100000;
      end else begin
        saturate = value[20:0];
      end
    end
  endfunction

  // Form the coarse word at once and the fine word by a serial multiply by 1/120
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= IDLE;
      count_reg <= 5'd0;
      done <= 1'b0;
      word <= 21'd0;
    end else begin
      done <= 1'b0;
      case (state_reg)
        IDLE: begin
          if (coarse_start) begin
            done <= 1'b1;
            word <= {angle, 3'd0};
          end else if (fine_start) begin
            state_reg <= SCALE;
          end
        end
        SCALE: begin
          state_reg <= CYCLES;
        end
        CYCLES: begin
          state_reg <= TOTAL;
        end
        TOTAL: begin
          state_reg <= MULTIPLY;
          count_reg <= 5'd0;
        end
        MULTIPLY: begin
          count_reg <= count_reg + 5'd1;
          if (count_reg == 5'd27) begin
            state_reg <= ROUND;
          end
        end
        ROUND: begin
          state_reg <= IDLE;
          done <= 1'b1;
          word <= saturate(rounded);
        end
        default: begin
          state_reg <= IDLE;
        end
      endcase
    end
  end

  // Compute the fine word
  always @(posedge clk) begin
    case (state_reg)
      IDLE: begin
        angle_reg <= angle;
      end
      SCALE: begin
        scaled_reg <= (word_wide <<< 7) - (word_wide <<< 3);
      end
      CYCLES: begin
        cycles_reg <= (scaled_reg - angle_wide + 29'sd4194304) >>> 23;
      end
      TOTAL: begin
        total_reg <= (cycles_reg <<< 23) + angle_wide;
        acc_reg   <= {ACC_W{1'b0}};
      end
      MULTIPLY: begin
        acc_reg <= acc_sum >>> 1;
        low_reg <= {acc_sum[0], low_reg[27:1]};
      end
      default: begin
      end
    endcase
  end

endmodule
