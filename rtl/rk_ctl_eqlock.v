// Equalizer lock from the decision error

`include "rk_defs.vh"

module rk_ctl_eqlock #(
    parameter SYMBOLS = 30
) (
    input wire clk,
    input wire dp_rst_n,
    input wire cfg_qam16,

    // Beat at the monitor input stage
    input wire                 in_valid,
    input wire                 in_first,
    input wire                 in_qam16,
    input wire [  SYMBOLS-1:0] known,
    input wire [SYMBOLS*4-1:0] dec_x,
    input wire [SYMBOLS*4-1:0] dec_y,

    // Error power of the same beat, 2 + LEVELS cycles later, with tag bits 3:0
    input wire        err_valid,
    input wire        err_first,
    input wire        err_last,
    input wire [ 3:0] err_tag,
    input wire [29:0] power_x,
    input wire [29:0] power_y,

    output reg lock_qam16,
    output reg lock
);

  localparam TERMS = 2 * SYMBOLS;
  localparam LEVELS = (TERMS > 128) ? 8 : ((TERMS > 64) ? 7 : 6);
  localparam COUNT_W = LEVELS + 1;
  localparam WINDOW_COUNT_W = 12;
  localparam ERROR_W = 34;
  localparam ENERGY_W = 33;
  localparam RATIO_W = ERROR_W + 4;
  localparam [COUNT_W-1:0] TERM_COUNT = TERMS[COUNT_W-1:0];
  localparam [3:0] WINDOW_LAST = 4'd15;

  genvar pol;
  genvar term;
  genvar level;
  genvar node;

  // Follow the mode of the block on the monitor, the active mode during reset
  always @(posedge clk) begin
    if (!dp_rst_n) begin
      lock_qam16 <= cfg_qam16;
    end else if (in_valid & in_first) begin
      lock_qam16 <= in_qam16;
    end
  end

  wire [1:0] above;
  wire [1:0] below;
  wire       judged;

  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_pol
      wire [SYMBOLS*4-1:0] dec = (pol == 1) ? dec_y : dec_x;
      wire [29:0] power = (pol == 1) ? power_y : power_x;

      // Mark the QPSK and outer levels of each dimension
      reg [TERMS-1:0] qpsk_reg;
      reg [TERMS-1:0] outer_reg;

      for (term = 0; term < TERMS; term = term + 1) begin : g_term
        localparam SYMBOL = term / 2;
        localparam PART = term % 2;

        wire [1:0] code = dec[SYMBOL*4+2*PART+:2];

        always @(posedge clk) begin
          qpsk_reg[term]  <= ~in_qam16 | known[SYMBOL];
          outer_reg[term] <= in_qam16 & ~known[SYMBOL] & (code[1] ~^ code[0]);
        end
      end

      // Count the marks, one adder level per stage
      for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
        localparam COUNT = (TERMS + (1 << level) - 1) >> level;
        localparam LW = level + 1;

        wire [COUNT*LW-1:0] qpsk_sums;
        wire [COUNT*LW-1:0] outer_sums;

        if (level == 0) begin : g_leaf
          assign qpsk_sums  = qpsk_reg;
          assign outer_sums = outer_reg;
        end else begin : g_add
          localparam IN_COUNT = (TERMS + (1 << (level - 1)) - 1) >> (level - 1);
          localparam IW = LW - 1;

          reg [COUNT*LW-1:0] qpsk_reg_sum;
          reg [COUNT*LW-1:0] outer_reg_sum;

          for (node = 0; node < COUNT; node = node + 1) begin : g_node
            if (2 * node + 1 < IN_COUNT) begin : g_pair
              always @(posedge clk) begin
                qpsk_reg_sum[node*LW+:LW] <= {1'b0, g_level[level-1].qpsk_sums[2*node*IW+:IW]} +
                    {1'b0, g_level[level-1].qpsk_sums[(2*node+1)*IW+:IW]};
                outer_reg_sum[node*LW+:LW] <= {1'b0, g_level[level-1].outer_sums[2*node*IW+:IW]} +
                    {1'b0, g_level[level-1].outer_sums[(2*node+1)*IW+:IW]};
              end
            end else begin : g_pass
              always @(posedge clk) begin
                qpsk_reg_sum[node*LW+:LW]  <= {1'b0, g_level[level-1].qpsk_sums[2*node*IW+:IW]};
                outer_reg_sum[node*LW+:LW] <= {1'b0, g_level[level-1].outer_sums[2*node*IW+:IW]};
              end
            end
          end

          assign qpsk_sums  = qpsk_reg_sum;
          assign outer_sums = outer_reg_sum;
        end
      end

      // Split the beat into QPSK, outer and inner dimensions
      wire [COUNT_W-1:0] qpsk_count = g_level[LEVELS].qpsk_sums;
      wire [COUNT_W-1:0] outer_count = g_level[LEVELS].outer_sums;

      reg  [COUNT_W-1:0] beat_qpsk_reg;
      reg  [COUNT_W-1:0] beat_outer_reg;
      reg  [COUNT_W-1:0] beat_inner_reg;

      always @(posedge clk) begin
        beat_qpsk_reg  <= qpsk_count;
        beat_outer_reg <= outer_count;
        beat_inner_reg <= TERM_COUNT - qpsk_count - outer_count;
      end

      // Sum the window of 16 tags
      wire start = err_first & (err_tag == 4'd0);

      reg [WINDOW_COUNT_W-1:0] window_qpsk_reg;
      reg [WINDOW_COUNT_W-1:0] window_outer_reg;
      reg [WINDOW_COUNT_W-1:0] window_inner_reg;
      reg [ERROR_W-1:0] window_error_reg;

      always @(posedge clk) begin
        if (err_valid) begin
          window_qpsk_reg <= (start ? {WINDOW_COUNT_W{1'b0}} : window_qpsk_reg) +
              {{(WINDOW_COUNT_W - COUNT_W) {1'b0}}, beat_qpsk_reg};
          window_outer_reg <= (start ? {WINDOW_COUNT_W{1'b0}} : window_outer_reg) +
              {{(WINDOW_COUNT_W - COUNT_W) {1'b0}}, beat_outer_reg};
          window_inner_reg <= (start ? {WINDOW_COUNT_W{1'b0}} : window_inner_reg) +
              {{(WINDOW_COUNT_W - COUNT_W) {1'b0}}, beat_inner_reg};
          window_error_reg <= (start ? {ERROR_W{1'b0}} : window_error_reg) +
              {{(ERROR_W - 30) {1'b0}}, power};
        end
      end

      // Scale the counts by the squared levels, 9 * 2^16, 2^16 and 572^2 = 2^18 + 2^16 - 2^9 + 2^4
      reg [15:0] outer_nine_reg;
      reg [WINDOW_COUNT_W-1:0] inner_reg;
      reg [30:0] qpsk_high_reg;
      reg [20:0] qpsk_low_reg;
      reg [ERROR_W-1:0] error_reg;

      always @(posedge clk) begin
        outer_nine_reg <= {1'b0, window_outer_reg, 3'd0} + {4'd0, window_outer_reg};
        inner_reg      <= window_inner_reg;
        qpsk_high_reg  <= {1'b0, window_qpsk_reg, 18'd0} + {3'd0, window_qpsk_reg, 16'd0};
        qpsk_low_reg   <= {window_qpsk_reg, 9'd0} - {5'd0, window_qpsk_reg, 4'd0};
        error_reg      <= window_error_reg;
      end

      reg [16:0] level_units_reg;
      reg [30:0] qpsk_energy_reg;
      reg [RATIO_W-1:0] error_16_reg;
      reg [RATIO_W-1:0] error_14_reg;

      always @(posedge clk) begin
        level_units_reg <= {1'b0, outer_nine_reg} + {5'd0, inner_reg};
        qpsk_energy_reg <= qpsk_high_reg - {10'd0, qpsk_low_reg};
        error_16_reg    <= {error_reg, 4'd0};
        error_14_reg    <= {error_reg, 4'd0} - {3'd0, error_reg, 1'b0};
      end

      reg [ENERGY_W-1:0] energy_reg;
      reg [ RATIO_W-1:0] lock_level_reg;
      reg [ RATIO_W-1:0] release_level_reg;

      always @(posedge clk) begin
        energy_reg        <= {level_units_reg, 16'd0} + {2'd0, qpsk_energy_reg};
        lock_level_reg    <= error_16_reg;
        release_level_reg <= error_14_reg;
      end

      // Compare D with 16 E and 14 E
      reg above_reg;
      reg below_reg;

      always @(posedge clk) begin
        above_reg <= {{(RATIO_W - ENERGY_W) {1'b0}}, energy_reg} >= lock_level_reg;
        below_reg <= {{(RATIO_W - ENERGY_W) {1'b0}}, energy_reg} < release_level_reg;
      end

      assign above[pol] = above_reg;
      assign below[pol] = below_reg;
    end
  endgenerate

  // Time the judgement of a closed window
  wire close = err_valid & err_last & (err_tag == WINDOW_LAST);

  rk_delay_ctl #(
      .WIDTH(1),
      .DEPTH(5)
  ) u_judge (
      .clk     (clk),
      .rst_n   (dp_rst_n),
      .in_data (close),
      .out_data(judged)
  );

  // Lock at D >= 16 E on both, release at D < 14 E on either
  always @(posedge clk) begin
    if (!dp_rst_n) begin
      lock <= 1'b0;
    end else if (judged) begin
      if (&above) begin
        lock <= 1'b1;
      end else if (|below) begin
        lock <= 1'b0;
      end
    end
  end

endmodule
