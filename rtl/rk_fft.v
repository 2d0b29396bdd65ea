// Block transform, forward 256 or inverse 192

module rk_fft #(
    parameter BLOCK_BEATS = 4,
    parameter INVERSE     = 0,
    parameter IN_W        = 14,
    parameter OUT_W       = 14
) (
    input  wire                                                      clk,
    input  wire                                                      rst_n,
    input  wire [                                               7:0] scale,
    input  wire                                                      s_valid,
    input  wire [                                               1:0] s_beat,
    input  wire [                                               7:0] s_tag,
    input  wire [ ((INVERSE != 0) ? 192 : 256)/BLOCK_BEATS*IN_W-1:0] s_re,
    input  wire [ ((INVERSE != 0) ? 192 : 256)/BLOCK_BEATS*IN_W-1:0] s_im,
    output wire                                                      m_valid,
    output wire [                                               1:0] m_beat,
    output wire [                                               7:0] m_tag,
    output wire [((INVERSE != 0) ? 192 : 256)/BLOCK_BEATS*OUT_W-1:0] m_re,
    output wire [((INVERSE != 0) ? 192 : 256)/BLOCK_BEATS*OUT_W-1:0] m_im,
    output wire                                                      ovf
);

  localparam WORD_W = 14;
  localparam TAG_W = 8;
  localparam POINTS = (INVERSE != 0) ? 192 : 256;
  localparam ELEMS = POINTS / BLOCK_BEATS;
  localparam SET_ELEMS = POINTS / 4;
  localparam SETS = 4 / BLOCK_BEATS;
  localparam OUTER_LATENCY = (BLOCK_BEATS == 1) ? 2 : 6;
  localparam TURN_LATENCY = 3;
  localparam CORE_LATENCY = (INVERSE != 0) ? 13 : 12;
  localparam LATENCY = 1 + OUTER_LATENCY + TURN_LATENCY + CORE_LATENCY;
  localparam [1:0] LAST_BEAT = (BLOCK_BEATS == 1) ? 2'd0 : 2'd3;

  // Depths of the sections after the input register
  localparam OUTER_DEPTH = (INVERSE != 0) ? 1 + CORE_LATENCY + TURN_LATENCY : 1;
  localparam TURN_DEPTH = (INVERSE != 0) ? 1 + CORE_LATENCY : 1 + OUTER_LATENCY;
  localparam CORE_DEPTH = (INVERSE != 0) ? 1 : 1 + OUTER_LATENCY + TURN_LATENCY;

  reg                     valid_pipe     [1:LATENCY];
  reg  [             1:0] beat_pipe      [1:LATENCY];
  reg  [       TAG_W-1:0] tag_pipe       [1:LATENCY];
  reg  [             7:0] scale_pipe     [1:LATENCY];
  reg  [             7:0] scale_hold_reg;
  wire [             7:0] block_scale;
  reg                     block_ovf_reg;

  wire [ELEMS*WORD_W-1:0] in_re_wide;
  wire [ELEMS*WORD_W-1:0] in_im_wide;
  reg  [ELEMS*WORD_W-1:0] in_re_reg;
  reg  [ELEMS*WORD_W-1:0] in_im_reg;

  wire [ELEMS*WORD_W-1:0] outer_in_re;
  wire [ELEMS*WORD_W-1:0] outer_in_im;
  wire [       ELEMS-1:0] outer_in_ovf;
  wire [ELEMS*WORD_W-1:0] turn_in_re;
  wire [ELEMS*WORD_W-1:0] turn_in_im;
  wire [       ELEMS-1:0] turn_in_ovf;
  wire [ELEMS*WORD_W-1:0] turn_re;
  wire [ELEMS*WORD_W-1:0] turn_im;
  wire [       ELEMS-1:0] turn_ovf;
  wire [ELEMS*WORD_W-1:0] core_in_re;
  wire [ELEMS*WORD_W-1:0] core_in_im;
  wire [       ELEMS-1:0] core_in_ovf;
  wire [ ELEMS*OUT_W-1:0] last_re;
  wire [ ELEMS*OUT_W-1:0] last_im;
  wire [       ELEMS-1:0] last_ovf;
  wire                    last_any;

  genvar depth;
  genvar set;
  genvar n;

  // Hold the scale of the block from its beat 0
  assign block_scale = (s_valid && (s_beat == 2'd0)) ? scale : scale_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      scale_hold_reg <= 8'd0;
    end else begin
      scale_hold_reg <= block_scale;
    end
  end

  // Label every depth with its beat, tag and scale
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe[1] <= 1'b0;
      beat_pipe[1]  <= 2'd0;
      tag_pipe[1]   <= {TAG_W{1'b0}};
      scale_pipe[1] <= 8'd0;
    end else begin
      valid_pipe[1] <= s_valid;
      beat_pipe[1]  <= s_beat;
      tag_pipe[1]   <= s_tag;
      scale_pipe[1] <= block_scale;
    end
  end

  generate
    for (depth = 2; depth <= LATENCY; depth = depth + 1) begin : g_label
      always @(posedge clk) begin
        if (!rst_n) begin
          valid_pipe[depth] <= 1'b0;
          beat_pipe[depth]  <= 2'd0;
          tag_pipe[depth]   <= {TAG_W{1'b0}};
          scale_pipe[depth] <= 8'd0;
        end else begin
          valid_pipe[depth] <= valid_pipe[depth-1];
          beat_pipe[depth]  <= beat_pipe[depth-1];
          tag_pipe[depth]   <= tag_pipe[depth-1];
          scale_pipe[depth] <= scale_pipe[depth-1];
        end
      end
    end
  endgenerate

  // Register and sign-extend the input
  generate
    for (n = 0; n < ELEMS; n = n + 1) begin : g_input
      wire signed [  IN_W-1:0] narrow_re;
      wire signed [  IN_W-1:0] narrow_im;
      wire signed [WORD_W-1:0] wide_re;
      wire signed [WORD_W-1:0] wide_im;

      assign narrow_re = s_re[n*IN_W+:IN_W];
      assign narrow_im = s_im[n*IN_W+:IN_W];
      if (IN_W == WORD_W) begin : g_same
        assign wide_re = narrow_re;
        assign wide_im = narrow_im;
      end else begin : g_extend
        assign wide_re = {{(WORD_W - IN_W) {narrow_re[IN_W-1]}}, narrow_re};
        assign wide_im = {{(WORD_W - IN_W) {narrow_im[IN_W-1]}}, narrow_im};
      end
      assign in_re_wide[n*WORD_W+:WORD_W] = wide_re;
      assign in_im_wide[n*WORD_W+:WORD_W] = wide_im;
    end
  endgenerate

  always @(posedge clk) begin
    in_re_reg <= in_re_wide;
    in_im_reg <= in_im_wide;
  end

  // Outer radix-4 stage
  generate
    if (INVERSE != 0) begin : g_outer_last
      assign outer_in_re  = turn_re;
      assign outer_in_im  = turn_im;
      assign outer_in_ovf = turn_ovf;

      rk_fft_outer #(
          .BLOCK_BEATS(BLOCK_BEATS),
          .INVERSE    (1),
          .SET_ELEMS  (SET_ELEMS),
          .OUT_W      (OUT_W)
      ) u_outer (
          .clk     (clk),
          .rst_n   (rst_n),
          .in_valid(valid_pipe[OUTER_DEPTH]),
          .in_beat (beat_pipe[OUTER_DEPTH]),
          .shift   (scale_pipe[OUTER_DEPTH][7:6]),
          .in_re   (outer_in_re),
          .in_im   (outer_in_im),
          .in_ovf  (outer_in_ovf),
          .out_re  (last_re),
          .out_im  (last_im),
          .out_ovf (last_ovf)
      );
    end else begin : g_outer_first
      assign outer_in_re  = in_re_reg;
      assign outer_in_im  = in_im_reg;
      assign outer_in_ovf = {ELEMS{1'b0}};

      rk_fft_outer #(
          .BLOCK_BEATS(BLOCK_BEATS),
          .INVERSE    (0),
          .SET_ELEMS  (SET_ELEMS),
          .OUT_W      (WORD_W)
      ) u_outer (
          .clk     (clk),
          .rst_n   (rst_n),
          .in_valid(valid_pipe[OUTER_DEPTH]),
          .in_beat (beat_pipe[OUTER_DEPTH]),
          .shift   (scale_pipe[OUTER_DEPTH][1:0]),
          .in_re   (outer_in_re),
          .in_im   (outer_in_im),
          .in_ovf  (outer_in_ovf),
          .out_re  (turn_in_re),
          .out_im  (turn_in_im),
          .out_ovf (turn_in_ovf)
      );
    end
  endgenerate

  // Twiddles between the outer stage and the core, set-major
  generate
    for (set = 0; set < SETS; set = set + 1) begin : g_turn_set
      for (n = 0; n < SET_ELEMS; n = n + 1) begin : g_turn
        rk_fft_twiddle #(
            .BLOCK_BEATS(BLOCK_BEATS),
            .TABLE      (INVERSE),
            .EXP0       (n * set),
            .EXP1       (n),
            .EXP2       (n * 2),
            .EXP3       (n * 3)
        ) u_twiddle (
            .clk       (clk),
            .beat_ahead(beat_pipe[TURN_DEPTH-1]),
            .in_re     (turn_in_re[(set*SET_ELEMS+n)*WORD_W+:WORD_W]),
            .in_im     (turn_in_im[(set*SET_ELEMS+n)*WORD_W+:WORD_W]),
            .in_ovf    (turn_in_ovf[set*SET_ELEMS+n]),
            .out_re    (turn_re[(set*SET_ELEMS+n)*WORD_W+:WORD_W]),
            .out_im    (turn_im[(set*SET_ELEMS+n)*WORD_W+:WORD_W]),
            .out_ovf   (turn_ovf[set*SET_ELEMS+n])
        );
      end
    end
  endgenerate

  // Cores, one per set of the beat
  generate
    if (INVERSE != 0) begin : g_core48
      assign core_in_re  = in_re_reg;
      assign core_in_im  = in_im_reg;
      assign core_in_ovf = {ELEMS{1'b0}};

      for (set = 0; set < SETS; set = set + 1) begin : g_set
        wire [SET_ELEMS*WORD_W-1:0] set_re;
        wire [SET_ELEMS*WORD_W-1:0] set_im;
        wire [       SET_ELEMS-1:0] set_ovf;

        // Take bins k = set + SETS*k1
        for (n = 0; n < SET_ELEMS; n = n + 1) begin : g_pick
          assign set_re[n*WORD_W+:WORD_W] = core_in_re[(set+SETS*n)*WORD_W+:WORD_W];
          assign set_im[n*WORD_W+:WORD_W] = core_in_im[(set+SETS*n)*WORD_W+:WORD_W];
          assign set_ovf[n] = core_in_ovf[set+SETS*n];
        end

        rk_fft_core #(
            .RADIX    (3),
            .INVERSE  (1),
            .TABLE    (1),
            .SCALE_LSB(0)
        ) u_core (
            .clk    (clk),
            .scale  (scale_pipe[CORE_DEPTH]),
            .in_re  (set_re),
            .in_im  (set_im),
            .in_ovf (set_ovf),
            .out_re (turn_in_re[set*SET_ELEMS*WORD_W+:SET_ELEMS*WORD_W]),
            .out_im (turn_in_im[set*SET_ELEMS*WORD_W+:SET_ELEMS*WORD_W]),
            .out_ovf(turn_in_ovf[set*SET_ELEMS+:SET_ELEMS])
        );
      end
    end else begin : g_core64
      assign core_in_re  = turn_re;
      assign core_in_im  = turn_im;
      assign core_in_ovf = turn_ovf;

      for (set = 0; set < SETS; set = set + 1) begin : g_set
        wire [SET_ELEMS*OUT_W-1:0] set_re;
        wire [SET_ELEMS*OUT_W-1:0] set_im;
        wire [      SET_ELEMS-1:0] set_ovf;

        rk_fft_core #(
            .RADIX    (4),
            .INVERSE  (0),
            .TABLE    (0),
            .SCALE_LSB(2),
            .OUT_W    (OUT_W)
        ) u_core (
            .clk    (clk),
            .scale  (scale_pipe[CORE_DEPTH]),
            .in_re  (core_in_re[set*SET_ELEMS*WORD_W+:SET_ELEMS*WORD_W]),
            .in_im  (core_in_im[set*SET_ELEMS*WORD_W+:SET_ELEMS*WORD_W]),
            .in_ovf (core_in_ovf[set*SET_ELEMS+:SET_ELEMS]),
            .out_re (set_re),
            .out_im (set_im),
            .out_ovf(set_ovf)
        );

        // Place bin k = set + SETS*k1
        for (n = 0; n < SET_ELEMS; n = n + 1) begin : g_place
          assign last_re[(set+SETS*n)*OUT_W+:OUT_W] = set_re[n*OUT_W+:OUT_W];
          assign last_im[(set+SETS*n)*OUT_W+:OUT_W] = set_im[n*OUT_W+:OUT_W];
          assign last_ovf[set+SETS*n] = set_ovf[n];
        end
      end
    end
  endgenerate

  // Output stream and block overflow
  assign m_valid = valid_pipe[LATENCY];
  assign m_beat = beat_pipe[LATENCY];
  assign m_tag = tag_pipe[LATENCY];
  assign m_re = last_re;
  assign m_im = last_im;
  assign last_any = |last_ovf;

  always @(posedge clk) begin
    if (!rst_n) begin
      block_ovf_reg <= 1'b0;
    end else if (m_valid) begin
      block_ovf_reg <= (m_beat == LAST_BEAT) ? 1'b0 : (block_ovf_reg | last_any);
    end
  end

  assign ovf = m_valid && (m_beat == LAST_BEAT) && (last_any || block_ovf_reg);

endmodule
