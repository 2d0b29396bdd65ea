// Timing error detector and loop filter

`include "rk_defs.vh"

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
    output wire [                                       21:0] res_step,
    output wire                                               res_half,
    output wire                                               res_search,
    output wire                                               repeat_event,
    output wire                                               phase_valid,
    output wire [                              `RK_TAG_W-1:0] phase_tag,
    output wire [                                       19:0] phase
);

  localparam IP = `RK_BLOCK_SAMPLES / BLOCK_BEATS;
  localparam TAG_W = `RK_TAG_W;
  localparam G_W = 36;
  localparam GN_W = 14;
  localparam DELTA_W = 15;
  localparam STEP_W = 22;
  localparam INTEG_W = 34;
  localparam Z_W = INTEG_W - 16;
  localparam [TAG_W-1:0] EFFECT = `RK_EP_TR;
  localparam [STEP_W-1:0] IP_STEP = IP[STEP_W-1:0];
  localparam PIPE = 10;
  localparam LAG = 4;
  localparam [15:0] LAG_COUNT = LAG;
  localparam RES = 9;
  localparam CHECK_W = 20;
  localparam [3:0] CHECK_LAST = 4'd15;
  localparam [6:0] STEP_WAIT = 7'd100;
  localparam [6:0] STEP_TURN = 7'd50;
  localparam ERR_W = GN_W + 1;
  localparam [TAG_W-1:0] REPEAT_LAG = 2;
  localparam [TAG_W-1:0] REPEAT_AFTER = REPEAT_LAG - EFFECT;
  localparam [8:0] PULL_BLOCKS = 9'd192;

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

  integer             action_stage;
  integer             tag_stage;
  integer             half_stage;

  // ---------------------------------------------------------------------
  // Godard sum of the block

  wire                g_valid;
  wire    [  G_W-1:0] g_re;
  wire    [  G_W-1:0] g_im;
  wire    [TAG_W-1:0] g_tag;
  wire                g_hold;

  rk_tr_godard #(
      .BLOCK_BEATS(BLOCK_BEATS),
      .G_W        (G_W)
  ) u_godard (
      .clk     (clk),
      .rst_n   (rst_n),
      .cd_valid(cd_valid),
      .cd_beat (cd_beat),
      .cd_tag  (cd_tag),
      .cd_x_re (cd_x_re),
      .cd_x_im (cd_x_im),
      .cd_y_re (cd_y_re),
      .cd_y_im (cd_y_im),
      .hold    (hold),
      .g_valid (g_valid),
      .g_re    (g_re),
      .g_im    (g_im),
      .g_tag   (g_tag),
      .g_hold  (g_hold)
  );

  // ---------------------------------------------------------------------
  // Loop state, decided per block

  reg  [      1:0] state_reg;
  reg  [TAG_W-1:0] start_tag_reg;
  reg              held_reg;
  reg  [     15:0] acq_count_reg;
  reg  [      3:0] acq_log2_reg;
  reg  [      8:0] track_count_reg;
  reg              repeat_pending_reg;
  reg  [TAG_W-1:0] repeat_tag_reg;

  reg  [      1:0] state_next;
  reg  [TAG_W-1:0] start_tag_next;
  reg              held_next;
  reg  [     15:0] acq_count_next;
  reg  [      3:0] acq_log2_next;
  reg  [      8:0] track_count_next;
  reg  [      2:0] action;
  reg              track_first;
  reg              accumulate;
  reg              wide_gear;
  reg              repeat_now;

  wire [     15:0] acq_length = 16'd1 << acq_log2_reg;
  wire [      8:0] pull_end = {1'b0, cfg_gear_blocks} + PULL_BLOCKS;

  always @* begin
    state_next       = state_reg;
    start_tag_next   = start_tag_reg;
    held_next        = held_reg;
    acq_count_next   = acq_count_reg;
    acq_log2_next    = acq_log2_reg;
    track_count_next = track_count_reg;
    action           = ACT_NONE;
    track_first      = 1'b0;
    accumulate       = 1'b0;
    wide_gear        = 1'b0;
    repeat_now       = 1'b0;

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
              track_first      = 1'b1;
              action           = ACT_TRACK;
              state_next       = ST_TRACK;
              track_count_next = 9'd1;
              wide_gear        = {1'b0, cfg_gear_blocks} >= 9'd1;
            end
          end
          default: begin
            if (repeat_pending_reg && (g_tag == repeat_tag_reg)) begin
              // Repeat the preset from the held integrator
              repeat_now     = 1'b1;
              action         = ACT_RESTART;
              state_next     = ST_WAIT;
              start_tag_next = g_tag + EFFECT;
            end else begin
              action = ACT_TRACK;
              if (track_count_reg != 9'h1ff) begin
                track_count_next = track_count_reg + 9'd1;
              end
              wide_gear = {1'b0, cfg_gear_blocks} >= track_count_next;
            end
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
  reg track_first_reg;
  reg pulled_reg;
  reg accumulate_reg;
  reg [TAG_W-1:0] tag_reg[1:PIPE-1];

  always @(posedge clk) begin
    if (!rst_n || restart_req) begin
      for (action_stage = 1; action_stage < PIPE; action_stage = action_stage + 1) begin
        action_reg[action_stage] <= ACT_NONE;
      end
      accumulate_reg  <= 1'b0;
      track_first_reg <= 1'b0;
      pulled_reg      <= 1'b0;
    end else begin
      action_reg[1]   <= action;
      accumulate_reg  <= accumulate;
      track_first_reg <= track_first;
      pulled_reg      <= track_count_next > pull_end;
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
  end

  // Report the filtered, unwrapped Godard phase of every block
  reg             report_valid_reg;
  reg             report_hold_reg;
  reg [TAG_W-1:0] report_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      report_valid_reg <= 1'b0;
    end else begin
      report_valid_reg <= g_valid;
    end
    report_hold_reg <= g_hold;
    report_tag_reg  <= g_tag;
  end

  rk_tr_report #(
      .GN_W (GN_W),
      .TAG_W(TAG_W)
  ) u_report (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (report_valid_reg),
      .in_hold    (report_hold_reg),
      .in_tag     (report_tag_reg),
      .gn_re      (gn_re_reg),
      .gn_im      (gn_im_reg),
      .phase_valid(phase_valid),
      .phase_tag  (phase_tag),
      .phase      (phase)
  );

  // ---------------------------------------------------------------------
  // Lock check

  reg [3:0] check_count_reg;
  reg signed [CHECK_W-1:0] check_plus_reg;
  reg signed [CHECK_W-1:0] check_minus_reg;
  reg signed [CHECK_W-1:0] check_real_reg;
  reg stepped_reg;
  reg [6:0] step_left_reg;
  reg half_reg[2:RES];

  wire check_block = action_reg[1] == ACT_TRACK;
  wire check_held = report_valid_reg && report_hold_reg;
  wire [3:0] check_count = track_first_reg ? 4'd0 : check_count_reg;
  wire signed [CHECK_W-1:0] plus_base = track_first_reg ? {CHECK_W{1'b0}} : check_plus_reg;
  wire signed [CHECK_W-1:0] minus_base = track_first_reg ? {CHECK_W{1'b0}} : check_minus_reg;
  wire signed [CHECK_W-1:0] real_base = track_first_reg ? {CHECK_W{1'b0}} : check_real_reg;
  wire stepped = !track_first_reg && stepped_reg;
  wire [6:0] step_left = track_first_reg ? 7'd0 : step_left_reg;
  wire check_skip = step_left != 7'd0;
  wire check_turn = step_left > STEP_TURN;
  wire signed [CHECK_W-1:0] check_re = {{(CHECK_W - GN_W) {gn_re_reg[GN_W-1]}}, gn_re_reg};
  wire signed [CHECK_W-1:0] check_im = {{(CHECK_W - GN_W) {gn_im_reg[GN_W-1]}}, gn_im_reg};
  wire signed [CHECK_W-1:0] check_double = {check_re[CHECK_W-2:0], 1'b0};
  wire signed [CHECK_W-1:0] check_plus = plus_base + check_double + check_im;
  wire signed [CHECK_W-1:0] check_minus = minus_base + check_double - check_im;
  wire signed [CHECK_W-1:0] check_real = real_base + check_re;
  wire check_end = check_block && !check_skip && check_count == CHECK_LAST;
  wire check_negative = check_end && !pulled_reg && check_plus[CHECK_W-1] && check_minus[CHECK_W-1];
  wire check_late = check_end && pulled_reg && check_real[CHECK_W-1];
  wire check_half = check_negative && !stepped;
  wire check_repeat = (check_negative && stepped) || check_late;

  // Sum 2 Re + Im, 2 Re - Im and Re over each window of tracked blocks, and drop the window on a held block
  always @(posedge clk) begin
    if (!rst_n || restart_req || check_held) begin
      check_count_reg <= 4'd0;
      check_plus_reg  <= {CHECK_W{1'b0}};
      check_minus_reg <= {CHECK_W{1'b0}};
      check_real_reg  <= {CHECK_W{1'b0}};
    end else if (check_block && !check_skip) begin
      check_count_reg <= check_end ? 4'd0 : check_count + 4'd1;
      check_plus_reg  <= check_end ? {CHECK_W{1'b0}} : check_plus;
      check_minus_reg <= check_end ? {CHECK_W{1'b0}} : check_minus;
      check_real_reg  <= check_end ? {CHECK_W{1'b0}} : check_real;
    end
  end

  // Allow one step per Track, and keep it over a hold
  always @(posedge clk) begin
    if (!rst_n || restart_req) begin
      stepped_reg <= 1'b0;
    end else if (check_block) begin
      stepped_reg <= stepped || check_half;
    end
  end

  // Count every block, held or not, for 100 blocks after a step. A tag match
  // would miss a resume block that falls in a hold.
  always @(posedge clk) begin
    if (!rst_n || restart_req) begin
      step_left_reg <= 7'd0;
    end else if (check_half) begin
      step_left_reg <= STEP_WAIT;
    end else if (report_valid_reg) begin
      step_left_reg <= check_skip ? step_left - 7'd1 : 7'd0;
    end
  end

  // Turn the error of the blocks that act after the step by half a turn, and
  // delay the gear to meet it
  reg signed [ERR_W-1:0] err_reg;
  reg wide_gear_reg;
  wire signed [ERR_W-1:0] err_ext = {gn_im_reg[GN_W-1], gn_im_reg};

  always @(posedge clk) begin
    err_reg       <= check_turn ? -err_ext : err_ext;
    wide_gear_reg <= wide_gear;
  end

  // ---------------------------------------------------------------------
  // Acquisition and PI loop

  wire signed [Z_W-1:0] integ_held;
  wire signed [DELTA_W-1:0] preset;
  wire signed [DELTA_W-1:0] track_delta;

  wire acq_step = (action_reg[1] == ACT_ACQ_FIRST) || (action_reg[1] == ACT_ACQ) ||
      (action_reg[1] == ACT_ACQ_LAST);
  wire acc_clear = action_reg[2] == ACT_ACQ_FIRST;
  wire track_update = action_reg[3] == ACT_TRACK;
  wire preset_load = action_reg[RES] == ACT_ACQ_LAST;

  rk_tr_acq #(
      .GN_W   (GN_W),
      .Z_W    (Z_W),
      .DELTA_W(DELTA_W),
      .LAG    (LAG)
  ) u_acq (
      .clk        (clk),
      .rst_n      (rst_n),
      .restart_req(restart_req),
      .acq_step   (acq_step),
      .accumulate (accumulate_reg),
      .acc_clear  (acc_clear),
      .gn_re      (gn_re_reg),
      .gn_im      (gn_im_reg),
      .integ_held (integ_held),
      .preset     (preset)
  );

  rk_tr_pi #(
      .GN_W   (ERR_W),
      .DELTA_W(DELTA_W),
      .INTEG_W(INTEG_W),
      .RES    (RES - 1)
  ) u_pi (
      .clk          (clk),
      .rst_n        (rst_n),
      .restart_req  (restart_req),
      .wide_gear    (wide_gear_reg),
      .cfg_kp_wide  (cfg_kp_wide),
      .cfg_ki_wide  (cfg_ki_wide),
      .cfg_kp_narrow(cfg_kp_narrow),
      .cfg_ki_narrow(cfg_ki_narrow),
      .err          (err_reg),
      .preset_load  (preset_load),
      .track_update (track_update),
      .preset       (preset),
      .integ_held   (integ_held),
      .track_delta  (track_delta)
  );

  // Hold a repeat for the block two after the window. A held block drops it,
  // and takes priority because at full width it can meet the window's end.
  reg repeat_event_reg;

  always @(posedge clk) begin
    if (!rst_n || restart_req) begin
      repeat_pending_reg <= 1'b0;
    end else if ((g_valid && g_hold) || repeat_now) begin
      repeat_pending_reg <= 1'b0;
    end else if (check_repeat) begin
      repeat_pending_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (check_repeat) begin
      repeat_tag_reg <= tag_reg[1] + REPEAT_AFTER;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || restart_req) begin
      repeat_event_reg <= 1'b0;
    end else begin
      repeat_event_reg <= repeat_now;
    end
  end

  // Carry the step along with the result
  always @(posedge clk) begin
    half_reg[2] <= check_half;
    for (half_stage = 3; half_stage <= RES; half_stage = half_stage + 1) begin
      half_reg[half_stage] <= half_reg[half_stage-1];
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

  reg result_half_reg;
  reg result_search_reg;
  reg out_half_reg;
  reg out_search_reg;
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
    result_tag_reg  <= tag_reg[RES];
    result_half_reg <= (action_reg[RES] == ACT_TRACK) && half_reg[RES];
    result_search_reg <= action_reg[RES] != ACT_RESTART;
    case (action_reg[RES])
      ACT_ACQ_LAST: result_delta_reg <= preset;
      ACT_TRACK: result_delta_reg <= track_delta;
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
    out_half_reg    <= result_half_reg;
    out_search_reg  <= result_search_reg;
    out_delta_reg   <= result_delta_reg;
    result_step_reg <= result_delta_ext * IP_STEP;
  end

  assign res_valid = out_valid_reg;
  assign res_tag   = out_tag_reg;
  assign res_delta = out_delta_reg;
  assign res_step  = result_step_reg;
  assign res_half  = out_half_reg;
  assign res_search = out_search_reg;

  assign repeat_event = repeat_event_reg;

endmodule
