// Inversion and fold-pair combination for H estimation

module rk_upd_hest_comb #(
    parameter BLOCK_BEATS = 4,
    parameter TURN_BINS   = 32 / BLOCK_BEATS,
    parameter GROUP_W     = (BLOCK_BEATS == 1) ? 3 : ((BLOCK_BEATS == 2) ? 4 : 5)
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          abort,
    input  wire                          start,
    output reg                           done,
    output wire [                   6:0] rd_index,
    input  wire [            2*4*14-1:0] rd_re,
    input  wire [            2*4*14-1:0] rd_im,
    output wire [                   1:0] h_valid,
    output wire [                  15:0] h_id,
    output wire [            2*4*14-1:0] h_re,
    output wire [            2*4*14-1:0] h_im,
    input  wire [                   1:0] hi_valid,
    input  wire [                  15:0] hi_id,
    input  wire [                   1:0] hi_singular,
    input  wire [            2*4*14-1:0] hi_re,
    input  wire [            2*4*14-1:0] hi_im,
    input  wire [                   1:0] wr_entry,
    input  wire [                   1:0] wr_beat,
    output reg  [256/BLOCK_BEATS*14-1:0] w_re,
    output reg  [256/BLOCK_BEATS*14-1:0] w_im,
    output reg  [   256/BLOCK_BEATS-1:0] w_keep,
    input  wire [           GROUP_W-1:0] turn_group,
    output reg  [    4*TURN_BINS*14-1:0] turn_re,
    output reg  [    4*TURN_BINS*14-1:0] turn_im,
    input  wire                          turn_wr_valid,
    input  wire [           GROUP_W-1:0] turn_wr_group,
    input  wire [    4*TURN_BINS*14-1:0] turn_wr_re,
    input  wire [    4*TURN_BINS*14-1:0] turn_wr_im
);

  localparam WORD_W = 14;
  localparam BF = 256 / BLOCK_BEATS;
  localparam SQ_W = 28;
  localparam POWER_W = 30;
  localparam SUM_W = 31;
  localparam READ_DELAY = 2;
  localparam CDIV_LATENCY = 24;
  localparam WEIGHT_LATENCY = 20;
  localparam MUL_LATENCY = 2;
  localparam [12:0] ONE = 13'd4096;
  localparam [6:0] LAST_INDEX = 7'd127;

  genvar engine;
  genvar part;
  genvar bin;

  // Bin sequence
  reg                     run_reg;
  reg  [             6:0] index_reg;
  wire                    feed_valid;
  wire [             6:0] feed_index;

  // Power and fold weight
  wire [     16*SQ_W-1:0] squares;
  reg  [2*4*(SQ_W+1)-1:0] sum4_reg;
  reg  [2*2*(SQ_W+2)-1:0] sum2_reg;
  reg  [   2*POWER_W-1:0] power_reg;
  reg  [       SUM_W-1:0] total_reg;
  reg  [     POWER_W-1:0] first_reg;
  reg  [             3:0] group_hit_reg;
  reg  [            11:0] group_pos_reg;
  reg  [       SUM_W-1:0] total_late_reg;
  reg  [     POWER_W-1:0] first_late_reg;
  reg  [       SUM_W-1:0] total_align_reg;
  reg  [     POWER_W-1:0] first_align_reg;
  reg  [             4:0] shift_reg;
  reg                     zero_reg;
  reg  [       SUM_W-1:0] coarse_total_reg;
  reg  [       SUM_W-1:0] coarse_first_reg;
  reg  [             2:0] fine_shift_reg;
  reg                     zero_late_reg;
  reg  [            13:0] x_reg;
  reg  [            13:0] z_reg;
  reg                     zero_norm_reg;
  wire [            13:0] y;
  wire [            13:0] z_late;
  wire                    zero_recip;
  // The low product bits only round
  /* verilator lint_off UNUSEDSIGNAL */
  wire [            29:0] weight_prod;
  wire [       SUM_W-1:0] norm_total;
  wire [       SUM_W-1:0] norm_first;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                    zero_prod;
  reg  [            12:0] weight_reg;
  reg                     zero_weight_reg;
  wire [            12:0] weight_aligned;
  wire                    zero_aligned;
  wire [            15:0] rounded_weight;
  wire [             4:0] lead;

  // Combination
  reg  [             1:0] pick_valid_reg;
  reg  [            15:0] pick_id_reg;
  reg  [             1:0] pick_keep_reg;
  reg  [            13:0] scale_reg        [0:1];
  reg  [  2*4*WORD_W-1:0] inv_re_reg;
  reg  [  2*4*WORD_W-1:0] inv_im_reg;
  wire [  2*4*WORD_W-1:0] w_new_re;
  wire [  2*4*WORD_W-1:0] w_new_im;
  wire [             1:0] out_valid;
  wire [            15:0] out_id;
  wire [             1:0] out_keep;
  reg                     last_reg;

  // Weight store, index entry*256 + bin
  reg  [4*256*WORD_W-1:0] store_re_reg;
  reg  [4*256*WORD_W-1:0] store_im_reg;
  reg  [           255:0] keep_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg   <= 1'b0;
      index_reg <= 7'd0;
    end else if (abort) begin
      run_reg <= 1'b0;
    end else if (start && !run_reg) begin
      run_reg   <= 1'b1;
      index_reg <= 7'd0;
    end else if (run_reg) begin
      index_reg <= index_reg + 7'd1;
      if (index_reg == LAST_INDEX) begin
        run_reg <= 1'b0;
      end
    end
  end

  assign rd_index = index_reg;

  rk_delay_ctl #(
      .WIDTH(8),
      .DEPTH(READ_DELAY)
  ) u_read_ctl (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({run_reg, index_reg}),
      .out_data({feed_valid, feed_index})
  );

  // Engine 0 takes bin (i + 64) mod 128 and engine 1 bin 128 + i
  assign h_valid = {feed_valid, feed_valid};
  assign h_id = {1'b1, feed_index, 1'b0, ~feed_index[6], feed_index[5:0]};
  assign h_re = rd_re;
  assign h_im = rd_im;

  // Squares of all 16 components
  generate
    for (part = 0; part < 8; part = part + 1) begin : g_square
      rk_mul #(
          .A_W(WORD_W),
          .B_W(WORD_W)
      ) u_square_re (
          .clk(clk),
          .a  (rd_re[part*WORD_W+:WORD_W]),
          .b  (rd_re[part*WORD_W+:WORD_W]),
          .p  (squares[(2*part)*SQ_W+:SQ_W])
      );
      rk_mul #(
          .A_W(WORD_W),
          .B_W(WORD_W)
      ) u_square_im (
          .clk(clk),
          .a  (rd_im[part*WORD_W+:WORD_W]),
          .b  (rd_im[part*WORD_W+:WORD_W]),
          .p  (squares[(2*part+1)*SQ_W+:SQ_W])
      );
    end

    // Add the eight squares of each bin in three levels
    for (engine = 0; engine < 2; engine = engine + 1) begin : g_power
      for (part = 0; part < 4; part = part + 1) begin : g_sum4
        always @(posedge clk) begin
          sum4_reg[(engine*4+part)*(SQ_W+1)+:SQ_W+1] <=
              {1'b0, squares[(engine*8+2*part)*SQ_W+:SQ_W]} +
              {1'b0, squares[(engine*8+2*part+1)*SQ_W+:SQ_W]};
        end
      end
      for (part = 0; part < 2; part = part + 1) begin : g_sum2
        always @(posedge clk) begin
          sum2_reg[(engine*2+part)*(SQ_W+2)+:SQ_W+2] <=
              {1'b0, sum4_reg[(engine*4+2*part)*(SQ_W+1)+:SQ_W+1]} +
              {1'b0, sum4_reg[(engine*4+2*part+1)*(SQ_W+1)+:SQ_W+1]};
        end
      end
      always @(posedge clk) begin
        power_reg[engine*POWER_W+:POWER_W] <= sum2_reg[(engine*2)*(SQ_W+2)+:SQ_W+2] +
            sum2_reg[(engine*2+1)*(SQ_W+2)+:SQ_W+2];
      end
    end
  endgenerate

  // Pair sum Q and the power of the lower bin
  always @(posedge clk) begin
    total_reg <= {1'b0, power_reg[0+:POWER_W]} + {1'b0, power_reg[POWER_W+:POWER_W]};
    first_reg <= power_reg[0+:POWER_W];
  end

  // Leading one of Q: per group of eight bits, then across the groups
  generate
    for (part = 0; part < 4; part = part + 1) begin : g_lead
      wire [7:0] bits;
      reg  [2:0] position;
      integer    bit_index;
      if (part == 3) begin : g_top
        assign bits = {1'b0, total_reg[30:24]};
      end else begin : g_low
        assign bits = total_reg[part*8+:8];
      end
      always @(*) begin
        position = 3'd0;
        for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
          if (bits[bit_index]) position = bit_index[2:0];
        end
      end
      always @(posedge clk) begin
        group_hit_reg[part]      <= |bits;
        group_pos_reg[part*3+:3] <= position;
      end
    end
  endgenerate

  // Keep Q and P(k) in step with the shift amount
  always @(posedge clk) begin
    total_late_reg  <= total_reg;
    first_late_reg  <= first_reg;
    total_align_reg <= total_late_reg;
    first_align_reg <= first_late_reg;
  end

  assign lead = group_hit_reg[3] ? {2'd3, group_pos_reg[9+:3]} :
      group_hit_reg[2] ? {2'd2, group_pos_reg[6+:3]} :
      group_hit_reg[1] ? {2'd1, group_pos_reg[3+:3]} : {2'd0, group_pos_reg[0+:3]};

  // Shift the leading one to bit 30, by bytes and then by bits
  always @(posedge clk) begin
    shift_reg <= 5'd30 - lead;
    zero_reg  <= ~|group_hit_reg;
  end

  always @(posedge clk) begin
    coarse_total_reg <= total_align_reg << {shift_reg[4:3], 3'd0};
    coarse_first_reg <= {1'b0, first_align_reg} << {shift_reg[4:3], 3'd0};
    fine_shift_reg   <= shift_reg[2:0];
    zero_late_reg    <= zero_reg;
  end

  // The floor of the shifted words gives x with bit 13 set and z <= x
  assign norm_total = coarse_total_reg << fine_shift_reg;
  assign norm_first = coarse_first_reg << fine_shift_reg;

  always @(posedge clk) begin
    x_reg         <= zero_late_reg ? 14'h2000 : norm_total[SUM_W-1:17];
    z_reg         <= zero_late_reg ? 14'd0 : norm_first[SUM_W-1:17];
    zero_norm_reg <= zero_late_reg;
  end

  rk_recip u_recip (
      .clk      (clk),
      .in_value (x_reg),
      .out_value(y)
  );

  rk_delay #(
      .WIDTH(15),
      .DEPTH(7)
  ) u_recip_align (
      .clk     (clk),
      .in_data ({zero_norm_reg, z_reg}),
      .out_data({zero_recip, z_late})
  );

  // c = min(rnd_15(z y), 4096)
  rk_mul #(
      .A_W(15),
      .B_W(15)
  ) u_weight (
      .clk(clk),
      .a  ({1'b0, z_late}),
      .b  ({1'b0, y}),
      .p  (weight_prod)
  );

  rk_delay #(
      .WIDTH(1),
      .DEPTH(MUL_LATENCY)
  ) u_weight_align (
      .clk     (clk),
      .in_data (zero_recip),
      .out_data(zero_prod)
  );

  assign rounded_weight = weight_prod[29:15] + {15'd0, weight_prod[14]};

  always @(posedge clk) begin
    weight_reg      <= (rounded_weight > {3'd0, ONE}) ? ONE : rounded_weight[12:0];
    zero_weight_reg <= zero_prod;
  end

  // Hold the weight until the inverse of the same pair comes back
  rk_delay #(
      .WIDTH(14),
      .DEPTH(CDIV_LATENCY - WEIGHT_LATENCY)
  ) u_cdiv_align (
      .clk     (clk),
      .in_data ({zero_weight_reg, weight_reg}),
      .out_data({zero_aligned, weight_aligned})
  );

  // Pick the scale of each bin from the flags
  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 2'b00;
    end else begin
      pick_valid_reg <= hi_valid;
    end
  end

  always @(posedge clk) begin
    pick_id_reg <= hi_id;
    inv_re_reg  <= hi_re;
    inv_im_reg  <= hi_im;
    if (hi_id[6]) begin
      if (zero_aligned || (hi_singular == 2'b11)) begin
        pick_keep_reg <= 2'b11;
        scale_reg[0]  <= 14'd0;
        scale_reg[1]  <= 14'd0;
      end else if (hi_singular[0]) begin
        pick_keep_reg <= 2'b00;
        scale_reg[0]  <= 14'd0;
        scale_reg[1]  <= {1'b0, ONE};
      end else if (hi_singular[1]) begin
        pick_keep_reg <= 2'b00;
        scale_reg[0]  <= {1'b0, ONE};
        scale_reg[1]  <= 14'd0;
      end else begin
        pick_keep_reg <= 2'b00;
        scale_reg[0]  <= {1'b0, weight_aligned};
        scale_reg[1]  <= {1'b0, ONE - weight_aligned};
      end
    end else begin
      pick_keep_reg <= hi_singular;
      scale_reg[0]  <= {1'b0, ONE};
      scale_reg[1]  <= {1'b0, ONE};
    end
  end

  // W = sat_14(rnd_12(c H^-1)) per component
  generate
    for (part = 0; part < 8; part = part + 1) begin : g_scale
      wire [2*WORD_W-1:0] prod_re;
      wire [2*WORD_W-1:0] prod_im;
      wire [  WORD_W-1:0] round_re;
      wire [  WORD_W-1:0] round_im;
      reg  [  WORD_W-1:0] w_re_reg;
      reg  [  WORD_W-1:0] w_im_reg;

      rk_mul #(
          .A_W(WORD_W),
          .B_W(WORD_W)
      ) u_re (
          .clk(clk),
          .a  (inv_re_reg[part*WORD_W+:WORD_W]),
          .b  (scale_reg[part/4]),
          .p  (prod_re)
      );

      rk_mul #(
          .A_W(WORD_W),
          .B_W(WORD_W)
      ) u_im (
          .clk(clk),
          .a  (inv_im_reg[part*WORD_W+:WORD_W]),
          .b  (scale_reg[part/4]),
          .p  (prod_im)
      );

      rk_rsat #(
          .IN_W (2 * WORD_W),
          .OUT_W(WORD_W),
          .SHIFT(12)
      ) u_round_re (
          .in_value (prod_re),
          .out_value(round_re),
          .overflow ()
      );

      rk_rsat #(
          .IN_W (2 * WORD_W),
          .OUT_W(WORD_W),
          .SHIFT(12)
      ) u_round_im (
          .in_value (prod_im),
          .out_value(round_im),
          .overflow ()
      );

      always @(posedge clk) begin
        w_re_reg <= round_re;
        w_im_reg <= round_im;
      end

      assign w_new_re[part*WORD_W+:WORD_W] = w_re_reg;
      assign w_new_im[part*WORD_W+:WORD_W] = w_im_reg;
    end
  endgenerate

  rk_delay_ctl #(
      .WIDTH(2),
      .DEPTH(MUL_LATENCY + 1)
  ) u_out_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (pick_valid_reg),
      .out_data(out_valid)
  );

  rk_delay #(
      .WIDTH(18),
      .DEPTH(MUL_LATENCY + 1)
  ) u_out_data (
      .clk     (clk),
      .in_data ({pick_keep_reg, pick_id_reg}),
      .out_data({out_keep, out_id})
  );

  // Store each bin by its identifier
  generate
    for (bin = 0; bin < 256; bin = bin + 1) begin : g_store
      localparam integer ENGINE = bin / 128;
      localparam [7:0] BIN = bin;
      localparam integer LANE = bin % TURN_BINS;
      localparam integer GROUP_INT = bin / TURN_BINS;
      localparam [GROUP_W-1:0] GROUP = GROUP_INT[GROUP_W-1:0];
      wire hit;
      wire turn_hit;
      assign hit = out_valid[ENGINE] && (out_id[ENGINE*8+:8] == BIN);
      assign turn_hit = turn_wr_valid && (turn_wr_group == GROUP);
      always @(posedge clk) begin
        if (hit) begin
          keep_reg[bin] <= out_keep[ENGINE];
        end
      end
      for (part = 0; part < 4; part = part + 1) begin : g_entry
        always @(posedge clk) begin
          if (hit) begin
            store_re_reg[(part*256+bin)*WORD_W+:WORD_W] <= w_new_re[(ENGINE*4+part)*WORD_W+:WORD_W];
            store_im_reg[(part*256+bin)*WORD_W+:WORD_W] <= w_new_im[(ENGINE*4+part)*WORD_W+:WORD_W];
          end else if (turn_hit) begin
            store_re_reg[(part*256+bin)*WORD_W+:WORD_W] <= turn_wr_re[(part*TURN_BINS+LANE)*WORD_W+:WORD_W];
            store_im_reg[(part*256+bin)*WORD_W+:WORD_W] <= turn_wr_im[(part*TURN_BINS+LANE)*WORD_W+:WORD_W];
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      last_reg <= 1'b0;
      done     <= 1'b0;
    end else begin
      last_reg <= out_valid[1] && (out_id[15:8] == 8'd255);
      done     <= last_reg;
    end
  end

  // Read one group of bins of all four entries for the timing turn
  generate
    for (part = 0; part < 4; part = part + 1) begin : g_turn_entry
      for (bin = 0; bin < TURN_BINS; bin = bin + 1) begin : g_turn_read
        localparam [1:0] ENTRY = part;
        localparam [7:0] LANE = bin;
        wire [9:0] address;
        assign address = {ENTRY, turn_group, LANE[7-GROUP_W:0]};
        always @(posedge clk) begin
          turn_re[(part*TURN_BINS+bin)*WORD_W+:WORD_W] <= store_re_reg[address*WORD_W+:WORD_W];
          turn_im[(part*TURN_BINS+bin)*WORD_W+:WORD_W] <= store_im_reg[address*WORD_W+:WORD_W];
        end
      end
    end
  endgenerate

  // Read one entry and beat for the shadow write, bin i*B + beat in element i
  generate
    for (bin = 0; bin < BF; bin = bin + 1) begin : g_read
      localparam integer BASE_INT = bin * BLOCK_BEATS;
      localparam [7:0] BASE = BASE_INT[7:0];
      wire [7:0] source;
      wire [9:0] address;
      assign source  = BASE | {6'd0, wr_beat};
      assign address = {wr_entry, source};
      always @(posedge clk) begin
        w_re[bin*WORD_W+:WORD_W] <= store_re_reg[address*WORD_W+:WORD_W];
        w_im[bin*WORD_W+:WORD_W] <= store_im_reg[address*WORD_W+:WORD_W];
        w_keep[bin]              <= keep_reg[source];
      end
    end
  endgenerate

endmodule
