// Timing error detector and loop filter

`include "rk_defs.vh"

// Only bins 64 to 191 enter the Godard sum
/* verilator lint_off UNUSEDSIGNAL */
module rk_tr_ted #(
    parameter BLOCK_BEATS = 4
) (
    input  wire                                               clk,
    input  wire                                               rst_n,
    input  wire                                               cd_valid,
    input  wire [                             `RK_BEAT_W-1:0] cd_beat,
    input  wire [                              `RK_TAG_W-1:0] cd_tag,
    input  wire [(`RK_FWD_POINTS/BLOCK_BEATS)*`RK_SPEC_W-1:0] cd_x_re,
    input  wire [(`RK_FWD_POINTS/BLOCK_BEATS)*`RK_SPEC_W-1:0] cd_x_im,
    input  wire [(`RK_FWD_POINTS/BLOCK_BEATS)*`RK_SPEC_W-1:0] cd_y_re,
    input  wire [(`RK_FWD_POINTS/BLOCK_BEATS)*`RK_SPEC_W-1:0] cd_y_im,
    input  wire [                                        3:0] cfg_kp_wide,
    input  wire [                                        3:0] cfg_ki_wide,
    input  wire [                                        3:0] cfg_kp_narrow,
    input  wire [                                        3:0] cfg_ki_narrow,
    input  wire [                                        3:0] cfg_acq_log2,
    input  wire [                                        7:0] cfg_gear_blocks,
    input  wire                                               hold,
    input  wire                                               restart_req,
    input  wire [                              `RK_TAG_W-1:0] restart_tag,
    output wire                                               res_valid,
    output wire [                              `RK_TAG_W-1:0] res_tag,
    output wire [                                       14:0] res_delta,
    output wire [                                       21:0] res_step
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam IP = `RK_BLOCK_SAMPLES / BLOCK_BEATS;
  localparam SPEC_W = `RK_SPEC_W;
  localparam TAG_W = `RK_TAG_W;
  localparam PAIRS = 64 / BLOCK_BEATS;
  localparam FIRST_BIN = 128 / BLOCK_BEATS;
  localparam PARTNER_OFFSET = 64 / BLOCK_BEATS;
  localparam PROD_W = 2 * SPEC_W;
  localparam TERMS = 4 * PAIRS;
  localparam SUM1_W = PROD_W + 3;
  localparam SUM2_W = PROD_W + 6;
  localparam G_W = 36;
  localparam N1 = (TERMS + 7) / 8;
  localparam N2 = (N1 + 7) / 8;
  localparam N3 = (N2 + 7) / 8;
  localparam GN_W = 14;
  localparam D_W = 2 * GN_W;
  localparam A_W = 44;
  localparam CX_W = 16;
  localparam Z_W = 18;
  localparam DELTA_W = 15;
  localparam STEP_W = 22;
  localparam INTEG_W = 34;
  localparam signed [DELTA_W-1:0] DELTA_MAX = 15'sd8389;
  localparam signed [INTEG_W-1:0] INTEG_MAX = 34'sd549781504;
  localparam signed [Z_W-1:0] Z_MAX = 18'sd8389;
  localparam signed [INTEG_W-17:0] LOOP_MAX = 18'sd8389;
  localparam [TAG_W-1:0] EFFECT = `RK_EP_TR;
  localparam [STEP_W-1:0] IP_STEP = IP[STEP_W-1:0];
  localparam [`RK_BEAT_W-1:0] LAST_BEAT = BLOCK_BEATS[`RK_BEAT_W-1:0] - 1'b1;
  localparam PIPE = 10;
  localparam LAG = 4;
  localparam [15:0] LAG_COUNT = LAG;
  localparam RES = 9;

  // Loop states
  localparam [1:0] ST_WAIT = 2'd0;
  localparam [1:0] ST_ACQ = 2'd1;
  localparam [1:0] ST_SETTLE = 2'd2;
  localparam [1:0] ST_TRACK = 2'd3;

  // Block actions
  localparam [2:0] ACT_NONE = 3'd0;
  localparam [2:0] ACT_ACQ_FIRST = 3'd1;
  localparam [2:0] ACT_ACQ = 3'd2;
  localparam [2:0] ACT_ACQ_LAST = 3'd3;
  localparam [2:0] ACT_TRACK = 3'd4;
  localparam [2:0] ACT_RESTART = 3'd5;

  genvar pair;
  integer                    action_stage;
  integer                    tag_stage;
  integer                    skip_stage;
  integer                    delta_stage;
  integer                    history_stage;

  // ---------------------------------------------------------------------
  // Godard products

  reg                        prod_valid_reg;
  reg                        prod_last_reg;
  reg                        prod_first_reg;
  reg     [       TAG_W-1:0] prod_tag_reg;
  reg                        prod_hold_reg;
  wire    [TERMS*PROD_W-1:0] re_terms;
  wire    [TERMS*PROD_W-1:0] im_terms;

  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      localparam HI = FIRST_BIN + pair;
      localparam LO = HI - PARTNER_OFFSET;

      reg signed [SPEC_W-1:0] xa_re;
      reg signed [SPEC_W-1:0] xa_im;
      reg signed [SPEC_W-1:0] xb_re;
      reg signed [SPEC_W-1:0] xb_im;
      reg signed [SPEC_W-1:0] ya_re;
      reg signed [SPEC_W-1:0] ya_im;
      reg signed [SPEC_W-1:0] yb_re;
      reg signed [SPEC_W-1:0] yb_im;

      reg signed [PROD_W-1:0] x_rr_reg;
      reg signed [PROD_W-1:0] x_ii_reg;
      reg signed [PROD_W-1:0] x_ir_reg;
      reg signed [PROD_W-1:0] x_ri_reg;
      reg signed [PROD_W-1:0] y_rr_reg;
      reg signed [PROD_W-1:0] y_ii_reg;
      reg signed [PROD_W-1:0] y_ir_reg;
      reg signed [PROD_W-1:0] y_ri_reg;

      // Register the operands of the pair
      always @(posedge clk) begin
        xa_re <= cd_x_re[HI*SPEC_W+:SPEC_W];
        xa_im <= cd_x_im[HI*SPEC_W+:SPEC_W];
        xb_re <= cd_x_re[LO*SPEC_W+:SPEC_W];
        xb_im <= cd_x_im[LO*SPEC_W+:SPEC_W];
        ya_re <= cd_y_re[HI*SPEC_W+:SPEC_W];
        ya_im <= cd_y_im[HI*SPEC_W+:SPEC_W];
        yb_re <= cd_y_re[LO*SPEC_W+:SPEC_W];
        yb_im <= cd_y_im[LO*SPEC_W+:SPEC_W];
      end

      always @(posedge clk) begin
        x_rr_reg <= xa_re * xb_re;
        x_ii_reg <= xa_im * xb_im;
        x_ir_reg <= xa_im * xb_re;
        x_ri_reg <= xa_re * xb_im;
        y_rr_reg <= ya_re * yb_re;
        y_ii_reg <= ya_im * yb_im;
        y_ir_reg <= ya_im * yb_re;
        y_ri_reg <= ya_re * yb_im;
      end

      assign re_terms[(4*pair+0)*PROD_W+:PROD_W] = x_rr_reg;
      assign re_terms[(4*pair+1)*PROD_W+:PROD_W] = x_ii_reg;
      assign re_terms[(4*pair+2)*PROD_W+:PROD_W] = y_rr_reg;
      assign re_terms[(4*pair+3)*PROD_W+:PROD_W] = y_ii_reg;
      // Odd terms are subtracted in the first sum stage (NEGATE)
      assign im_terms[(4*pair+0)*PROD_W+:PROD_W] = x_ir_reg;
      assign im_terms[(4*pair+1)*PROD_W+:PROD_W] = x_ri_reg;
      assign im_terms[(4*pair+2)*PROD_W+:PROD_W] = y_ir_reg;
      assign im_terms[(4*pair+3)*PROD_W+:PROD_W] = y_ri_reg;
    end
  endgenerate

  reg             in_valid_reg;
  reg             in_first_reg;
  reg             in_last_reg;
  reg [TAG_W-1:0] in_tag_reg;
  reg             in_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg   <= 1'b0;
      prod_valid_reg <= 1'b0;
    end else begin
      in_valid_reg   <= cd_valid;
      prod_valid_reg <= in_valid_reg;
    end
  end

  always @(posedge clk) begin
    in_first_reg   <= cd_beat == {`RK_BEAT_W{1'b0}};
    in_last_reg    <= cd_beat == LAST_BEAT;
    in_tag_reg     <= cd_tag;
    in_hold_reg    <= hold;
    prod_first_reg <= in_first_reg;
    prod_last_reg  <= in_last_reg;
    prod_tag_reg   <= in_tag_reg;
    prod_hold_reg  <= in_hold_reg;
  end

  // ---------------------------------------------------------------------
  // Sum over the pairs, three eight-to-one stages

  wire [N1*SUM1_W-1:0] re_sum1;
  wire [N1*SUM1_W-1:0] im_sum1;
  wire [N2*SUM2_W-1:0] re_sum2;
  wire [N2*SUM2_W-1:0] im_sum2;
  wire [N3*G_W-1:0] re_sum3;
  wire [N3*G_W-1:0] im_sum3;

  rk_tr_sum8 #(
      .N_IN (TERMS),
      .IN_W (PROD_W),
      .OUT_W(SUM1_W)
  ) u_re_sum1 (
      .clk     (clk),
      .in_data (re_terms),
      .out_data(re_sum1)
  );

  rk_tr_sum8 #(
      .N_IN  (TERMS),
      .IN_W  (PROD_W),
      .OUT_W (SUM1_W),
      .NEGATE(8'b1010_1010)
  ) u_im_sum1 (
      .clk     (clk),
      .in_data (im_terms),
      .out_data(im_sum1)
  );

  rk_tr_sum8 #(
      .N_IN (N1),
      .IN_W (SUM1_W),
      .OUT_W(SUM2_W)
  ) u_re_sum2 (
      .clk     (clk),
      .in_data (re_sum1),
      .out_data(re_sum2)
  );

  rk_tr_sum8 #(
      .N_IN (N1),
      .IN_W (SUM1_W),
      .OUT_W(SUM2_W)
  ) u_im_sum2 (
      .clk     (clk),
      .in_data (im_sum1),
      .out_data(im_sum2)
  );

  rk_tr_sum8 #(
      .N_IN (N2),
      .IN_W (SUM2_W),
      .OUT_W(G_W)
  ) u_re_sum3 (
      .clk     (clk),
      .in_data (re_sum2),
      .out_data(re_sum3)
  );

  rk_tr_sum8 #(
      .N_IN (N2),
      .IN_W (SUM2_W),
      .OUT_W(G_W)
  ) u_im_sum3 (
      .clk     (clk),
      .in_data (im_sum2),
      .out_data(im_sum3)
  );

  // Control alongside the three sum stages
  reg [2:0] sum_valid_reg;
  // The full-width build has no beats to accumulate
  /* verilator lint_off UNUSEDSIGNAL */
  reg [2:0] sum_first_reg;
  reg [2:0] sum_last_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [2:0] sum_hold_reg;
  reg [TAG_W-1:0] sum_tag_reg[0:2];

  always @(posedge clk) begin
    if (!rst_n) begin
      sum_valid_reg <= 3'b000;
    end else begin
      sum_valid_reg <= {sum_valid_reg[1:0], prod_valid_reg};
    end
  end

  always @(posedge clk) begin
    sum_first_reg  <= {sum_first_reg[1:0], prod_first_reg};
    sum_last_reg   <= {sum_last_reg[1:0], prod_last_reg};
    sum_hold_reg   <= {sum_hold_reg[1:0], prod_hold_reg};
    sum_tag_reg[0] <= prod_tag_reg;
    sum_tag_reg[1] <= sum_tag_reg[0];
    sum_tag_reg[2] <= sum_tag_reg[1];
  end

  // ---------------------------------------------------------------------
  // Godard sum of the block

  wire             g_valid;
  wire [  G_W-1:0] g_re;
  wire [  G_W-1:0] g_im;
  wire [TAG_W-1:0] g_tag;
  wire             g_hold;

  generate
    if (BLOCK_BEATS == 1) begin : g_single
      assign g_valid = sum_valid_reg[2];
      assign g_re    = re_sum3[G_W-1:0];
      assign g_im    = im_sum3[G_W-1:0];
      assign g_tag   = sum_tag_reg[2];
      assign g_hold  = sum_hold_reg[2];
    end else begin : g_multi
      reg             acc_valid_reg;
      reg [  G_W-1:0] acc_re_reg;
      reg [  G_W-1:0] acc_im_reg;
      reg [TAG_W-1:0] acc_tag_reg;
      reg             acc_hold_reg;

      // Accumulate the beats of a block
      always @(posedge clk) begin
        if (!rst_n) begin
          acc_valid_reg <= 1'b0;
        end else begin
          acc_valid_reg <= sum_valid_reg[2] & sum_last_reg[2];
        end
      end

      always @(posedge clk) begin
        if (sum_valid_reg[2]) begin
          if (sum_first_reg[2]) begin
            acc_re_reg   <= re_sum3[G_W-1:0];
            acc_im_reg   <= im_sum3[G_W-1:0];
            acc_tag_reg  <= sum_tag_reg[2];
            acc_hold_reg <= sum_hold_reg[2];
          end else begin
            acc_re_reg <= acc_re_reg + re_sum3[G_W-1:0];
            acc_im_reg <= acc_im_reg + im_sum3[G_W-1:0];
          end
        end
      end

      assign g_valid = acc_valid_reg;
      assign g_re    = acc_re_reg;
      assign g_im    = acc_im_reg;
      assign g_tag   = acc_tag_reg;
      assign g_hold  = acc_hold_reg;
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Loop state, decided per block

  reg  [      1:0] state_reg;
  reg  [TAG_W-1:0] start_tag_reg;
  reg              held_reg;
  reg  [     15:0] acq_count_reg;
  reg  [      3:0] acq_log2_reg;
  reg  [      8:0] track_count_reg;

  reg  [      1:0] state_next;
  reg  [TAG_W-1:0] start_tag_next;
  reg              held_next;
  reg  [     15:0] acq_count_next;
  reg  [      3:0] acq_log2_next;
  reg  [      8:0] track_count_next;
  reg  [      2:0] action;
  reg              accumulate;
  reg              wide_gear;

  wire [     15:0] acq_length = 16'd1 << acq_log2_reg;

  always @* begin
    state_next       = state_reg;
    start_tag_next   = start_tag_reg;
    held_next        = held_reg;
    acq_count_next   = acq_count_reg;
    acq_log2_next    = acq_log2_reg;
    track_count_next = track_count_reg;
    action           = ACT_NONE;
    accumulate       = 1'b0;
    wide_gear        = 1'b0;

    if (g_valid) begin
      if (g_hold) begin
        held_next = 1'b1;
      end else if (held_reg && (state_reg != ST_TRACK)) begin
        held_next      = 1'b0;
        action         = ACT_RESTART;
        state_next     = ST_WAIT;
        start_tag_next = g_tag + EFFECT;
      end else begin
        // Track resumes on its held state after a hold
        held_next = 1'b0;
        case (state_reg)
          ST_WAIT: begin
            if (g_tag == start_tag_reg) begin
              action         = ACT_ACQ_FIRST;
              state_next     = ST_ACQ;
              acq_count_next = 16'd0;
              acq_log2_next  = cfg_acq_log2;
            end
          end
          ST_ACQ: begin
            acq_count_next = acq_count_reg + 16'd1;
            accumulate     = acq_count_next >= LAG_COUNT;
            if (acq_count_next == acq_length) begin
              action         = ACT_ACQ_LAST;
              state_next     = ST_SETTLE;
              start_tag_next = g_tag + EFFECT;
            end else begin
              action = ACT_ACQ;
            end
          end
          ST_SETTLE: begin
            if (g_tag == start_tag_reg) begin
              action           = ACT_TRACK;
              state_next       = ST_TRACK;
              track_count_next = 9'd1;
              wide_gear        = {1'b0, cfg_gear_blocks} >= 9'd1;
            end
          end
          default: begin
            action = ACT_TRACK;
            if (track_count_reg != 9'h1ff) begin
              track_count_next = track_count_reg + 9'd1;
            end
            wide_gear = {1'b0, cfg_gear_blocks} >= track_count_next;
          end
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= ST_WAIT;
      start_tag_reg   <= {TAG_W{1'b0}};
      held_reg        <= 1'b0;
      acq_count_reg   <= 16'd0;
      acq_log2_reg    <= 4'd0;
      track_count_reg <= 9'd0;
    end else if (restart_req) begin
      state_reg       <= ST_WAIT;
      start_tag_reg   <= restart_tag;
      held_reg        <= 1'b0;
      acq_count_reg   <= 16'd0;
      acq_log2_reg    <= acq_log2_reg;
      track_count_reg <= 9'd0;
    end else begin
      state_reg       <= state_next;
      start_tag_reg   <= start_tag_next;
      held_reg        <= held_next;
      acq_count_reg   <= acq_count_next;
      acq_log2_reg    <= acq_log2_next;
      track_count_reg <= track_count_next;
    end
  end

  // ---------------------------------------------------------------------
  // Action pipeline, killed by an overflow restart

  reg [2:0] action_reg[1:PIPE-1];
  reg accumulate_reg;
  reg [TAG_W-1:0] tag_reg[1:PIPE-1];

  always @(posedge clk) begin
    if (!rst_n || restart_req) begin
      for (action_stage = 1; action_stage < PIPE; action_stage = action_stage + 1) begin
        action_reg[action_stage] <= ACT_NONE;
      end
      accumulate_reg <= 1'b0;
    end else begin
      action_reg[1]  <= action;
      accumulate_reg <= accumulate;
      for (action_stage = 2; action_stage < PIPE; action_stage = action_stage + 1) begin
        action_reg[action_stage] <= action_reg[action_stage-1];
      end
    end
  end

  always @(posedge clk) begin
    tag_reg[1] <= g_tag + EFFECT;
    for (tag_stage = 2; tag_stage < PIPE; tag_stage = tag_stage + 1) begin
      tag_reg[tag_stage] <= tag_reg[tag_stage-1];
    end
  end

  // Normalize the Godard sum
  wire [GN_W-1:0] gn_re;
  wire [GN_W-1:0] gn_im;
  reg signed [GN_W-1:0] gn_re_reg;
  reg signed [GN_W-1:0] gn_im_reg;
  reg [3:0] kp_reg;
  reg [3:0] ki_reg;

  rk_tr_norm #(
      .IN_W (G_W),
      .OUT_W(GN_W)
  ) u_norm_g (
      .in_re (g_re),
      .in_im (g_im),
      .out_re(gn_re),
      .out_im(gn_im)
  );

  always @(posedge clk) begin
    gn_re_reg <= gn_re;
    gn_im_reg <= gn_im;
    kp_reg    <= wide_gear ? cfg_kp_wide : cfg_kp_narrow;
    ki_reg    <= wide_gear ? cfg_ki_wide : cfg_ki_narrow;
  end

  // ---------------------------------------------------------------------
  // Acquisition: phase step products and their sum

  reg signed [GN_W-1:0] history_re_reg[0:LAG-1];
  reg signed [GN_W-1:0] history_im_reg[0:LAG-1];
  reg signed [D_W-1:0] d_rr_reg;
  reg signed [D_W-1:0] d_ii_reg;
  reg signed [D_W-1:0] d_ir_reg;
  reg signed [D_W-1:0] d_ri_reg;
  reg signed [A_W-1:0] acc_re_reg;
  reg signed [A_W-1:0] acc_im_reg;

  wire acq_step = (action_reg[1] == ACT_ACQ_FIRST) || (action_reg[1] == ACT_ACQ) ||
      (action_reg[1] == ACT_ACQ_LAST);

  wire signed [GN_W-1:0] lag_re = history_re_reg[LAG-1];
  wire signed [GN_W-1:0] lag_im = history_im_reg[LAG-1];

  // Multiply by the sum of four blocks earlier. Outside the window the
  // products are held at zero, so the accumulator needs no hold select behind
  // its carry chain.
  wire product_enable = rst_n && !restart_req && accumulate_reg;

  always @(posedge clk) begin
    if (product_enable) begin
      d_rr_reg <= gn_re_reg * lag_re;
      d_ii_reg <= gn_im_reg * lag_im;
      d_ir_reg <= gn_im_reg * lag_re;
      d_ri_reg <= gn_re_reg * lag_im;
    end else begin
      d_rr_reg <= {D_W{1'b0}};
      d_ii_reg <= {D_W{1'b0}};
      d_ir_reg <= {D_W{1'b0}};
      d_ri_reg <= {D_W{1'b0}};
    end
  end

  // Shift the history
  always @(posedge clk) begin
    if (acq_step) begin
      history_re_reg[0] <= gn_re_reg;
      history_im_reg[0] <= gn_im_reg;
      for (history_stage = 1; history_stage < LAG; history_stage = history_stage + 1) begin
        history_re_reg[history_stage] <= history_re_reg[history_stage-1];
        history_im_reg[history_stage] <= history_im_reg[history_stage-1];
      end
    end
  end

  wire signed [A_W-1:0] d_rr_ext = {{(A_W - D_W) {d_rr_reg[D_W-1]}}, d_rr_reg};
  wire signed [A_W-1:0] d_ii_ext = {{(A_W - D_W) {d_ii_reg[D_W-1]}}, d_ii_reg};
  wire signed [A_W-1:0] d_ir_ext = {{(A_W - D_W) {d_ir_reg[D_W-1]}}, d_ir_reg};
  wire signed [A_W-1:0] d_ri_ext = {{(A_W - D_W) {d_ri_reg[D_W-1]}}, d_ri_reg};

  // Add three rows with one 3:2 step and two half-width carry chains, the
  // upper half computed for both carries and picked by the lower. abc mapped
  // the plain 44-bit sum as one ripple chain, which missed 1.870 ns by 158 ps
  // in the full-width build.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [A_W-1:0] add_split;
    input [A_W-1:0] a;
    input [A_W-1:0] b;
    input [A_W-1:0] c;
    input one;
    reg [A_W-1:0] majority;
    reg [A_W-1:0] sum_row;
    reg [A_W-1:0] carry_row;
    reg [A_W/2:0] low;
    reg [A_W-A_W/2-1:0] high;
    reg [A_W-A_W/2-1:0] high_carried;
    begin
      majority = (a & b) | (a & c) | (b & c);
      sum_row = a ^ b ^ c;
      carry_row = {majority[A_W-2:0], one};
      low = {1'b0, sum_row[A_W/2-1:0]} + {1'b0, carry_row[A_W/2-1:0]};
      high = sum_row[A_W-1:A_W/2] + carry_row[A_W-1:A_W/2];
      high_carried = sum_row[A_W-1:A_W/2] + carry_row[A_W-1:A_W/2] + 1'b1;
      add_split = {low[A_W/2] ? high_carried : high, low[A_W/2-1:0]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Accumulate the products of an acquisition window
  always @(posedge clk) begin
    if (action_reg[2] == ACT_ACQ_FIRST) begin
      acc_re_reg <= {A_W{1'b0}};
      acc_im_reg <= {A_W{1'b0}};
    end else begin
      acc_re_reg <= add_split(acc_re_reg, d_rr_ext, d_ii_ext, 1'b0);
      acc_im_reg <= add_split(acc_im_reg, d_ir_ext, ~d_ri_ext, 1'b1);
    end
  end

  // Normalize the sum
  wire [GN_W-1:0] an_re;
  wire [GN_W-1:0] an_im;
  reg signed [CX_W-1:0] cordic_x_reg[0:5];
  reg signed [CX_W-1:0] cordic_y_reg[0:5];
  reg signed [Z_W-1:0] cordic_z_reg[0:5];
  reg cordic_skip_reg[0:5];

  // The angle starts from the held integrator, because after a hold outside
  // Track the window measures only the remaining step
  reg signed [INTEG_W-1:0] integ_reg;
  wire signed [Z_W-1:0] integ_held = integ_reg[INTEG_W-1:16];

  rk_tr_norm #(
      .IN_W (A_W),
      .OUT_W(GN_W)
  ) u_norm_a (
      .in_re (acc_re_reg),
      .in_im (acc_im_reg),
      .out_re(an_re),
      .out_im(an_im)
  );

  always @(posedge clk) begin
    cordic_x_reg[0]    <= {{(CX_W - GN_W) {an_re[GN_W-1]}}, an_re};
    cordic_y_reg[0]    <= {{(CX_W - GN_W) {an_im[GN_W-1]}}, an_im};
    cordic_z_reg[0]    <= integ_held;
    cordic_skip_reg[0] <= an_re[GN_W-1] || (an_re == {GN_W{1'b0}});
  end

  // ---------------------------------------------------------------------
  // CORDIC vectoring, two iterations per stage

  function automatic signed [Z_W-1:0] atan_step;
    input integer iteration;
    begin
      case (iteration)
        0: atan_step = 18'sd4369;
        1: atan_step = 18'sd2579;
        2: atan_step = 18'sd1363;
        3: atan_step = 18'sd692;
        4: atan_step = 18'sd347;
        5: atan_step = 18'sd174;
        6: atan_step = 18'sd87;
        7: atan_step = 18'sd43;
        8: atan_step = 18'sd22;
        default: atan_step = 18'sd11;
      endcase
    end
  endfunction

  genvar cordic_stage;

  generate
    for (cordic_stage = 0; cordic_stage < 5; cordic_stage = cordic_stage + 1) begin : g_cordic
      localparam I0 = 2 * cordic_stage;
      localparam I1 = 2 * cordic_stage + 1;

      wire signed [CX_W-1:0] x0 = cordic_x_reg[cordic_stage];
      wire signed [CX_W-1:0] y0 = cordic_y_reg[cordic_stage];
      wire signed [ Z_W-1:0] z0 = cordic_z_reg[cordic_stage];
      wire signed [CX_W-1:0] x1 = y0[CX_W-1] ? x0 - (y0 >>> I0) : x0 + (y0 >>> I0);
      wire signed [CX_W-1:0] y1 = y0[CX_W-1] ? y0 + (x0 >>> I0) : y0 - (x0 >>> I0);
      wire signed [ Z_W-1:0] z1 = y0[CX_W-1] ? z0 - atan_step(I0) : z0 + atan_step(I0);
      wire signed [CX_W-1:0] x2 = y1[CX_W-1] ? x1 - (y1 >>> I1) : x1 + (y1 >>> I1);
      wire signed [CX_W-1:0] y2 = y1[CX_W-1] ? y1 + (x1 >>> I1) : y1 - (x1 >>> I1);
      wire signed [ Z_W-1:0] z2 = y1[CX_W-1] ? z1 - atan_step(I1) : z1 + atan_step(I1);

      always @(posedge clk) begin
        cordic_x_reg[cordic_stage+1]    <= x2;
        cordic_y_reg[cordic_stage+1]    <= y2;
        cordic_z_reg[cordic_stage+1]    <= z2;
        cordic_skip_reg[cordic_stage+1] <= cordic_skip_reg[cordic_stage];
      end
    end
  endgenerate

  // Limit the preset
  wire signed [CX_W-1:0] skip_y = cordic_y_reg[0];
  reg skip_negative_reg[1:5];

  always @(posedge clk) begin
    skip_negative_reg[1] <= skip_y[CX_W-1];
    for (skip_stage = 2; skip_stage <= 5; skip_stage = skip_stage + 1) begin
      skip_negative_reg[skip_stage] <= skip_negative_reg[skip_stage-1];
    end
  end

  wire signed [Z_W-1:0] z_final = cordic_z_reg[5];
  reg signed [DELTA_W-1:0] preset;

  always @* begin
    if (cordic_skip_reg[5]) begin
      preset = skip_negative_reg[5] ? -DELTA_MAX : DELTA_MAX;
    end else if (z_final > Z_MAX) begin
      preset = DELTA_MAX;
    end else if (z_final < -Z_MAX) begin
      preset = -DELTA_MAX;
    end else begin
      preset = z_final[DELTA_W-1:0];
    end
  end

  // ---------------------------------------------------------------------
  // PI loop

  reg signed [INTEG_W-1:0] inc_reg;
  reg signed [INTEG_W-1:0] inc_high_reg;
  reg signed [INTEG_W-1:0] inc_low_reg;
  reg signed [INTEG_W-1:0] prop_reg[2:3];
  reg signed [DELTA_W-1:0] track_delta_reg[4:RES];

  wire signed [INTEG_W-1:0] err_ext = {{(INTEG_W - GN_W) {gn_im_reg[GN_W-1]}}, gn_im_reg};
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

  // Scale the error by the gear shifts
  always @(posedge clk) begin
    inc_reg      <= inc_next;
    inc_high_reg <= inc_next - INTEG_MAX;
    inc_low_reg  <= inc_next + INTEG_MAX;
    prop_reg[2]  <= err_ext <<< (5'd19 - {1'b0, kp_reg});
    prop_reg[3]  <= prop_reg[2];
  end

  // Integrate, clamped; a preset is applied with its result, and a hold keeps the integrator
  always @(posedge clk) begin
    if (!rst_n || restart_req) begin
      integ_reg <= {INTEG_W{1'b0}};
    end else if (action_reg[RES] == ACT_ACQ_LAST) begin
      integ_reg <= preset_integ;
    end else if (action_reg[2] == ACT_TRACK) begin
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

  // ---------------------------------------------------------------------
  // Result and its NCO step

  reg result_valid_reg;
  reg [TAG_W-1:0] result_tag_reg;
  reg signed [DELTA_W-1:0] result_delta_reg;
  reg [STEP_W-1:0] result_step_reg;
  wire [STEP_W-1:0] result_delta_ext = {
    {(STEP_W - DELTA_W) {result_delta_reg[DELTA_W-1]}}, result_delta_reg
  };

  reg out_valid_reg;
  reg [TAG_W-1:0] out_tag_reg;
  reg signed [DELTA_W-1:0] out_delta_reg;

  always @(posedge clk) begin
    if (!rst_n || restart_req) begin
      result_valid_reg <= 1'b0;
    end else begin
      result_valid_reg <= (action_reg[RES] == ACT_ACQ_LAST) ||
          (action_reg[RES] == ACT_TRACK) || (action_reg[RES] == ACT_RESTART);
    end
  end

  always @(posedge clk) begin
    result_tag_reg <= tag_reg[RES];
    case (action_reg[RES])
      ACT_ACQ_LAST: result_delta_reg <= preset;
      ACT_TRACK: result_delta_reg <= track_delta_reg[RES];
      ACT_RESTART: result_delta_reg <= integ_held[DELTA_W-1:0];
      default: result_delta_reg <= {DELTA_W{1'b0}};
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n || restart_req) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= result_valid_reg;
    end
  end

  always @(posedge clk) begin
    out_tag_reg     <= result_tag_reg;
    out_delta_reg   <= result_delta_reg;
    result_step_reg <= result_delta_ext * IP_STEP;
  end

  assign res_valid = out_valid_reg;
  assign res_tag   = out_tag_reg;
  assign res_delta = out_delta_reg;
  assign res_step  = result_step_reg;

endmodule
