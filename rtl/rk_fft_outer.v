// Outer radix-4 stage of the transforms

module rk_fft_outer #(
    parameter BLOCK_BEATS = 4,
    parameter INVERSE     = 0,
    parameter SET_ELEMS   = 64,
    parameter OUT_W       = 14
) (
    input  wire                                       clk,
    input  wire                                       rst_n,
    input  wire                                       in_valid,
    input  wire [                                1:0] in_beat,
    input  wire [                                1:0] shift,
    input  wire [   (4/BLOCK_BEATS)*SET_ELEMS*14-1:0] in_re,
    input  wire [   (4/BLOCK_BEATS)*SET_ELEMS*14-1:0] in_im,
    input  wire [      (4/BLOCK_BEATS)*SET_ELEMS-1:0] in_ovf,
    output wire [(4/BLOCK_BEATS)*SET_ELEMS*OUT_W-1:0] out_re,
    output wire [(4/BLOCK_BEATS)*SET_ELEMS*OUT_W-1:0] out_im,
    output wire [      (4/BLOCK_BEATS)*SET_ELEMS-1:0] out_ovf
);

  localparam WORD_W = 14;

  genvar n;
  genvar leg;

  generate
    if (BLOCK_BEATS == 1) begin : g_spatial
      // The spatial stage needs no beat labels
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_labels = rst_n | in_valid | (|in_beat);
      /* verilator lint_on UNUSEDSIGNAL */

      // One butterfly per element across the four sets
      for (n = 0; n < SET_ELEMS; n = n + 1) begin : g_bfly
        wire [4*WORD_W-1:0] leg_re;
        wire [4*WORD_W-1:0] leg_im;
        wire [         3:0] leg_ovf;
        wire [ 4*OUT_W-1:0] sum_re;
        wire [ 4*OUT_W-1:0] sum_im;
        wire                sum_ovf;

        for (leg = 0; leg < 4; leg = leg + 1) begin : g_leg
          assign leg_re[leg*WORD_W+:WORD_W] = in_re[(n+SET_ELEMS*leg)*WORD_W+:WORD_W];
          assign leg_im[leg*WORD_W+:WORD_W] = in_im[(n+SET_ELEMS*leg)*WORD_W+:WORD_W];
          assign leg_ovf[leg] = in_ovf[n+SET_ELEMS*leg];
          assign out_re[(n+SET_ELEMS*leg)*OUT_W+:OUT_W] = sum_re[leg*OUT_W+:OUT_W];
          assign out_im[(n+SET_ELEMS*leg)*OUT_W+:OUT_W] = sum_im[leg*OUT_W+:OUT_W];
          assign out_ovf[n+SET_ELEMS*leg] = sum_ovf;
        end

        rk_fft_bfly4 #(
            .INVERSE(INVERSE),
            .OUT_W  (OUT_W)
        ) u_bfly (
            .clk    (clk),
            .shift  (shift),
            .in_re  (leg_re),
            .in_im  (leg_im),
            .in_ovf (leg_ovf),
            .out_re (sum_re),
            .out_im (sum_im),
            .out_ovf(sum_ovf)
        );
      end

    end else begin : g_serial
      localparam ACC_W = 17;
      localparam EMIT_DEPTH = 5;

      reg                          valid_reg;
      reg  [                  1:0] beat_pipe    [1:EMIT_DEPTH];
      reg  [                  1:0] shift_reg;
      wire [            ACC_W-1:0] half;
      wire                         hold_load;
      wire [                  1:0] emit_beat;

      reg  [        SET_ELEMS-1:0] ovf_acc_reg;
      reg  [        SET_ELEMS-1:0] hold_ovf_reg [         0:3];
      reg  [        SET_ELEMS-1:0] emit_ovf_reg;
      wire [4*SET_ELEMS*OUT_W-1:0] hold_re_all;
      wire [4*SET_ELEMS*OUT_W-1:0] hold_im_all;

      genvar depth;
      genvar set;

      // Track which beat sits at each depth
      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg    <= 1'b0;
          beat_pipe[1] <= 2'd0;
        end else begin
          valid_reg    <= in_valid;
          beat_pipe[1] <= in_beat;
        end
      end

      for (depth = 2; depth <= EMIT_DEPTH; depth = depth + 1) begin : g_label
        always @(posedge clk) begin
          if (!rst_n) begin
            beat_pipe[depth] <= 2'd0;
          end else begin
            beat_pipe[depth] <= beat_pipe[depth-1];
          end
        end
      end

      always @(posedge clk) begin
        shift_reg <= shift;
      end

      assign half = (shift == 2'd0) ? {ACC_W{1'b0}} :
          ({{(ACC_W - 1) {1'b0}}, 1'b1} << (shift - 2'd1));
      assign hold_load = valid_reg && (beat_pipe[1] == 2'd3);
      assign emit_beat = beat_pipe[EMIT_DEPTH];

      // Collect the flags that the inputs carry
      always @(posedge clk) begin
        if (in_valid) begin
          ovf_acc_reg <= ((in_beat == 2'd0) ? {SET_ELEMS{1'b0}} : ovf_acc_reg) | in_ovf;
        end
      end

      for (set = 0; set < 4; set = set + 1) begin : g_set
        localparam [1:0] SET_INDEX = set;

        wire [1:0] turn;
        wire [SET_ELEMS-1:0] flag;

        // Rotate by u^(set*beat), u = -j forward and +j inverse
        assign turn = SET_INDEX * in_beat;

        for (n = 0; n < SET_ELEMS; n = n + 1) begin : g_elem
          wire signed [WORD_W-1:0] x_re;
          wire signed [WORD_W-1:0] x_im;
          reg signed  [WORD_W-1:0] pick_re;
          reg signed  [WORD_W-1:0] pick_im;
          reg                      neg_re;
          reg                      neg_im;
          wire signed [ ACC_W-1:0] pick_re_wide;
          wire signed [ ACC_W-1:0] pick_im_wide;
          wire signed [ ACC_W-1:0] base_re;
          wire signed [ ACC_W-1:0] base_im;
          reg signed  [ ACC_W-1:0] acc_re_reg;
          reg signed  [ ACC_W-1:0] acc_im_reg;
          wire        [ OUT_W-1:0] round_re;
          wire        [ OUT_W-1:0] round_im;
          wire                     flag_re;
          wire                     flag_im;
          reg         [ OUT_W-1:0] hold_re_reg;
          reg         [ OUT_W-1:0] hold_im_reg;

          assign x_re = in_re[n*WORD_W+:WORD_W];
          assign x_im = in_im[n*WORD_W+:WORD_W];

          always @(*) begin
            case (turn ^ ((INVERSE != 0) ? {turn[0], 1'b0} : 2'b00))
              2'd0: begin
                pick_re = x_re;
                pick_im = x_im;
                neg_re  = 1'b0;
                neg_im  = 1'b0;
              end
              2'd1: begin
                pick_re = x_im;
                pick_im = x_re;
                neg_re  = 1'b0;
                neg_im  = 1'b1;
              end
              2'd2: begin
                pick_re = x_re;
                pick_im = x_im;
                neg_re  = 1'b1;
                neg_im  = 1'b1;
              end
              default: begin
                pick_re = x_im;
                pick_im = x_re;
                neg_re  = 1'b1;
                neg_im  = 1'b0;
              end
            endcase
          end

          assign pick_re_wide = {{(ACC_W - WORD_W) {pick_re[WORD_W-1]}}, pick_re};
          assign pick_im_wide = {{(ACC_W - WORD_W) {pick_im[WORD_W-1]}}, pick_im};

          // Start each block from the rounding half
          assign base_re = (in_beat == 2'd0) ? half : acc_re_reg;
          assign base_im = (in_beat == 2'd0) ? half : acc_im_reg;

          always @(posedge clk) begin
            if (in_valid) begin
              acc_re_reg <= neg_re ? base_re - pick_re_wide : base_re + pick_re_wide;
              acc_im_reg <= neg_im ? base_im - pick_im_wide : base_im + pick_im_wide;
            end
          end

          rk_fft_sat #(
              .IN_W (ACC_W),
              .OUT_W(OUT_W)
          ) u_sat_re (
              .in_value (acc_re_reg),
              .shift    (shift_reg),
              .out_value(round_re),
              .overflow (flag_re)
          );

          rk_fft_sat #(
              .IN_W (ACC_W),
              .OUT_W(OUT_W)
          ) u_sat_im (
              .in_value (acc_im_reg),
              .shift    (shift_reg),
              .out_value(round_im),
              .overflow (flag_im)
          );

          assign flag[n] = flag_re | flag_im;

          always @(posedge clk) begin
            if (hold_load) begin
              hold_re_reg <= round_re;
              hold_im_reg <= round_im;
            end
          end

          assign hold_re_all[(set*SET_ELEMS+n)*OUT_W+:OUT_W] = hold_re_reg;
          assign hold_im_all[(set*SET_ELEMS+n)*OUT_W+:OUT_W] = hold_im_reg;
        end

        always @(posedge clk) begin
          if (hold_load) begin
            hold_ovf_reg[set] <= flag | ovf_acc_reg;
          end
        end
      end

      // Send set b in beat b
      for (n = 0; n < SET_ELEMS; n = n + 1) begin : g_emit
        reg [OUT_W-1:0] emit_re_reg;
        reg [OUT_W-1:0] emit_im_reg;

        // Keep the offset a sum of products, which Yosys maps as a four-way
        // select. As one product it became a barrel shifter over all 3,584 bits.
        always @(posedge clk) begin
          emit_re_reg <= hold_re_all[emit_beat*(SET_ELEMS*OUT_W)+n*OUT_W+:OUT_W];
          emit_im_reg <= hold_im_all[emit_beat*(SET_ELEMS*OUT_W)+n*OUT_W+:OUT_W];
        end

        assign out_re[n*OUT_W+:OUT_W] = emit_re_reg;
        assign out_im[n*OUT_W+:OUT_W] = emit_im_reg;
      end

      always @(posedge clk) begin
        emit_ovf_reg <= hold_ovf_reg[emit_beat];
      end

      assign out_ovf = emit_ovf_reg;
    end
  endgenerate

endmodule
