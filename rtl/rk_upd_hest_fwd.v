// Taps to H(k) for H estimation

module rk_upd_hest_fwd #(
    parameter BLOCK_BEATS = 4
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          abort,
    input  wire                          start,
    output reg                           done,
    output wire                          feeding,
    input  wire [             39*10-1:0] tap_index,
    output wire                          tap_pol,
    output wire                          tap_train,
    output wire [                   1:0] tap_phase,
    input  wire [             13*14-1:0] tap_re,
    input  wire [             13*14-1:0] tap_im,
    output wire                          fft_valid,
    output wire [                   1:0] fft_beat,
    output wire [                   7:0] fft_tag,
    output wire [256/BLOCK_BEATS*14-1:0] fft_re,
    output wire [256/BLOCK_BEATS*14-1:0] fft_im,
    input  wire                          res_valid,
    input  wire [                   1:0] res_beat,
    input  wire [                   3:0] res_tag,
    input  wire [256/BLOCK_BEATS*14-1:0] res_re,
    input  wire [256/BLOCK_BEATS*14-1:0] res_im,
    input  wire [                   6:0] rd_index,
    output reg  [            2*4*14-1:0] rd_re,
    output reg  [            2*4*14-1:0] rd_im
);

  `include "rk_upd_hest_tab.vh"

  localparam WORD_W = 14;
  localparam BF = 256 / BLOCK_BEATS;
  localparam LAGS = 13;
  localparam PROD_W = 29;
  localparam ACC_W = 31;
  localparam LAST_BEAT_INT = BLOCK_BEATS - 1;
  localparam [1:0] LAST_BEAT = LAST_BEAT_INT[1:0];
  localparam FEED_DELAY = 5;
  localparam RAMP_DELAY = 3;
  localparam [13:0] RAMP_ZERO = 14'd2860;

  genvar lag;
  genvar lane;
  genvar bin;
  genvar entry;
  genvar group;

  // Feed sequence: entries xx xy yx yy, phases 0 to 2, beats
  reg                      run_reg;
  reg  [              1:0] entry_reg;
  reg  [              1:0] phase_reg;
  reg  [              1:0] beat_reg;
  wire                     last_feed;
  reg  [  LAGS*WORD_W-1:0] taps_re_reg;
  reg  [  LAGS*WORD_W-1:0] taps_im_reg;
  reg  [  LAGS*WORD_W-1:0] rot_re_reg;
  reg  [  LAGS*WORD_W-1:0] rot_im_reg;
  reg  [      LAGS*10-1:0] index_reg;
  wire [  LAGS*WORD_W-1:0] turned_re;
  wire [  LAGS*WORD_W-1:0] turned_im;
  wire                     feed_valid;
  wire [              1:0] feed_beat;
  wire [              1:0] feed_entry;
  wire [              1:0] feed_phase;

  // Ramp and sum
  wire [    BF*PROD_W-1:0] prod_re;
  wire [    BF*PROD_W-1:0] prod_im;
  wire                     ramp_valid;
  wire [              1:0] ramp_beat;
  wire [              1:0] ramp_entry;
  wire [              1:0] ramp_phase;
  wire                     sum_valid;
  wire [              1:0] sum_beat;
  wire [              1:0] sum_entry;
  wire [              1:0] sum_phase;
  reg                      final_reg;
  reg  [              1:0] final_beat_reg;
  reg  [              1:0] final_entry_reg;
  reg                      final_last_reg;

  // H store, index (entry*256 + bin)
  reg  [ 4*256*WORD_W-1:0] h_re_reg;
  reg  [ 4*256*WORD_W-1:0] h_im_reg;
  reg  [4*16*2*WORD_W-1:0] group_re_reg;
  reg  [4*16*2*WORD_W-1:0] group_im_reg;
  reg  [              3:0] low_index_reg;

  assign last_feed = (entry_reg == 2'd3) && (phase_reg == 2'd2) && (beat_reg == LAST_BEAT);
  assign feeding   = run_reg;
  assign tap_pol   = entry_reg[1];
  assign tap_train = entry_reg[0];
  assign tap_phase = phase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg   <= 1'b0;
      entry_reg <= 2'd0;
      phase_reg <= 2'd0;
      beat_reg  <= 2'd0;
    end else if (abort) begin
      run_reg <= 1'b0;
    end else if (start && !run_reg) begin
      run_reg   <= 1'b1;
      entry_reg <= 2'd0;
      phase_reg <= 2'd0;
      beat_reg  <= 2'd0;
    end else if (run_reg) begin
      if (last_feed) begin
        run_reg <= 1'b0;
      end
      if (beat_reg == LAST_BEAT) begin
        beat_reg <= 2'd0;
        if (phase_reg == 2'd2) begin
          phase_reg <= 2'd0;
          entry_reg <= entry_reg + 2'd1;
        end else begin
          phase_reg <= phase_reg + 2'd1;
        end
      end else begin
        beat_reg <= beat_reg + 2'd1;
      end
    end
  end

  // Take the taps of the set and the index of w (3 l - phase)
  generate
    for (lag = 0; lag < LAGS; lag = lag + 1) begin : g_lag
      wire [ 9:0] index;
      wire [13:0] cosine;
      wire [13:0] sine;
      wire [13:0] neg_cosine;
      wire [13:0] neg_sine;

      always @(posedge clk) begin
        taps_re_reg[lag*WORD_W+:WORD_W] <= tap_re[lag*WORD_W+:WORD_W];
        taps_im_reg[lag*WORD_W+:WORD_W] <= tap_im[lag*WORD_W+:WORD_W];
        case (phase_reg)
          2'd0: index_reg[lag*10+:10] <= tap_index[(3*lag+2)*10+:10];
          2'd1: index_reg[lag*10+:10] <= tap_index[(3*lag+1)*10+:10];
          default: index_reg[lag*10+:10] <= tap_index[(3*lag)*10+:10];
        endcase
      end

      assign index = index_reg[lag*10+:10];
      assign cosine = rk_upd_rot_quarter({1'b0, index[7:0]});
      assign sine = rk_upd_rot_quarter(9'd256 - {1'b0, index[7:0]});
      assign neg_cosine = ~cosine + 14'd1;
      assign neg_sine = ~sine + 14'd1;

      // Rotate forward by the tap lag
      always @(posedge clk) begin
        case (index[9:8])
          2'd0: begin
            rot_re_reg[lag*WORD_W+:WORD_W] <= cosine;
            rot_im_reg[lag*WORD_W+:WORD_W] <= sine;
          end
          2'd1: begin
            rot_re_reg[lag*WORD_W+:WORD_W] <= neg_sine;
            rot_im_reg[lag*WORD_W+:WORD_W] <= cosine;
          end
          2'd2: begin
            rot_re_reg[lag*WORD_W+:WORD_W] <= neg_cosine;
            rot_im_reg[lag*WORD_W+:WORD_W] <= neg_sine;
          end
          default: begin
            rot_re_reg[lag*WORD_W+:WORD_W] <= sine;
            rot_im_reg[lag*WORD_W+:WORD_W] <= neg_cosine;
          end
        endcase
      end

      // The taps wait one cycle for their rotation
      reg [WORD_W-1:0] tap_re_late_reg;
      reg [WORD_W-1:0] tap_im_late_reg;
      always @(posedge clk) begin
        tap_re_late_reg <= taps_re_reg[lag*WORD_W+:WORD_W];
        tap_im_late_reg <= taps_im_reg[lag*WORD_W+:WORD_W];
      end

      rk_cmul #(
          .A_W  (WORD_W),
          .B_W  (WORD_W),
          .OUT_W(WORD_W),
          .SHIFT(12)
      ) u_turn (
          .clk (clk),
          .a_re(tap_re_late_reg),
          .a_im(tap_im_late_reg),
          .b_re(rot_re_reg[lag*WORD_W+:WORD_W]),
          .b_im(rot_im_reg[lag*WORD_W+:WORD_W]),
          .p_re(turned_re[lag*WORD_W+:WORD_W]),
          .p_im(turned_im[lag*WORD_W+:WORD_W])
      );
    end
  endgenerate

  rk_delay_ctl #(
      .WIDTH(7),
      .DEPTH(FEED_DELAY)
  ) u_feed_ctl (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({run_reg, beat_reg, entry_reg, phase_reg}),
      .out_data({feed_valid, feed_beat, feed_entry, feed_phase})
  );

  // Place lags 0 to 6 at the start of beat 0 and lags -6 to -1 at the end of the last beat
  generate
    for (lane = 0; lane < BF; lane = lane + 1) begin : g_place
      if (lane < 7) begin : g_front
        assign fft_re[lane*WORD_W+:WORD_W] = (feed_beat == 2'd0) ?
            turned_re[(lane+6)*WORD_W+:WORD_W] : 14'd0;
        assign fft_im[lane*WORD_W+:WORD_W] = (feed_beat == 2'd0) ?
            turned_im[(lane+6)*WORD_W+:WORD_W] : 14'd0;
      end else if (lane >= BF - 6) begin : g_back
        assign fft_re[lane*WORD_W+:WORD_W] = (feed_beat == LAST_BEAT) ?
            turned_re[(lane-BF+6)*WORD_W+:WORD_W] : 14'd0;
        assign fft_im[lane*WORD_W+:WORD_W] = (feed_beat == LAST_BEAT) ?
            turned_im[(lane-BF+6)*WORD_W+:WORD_W] : 14'd0;
      end else begin : g_zero
        assign fft_re[lane*WORD_W+:WORD_W] = 14'd0;
        assign fft_im[lane*WORD_W+:WORD_W] = 14'd0;
      end
    end
  endgenerate

  assign fft_valid = feed_valid;
  assign fft_beat  = feed_beat;
  assign fft_tag   = {2'b01, 2'b00, feed_entry, feed_phase};

  // Multiply each bin by the ramp of its phase, exactly
  generate
    for (lane = 0; lane < BF; lane = lane + 1) begin : g_ramp
      reg  [WORD_W-1:0] ramp_re;
      reg  [WORD_W-1:0] ramp_im;
      wire [      27:0] ramp_one;
      wire [      27:0] ramp_two;
      localparam integer BASE_INT = lane * BLOCK_BEATS;
      localparam [7:0] BASE = BASE_INT[7:0];
      wire [7:0] bin_index;

      assign bin_index = BASE + {6'd0, res_beat};
      assign ramp_one  = rk_upd_ramp(1'b0, bin_index);
      assign ramp_two  = rk_upd_ramp(1'b1, bin_index);

      always @(*) begin
        case (res_tag[1:0])
          2'd0: begin
            ramp_re = RAMP_ZERO;
            ramp_im = 14'd0;
          end
          2'd1: begin
            ramp_re = ramp_one[13:0];
            ramp_im = ramp_one[27:14];
          end
          default: begin
            ramp_re = ramp_two[13:0];
            ramp_im = ramp_two[27:14];
          end
        endcase
      end

      rk_cmul #(
          .A_W  (WORD_W),
          .B_W  (WORD_W),
          .OUT_W(PROD_W),
          .SHIFT(0)
      ) u_ramp (
          .clk (clk),
          .a_re(res_re[lane*WORD_W+:WORD_W]),
          .a_im(res_im[lane*WORD_W+:WORD_W]),
          .b_re(ramp_re),
          .b_im(ramp_im),
          .p_re(prod_re[lane*PROD_W+:PROD_W]),
          .p_im(prod_im[lane*PROD_W+:PROD_W])
      );
    end
  endgenerate

  rk_delay_ctl #(
      .WIDTH(7),
      .DEPTH(RAMP_DELAY - 1)
  ) u_ramp_ctl (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({res_valid, res_beat, res_tag[3:2], res_tag[1:0]}),
      .out_data({ramp_valid, ramp_beat, ramp_entry, ramp_phase})
  );

  rk_delay_ctl #(
      .WIDTH(7),
      .DEPTH(1)
  ) u_sum_ctl (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({ramp_valid, ramp_beat, ramp_entry, ramp_phase}),
      .out_data({sum_valid, sum_beat, sum_entry, sum_phase})
  );

  // Sum the three phases per bin, then round the finished sum into the H store
  generate
    for (bin = 0; bin < 256; bin = bin + 1) begin : g_sum
      localparam integer BEAT_INT = bin % BLOCK_BEATS;
      localparam integer LANE = bin / BLOCK_BEATS;
      localparam [1:0] BEAT = BEAT_INT[1:0];
      reg  [ ACC_W-1:0] acc_re_reg;
      reg  [ ACC_W-1:0] acc_im_reg;
      wire [PROD_W-1:0] p_re;
      wire [PROD_W-1:0] p_im;
      wire [WORD_W-1:0] h_re;
      wire [WORD_W-1:0] h_im;

      assign p_re = prod_re[LANE*PROD_W+:PROD_W];
      assign p_im = prod_im[LANE*PROD_W+:PROD_W];

      // Keep a copy of the add and clear controls in every bin. Shared, one
      // register drove all 512 accumulators through a chain of 32 buffers and
      // missed 1.870 ns by 37 ps.
      (* keep *)
      reg add_reg;
      (* keep *)
      reg clear_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          add_reg   <= 1'b0;
          clear_reg <= 1'b1;
        end else begin
          add_reg   <= ramp_valid && (ramp_beat == BEAT);
          clear_reg <= ramp_phase == 2'd0;
        end
      end

      always @(posedge clk) begin
        if (add_reg) begin
          acc_re_reg <= (clear_reg ? {ACC_W{1'b0}} : acc_re_reg) +
              {{(ACC_W - PROD_W) {p_re[PROD_W-1]}}, p_re};
          acc_im_reg <= (clear_reg ? {ACC_W{1'b0}} : acc_im_reg) +
              {{(ACC_W - PROD_W) {p_im[PROD_W-1]}}, p_im};
        end
      end

      rk_rsat #(
          .IN_W (ACC_W),
          .OUT_W(WORD_W),
          .SHIFT(12)
      ) u_h_re (
          .in_value (acc_re_reg),
          .out_value(h_re),
          .overflow ()
      );

      rk_rsat #(
          .IN_W (ACC_W),
          .OUT_W(WORD_W),
          .SHIFT(12)
      ) u_h_im (
          .in_value (acc_im_reg),
          .out_value(h_im),
          .overflow ()
      );

      for (entry = 0; entry < 4; entry = entry + 1) begin : g_entry
        localparam [1:0] ENTRY = entry;
        always @(posedge clk) begin
          if (final_reg && (final_beat_reg == BEAT) && (final_entry_reg == ENTRY)) begin
            h_re_reg[(entry*256+bin)*WORD_W+:WORD_W] <= h_re;
            h_im_reg[(entry*256+bin)*WORD_W+:WORD_W] <= h_im;
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      final_reg       <= 1'b0;
      final_beat_reg  <= 2'd0;
      final_entry_reg <= 2'd0;
      final_last_reg  <= 1'b0;
      done            <= 1'b0;
    end else begin
      final_reg <= sum_valid && (sum_phase == 2'd2);
      final_beat_reg <= sum_beat;
      final_entry_reg <= sum_entry;
      final_last_reg  <= sum_valid && (sum_phase == 2'd2) && (sum_entry == 2'd3) && (sum_beat == LAST_BEAT);
      done <= final_last_reg;
    end
  end

  // Read bins (i + 64) mod 128 and 128 + i: a group of 16 first, then the bin.
  // Every select is a constant slice of the store picked by a small index,
  // because an index computed into the whole store maps to a shifter across it.
  generate
    for (entry = 0; entry < 4; entry = entry + 1) begin : g_read
      wire [16*WORD_W-1:0] first_re;
      wire [16*WORD_W-1:0] first_im;
      wire [16*WORD_W-1:0] second_re;
      wire [16*WORD_W-1:0] second_im;

      for (lane = 0; lane < 16; lane = lane + 1) begin : g_group
        wire [8*WORD_W-1:0] low_re;
        wire [8*WORD_W-1:0] low_im;
        wire [8*WORD_W-1:0] high_re;
        wire [8*WORD_W-1:0] high_im;

        // List the candidates of each group index
        for (group = 0; group < 8; group = group + 1) begin : g_candidate
          localparam integer LOW_BIN = entry * 256 + ((group + 4) % 8) * 16 + lane;
          localparam integer HIGH_BIN = entry * 256 + 128 + group * 16 + lane;
          assign low_re[group*WORD_W+:WORD_W]  = h_re_reg[LOW_BIN*WORD_W+:WORD_W];
          assign low_im[group*WORD_W+:WORD_W]  = h_im_reg[LOW_BIN*WORD_W+:WORD_W];
          assign high_re[group*WORD_W+:WORD_W] = h_re_reg[HIGH_BIN*WORD_W+:WORD_W];
          assign high_im[group*WORD_W+:WORD_W] = h_im_reg[HIGH_BIN*WORD_W+:WORD_W];
        end

        always @(posedge clk) begin
          group_re_reg[((entry*16+lane)*2)*WORD_W+:WORD_W] <= low_re[rd_index[6:4]*WORD_W+:WORD_W];
          group_im_reg[((entry*16+lane)*2)*WORD_W+:WORD_W] <= low_im[rd_index[6:4]*WORD_W+:WORD_W];
          group_re_reg[((entry*16+lane)*2+1)*WORD_W+:WORD_W] <= high_re[rd_index[6:4]*WORD_W+:WORD_W];
          group_im_reg[((entry*16+lane)*2+1)*WORD_W+:WORD_W] <= high_im[rd_index[6:4]*WORD_W+:WORD_W];
        end

        assign first_re[lane*WORD_W+:WORD_W]  = group_re_reg[((entry*16+lane)*2)*WORD_W+:WORD_W];
        assign first_im[lane*WORD_W+:WORD_W]  = group_im_reg[((entry*16+lane)*2)*WORD_W+:WORD_W];
        assign second_re[lane*WORD_W+:WORD_W] = group_re_reg[((entry*16+lane)*2+1)*WORD_W+:WORD_W];
        assign second_im[lane*WORD_W+:WORD_W] = group_im_reg[((entry*16+lane)*2+1)*WORD_W+:WORD_W];
      end

      always @(posedge clk) begin
        rd_re[entry*WORD_W+:WORD_W]     <= first_re[low_index_reg*WORD_W+:WORD_W];
        rd_im[entry*WORD_W+:WORD_W]     <= first_im[low_index_reg*WORD_W+:WORD_W];
        rd_re[(4+entry)*WORD_W+:WORD_W] <= second_re[low_index_reg*WORD_W+:WORD_W];
        rd_im[(4+entry)*WORD_W+:WORD_W] <= second_im[low_index_reg*WORD_W+:WORD_W];
      end
    end
  endgenerate

  always @(posedge clk) begin
    low_index_reg <= rd_index[3:0];
  end

endmodule
