// Slip start search

module rk_cpr_slip_start #(
    parameter AGES   = 16,
    parameter GAIN_W = 21
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   in_valid,
    input  wire [AGES*GAIN_W-1:0] in_gain,
    input  wire [       AGES-1:0] in_usable,
    input  wire [            1:0] in_value,
    input  wire [            7:0] in_tag,
    output reg                    start_set,
    output reg  [            1:0] start_value,
    output reg  [            7:0] start_tag
);

  localparam LEVELS = 4;
  localparam AGE_W = 4;

  reg  [AGES*GAIN_W-1:0] gain_reg    [1:LEVELS];
  reg  [ AGES*AGE_W-1:0] age_reg     [1:LEVELS];
  reg  [       AGES-1:0] usable_reg  [1:LEVELS];
  reg  [     LEVELS-1:0] valid_reg;
  reg  [            1:0] value_reg   [1:LEVELS];
  reg  [            7:0] tag_reg     [1:LEVELS];

  wire [AGES*GAIN_W-1:0] level_gain  [0:LEVELS];
  wire [ AGES*AGE_W-1:0] level_age   [0:LEVELS];
  wire [       AGES-1:0] level_usable[0:LEVELS];

  genvar level;
  genvar n;

  assign level_gain[0]   = in_gain;
  assign level_usable[0] = in_usable;

  generate
    for (n = 0; n < AGES; n = n + 1) begin : g_age
      localparam [AGE_W-1:0] AGE = n;
      assign level_age[0][n*AGE_W+:AGE_W] = AGE;
    end

    // Halve the candidates once per stage
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam COUNT = AGES >> level;

      for (n = 0; n < COUNT; n = n + 1) begin : g_pair
        wire signed [GAIN_W-1:0] newer_gain = level_gain[level-1][(2*n)*GAIN_W+:GAIN_W];
        wire signed [GAIN_W-1:0] older_gain = level_gain[level-1][(2*n+1)*GAIN_W+:GAIN_W];
        wire newer_usable = level_usable[level-1][2*n];
        wire older_usable = level_usable[level-1][2*n+1];
        wire take_older = older_usable & (~newer_usable | (older_gain > newer_gain));

        always @(posedge clk) begin
          gain_reg[level][n*GAIN_W+:GAIN_W] <= take_older ? older_gain : newer_gain;
          age_reg[level][n*AGE_W+:AGE_W] <= take_older ?
              level_age[level-1][(2*n+1)*AGE_W+:AGE_W] : level_age[level-1][(2*n)*AGE_W+:AGE_W];
          usable_reg[level][n] <= newer_usable | older_usable;
        end
      end

      // Unused upper slots
      if (COUNT < AGES) begin : g_rest
        always @(posedge clk) begin
          gain_reg[level][AGES*GAIN_W-1:COUNT*GAIN_W] <= {((AGES - COUNT) * GAIN_W) {1'b0}};
          age_reg[level][AGES*AGE_W-1:COUNT*AGE_W] <= {((AGES - COUNT) * AGE_W) {1'b0}};
          usable_reg[level][AGES-1:COUNT] <= {(AGES - COUNT) {1'b0}};
        end
      end

      assign level_gain[level]   = gain_reg[level];
      assign level_age[level]    = age_reg[level];
      assign level_usable[level] = usable_reg[level];
    end
  endgenerate

  // Carry the decision along the stages
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LEVELS{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LEVELS-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    value_reg[1] <= in_value;
    tag_reg[1]   <= in_tag;
    value_reg[2] <= value_reg[1];
    tag_reg[2]   <= tag_reg[1];
    value_reg[3] <= value_reg[2];
    tag_reg[3]   <= tag_reg[2];
    value_reg[4] <= value_reg[3];
    tag_reg[4]   <= tag_reg[3];
  end

  // Count back from the decided block
  always @(posedge clk) begin
    if (!rst_n) begin
      start_set   <= 1'b0;
      start_value <= 2'd0;
      start_tag   <= 8'd0;
    end else begin
      start_set <= valid_reg[LEVELS-1];
      if (valid_reg[LEVELS-1]) begin
        start_value <= value_reg[LEVELS];
        start_tag   <= tag_reg[LEVELS] - {4'd0, age_reg[LEVELS][AGE_W-1:0]};
      end
    end
  end

endmodule
