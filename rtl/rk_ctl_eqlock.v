// Equalizer lock from the output power

`include "rk_defs.vh"

module rk_ctl_eqlock #(
    parameter SYMBOLS = 30
) (
    input wire clk,
    input wire dp_rst_n,
    input wire cfg_qam16,

    // Beat at the monitor input stage
    input wire                         in_valid,
    input wire                         in_first,
    input wire                         in_last,
    input wire [                  4:0] in_tag,
    input wire                         in_qam16,
    input wire [SYMBOLS*`RK_SYM_W-1:0] x_re,
    input wire [SYMBOLS*`RK_SYM_W-1:0] x_im,
    input wire [SYMBOLS*`RK_SYM_W-1:0] y_re,
    input wire [SYMBOLS*`RK_SYM_W-1:0] y_im,

    output reg lock_qam16,
    output reg lock
);

  localparam SYM_W = `RK_SYM_W;
  localparam PART_W = 8;
  localparam SQUARE_W = 15;
  localparam POWER_W = 16;
  localparam DISTANCE_W = 13;
  localparam SPREAD_W = 25;
  localparam LEVELS = (SYMBOLS > 64) ? 7 : ((SYMBOLS > 32) ? 6 : 5);
  localparam BEAT_W = SPREAD_W + LEVELS;
  localparam WINDOW_W = 36;
  localparam HALF_W = WINDOW_W / 2;
  localparam LATENCY = 5 + LEVELS;
  localparam [POWER_W:0] RADIUS = 17'd3379;
  localparam signed [POWER_W:0] DISTANCE_MAX = 4095;
  localparam signed [POWER_W:0] DISTANCE_MIN = -4096;
  localparam [4:0] WINDOW_LAST = 5'd31;
  localparam [WINDOW_W-1:0] LOCK_LEVEL = 36'd14614580480;
  localparam [WINDOW_W-1:0] RELEASE_LEVEL = 36'd16441403040;

  genvar pol;
  genvar symbol;
  genvar level;
  genvar node;

  // Delay the beat control to the beat sums
  wire       beat_valid;
  wire       beat_first;
  wire       beat_last;
  wire [4:0] beat_tag;
  wire       beat_qam16;

  rk_delay_ctl #(
      .WIDTH(9),
      .DEPTH(LATENCY)
  ) u_beat_ctl (
      .clk     (clk),
      .rst_n   (dp_rst_n),
      .in_data ({in_valid, in_first, in_last, in_tag, in_qam16}),
      .out_data({beat_valid, beat_first, beat_last, beat_tag, beat_qam16})
  );

  wire start = beat_first & (beat_tag == 5'd0);
  wire close = beat_valid & beat_last & (beat_tag == WINDOW_LAST);

  wire [1:0] under_lock;
  wire [1:0] over_release;

  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_pol
      // The power takes only the top 8 bits of each part
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SYMBOLS*SYM_W-1:0] re = (pol == 1) ? y_re : x_re;
      wire [SYMBOLS*SYM_W-1:0] im = (pol == 1) ? y_im : x_im;
      /* verilator lint_on UNUSEDSIGNAL */

      for (symbol = 0; symbol < SYMBOLS; symbol = symbol + 1) begin : g_symbol
        // Keep the top 8 bits of each part
        wire signed [PART_W-1:0] part_re = re[symbol*SYM_W+SYM_W-PART_W+:PART_W];
        wire signed [PART_W-1:0] part_im = im[symbol*SYM_W+SYM_W-PART_W+:PART_W];

        // Square the parts on registered operands
        // Only -128 squared sets bit 14, so the sign bit of each product is dropped
        /* verilator lint_off UNUSEDSIGNAL */
        wire signed [2*PART_W-1:0] product_re = part_re * part_re;
        wire signed [2*PART_W-1:0] product_im = part_im * part_im;
        /* verilator lint_on UNUSEDSIGNAL */

        reg [SQUARE_W-1:0] square_re_reg;
        reg [SQUARE_W-1:0] square_im_reg;

        always @(posedge clk) begin
          square_re_reg <= product_re[SQUARE_W-1:0];
          square_im_reg <= product_im[SQUARE_W-1:0];
        end

        // Add the parts
        reg [POWER_W-1:0] power_reg;

        always @(posedge clk) begin
          power_reg <= {1'b0, square_re_reg} + {1'b0, square_im_reg};
        end

        // Subtract the Godard radius and saturate
        wire signed [POWER_W:0] offset = {1'b0, power_reg} - RADIUS;
        reg signed [DISTANCE_W-1:0] distance_reg;

        always @(posedge clk) begin
          if (offset > DISTANCE_MAX) begin
            distance_reg <= DISTANCE_MAX[DISTANCE_W-1:0];
          end else if (offset < DISTANCE_MIN) begin
            distance_reg <= DISTANCE_MIN[DISTANCE_W-1:0];
          end else begin
            distance_reg <= offset[DISTANCE_W-1:0];
          end
        end

        // Square the distance
        /* verilator lint_off UNUSEDSIGNAL */
        wire signed [2*DISTANCE_W-1:0] product = distance_reg * distance_reg;
        /* verilator lint_on UNUSEDSIGNAL */

        reg [SPREAD_W-1:0] spread_reg;

        always @(posedge clk) begin
          spread_reg <= product[SPREAD_W-1:0];
        end
      end

      // Sum the beat, one adder level per stage
      for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
        localparam COUNT = (SYMBOLS + (1 << level) - 1) >> level;
        localparam LW = SPREAD_W + level;

        wire [COUNT*LW-1:0] sums;

        if (level == 0) begin : g_leaf
          for (node = 0; node < COUNT; node = node + 1) begin : g_node
            assign sums[node*LW+:LW] = g_symbol[node].spread_reg;
          end
        end else begin : g_add
          localparam IN_COUNT = (SYMBOLS + (1 << (level - 1)) - 1) >> (level - 1);
          localparam IW = LW - 1;

          reg [COUNT*LW-1:0] sum_reg;

          for (node = 0; node < COUNT; node = node + 1) begin : g_node
            if (2 * node + 1 < IN_COUNT) begin : g_pair
              always @(posedge clk) begin
                sum_reg[node*LW+:LW] <= {1'b0, g_level[level-1].sums[2*node*IW+:IW]} +
                    {1'b0, g_level[level-1].sums[(2*node+1)*IW+:IW]};
              end
            end else begin : g_pass
              always @(posedge clk) begin
                sum_reg[node*LW+:LW] <= {1'b0, g_level[level-1].sums[2*node*IW+:IW]};
              end
            end
          end

          assign sums = sum_reg;
        end
      end

      reg [BEAT_W-1:0] beat_spread_reg;

      always @(posedge clk) begin
        beat_spread_reg <= g_level[LEVELS].sums;
      end

      // Sum the window of 32 tags
      reg [WINDOW_W-1:0] window_reg;

      always @(posedge clk) begin
        if (beat_valid) begin
          window_reg <= (start ? {WINDOW_W{1'b0}} : window_reg) + {{(WINDOW_W - BEAT_W) {1'b0}}, beat_spread_reg};
        end
      end

      // Compare both halves with both levels, then join the halves
      reg low_over_lock_reg;
      reg low_over_release_reg;
      reg high_over_lock_reg;
      reg high_over_release_reg;
      reg high_at_lock_reg;
      reg high_at_release_reg;

      always @(posedge clk) begin
        low_over_lock_reg     <= window_reg[HALF_W-1:0] > LOCK_LEVEL[HALF_W-1:0];
        low_over_release_reg  <= window_reg[HALF_W-1:0] > RELEASE_LEVEL[HALF_W-1:0];
        high_over_lock_reg    <= window_reg[WINDOW_W-1:HALF_W] > LOCK_LEVEL[WINDOW_W-1:HALF_W];
        high_over_release_reg <= window_reg[WINDOW_W-1:HALF_W] > RELEASE_LEVEL[WINDOW_W-1:HALF_W];
        high_at_lock_reg      <= window_reg[WINDOW_W-1:HALF_W] == LOCK_LEVEL[WINDOW_W-1:HALF_W];
        high_at_release_reg   <= window_reg[WINDOW_W-1:HALF_W] == RELEASE_LEVEL[WINDOW_W-1:HALF_W];
      end

      reg under_lock_reg;
      reg over_release_reg;

      always @(posedge clk) begin
        under_lock_reg   <= ~(high_over_lock_reg | (high_at_lock_reg & low_over_lock_reg));
        over_release_reg <= high_over_release_reg | (high_at_release_reg & low_over_release_reg);
      end

      assign under_lock[pol] = under_lock_reg;
      assign over_release[pol] = over_release_reg;
    end
  endgenerate

  // Time the judgement of a closed window and the end of each block
  wire judged;
  wire passed;
  wire passed_qam16;

  rk_delay_ctl #(
      .WIDTH(3),
      .DEPTH(3)
  ) u_judge (
      .clk     (clk),
      .rst_n   (dp_rst_n),
      .in_data ({close, beat_valid & beat_last, beat_qam16}),
      .out_data({judged, passed, passed_qam16})
  );

  // Take the mode of a block once it has passed, with any window it closes judged, so a change of
  // source never shows a lock that the window of the first new-mode block is about to change
  always @(posedge clk) begin
    if (!dp_rst_n) begin
      lock_qam16 <= cfg_qam16;
    end else if (passed) begin
      lock_qam16 <= passed_qam16;
    end
  end

  // Lock when both spreads are within the lock level, release when either passes the release level
  always @(posedge clk) begin
    if (!dp_rst_n) begin
      lock <= 1'b0;
    end else if (judged) begin
      if (&under_lock) begin
        lock <= 1'b1;
      end else if (|over_release) begin
        lock <= 1'b0;
      end
    end
  end

endmodule
