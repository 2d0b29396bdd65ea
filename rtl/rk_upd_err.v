// Blind error back through the tracker

module rk_upd_err #(
    parameter SYMBOLS = 30
) (
    input  wire                  clk,
    input  wire                  load,
    input  wire                  qam16,
    input  wire                  radius,
    input  wire [SYMBOLS*12-1:0] z_x_re,
    input  wire [SYMBOLS*12-1:0] z_x_im,
    input  wire [SYMBOLS*12-1:0] z_y_re,
    input  wire [SYMBOLS*12-1:0] z_y_im,
    input  wire [      4*14-1:0] trk_re,
    input  wire [      4*14-1:0] trk_im,
    input  wire                  back_load,
    input  wire [SYMBOLS*14-1:0] back_x_re,
    input  wire [SYMBOLS*14-1:0] back_x_im,
    input  wire [SYMBOLS*14-1:0] back_y_re,
    input  wire [SYMBOLS*14-1:0] back_y_im,
    input  wire [      4*14-1:0] back_trk_re,
    input  wire [      4*14-1:0] back_trk_im,
    output wire [SYMBOLS*14-1:0] c_x_re,
    output wire [SYMBOLS*14-1:0] c_x_im,
    output wire [SYMBOLS*14-1:0] c_y_re,
    output wire [SYMBOLS*14-1:0] c_y_im
);

  localparam SYM_W = 12;
  localparam WORD_W = 14;
  localparam SQ_W = 2 * SYM_W;
  localparam V_W = SQ_W + 2;
  localparam ZD_W = SYM_W + WORD_W;
  localparam RP_W = 2 * WORD_W;
  localparam PAIR_W = RP_W + 2;
  localparam SUM_W = PAIR_W + 1;

  // Radii, each with the rounding half of the shift by 8 folded in
  localparam signed [V_W-1:0] K_QPSK = 654368 - 128;
  localparam signed [V_W-1:0] K_16QAM = 865075 - 128;
  localparam signed [V_W-1:0] K_RING = 655360 - 128;
  localparam signed [V_W-1:0] INNER_EDGE = 393216;
  localparam signed [V_W-1:0] OUTER_EDGE = 917504;
  localparam signed [V_W-9:0] RING_STEP = 2048;
  localparam signed [PAIR_W-1:0] HALF_12 = 2048;

  genvar sym;
  genvar pol;
  genvar term;

  // Tracker matrix and mode of the block
  reg                     qam16_reg;
  reg signed [WORD_W-1:0] trk_re_reg     [0:3];
  reg signed [WORD_W-1:0] trk_im_reg     [0:3];
  reg                     qam16_pipe_reg;
  reg                     radius_reg;
  reg                     radius_pipe_reg;

  // Hold them for the later stages, which lag the input by up to seven cycles
  always @(posedge clk) begin
    if (load) begin
      qam16_reg  <= qam16;
      radius_reg <= radius;
    end
  end

  // A carrier error enters at the product stage with the matrix of its own snapshot. The routes
  // never overlap in these stages, which the bound checker asserts.
  always @(posedge clk) begin
    if (back_load) begin
      trk_re_reg[0] <= back_trk_re[0*WORD_W+:WORD_W];
      trk_re_reg[1] <= back_trk_re[1*WORD_W+:WORD_W];
      trk_re_reg[2] <= back_trk_re[2*WORD_W+:WORD_W];
      trk_re_reg[3] <= back_trk_re[3*WORD_W+:WORD_W];
      trk_im_reg[0] <= back_trk_im[0*WORD_W+:WORD_W];
      trk_im_reg[1] <= back_trk_im[1*WORD_W+:WORD_W];
      trk_im_reg[2] <= back_trk_im[2*WORD_W+:WORD_W];
      trk_im_reg[3] <= back_trk_im[3*WORD_W+:WORD_W];
    end else if (load) begin
      trk_re_reg[0] <= trk_re[0*WORD_W+:WORD_W];
      trk_re_reg[1] <= trk_re[1*WORD_W+:WORD_W];
      trk_re_reg[2] <= trk_re[2*WORD_W+:WORD_W];
      trk_re_reg[3] <= trk_re[3*WORD_W+:WORD_W];
      trk_im_reg[0] <= trk_im[0*WORD_W+:WORD_W];
      trk_im_reg[1] <= trk_im[1*WORD_W+:WORD_W];
      trk_im_reg[2] <= trk_im[2*WORD_W+:WORD_W];
      trk_im_reg[3] <= trk_im[3*WORD_W+:WORD_W];
    end
  end

  always @(posedge clk) begin
    qam16_pipe_reg <= qam16_reg;
    radius_pipe_reg <= radius_reg;
  end


  generate
    for (sym = 0; sym < SYMBOLS; sym = sym + 1) begin : g_sym
      reg signed [ SYM_W-1:0] z_re_reg  [0:1];
      reg signed [ SYM_W-1:0] z_im_reg  [0:1];
      reg signed [ SYM_W-1:0] z_re_pipe [0:1] [0:2];
      reg signed [ SYM_W-1:0] z_im_pipe [0:1] [0:2];
      reg signed [  SQ_W-1:0] sq_re_reg [0:1];
      reg signed [  SQ_W-1:0] sq_im_reg [0:1];
      reg signed [   V_W-1:0] v_reg     [0:1];
      reg                     inner_reg [0:1];
      reg                     outer_reg [0:1];
      reg signed [WORD_W-1:0] d_reg     [0:1];
      reg signed [  ZD_W-1:0] zd_re_reg [0:1];
      reg signed [  ZD_W-1:0] zd_im_reg [0:1];
      reg signed [WORD_W-1:0] e_re_reg  [0:1];
      reg signed [WORD_W-1:0] e_im_reg  [0:1];
      // Products of the error with the tracker matrix, index [pol][term]
      reg signed [  RP_W-1:0] rp_reg    [0:1] [0:7];
      reg signed [PAIR_W-1:0] a_low_reg [0:1];
      reg signed [PAIR_W-1:0] a_high_reg[0:1];
      reg signed [PAIR_W-1:0] b_low_reg [0:1];
      reg signed [PAIR_W-1:0] b_high_reg[0:1];
      reg        [WORD_W-1:0] c_re_reg  [0:1];
      reg        [WORD_W-1:0] c_im_reg  [0:1];

      for (pol = 0; pol < 2; pol = pol + 1) begin : g_pol
        wire [SYM_W-1:0] z_re_in;
        wire [SYM_W-1:0] z_im_in;
        wire signed [V_W-1:0] power;
        // The low bits go in the shift
        /* verilator lint_off UNUSEDSIGNAL */
        wire signed [V_W-1:0] v_value = v_reg[pol];
        wire signed [V_W-9:0] ring_value;
        wire signed [V_W-1:0] inner_diff;
        wire signed [V_W-1:0] outer_diff;
        wire [WORD_W-1:0] d_sat;
        wire [WORD_W-1:0] e_re_round;
        wire [WORD_W-1:0] e_im_round;
        wire signed [SUM_W-1:0] a_sum;
        wire signed [SUM_W-1:0] b_sum;
        /* verilator lint_on UNUSEDSIGNAL */
        wire [WORD_W-1:0] c_re_sat;
        wire [WORD_W-1:0] c_im_sat;
        wire signed [WORD_W-1:0] r_re;
        wire signed [WORD_W-1:0] r_im;
        wire signed [WORD_W-1:0] s_re;
        wire signed [WORD_W-1:0] s_im;
        wire signed [PAIR_W-1:0] rp_ext[0:7];

        assign z_re_in = (pol == 0) ? z_x_re[sym*SYM_W+:SYM_W] : z_y_re[sym*SYM_W+:SYM_W];
        assign z_im_in = (pol == 0) ? z_x_im[sym*SYM_W+:SYM_W] : z_y_im[sym*SYM_W+:SYM_W];

        // Take the symbol
        always @(posedge clk) begin
          z_re_reg[pol] <= z_re_in;
          z_im_reg[pol] <= z_im_in;
        end

        // Square both parts
        always @(posedge clk) begin
          sq_re_reg[pol]    <= z_re_reg[pol] * z_re_reg[pol];
          sq_im_reg[pol]    <= z_im_reg[pol] * z_im_reg[pol];
          z_re_pipe[pol][0] <= z_re_reg[pol];
          z_im_pipe[pol][0] <= z_im_reg[pol];
        end

        // Subtract the radius of the mode
        assign power = {{(V_W - SQ_W) {1'b0}}, sq_re_reg[pol]} +
            {{(V_W - SQ_W) {1'b0}}, sq_im_reg[pol]};

        // Compare with the ring edges by the sign of a three-term sum, so the stage keeps one carry chain
        assign inner_diff = power - INNER_EDGE;
        assign outer_diff = power - OUTER_EDGE;

        always @(posedge clk) begin
          if (radius_pipe_reg) begin
            v_reg[pol] <= power - K_RING;
          end else begin
            v_reg[pol] <= power - (qam16_pipe_reg ? K_16QAM : K_QPSK);
          end
          inner_reg[pol]    <= radius_pipe_reg && inner_diff[V_W-1];
          outer_reg[pol]    <= radius_pipe_reg && !outer_diff[V_W-1];
          z_re_pipe[pol][1] <= z_re_pipe[pol][0];
          z_im_pipe[pol][1] <= z_im_pipe[pol][0];
        end

        // Move to the nearest ring, shift by 8 and saturate. The rings lie 2^19 apart in power, so the
        // step only touches the bits above the shift.
        assign ring_value = v_value[V_W-1:8] + (inner_reg[pol] ? RING_STEP : {(V_W - 8) {1'b0}}) -
            (outer_reg[pol] ? RING_STEP : {(V_W - 8) {1'b0}});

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
          d_reg[pol]        <= d_sat;
          z_re_pipe[pol][2] <= z_re_pipe[pol][1];
          z_im_pipe[pol][2] <= z_im_pipe[pol][1];
        end

        // Scale the symbol by the radius error
        always @(posedge clk) begin
          zd_re_reg[pol] <= z_re_pipe[pol][2] * d_reg[pol];
          zd_im_reg[pol] <= z_im_pipe[pol][2] * d_reg[pol];
        end

        // Round one bit further in 16QAM, so the error frames keep their headroom in the transform.
        // Dropping the low bit first gives the same result as rounding by 11, because the half is even.
        wire signed [ZD_W-1:0] zd_re = qam16_pipe_reg ? (zd_re_reg[pol] >>> 1) : zd_re_reg[pol];
        wire signed [ZD_W-1:0] zd_im = qam16_pipe_reg ? (zd_im_reg[pol] >>> 1) : zd_im_reg[pol];

        rk_rsat #(
            .IN_W (ZD_W),
            .OUT_W(WORD_W),
            .SHIFT(10)
        ) u_e_re (
            .in_value (zd_re),
            .out_value(e_re_round),
            .overflow ()
        );

        rk_rsat #(
            .IN_W (ZD_W),
            .OUT_W(WORD_W),
            .SHIFT(10)
        ) u_e_im (
            .in_value (zd_im),
            .out_value(e_im_round),
            .overflow ()
        );

        wire [WORD_W-1:0] back_re = (pol == 0) ? back_x_re[sym*WORD_W+:WORD_W] : back_y_re[sym*WORD_W+:WORD_W];
        wire [WORD_W-1:0] back_im = (pol == 0) ? back_x_im[sym*WORD_W+:WORD_W] : back_y_im[sym*WORD_W+:WORD_W];

        always @(posedge clk) begin
          e_re_reg[pol] <= back_load ? back_re : e_re_round;
          e_im_reg[pol] <= back_load ? back_im : e_im_round;
        end

        // Column pol of R^H: conj(R[0][pol]) for e_x and conj(R[1][pol]) for e_y
        assign r_re = trk_re_reg[pol];
        assign r_im = trk_im_reg[pol];
        assign s_re = trk_re_reg[2+pol];
        assign s_im = trk_im_reg[2+pol];

        always @(posedge clk) begin
          rp_reg[pol][0] <= r_re * e_re_reg[0];
          rp_reg[pol][1] <= r_im * e_im_reg[0];
          rp_reg[pol][2] <= s_re * e_re_reg[1];
          rp_reg[pol][3] <= s_im * e_im_reg[1];
          rp_reg[pol][4] <= r_im * e_re_reg[0];
          rp_reg[pol][5] <= r_re * e_im_reg[0];
          rp_reg[pol][6] <= s_im * e_re_reg[1];
          rp_reg[pol][7] <= s_re * e_im_reg[1];
        end

        // Add in pairs, with the rounding half in one of them
        for (term = 0; term < 8; term = term + 1) begin : g_term
          assign rp_ext[term] = {{(PAIR_W - RP_W) {rp_reg[pol][term][RP_W-1]}}, rp_reg[pol][term]};
        end

        always @(posedge clk) begin
          a_low_reg[pol]  <= rp_ext[0] + rp_ext[1] + HALF_12;
          a_high_reg[pol] <= rp_ext[2] + rp_ext[3];
          b_low_reg[pol]  <= rp_ext[4] - rp_ext[5] + HALF_12;
          b_high_reg[pol] <= rp_ext[6] - rp_ext[7];
        end

        // Finish the sums, shift by 12 and saturate
        assign a_sum = a_low_reg[pol] + a_high_reg[pol];
        assign b_sum = b_low_reg[pol] + b_high_reg[pol];

        rk_rsat #(
            .IN_W (SUM_W - 12),
            .OUT_W(WORD_W),
            .SHIFT(0)
        ) u_c_re (
            .in_value (a_sum[SUM_W-1:12]),
            .out_value(c_re_sat),
            .overflow ()
        );

        rk_rsat #(
            .IN_W (SUM_W - 12),
            .OUT_W(WORD_W),
            .SHIFT(0)
        ) u_c_im (
            .in_value (b_sum[SUM_W-1:12]),
            .out_value(c_im_sat),
            .overflow ()
        );

        always @(posedge clk) begin
          c_re_reg[pol] <= c_re_sat;
          c_im_reg[pol] <= c_im_sat;
        end
      end

      assign c_x_re[sym*WORD_W+:WORD_W] = c_re_reg[0];
      assign c_x_im[sym*WORD_W+:WORD_W] = c_im_reg[0];
      assign c_y_re[sym*WORD_W+:WORD_W] = c_re_reg[1];
      assign c_y_im[sym*WORD_W+:WORD_W] = c_im_reg[1];
    end
  endgenerate

endmodule
