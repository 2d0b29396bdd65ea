// Carrier-route error and update lock

`include "rk_defs.vh"
`include "rk_frame_tab.vh"
`include "rk_cpr_tab.vh"

module rk_upd_carrier #(
    parameter BLOCK_BEATS = 4
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          c_valid,
    input  wire [                   1:0] c_beat,
    input  wire [                   7:0] c_tag,
    input  wire                          c_frame_lock,
    input  wire                          c_frame_conf,
    input  wire [                   6:0] c_frame_sym,
    /* verilator lint_off UNUSEDSIGNAL */
    // The frame block is the tag difference mod 128
    input  wire [                   7:0] c_frame_ref_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                          c_qam16,
    input  wire [120/BLOCK_BEATS*12-1:0] c_x_re,
    input  wire [120/BLOCK_BEATS*12-1:0] c_x_im,
    input  wire [120/BLOCK_BEATS*12-1:0] c_y_re,
    input  wire [120/BLOCK_BEATS*12-1:0] c_y_im,
    input  wire [120/BLOCK_BEATS*16-1:0] c_phase_x,
    input  wire [120/BLOCK_BEATS*16-1:0] c_phase_y,
    input  wire                          load,
    input  wire [                   4:0] load_job,
    input  wire                          job_qam16,
    input  wire                          job_radius,
    input  wire                          job_decision,
    output wire                          e_valid,
    output wire [                   1:0] e_beat,
    output wire [                   4:0] e_job,
    output wire [120/BLOCK_BEATS*14-1:0] e_x_re,
    output wire [120/BLOCK_BEATS*14-1:0] e_x_im,
    output wire [120/BLOCK_BEATS*14-1:0] e_y_re,
    output wire [120/BLOCK_BEATS*14-1:0] e_y_im,
    output wire [                   3:0] lock_results
);

  localparam SY = 120 / BLOCK_BEATS;
  localparam SYM_W = 12;
  localparam WORD_W = 14;
  localparam SQ_W = 2 * SYM_W;
  localparam V_W = SQ_W + 2;
  localparam ZD_W = SYM_W + WORD_W;
  localparam PROD_W = 2 * WORD_W;
  localparam TURN_W = PROD_W + 1;
  localparam DIFF_W = 13;
  localparam ERR_LATENCY = 10;
  localparam TERMS = 4 * SY;
  localparam LEVELS = (TERMS > 256) ? 9 : ((TERMS > 128) ? 8 : 7);
  localparam TREE_W = 23 + LEVELS;
  localparam POWER_W = 38;
  localparam LAST_BEAT_INDEX = BLOCK_BEATS - 1;
  localparam [1:0] LAST_BEAT = LAST_BEAT_INDEX[1:0];
  localparam [6:0] BEAT_SYMBOLS = SY;
  localparam signed [V_W-1:0] K_QPSK = 654368 - 128;
  localparam signed [V_W-1:0] K_16QAM = 865075 - 128;
  localparam signed [V_W-1:0] K_RING = 655360 - 128;
  localparam signed [V_W-1:0] INNER_EDGE = 393216;
  localparam signed [V_W-1:0] OUTER_EDGE = 917504;
  localparam signed [V_W-9:0] RING_STEP = 2048;
  localparam signed [TURN_W-1:0] HALF_12 = 2048;
  localparam [POWER_W-1:0] QUIET_QPSK = 38'd5025546240;
  localparam [POWER_W-1:0] QUIET_16QAM = 38'd1258291200;
  localparam [7:0] LOCK_DELAY = 8'd80;
  localparam [14*256-1:0] ROT_COS = `RK_CPR_ROT_C;
  localparam [14*256-1:0] ROT_SIN = `RK_CPR_ROT_S;
  localparam [719:0] TRAIN_X = {`RK_TRAIN_X, 240'd0};
  localparam [719:0] TRAIN_Y = {`RK_TRAIN_Y, 240'd0};
  localparam [255:0] PILOT_X = {4'd0, `RK_PILOT_X};
  localparam [255:0] PILOT_Y = {4'd0, `RK_PILOT_Y};

  // Known symbol, or the level of the decision
  function signed [DIFF_W-1:0] level_of;
    input signed [SYM_W-1:0] value;
    input qam16;
    input known;
    input bit_value;
    begin
      if (known) begin
        level_of = bit_value ? -13'sd572 : 13'sd572;
      end else if (!qam16) begin
        level_of = value[SYM_W-1] ? -13'sd572 : 13'sd572;
      end else if (value < -12'sd512) begin
        level_of = -13'sd768;
      end else if (value[SYM_W-1]) begin
        level_of = -13'sd256;
      end else if (value < 12'sd512) begin
        level_of = 13'sd256;
      end else begin
        level_of = 13'sd768;
      end
    end
  endfunction

  genvar sym;
  genvar pol;
  genvar level;
  genvar node;

  // Frame position of the beat
  reg         s1_valid_reg;
  reg         s1_lock_reg;
  reg         s1_conf_reg;
  reg         s1_first_reg;
  reg         s1_last_reg;
  reg         s1_start_reg;
  reg         s1_end_reg;
  reg         s1_qam16_reg;
  reg  [ 6:0] s1_block_reg;
  reg  [ 6:0] s1_sym_reg;
  reg  [ 6:0] s1_offset_reg;
  reg  [15:0] s1_base_reg;
  reg  [ 1:0] s1_window_reg;

  wire [ 6:0] frame_block = c_tag[6:0] - c_frame_ref_tag[6:0];
  wire [ 6:0] beat_offset = c_beat * BEAT_SYMBOLS;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= c_valid;
    end
    s1_lock_reg   <= c_frame_lock;
    s1_conf_reg   <= c_frame_conf;
    s1_first_reg  <= c_beat == 2'd0;
    s1_last_reg   <= c_beat == LAST_BEAT;
    s1_start_reg  <= c_tag[5:0] == 6'd0;
    s1_end_reg    <= c_tag[5:0] == 6'd63;
    s1_qam16_reg  <= c_qam16;
    s1_window_reg <= c_tag[7:6];
    s1_block_reg  <= frame_block;
    s1_sym_reg    <= c_frame_sym;
    s1_offset_reg <= beat_offset;
    s1_base_reg   <= {2'd0, frame_block, 7'd0} - {6'd0, frame_block, 3'd0} + {9'd0, beat_offset} -
        {9'd0, c_frame_sym};
  end

  // Block mode for the lock reference, one stage behind the frame position
  reg s1_qam16_pipe;

  always @(posedge clk) begin
    s1_qam16_pipe <= s1_qam16_reg;
  end

  // Training bits and pilot of the beat, per polarization
  // The base lies between -119 and 15330, so the shifted base is never negative
  wire [15:0] train_shift = s1_base_reg + 16'd120;
  wire        train_range = train_shift < 16'd361;
  wire [ 8:0] shift_index = train_range ? train_shift[8:0] : 9'd0;
  wire [719:0] train_x_window = TRAIN_X >> {shift_index, 1'b0};
  wire [719:0] train_y_window = TRAIN_Y >> {shift_index, 1'b0};
  wire [ 6:0] pilot_index = s1_block_reg - 7'd2;
  wire [ 1:0] pilot_x_bits = PILOT_X[{pilot_index, 1'b0}+:2];
  wire [ 1:0] pilot_y_bits = PILOT_Y[{pilot_index, 1'b0}+:2];
  wire        pilot_block = s1_lock_reg && (s1_block_reg >= 7'd2);

  // Take the mode of a loaded block and the update lock of its snapshot
  reg job_qam16_reg;
  reg job_radius_reg;
  reg decided_reg;
  reg [4:0] job_reg;
  reg [3:0] lock_result_reg;
  // The window is named by the top two bits of the tag
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] lock_tag = c_tag - LOCK_DELAY;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (c_valid && load && (c_beat == 2'd0)) begin
      job_qam16_reg  <= job_qam16;
      job_radius_reg <= job_radius;
      decided_reg    <= job_decision && lock_result_reg[lock_tag[7:6]];
      job_reg        <= load_job;
    end
  end

  // Mode of the error stages, which lag the load by up to six cycles
  reg qam16_pipe_reg;
  reg radius_pipe_reg;
  reg decided_pipe_reg;

  always @(posedge clk) begin
    qam16_pipe_reg   <= job_qam16_reg;
    radius_pipe_reg  <= job_radius_reg;
    decided_pipe_reg <= decided_reg;
  end

  // Squares of the decision error, one term per dimension and polarization
  wire [TERMS*23-1:0] squares;
  wire [       3:0] pilot_errors;

  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_pol
      /* verilator lint_off UNUSEDSIGNAL */
      wire [719:0] train_window = (pol == 0) ? train_x_window : train_y_window;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [  1:0] pilot_bits = (pol == 0) ? pilot_x_bits : pilot_y_bits;
      wire [ SY-1:0] pilot_seen_re;
      wire [ SY-1:0] pilot_seen_im;

      for (sym = 0; sym < SY; sym = sym + 1) begin : g_sym
        localparam [6:0] LANE = sym;
        wire [SYM_W-1:0] c_re_in = (pol == 0) ? c_x_re[sym*SYM_W+:SYM_W] : c_y_re[sym*SYM_W+:SYM_W];
        wire [SYM_W-1:0] c_im_in = (pol == 0) ? c_x_im[sym*SYM_W+:SYM_W] : c_y_im[sym*SYM_W+:SYM_W];
        /* verilator lint_off UNUSEDSIGNAL */
        wire [15:0] phase_in = (pol == 0) ? c_phase_x[sym*16+:16] : c_phase_y[sym*16+:16];
        /* verilator lint_on UNUSEDSIGNAL */

        reg signed [SYM_W-1:0] c_re_reg  [0:3];
        reg signed [SYM_W-1:0] c_im_reg  [0:3];
        reg        [      9:0] angle_reg;
        reg        [      9:0] angle_pipe[0:3];

        // Take the symbol and round the phase to the table
        always @(posedge clk) begin
          c_re_reg[0]  <= c_re_in;
          c_im_reg[0]  <= c_im_in;
          angle_reg    <= phase_in[15:6] + {9'd0, phase_in[5]};
        end

        // Known symbol and its value
        wire [15:0] lane_index = s1_base_reg + {9'd0, LANE};
        wire        train_lane = s1_lock_reg && !lane_index[15] && (lane_index < 16'd240);
        wire        pilot_lane = pilot_block && ((s1_offset_reg + LANE) == s1_sym_reg);
        wire [1:0]  known_bits = pilot_lane ? pilot_bits : train_window[2*sym+:2];

        reg known_reg;
        reg [1:0] known_bits_reg;
        reg pilot_reg;

        always @(posedge clk) begin
          known_reg      <= train_lane || pilot_lane;
          known_bits_reg <= known_bits;
          pilot_reg      <= pilot_lane;
          c_re_reg[1]    <= c_re_reg[0];
          c_im_reg[1]    <= c_im_reg[0];
        end

        // Reference of the lock (block mode) and of the error (job mode)

        wire signed [DIFF_W-1:0] lock_ref_re = level_of(c_re_reg[1], s1_qam16_pipe, known_reg, known_bits_reg[0]);
        wire signed [DIFF_W-1:0] lock_ref_im = level_of(c_im_reg[1], s1_qam16_pipe, known_reg, known_bits_reg[1]);
        wire signed [DIFF_W-1:0] err_ref_re = level_of(c_re_reg[1], job_qam16_reg, known_reg, known_bits_reg[0]);
        wire signed [DIFF_W-1:0] err_ref_im = level_of(c_im_reg[1], job_qam16_reg, known_reg, known_bits_reg[1]);

        reg signed [DIFF_W-1:0] lock_diff_re_reg;
        reg signed [DIFF_W-1:0] lock_diff_im_reg;
        reg signed [DIFF_W-1:0] err_diff_re_reg;
        reg signed [DIFF_W-1:0] err_diff_im_reg;
        reg                     use_ref_reg;
        reg                     pilot_wrong_re_reg;
        reg                     pilot_wrong_im_reg;

        always @(posedge clk) begin
          lock_diff_re_reg <= {c_re_reg[1][SYM_W-1], c_re_reg[1]} - lock_ref_re;
          lock_diff_im_reg <= {c_im_reg[1][SYM_W-1], c_im_reg[1]} - lock_ref_im;
          err_diff_re_reg  <= {c_re_reg[1][SYM_W-1], c_re_reg[1]} - err_ref_re;
          err_diff_im_reg  <= {c_im_reg[1][SYM_W-1], c_im_reg[1]} - err_ref_im;
          use_ref_reg      <= known_reg;
          pilot_wrong_re_reg <= pilot_reg && (c_re_reg[1][SYM_W-1] != known_bits_reg[0]);
          pilot_wrong_im_reg <= pilot_reg && (c_im_reg[1][SYM_W-1] != known_bits_reg[1]);
        end

        // Square the decision error for the lock
        reg [22:0] square_re_reg;
        reg [22:0] square_im_reg;
        /* verilator lint_off UNUSEDSIGNAL */
        wire signed [2*DIFF_W-1:0] product_re = lock_diff_re_reg * lock_diff_re_reg;
        wire signed [2*DIFF_W-1:0] product_im = lock_diff_im_reg * lock_diff_im_reg;
        /* verilator lint_on UNUSEDSIGNAL */

        always @(posedge clk) begin
          square_re_reg <= product_re[22:0];
          square_im_reg <= product_im[22:0];
        end

        assign squares[(4*sym+2*pol)*23+:23]   = square_re_reg;
        assign squares[(4*sym+2*pol+1)*23+:23] = square_im_reg;
        assign pilot_seen_re[sym] = pilot_wrong_re_reg;
        assign pilot_seen_im[sym] = pilot_wrong_im_reg;

        // Known-symbol or decision error, g (c - r), held until the blind error is ready
        wire signed [DIFF_W+1:0] scaled_re = qam16_pipe_reg ? {err_diff_re_reg[DIFF_W-1], err_diff_re_reg, 1'b0} :
            {err_diff_re_reg, 2'b0};
        wire signed [DIFF_W+1:0] scaled_im = qam16_pipe_reg ? {err_diff_im_reg[DIFF_W-1], err_diff_im_reg, 1'b0} :
            {err_diff_im_reg, 2'b0};
        wire [WORD_W-1:0] ref_err_re;
        wire [WORD_W-1:0] ref_err_im;

        rk_rsat #(
            .IN_W (DIFF_W + 2),
            .OUT_W(WORD_W),
            .SHIFT(0)
        ) u_ref_re (
            .in_value (scaled_re),
            .out_value(ref_err_re),
            .overflow ()
        );

        rk_rsat #(
            .IN_W (DIFF_W + 2),
            .OUT_W(WORD_W),
            .SHIFT(0)
        ) u_ref_im (
            .in_value (scaled_im),
            .out_value(ref_err_im),
            .overflow ()
        );

        reg [WORD_W-1:0] ref_re_reg [0:2];
        reg [WORD_W-1:0] ref_im_reg [0:2];
        reg              use_pipe_reg[0:2];

        always @(posedge clk) begin
          ref_re_reg[0]   <= ref_err_re;
          ref_im_reg[0]   <= ref_err_im;
          use_pipe_reg[0] <= use_ref_reg;
          ref_re_reg[1]   <= ref_re_reg[0];
          ref_im_reg[1]   <= ref_im_reg[0];
          use_pipe_reg[1] <= use_pipe_reg[0];
          ref_re_reg[2]   <= ref_re_reg[1];
          ref_im_reg[2]   <= ref_im_reg[1];
          use_pipe_reg[2] <= use_pipe_reg[1];
        end

        // Blind error of the mode on c, as at the tracker output
        reg signed [  SQ_W-1:0] sq_re_reg;
        reg signed [  SQ_W-1:0] sq_im_reg;
        reg signed [   V_W-1:0] v_reg;
        reg                     inner_reg;
        reg                     outer_reg;
        reg signed [WORD_W-1:0] d_reg;
        reg signed [  ZD_W-1:0] zd_re_reg;
        reg signed [  ZD_W-1:0] zd_im_reg;
        reg        [WORD_W-1:0] blind_re_reg;
        reg        [WORD_W-1:0] blind_im_reg;

        always @(posedge clk) begin
          sq_re_reg   <= c_re_reg[0] * c_re_reg[0];
          sq_im_reg   <= c_im_reg[0] * c_im_reg[0];
          c_re_reg[2] <= c_re_reg[1];
          c_im_reg[2] <= c_im_reg[1];
          c_re_reg[3] <= c_re_reg[2];
          c_im_reg[3] <= c_im_reg[2];
        end

        wire signed [V_W-1:0] power = {{(V_W - SQ_W) {1'b0}}, sq_re_reg} + {{(V_W - SQ_W) {1'b0}}, sq_im_reg};
        wire signed [V_W-1:0] inner_diff = power - INNER_EDGE;
        wire signed [V_W-1:0] outer_diff = power - OUTER_EDGE;

        always @(posedge clk) begin
          if (radius_pipe_reg) begin
            v_reg <= power - K_RING;
          end else begin
            v_reg <= power - (qam16_pipe_reg ? K_16QAM : K_QPSK);
          end
          inner_reg <= radius_pipe_reg && inner_diff[V_W-1];
          outer_reg <= radius_pipe_reg && !outer_diff[V_W-1];
        end

        // The low bits go in the shift
        /* verilator lint_off UNUSEDSIGNAL */
        wire signed [V_W-1:0] v_value = v_reg;
        /* verilator lint_on UNUSEDSIGNAL */
        wire signed [V_W-9:0] ring_value = v_value[V_W-1:8] + (inner_reg ? RING_STEP : {(V_W - 8) {1'b0}}) -
            (outer_reg ? RING_STEP : {(V_W - 8) {1'b0}});
        wire [WORD_W-1:0] d_sat;

        rk_rsat #(
            .IN_W (V_W - 8),
            .OUT_W(WORD_W),
            .SHIFT(0)
        ) u_d_sat (
            .in_value (ring_value),
            .out_value(d_sat),
            .overflow ()
        );

        always @(posedge clk) begin
          d_reg <= d_sat;
        end

        always @(posedge clk) begin
          zd_re_reg <= c_re_reg[3] * d_reg;
          zd_im_reg <= c_im_reg[3] * d_reg;
        end

        wire signed [ZD_W-1:0] zd_re = qam16_pipe_reg ? (zd_re_reg >>> 1) : zd_re_reg;
        wire signed [ZD_W-1:0] zd_im = qam16_pipe_reg ? (zd_im_reg >>> 1) : zd_im_reg;
        wire [WORD_W-1:0] blind_re;
        wire [WORD_W-1:0] blind_im;

        rk_rsat #(
            .IN_W (ZD_W),
            .OUT_W(WORD_W),
            .SHIFT(10)
        ) u_blind_re (
            .in_value (zd_re),
            .out_value(blind_re),
            .overflow ()
        );

        rk_rsat #(
            .IN_W (ZD_W),
            .OUT_W(WORD_W),
            .SHIFT(10)
        ) u_blind_im (
            .in_value (zd_im),
            .out_value(blind_im),
            .overflow ()
        );

        always @(posedge clk) begin
          blind_re_reg <= blind_re;
          blind_im_reg <= blind_im;
        end

        // Table entry and quarter of the phase
        reg signed [13:0] cos_reg;
        reg signed [13:0] sin_reg;
        reg        [ 1:0] quarter_reg;

        always @(posedge clk) begin
          angle_pipe[0] <= angle_reg;
          angle_pipe[1] <= angle_pipe[0];
          angle_pipe[2] <= angle_pipe[1];
          angle_pipe[3] <= angle_pipe[2];
          cos_reg       <= ROT_COS[angle_pipe[3][7:0]*14+:14];
          sin_reg       <= ROT_SIN[angle_pipe[3][7:0]*14+:14];
          quarter_reg   <= angle_pipe[3][9:8];
        end

        // Choose the error and turn it forward by whole quarters
        wire use_ref = use_pipe_reg[2] || decided_pipe_reg;
        wire signed [WORD_W-1:0] u_re = use_ref ? ref_re_reg[2] : blind_re_reg;
        wire signed [WORD_W-1:0] u_im = use_ref ? ref_im_reg[2] : blind_im_reg;
        wire signed [WORD_W-1:0] neg_re = (u_re == -14'sd8192) ? 14'sd8191 : -u_re;
        wire signed [WORD_W-1:0] neg_im = (u_im == -14'sd8192) ? 14'sd8191 : -u_im;
        // Three quarter turns negate the imaginary part twice, so -8192 comes back as -8191
        wire signed [WORD_W-1:0] twice_im = (u_im == -14'sd8192) ? -14'sd8191 : u_im;
        reg signed [WORD_W-1:0] v_re_reg;
        reg signed [WORD_W-1:0] v_im_reg;
        reg signed [13:0] cos_pipe_reg;
        reg signed [13:0] sin_pipe_reg;

        always @(posedge clk) begin
          case (quarter_reg)
            2'd0: begin
              v_re_reg <= u_re;
              v_im_reg <= u_im;
            end
            2'd1: begin
              v_re_reg <= neg_im;
              v_im_reg <= u_re;
            end
            2'd2: begin
              v_re_reg <= neg_re;
              v_im_reg <= neg_im;
            end
            default: begin
              v_re_reg <= twice_im;
              v_im_reg <= neg_re;
            end
          endcase
          cos_pipe_reg <= cos_reg;
          sin_pipe_reg <= sin_reg;
        end

        // Turn back by the table angle
        reg signed [PROD_W-1:0] vc_re_reg;
        reg signed [PROD_W-1:0] vs_im_reg;
        reg signed [PROD_W-1:0] vs_re_reg;
        reg signed [PROD_W-1:0] vc_im_reg;
        /* verilator lint_off UNUSEDSIGNAL */
        reg signed [TURN_W-1:0] turn_re_reg;
        reg signed [TURN_W-1:0] turn_im_reg;
        /* verilator lint_on UNUSEDSIGNAL */
        reg        [WORD_W-1:0] e_re_reg;
        reg        [WORD_W-1:0] e_im_reg;

        always @(posedge clk) begin
          vc_re_reg <= v_re_reg * cos_pipe_reg;
          vs_im_reg <= v_im_reg * sin_pipe_reg;
          vs_re_reg <= v_re_reg * sin_pipe_reg;
          vc_im_reg <= v_im_reg * cos_pipe_reg;
        end

        always @(posedge clk) begin
          turn_re_reg <= {vc_re_reg[PROD_W-1], vc_re_reg} - {vs_im_reg[PROD_W-1], vs_im_reg} + HALF_12;
          turn_im_reg <= {vs_re_reg[PROD_W-1], vs_re_reg} + {vc_im_reg[PROD_W-1], vc_im_reg} + HALF_12;
        end

        wire [WORD_W-1:0] e_re_sat;
        wire [WORD_W-1:0] e_im_sat;

        rk_rsat #(
            .IN_W (TURN_W - 12),
            .OUT_W(WORD_W),
            .SHIFT(0)
        ) u_e_re (
            .in_value (turn_re_reg[TURN_W-1:12]),
            .out_value(e_re_sat),
            .overflow ()
        );

        rk_rsat #(
            .IN_W (TURN_W - 12),
            .OUT_W(WORD_W),
            .SHIFT(0)
        ) u_e_im (
            .in_value (turn_im_reg[TURN_W-1:12]),
            .out_value(e_im_sat),
            .overflow ()
        );

        always @(posedge clk) begin
          e_re_reg <= e_re_sat;
          e_im_reg <= e_im_sat;
        end

        if (pol == 0) begin : g_x
          assign e_x_re[sym*WORD_W+:WORD_W] = e_re_reg;
          assign e_x_im[sym*WORD_W+:WORD_W] = e_im_reg;
        end else begin : g_y
          assign e_y_re[sym*WORD_W+:WORD_W] = e_re_reg;
          assign e_y_im[sym*WORD_W+:WORD_W] = e_im_reg;
        end
      end

      assign pilot_errors[2*pol+:2] = {1'b0, |pilot_seen_re} + {1'b0, |pilot_seen_im};
    end
  endgenerate

  rk_delay_ctl #(
      .WIDTH(1 + 2 + 5),
      .DEPTH(ERR_LATENCY)
  ) u_err_ctl (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({c_valid && load, c_beat, (c_valid && load && (c_beat == 2'd0)) ? load_job : job_reg}),
      .out_data({e_valid, e_beat, e_job})
  );

  // Sum the squares of a beat, one adder level per stage
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam COUNT = (TERMS + (1 << level) - 1) >> level;
      localparam LW = 23 + level;

      wire [COUNT*LW-1:0] sums;

      if (level == 0) begin : g_leaf
        assign sums = squares;
      end else begin : g_add
        localparam IN_COUNT = (TERMS + (1 << (level - 1)) - 1) >> (level - 1);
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
  endgenerate

  // Carry the window marks and the pilot errors beside the sum
  wire       tree_valid;
  wire       tree_window_first;
  wire       tree_window_last;
  wire       tree_conf;
  wire       tree_qam16;
  wire [1:0] tree_window;
  wire [3:0] tree_pilot;

  rk_delay_ctl #(
      .WIDTH(1),
      .DEPTH(LEVELS + 3)
  ) u_tree_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (s1_valid_reg),
      .out_data(tree_valid)
  );

  // Hold the window on the confirmed lock. Its pilots are counted under frame_lock, which holds in
  // every block of a window that holds frame_conf, so the result is the same.
  rk_delay #(
      .WIDTH(6),
      .DEPTH(LEVELS + 3)
  ) u_tree_marks (
      .clk     (clk),
      .in_data ({s1_start_reg && s1_first_reg, s1_end_reg && s1_last_reg, s1_conf_reg || !s1_first_reg,
                 s1_qam16_reg, s1_window_reg}),
      .out_data({tree_window_first, tree_window_last, tree_conf, tree_qam16, tree_window})
  );

  rk_delay #(
      .WIDTH(4),
      .DEPTH(LEVELS + 1)
  ) u_tree_pilot (
      .clk     (clk),
      .in_data (pilot_errors),
      .out_data(tree_pilot)
  );

  // Judge the window of 64 tags
  reg [POWER_W-1:0] window_power_reg;
  reg               window_held_reg;
  reg [3:0]         pilot_x_reg;
  reg [3:0]         pilot_y_reg;

  wire [POWER_W-1:0] beat_power = {{(POWER_W - TREE_W) {1'b0}}, g_level[LEVELS].sums};
  wire [POWER_W-1:0] window_sum = (tree_window_first ? {POWER_W{1'b0}} : window_power_reg) + beat_power;
  wire               window_held = (tree_window_first || window_held_reg) && tree_conf;
  wire [3:0]         pilot_x_sum = (tree_window_first ? 4'd0 : pilot_x_reg) + {2'd0, tree_pilot[1:0]};
  wire [3:0]         pilot_y_sum = (tree_window_first ? 4'd0 : pilot_y_reg) + {2'd0, tree_pilot[3:2]};
  wire               quiet = window_sum < (tree_qam16 ? QUIET_16QAM : QUIET_QPSK);
  wire               clean = (pilot_x_sum <= 4'd8) && (pilot_y_sum <= 4'd8);

  always @(posedge clk) begin
    if (!rst_n) begin
      window_power_reg <= {POWER_W{1'b0}};
      window_held_reg  <= 1'b0;
      pilot_x_reg      <= 4'd0;
      pilot_y_reg      <= 4'd0;
      lock_result_reg  <= 4'd0;
    end else if (tree_valid) begin
      window_power_reg <= window_sum;
      window_held_reg  <= window_held;
      pilot_x_reg      <= (pilot_x_sum > 4'd9) ? 4'd9 : pilot_x_sum;
      pilot_y_reg      <= (pilot_y_sum > 4'd9) ? 4'd9 : pilot_y_sum;
      if (tree_window_last) begin
        lock_result_reg[tree_window] <= window_held && clean && quiet;
      end
    end
  end

  assign lock_results = lock_result_reg;

endmodule
