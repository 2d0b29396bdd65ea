// Pilot-aided slip decision

`include "rk_defs.vh"

module rk_cpr_slip #(
    parameter SY = 120,
    parameter BLOCK_BEATS = 1,
    parameter [255:0] REFERENCE = 256'd0
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire [      1:0] in_beat,
    input  wire [      7:0] in_tag,
    input  wire             in_lock,
    input  wire [      6:0] in_sym,
    input  wire [      6:0] in_ref,
    input  wire [SY*12-1:0] in_re,
    input  wire [SY*12-1:0] in_im,
    input  wire [      1:0] in_offset,
    input  wire [      3:0] cfg_blocks_log2,
    input  wire             commit_pend,
    input  wire [      7:0] commit_tag,
    output reg              slip_event,
    output reg              offset_set,
    output reg  [      1:0] offset_value,
    output reg  [      7:0] offset_tag,
    output reg              start_set,
    output reg  [      1:0] start_value,
    output reg  [      7:0] start_tag
);

  localparam SYM_W = 12;
  localparam signed [8:0] SY_POSITION = {2'b00, SY[6:0]};
  localparam [7:0] SY_INDEX = {1'b0, SY[6:0]};
  localparam GROUPS = (SY + 15) / 16;
  localparam Z_W = 14;
  localparam ACC_W = 22;
  localparam [7:0] EFFECT = `RK_EP_SLIP;
  localparam [1:0] LAST_BEAT = (BLOCK_BEATS == 4) ? 2'd3 : 2'd0;
  localparam AGES = 16;
  localparam GAIN_W = 21;

  reg         [GROUPS*SYM_W-1:0] pick_re_reg;
  reg         [GROUPS*SYM_W-1:0] pick_im_reg;
  reg         [             2:0] pick_group_reg;
  reg                            pick_hit_reg;
  reg         [             6:0] pick_frame_reg;
  reg         [       SYM_W-1:0] pilot_re_reg;
  reg         [       SYM_W-1:0] pilot_im_reg;
  reg         [             1:0] pilot_code_reg;
  reg                            pilot_hit_reg;
  reg         [           Z_W:0] block_u_reg;
  reg         [           Z_W:0] block_v_reg;
  reg         [       ACC_W-1:0] sum_u_reg;
  reg         [       ACC_W-1:0] sum_v_reg;
  reg         [             7:0] count_reg;
  reg         [             1:0] offset_reg;
  reg         [             2:0] size_log2_reg;

  wire signed [             8:0] position;
  wire                           in_beat_hit;
  wire        [             6:0] frame_block;
  wire                           pick_valid;
  wire                           pilot_valid;
  wire                           block_valid;
  wire                           block_done;
  wire        [             1:0] pilot_beat;
  wire        [             1:0] block_beat;
  wire        [             7:0] block_tag;
  wire                           block_lock;
  wire        [             6:0] block_frame;
  wire        [             1:0] block_offset;
  wire        [             6:0] pilot_frame;

  genvar g;

  // Locate the pilot in this beat
  assign position = {2'b00, in_sym} - {2'b00, in_beat * SY[6:0]};
  assign in_beat_hit = in_lock & (position >= 9'sd0) & (position < SY_POSITION);
  assign frame_block = in_tag[6:0] - in_ref;

  // Select within groups of sixteen
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_pick
      wire [3:0] offset = position[3:0];
      localparam [7:0] BASE = g * 16;
      wire [7:0] index = BASE + {4'd0, offset};
      wire [7:0] safe = (index < SY_INDEX) ? index : 8'd0;

      always @(posedge clk) begin
        pick_re_reg[g*SYM_W+:SYM_W] <= in_re[safe*SYM_W+:SYM_W];
        pick_im_reg[g*SYM_W+:SYM_W] <= in_im[safe*SYM_W+:SYM_W];
      end
    end
  endgenerate

  always @(posedge clk) begin
    pick_group_reg <= position[6:4];
    pick_hit_reg   <= in_beat_hit;
    pick_frame_reg <= frame_block;
  end

  rk_delay_ctl #(
      .WIDTH(1),
      .DEPTH(1)
  ) u_pick_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (in_valid),
      .out_data(pick_valid)
  );

  // Select and look up the reference
  always @(posedge clk) begin
    pilot_re_reg   <= pick_re_reg[pick_group_reg*SYM_W+:SYM_W];
    pilot_im_reg   <= pick_im_reg[pick_group_reg*SYM_W+:SYM_W];
    pilot_code_reg <= REFERENCE[pick_frame_reg*2+:2];
    pilot_hit_reg  <= pick_hit_reg & pick_valid;
  end

  rk_delay_ctl #(
      .WIDTH(1),
      .DEPTH(2)
  ) u_pilot_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (in_valid),
      .out_data(pilot_valid)
  );

  rk_delay #(
      .WIDTH(2),
      .DEPTH(2)
  ) u_pilot_beat (
      .clk     (clk),
      .in_data (in_beat),
      .out_data(pilot_beat)
  );

  // Strip the modulation and rotate by 45 degrees
  wire signed [Z_W-1:0] strip_re = (pilot_code_reg[0] ? -$signed(
      {{2{pilot_re_reg[SYM_W-1]}}, pilot_re_reg}
  ) : $signed(
      {{2{pilot_re_reg[SYM_W-1]}}, pilot_re_reg}
  )) + (pilot_code_reg[1] ? -$signed(
      {{2{pilot_im_reg[SYM_W-1]}}, pilot_im_reg}
  ) : $signed(
      {{2{pilot_im_reg[SYM_W-1]}}, pilot_im_reg}
  ));
  wire signed [Z_W-1:0] strip_im = (pilot_code_reg[0] ? -$signed(
      {{2{pilot_im_reg[SYM_W-1]}}, pilot_im_reg}
  ) : $signed(
      {{2{pilot_im_reg[SYM_W-1]}}, pilot_im_reg}
  )) - (pilot_code_reg[1] ? -$signed(
      {{2{pilot_re_reg[SYM_W-1]}}, pilot_re_reg}
  ) : $signed(
      {{2{pilot_re_reg[SYM_W-1]}}, pilot_re_reg}
  ));
  wire signed [Z_W:0] beat_u = pilot_hit_reg ? strip_re - strip_im : $signed({(Z_W + 1) {1'b0}});
  wire signed [Z_W:0] beat_v = pilot_hit_reg ? strip_re + strip_im : $signed({(Z_W + 1) {1'b0}});

  // Collect the pilot of the block
  always @(posedge clk) begin
    if (!pilot_valid) begin
      block_u_reg <= block_u_reg;
      block_v_reg <= block_v_reg;
    end else if (pilot_beat == 2'd0) begin
      block_u_reg <= beat_u;
      block_v_reg <= beat_v;
    end else begin
      block_u_reg <= block_u_reg + beat_u;
      block_v_reg <= block_v_reg + beat_v;
    end
  end

  rk_delay_ctl #(
      .WIDTH(1),
      .DEPTH(3)
  ) u_block_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (in_valid),
      .out_data(block_valid)
  );

  rk_delay #(
      .WIDTH(2 + 8 + 1 + 7 + 2),
      .DEPTH(3)
  ) u_block_label (
      .clk     (clk),
      .in_data ({in_beat, in_tag, in_lock, frame_block, in_offset}),
      .out_data({block_beat, block_tag, block_lock, block_frame, block_offset})
  );

  assign block_done  = block_valid & (block_beat == LAST_BEAT);
  assign pilot_frame = block_frame;

  // Take the group size of the block
  wire [2:0] cfg_clamped = (cfg_blocks_log2 == 4'd0) ? 3'd1 :
      (cfg_blocks_log2 > 4'd3) ? 3'd3 : cfg_blocks_log2[2:0];
  wire commit_now = commit_pend & (block_tag == commit_tag);
  wire [2:0] log2_clamped = commit_now ? cfg_clamped : size_log2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      size_log2_reg <= cfg_clamped;
    end else if (block_done && commit_now) begin
      size_log2_reg <= cfg_clamped;
    end
  end

  // Turn the pilot by the decided slips that the unwrap has not applied yet
  // The unwrap offset comes with the block, so both stages see the same one.
  // A quarter turn maps (U, V) to (V, -U), so no multiplier is needed.
  wire [1:0] turn = offset_reg - block_offset;
  reg signed [Z_W:0] turned_u;
  reg signed [Z_W:0] turned_v;

  always @(*) begin
    case (turn)
      2'd0: begin
        turned_u = block_u_reg;
        turned_v = block_v_reg;
      end
      2'd1: begin
        turned_u = block_v_reg;
        turned_v = -block_u_reg;
      end
      2'd2: begin
        turned_u = -block_u_reg;
        turned_v = -block_v_reg;
      end
      default: begin
        turned_u = -block_v_reg;
        turned_v = block_u_reg;
      end
    endcase
  end

  // Sum the group and decide
  wire [7:0] group_size = 8'd1 << log2_clamped;
  wire [6:0] group_mask = group_size[6:0] - 7'd1;
  wire group_start = (pilot_frame & group_mask) == 7'd0;
  wire group_end = (pilot_frame & group_mask) == group_mask;
  wire signed [ACC_W-1:0] block_u_wide = {{(ACC_W - Z_W - 1) {turned_u[Z_W]}}, turned_u};
  wire signed [ACC_W-1:0] block_v_wide = {{(ACC_W - Z_W - 1) {turned_v[Z_W]}}, turned_v};
  wire [ACC_W-1:0] sum_u_next = group_start ? block_u_wide : sum_u_reg + block_u_wide;
  wire [ACC_W-1:0] sum_v_next = group_start ? block_v_wide : sum_v_reg + block_v_wide;
  wire [7:0] count_next = group_start ? 8'd1 : count_reg + 8'd1;
  wire decide = block_lock & group_end & (count_next == group_size);
  wire [1:0] quadrant = {sum_v_next[ACC_W-1], sum_u_next[ACC_W-1] ^ sum_v_next[ACC_W-1]};

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= 8'd0;
      offset_reg <= 2'd0;
      slip_event <= 1'b0;
      offset_set <= 1'b0;
      offset_value <= 2'd0;
      offset_tag <= 8'd0;
    end else begin
      slip_event <= 1'b0;
      offset_set <= 1'b0;
      if (block_done) begin
        if (!block_lock) begin
          count_reg <= 8'd0;
        end else begin
          count_reg <= count_next;
        end
        if (decide && quadrant != 2'd0) begin
          slip_event   <= 1'b1;
          offset_set   <= 1'b1;
          offset_reg   <= offset_reg + quadrant;
          offset_value <= offset_reg + quadrant;
          offset_tag   <= block_tag + EFFECT;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (block_done) begin
      sum_u_reg <= sum_u_next;
      sum_v_reg <= sum_v_next;
    end
  end

  // Sum the pilot gain from every start age
  // A block gains -U for a slip of 1, -(U + V) for 2 and -V for 3. The sums
  // run over the last AGES blocks so that the start is known a few cycles
  // after the decision.
  reg  [AGES*GAIN_W-1:0] gain1_reg;
  reg  [AGES*GAIN_W-1:0] gain2_reg;
  reg  [AGES*GAIN_W-1:0] gain3_reg;
  reg  [       AGES-1:0] usable_reg;
  reg                    locate_reg;
  reg  [            1:0] locate_slip_reg;
  reg  [            1:0] locate_value_reg;
  reg  [            7:0] locate_tag_reg;

  reg                    cut_reg;

  wire [     GAIN_W-1:0] block_gain1 = -{{(GAIN_W - Z_W - 1) {turned_u[Z_W]}}, turned_u};
  wire [     GAIN_W-1:0] block_gain3 = -{{(GAIN_W - Z_W - 1) {turned_v[Z_W]}}, turned_v};
  wire [     GAIN_W-1:0] block_gain2 = block_gain1 + block_gain3;
  wire                   block_usable = block_lock;

  generate
    for (g = 0; g < AGES; g = g + 1) begin : g_age
      if (g == 0) begin : g_newest
        always @(posedge clk) begin
          if (block_done) begin
            gain1_reg[0+:GAIN_W] <= block_gain1;
            gain2_reg[0+:GAIN_W] <= block_gain2;
            gain3_reg[0+:GAIN_W] <= block_gain3;
          end
        end
      end else begin : g_older
        always @(posedge clk) begin
          if (block_done) begin
            gain1_reg[g*GAIN_W+:GAIN_W] <= gain1_reg[(g-1)*GAIN_W+:GAIN_W] + block_gain1;
            gain2_reg[g*GAIN_W+:GAIN_W] <= gain2_reg[(g-1)*GAIN_W+:GAIN_W] + block_gain2;
            gain3_reg[g*GAIN_W+:GAIN_W] <= gain3_reg[(g-1)*GAIN_W+:GAIN_W] + block_gain3;
          end
        end
      end
    end
  endgenerate

  // Keep the ages reached without an unusable block
  // The blocks up to a decision are cut off, so a later start always lies after it.
  always @(posedge clk) begin
    if (!rst_n) begin
      usable_reg <= {AGES{1'b0}};
      cut_reg <= 1'b0;
      locate_reg <= 1'b0;
      locate_slip_reg <= 2'd0;
      locate_value_reg <= 2'd0;
      locate_tag_reg <= 8'd0;
    end else begin
      locate_reg <= 1'b0;
      if (block_done) begin
        usable_reg <= {usable_reg[AGES-2:0] & {(AGES - 1) {block_usable & ~cut_reg}}, block_usable};
        cut_reg <= decide && quadrant != 2'd0;
        if (decide && quadrant != 2'd0) begin
          locate_reg <= 1'b1;
          locate_slip_reg <= quadrant;
          locate_value_reg <= offset_reg + quadrant;
          locate_tag_reg <= block_tag;
        end
      end
    end
  end

  // Pick the largest gain, the newest block on a tie
  wire [AGES*GAIN_W-1:0] gain_pick = (locate_slip_reg == 2'd1) ? gain1_reg :
      (locate_slip_reg == 2'd2) ? gain2_reg : gain3_reg;

  rk_cpr_slip_start #(
      .AGES  (AGES),
      .GAIN_W(GAIN_W)
  ) u_start (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (locate_reg),
      .in_gain    (gain_pick),
      .in_usable  (usable_reg),
      .in_value   (locate_value_reg),
      .in_tag     (locate_tag_reg),
      .start_set  (start_set),
      .start_value(start_value),
      .start_tag  (start_tag)
  );

endmodule
