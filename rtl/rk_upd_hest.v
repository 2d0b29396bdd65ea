// H estimation from the training

`include "rk_defs.vh"

module rk_upd_hest #(
    parameter BLOCK_BEATS = 4
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          cfg_hest_en,
    input  wire                          freeze,
    input  wire                          report_freeze,
    input  wire                          cd_valid,
    input  wire [                   1:0] cd_beat,
    input  wire [                   7:0] cd_tag,
    input  wire [256/BLOCK_BEATS*14-1:0] cd_x_re,
    input  wire [256/BLOCK_BEATS*14-1:0] cd_x_im,
    input  wire [256/BLOCK_BEATS*14-1:0] cd_y_re,
    input  wire [256/BLOCK_BEATS*14-1:0] cd_y_im,
    input  wire                          p_valid,
    input  wire [                   1:0] p_beat,
    input  wire                          frame_lock,
    input  wire [                   3:0] lock_results,
    input  wire                          blk_valid,
    // Only the slot bits of the record tags are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                   7:0] blk_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                          blk_conf,
    input  wire                          lock_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                   7:0] lock_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                          eq_lock,
    input  wire                          det_valid,
    input  wire [                   6:0] det_sym,
    input  wire [                   7:0] det_tag,
    input  wire                          det_drop,
    input  wire                          det_peak_valid,
    input  wire [                   7:0] det_peak_tag,
    input  wire [                  25:0] det_peak,
    input  wire                          tr_phase_valid,
    input  wire [                   7:0] tr_phase_tag,
    input  wire [                  19:0] tr_phase,
    output wire                          fft_req,
    input  wire                          fft_grant,
    output reg                           fft_s_valid,
    output reg  [                   1:0] fft_s_beat,
    output reg  [                   7:0] fft_s_tag,
    output reg  [                   7:0] fft_s_scale,
    output reg  [256/BLOCK_BEATS*14-1:0] fft_s_re,
    output reg  [256/BLOCK_BEATS*14-1:0] fft_s_im,
    input  wire                          fft_m_valid,
    input  wire [                   1:0] fft_m_beat,
    // Tag bits 5 and 4 are always zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                   7:0] fft_m_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [256/BLOCK_BEATS*14-1:0] fft_m_re,
    input  wire [256/BLOCK_BEATS*14-1:0] fft_m_im,
    output wire [                   1:0] h_valid,
    output wire [                  15:0] h_id,
    output wire [            2*4*14-1:0] h_re,
    output wire [            2*4*14-1:0] h_im,
    input  wire [                   1:0] hi_valid,
    input  wire [                  15:0] hi_id,
    input  wire [                   1:0] hi_singular,
    input  wire [            2*4*14-1:0] hi_re,
    input  wire [            2*4*14-1:0] hi_im,
    input  wire                          swap_pend,
    output wire                          w_active,
    output wire [                   1:0] w_rd_entry,
    output wire [                   1:0] w_rd_beat,
    input  wire [256/BLOCK_BEATS*14-1:0] w_rd_re,
    input  wire [256/BLOCK_BEATS*14-1:0] w_rd_im,
    output wire                          w_wr_valid,
    output wire [                   1:0] w_wr_entry,
    output wire [                   1:0] w_wr_beat,
    output wire [256/BLOCK_BEATS*14-1:0] w_wr_re,
    output wire [256/BLOCK_BEATS*14-1:0] w_wr_im,
    output wire                          swap_req,
    output wire                          swap_train,
    output wire                          hold,
    output reg                           drop,
    output reg  [                   1:0] singular
);

  localparam WORD_W = 14;
  localparam BF = 256 / BLOCK_BEATS;
  localparam TAG_W = `RK_TAG_W;
  localparam LAST_BEAT_INT = BLOCK_BEATS - 1;
  localparam [1:0] LAST_BEAT = LAST_BEAT_INT[1:0];
  localparam SET_LAST_INT = 4 * BLOCK_BEATS - 1;
  localparam [3:0] SET_LAST = SET_LAST_INT[3:0];
  localparam [9:0] EFFECT = `RK_EP_HEST;
  localparam [9:0] REQUEST_DISTANCE = EFFECT - 10'd1;
  localparam [9:0] WINDOW_DISTANCE = EFFECT - 10'd8;
  localparam [9:0] STOP_DISTANCE = EFFECT - 10'd127;
  localparam [9:0] EQ_DISTANCE = 10'd64;
  localparam [9:0] CONF_DISTANCE = 10'd224;
  localparam [7:0] LOCK_DELAY = 8'd160;
  localparam [5:0] RECORD_DELAY = 6'd48;
  localparam [5:0] FIRST_SLOT = 6'd0 - RECORD_DELAY;
  localparam [5:0] NEXT_DELAY = RECORD_DELAY - 6'd1;
  localparam [7:0] SCALE_TIME = 8'h55;
  localparam [7:0] SCALE_FORWARD = 8'h00;
  localparam [2:0] GRANT_CYCLES = 3'd4;
  localparam [3:0] IDLE = 4'd0;
  localparam [3:0] GRANT = 4'd1;
  localparam [3:0] TIME = 4'd2;
  localparam [3:0] CORR = 4'd3;
  localparam [3:0] FORWARD = 4'd4;
  localparam [3:0] INVERT = 4'd5;
  localparam [3:0] WAIT = 4'd6;
  localparam [3:0] WRITE = 4'd7;
  localparam [3:0] ARMED = 4'd8;
  localparam TURN_BINS = 32 / BLOCK_BEATS;
  localparam GROUP_W = (BLOCK_BEATS == 1) ? 3 : ((BLOCK_BEATS == 2) ? 4 : 5);

  genvar lane;

  // Control
  reg  [          3:0] state_reg;
  reg                  lock_seen_reg;
  reg                  search_reg;
  reg  [    TAG_W-1:0] last_tag_reg;
  reg  [    TAG_W-1:0] ref_tag_reg;
  reg  [          6:0] sym_reg;
  reg  [         25:0] peak_reg;
  reg                  peak_wait_reg;
  reg  [         20:0] word_reg;
  reg                  prepared_reg;
  reg  [          9:0] distance_reg;
  reg  [          2:0] grant_count_reg;
  reg                  dropped_reg;
  reg                  refused_reg;
  reg                  converged_reg;
  reg                  time_done_reg;
  reg                  cordic_start_reg;
  reg                  angle_live_reg;
  reg                  job_reg;
  reg  [          8:0] flag_count_reg;
  reg  [          8:0] flag_drain_reg;
  wire                 abort;
  wire                 free;
  wire                 searching;
  wire                 report;
  wire                 block_start;
  wire                 peak_take;
  wire                 corr_start;
  wire [          9:0] block_distance;
  wire                 window_block;
  wire                 request_block;
  wire                 late;
  wire                 lock_lost;
  // Only the window bits of the tag are read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    TAG_W-1:0] window_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                 window_lock;
  wire                 converged;
  wire                 eq_range;
  wire                 blind_locked;
  wire                 in_flight;
  wire                 refuse;
  wire                 conf_range;
  wire                 conf_lost;
  wire                 drop_now;
  wire                 cordic_done;
  wire [         17:0] cordic_angle;
  wire [         20:0] word_next;

  // Block record
  reg  [         63:0] conf_record_reg;
  reg  [         63:0] eq_record_reg;
  reg  [          5:0] read_slot_reg;
  reg                  conf_read_reg;
  reg                  eq_read_reg;
  wire [          5:0] read_slot;

  // Ring and time transforms
  wire                 ring_start;
  wire                 ring_valid;
  wire [          1:0] ring_block;
  wire                 ring_pol;
  wire [          1:0] ring_beat;
  wire                 ring_hit;
  wire [BF*WORD_W-1:0] ring_re;
  wire [BF*WORD_W-1:0] ring_im;
  wire [BF*WORD_W-1:0] ring_conj_im;
  wire                 time_last;
  wire                 time_live;
  wire                 fwd_live;
  wire                 own_result;

  // Correlation, transforms and combination
  wire                 corr_ready;
  wire                 corr_done;
  wire                 fit_start;
  wire                 fwd_start;
  wire                 comb_start;
  wire                 angle_done;
  wire [ 12*13*14-1:0] corr_re;
  wire [ 12*13*14-1:0] corr_im;
  wire                 fit_done;
  wire [    39*10-1:0] tap_index;
  wire                 tap_pol;
  wire                 tap_train;
  wire [          1:0] tap_phase;
  wire [    13*14-1:0] tap_re;
  wire [    13*14-1:0] tap_im;
  wire                 fwd_done;
  wire                 fwd_valid;
  wire [          1:0] fwd_beat;
  // Bit 7 is replaced by the estimate bit
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          7:0] fwd_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BF*WORD_W-1:0] fwd_re;
  wire [BF*WORD_W-1:0] fwd_im;
  wire [          6:0] inv_index;
  wire [   2*4*14-1:0] inv_h_re;
  wire [   2*4*14-1:0] inv_h_im;
  wire                 comb_done;
  wire [BF*WORD_W-1:0] new_re;
  wire [BF*WORD_W-1:0] new_im;
  wire [       BF-1:0] new_keep;

  // Timing turn
  wire                      turned;
  wire [       GROUP_W-1:0] turn_rd_group;
  wire [4*TURN_BINS*14-1:0] turn_rd_re;
  wire [4*TURN_BINS*14-1:0] turn_rd_im;
  wire                      turn_wr_valid;
  wire [       GROUP_W-1:0] turn_wr_group;
  wire [4*TURN_BINS*14-1:0] turn_wr_re;
  wire [4*TURN_BINS*14-1:0] turn_wr_im;

  // Shadow write
  reg  [          4:0] issue_count_reg;
  reg  [          4:0] done_count_reg;
  reg                  rd_valid_reg;
  reg  [          3:0] rd_index_reg;
  reg                  wr_valid_reg;
  reg  [          3:0] wr_index_reg;
  wire                 write_start;
  wire                 write_run;
  wire                 issue;
  wire                 suppress;
  wire                 write_now;
  wire                 last_write;

  // Track the newest block on cd_*
  assign block_start = cd_valid && (cd_beat == 2'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      last_tag_reg  <= {TAG_W{1'b0}};
      lock_seen_reg <= 1'b0;
    end else begin
      if (block_start) begin
        last_tag_reg <= cd_tag;
      end
      if (p_valid && (p_beat == 2'd0)) begin
        lock_seen_reg <= frame_lock;
      end
    end
  end

  // Take a detection while searching
  // A drop frees the path in its own cycle, because rk_sync can report the detection that
  // replaces the dropped one in the same cycle.
  assign lock_lost = p_valid && (p_beat == 2'd0) && !frame_lock && lock_seen_reg;
  assign abort = det_drop && (state_reg != IDLE);
  assign free = (state_reg == IDLE) || det_drop;
  assign searching = search_reg || det_drop;
  assign report = det_valid && searching && cfg_hest_en && !report_freeze && free;

  always @(posedge clk) begin
    if (!rst_n) begin
      search_reg <= 1'b1;
    end else if (report) begin
      search_reg <= 1'b0;
    end else if (det_drop || lock_lost || (request_block && dropped_reg && !refused_reg)) begin
      search_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (report) begin
      ref_tag_reg <= det_tag;
      sym_reg     <= det_sym;
    end
  end

  // Mark the transforms of each estimate
  always @(posedge clk) begin
    if (!rst_n) begin
      job_reg <= 1'b0;
    end else if (report) begin
      job_reg <= !job_reg;
    end
  end

  // Wait for the peak of the reported detection
  // rk_sync measures the peak at the confirming position one frame later, so it arrives
  // about 130 blocks after the report. Peaks of other detections are ignored.
  assign peak_take = peak_wait_reg && det_peak_valid && (det_peak_tag == ref_tag_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      peak_wait_reg <= 1'b0;
    end else if (report) begin
      peak_wait_reg <= 1'b1;
    end else if (peak_take || abort || (state_reg == IDLE)) begin
      peak_wait_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (peak_take) begin
      peak_reg <= det_peak;
    end
  end

  // Turn the detection peak into the coarse word
  always @(posedge clk) begin
    if (!rst_n) begin
      cordic_start_reg <= 1'b0;
    end else begin
      cordic_start_reg <= peak_take && !abort;
    end
  end

  // Ignore an angle whose estimate was abandoned
  always @(posedge clk) begin
    if (!rst_n) begin
      angle_live_reg <= 1'b0;
    end else if (report || abort) begin
      angle_live_reg <= 1'b0;
    end else if (cordic_start_reg) begin
      angle_live_reg <= 1'b1;
    end
  end

  assign angle_done = cordic_done && angle_live_reg;

  rk_sync_cordic #(
      .IN_W(26)
  ) u_angle (
      .clk  (clk),
      .rst_n(rst_n),
      .start(cordic_start_reg),
      .in_x ({{13{peak_reg[25]}}, peak_reg[25:13]}),
      .in_y ({{13{peak_reg[12]}}, peak_reg[12:0]}),
      .done (cordic_done),
      .angle(cordic_angle)
  );

  // Scale the angle over four symbols to the word
  assign word_next = {cordic_angle, 3'd0};

  always @(posedge clk) begin
    if (angle_done) begin
      word_reg <= word_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      prepared_reg <= 1'b0;
    end else if (report) begin
      prepared_reg <= 1'b0;
    end else if (angle_done) begin
      prepared_reg <= 1'b1;
    end
  end

  // Count blocks from the first training block
  assign block_distance = distance_reg + 10'd1;
  assign window_block = block_start && (state_reg != IDLE) && (block_distance == WINDOW_DISTANCE);
  assign request_block = block_start && (state_reg != IDLE) && (block_distance == REQUEST_DISTANCE);
  // The turn needs both timing reports, so a missing report also makes the estimate late
  assign late = (window_block && ((state_reg != WAIT) || !turned)) ||
      (request_block && (state_reg != ARMED));

  // Remember any locked window since reset
  // The window of tag t - 160 is read at block t, because at full width the window sum of
  // rk_upd_carrier trails cd_* by more than 80 blocks.
  assign window_tag = cd_tag - LOCK_DELAY;
  assign window_lock = lock_results[window_tag[7:6]];
  assign converged = converged_reg || window_lock;

  always @(posedge clk) begin
    if (!rst_n) begin
      converged_reg <= 1'b0;
    end else if (block_start && window_lock) begin
      converged_reg <= 1'b1;
    end
  end

  // Record the confirmed frame lock and the equalizer lock of the last 64 blocks
  always @(posedge clk) begin
    if (!rst_n) begin
      conf_record_reg <= 64'd0;
      eq_record_reg   <= 64'd0;
    end else begin
      if (blk_valid) begin
        conf_record_reg[blk_tag[5:0]] <= blk_conf;
      end
      if (lock_valid) begin
        eq_record_reg[lock_tag[5:0]] <= eq_lock;
      end
    end
  end

  // Read the record of block t - 48 in the cycle before block t
  // Tags on cd_* count up by one from 0 after reset, so the slot of the next block is known a
  // cycle early and the 64:1 read stays out of drop_now and hold. A write in the cycle of the
  // read is passed on, so the result equals a read in the cycle of block t.
  assign read_slot = block_start ? (cd_tag[5:0] - NEXT_DELAY) : read_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_slot_reg <= FIRST_SLOT;
      conf_read_reg <= 1'b0;
      eq_read_reg   <= 1'b0;
    end else begin
      read_slot_reg <= read_slot;
      conf_read_reg <= (blk_valid && (blk_tag[5:0] == read_slot)) ? blk_conf :
          conf_record_reg[read_slot];
      eq_read_reg   <= (lock_valid && (lock_tag[5:0] == read_slot)) ? eq_lock :
          eq_record_reg[read_slot];
    end
  end

  // Keep converged blind weights, up to the write block
  // The ranges are taken from distance_reg, one below block_distance, to keep the adder out of
  // drop_now and hold. The equalizer lock counts from the record of block r + 16 on, the first
  // that the full-width build reads after its latest report.
  assign eq_range = distance_reg >= EQ_DISTANCE - 10'd1;
  assign blind_locked = converged || (eq_range && eq_read_reg);
  assign in_flight = (state_reg != IDLE) && (state_reg != WRITE) && (state_reg != ARMED);
  assign refuse = block_start && blind_locked && in_flight;

  // Drop an estimate whose confirmed frame lock did not hold from one frame after its training
  assign conf_range = (distance_reg >= CONF_DISTANCE - 10'd1) && (distance_reg < WINDOW_DISTANCE);
  assign conf_lost = block_start && !conf_read_reg && conf_range && in_flight;
  assign drop_now = (block_start && freeze) || late || refuse || conf_lost || det_drop ||
      (time_live && !ring_hit);

  always @(posedge clk) begin
    if (report) begin
      distance_reg <= {2'b00, (block_start ? cd_tag : last_tag_reg) - det_tag};
    end else if (block_start) begin
      distance_reg <= block_distance;
    end
  end

  // Sequence the estimate
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= IDLE;
      grant_count_reg <= 3'd0;
      dropped_reg     <= 1'b0;
      refused_reg     <= 1'b0;
      time_done_reg   <= 1'b0;
      drop            <= 1'b0;
    end else begin
      drop <= 1'b0;

      // Mark a refusal on converged weights, which keeps the search off until frame lock falls
      if (report) begin
        refused_reg <= 1'b0;
      end else if (refuse && !dropped_reg && !freeze && !det_drop) begin
        refused_reg <= 1'b1;
      end

      if ((state_reg != IDLE) && !dropped_reg && drop_now) begin
        dropped_reg <= 1'b1;
        drop        <= 1'b1;
      end
      if (report) begin
        state_reg       <= GRANT;
        grant_count_reg <= 3'd0;
        dropped_reg     <= 1'b0;
        time_done_reg   <= 1'b0;
      end else if (request_block || abort) begin
        state_reg <= IDLE;
      end else begin
        case (state_reg)
          IDLE: begin
            dropped_reg   <= 1'b0;
            time_done_reg <= 1'b0;
          end
          GRANT: begin
            grant_count_reg <= fft_grant ? (grant_count_reg + 3'd1) : 3'd0;
            if (fft_grant && (grant_count_reg == GRANT_CYCLES - 3'd1)) begin
              state_reg <= TIME;
            end
          end
          TIME: begin
            if (time_last) begin
              time_done_reg <= 1'b1;
            end
            if ((time_done_reg || time_last) && prepared_reg && corr_ready) begin
              state_reg <= CORR;
            end
          end
          CORR: begin
            if (fit_done) begin
              state_reg <= FORWARD;
            end
          end
          FORWARD: begin
            if (fwd_done) begin
              state_reg <= INVERT;
            end
          end
          INVERT: begin
            if (comb_done) begin
              state_reg <= WAIT;
            end
          end
          WAIT: begin
            if (window_block && !dropped_reg && !blind_locked && !conf_lost) begin
              state_reg <= WRITE;
            end
          end
          WRITE: begin
            if (last_write) begin
              state_reg <= ARMED;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  assign fft_req = (state_reg == GRANT) || (state_reg == TIME) || (state_reg == CORR) ||
      (state_reg == FORWARD);

  // Stop blind snapshots whose update would meet the training swap
  // The hold falls in the cycle of a drop, because rk_upd_intake decides the snapshot of the
  // block in that cycle and dropped_reg is set only at its end.
  assign hold = (state_reg != IDLE) && !dropped_reg && !drop_now && (block_distance >= STOP_DISTANCE);
  assign ring_start = (state_reg == GRANT) && fft_grant && (grant_count_reg == GRANT_CYCLES - 3'd1) &&
      !abort;

  // Ring of CD spectra
  rk_upd_ring #(
      .BLOCK_BEATS(BLOCK_BEATS)
  ) u_ring (
      .clk     (clk),
      .rst_n   (rst_n),
      .abort   (abort),
      .cd_valid(cd_valid),
      .cd_beat (cd_beat),
      .cd_tag  (cd_tag),
      .cd_x_re (cd_x_re),
      .cd_x_im (cd_x_im),
      .cd_y_re (cd_y_re),
      .cd_y_im (cd_y_im),
      .rd_start(ring_start),
      .rd_tag  (ref_tag_reg),
      .rd_busy (),
      .m_valid (ring_valid),
      .m_block (ring_block),
      .m_pol   (ring_pol),
      .m_beat  (ring_beat),
      .m_hit   (ring_hit),
      .m_re    (ring_re),
      .m_im    (ring_im)
  );

  // Conjugate the spectrum on its way into the transform
  generate
    for (lane = 0; lane < BF; lane = lane + 1) begin : g_conj
      wire [WORD_W-1:0] value;
      assign value = ring_im[lane*WORD_W+:WORD_W];
      assign ring_conj_im[lane*WORD_W+:WORD_W] = (value == 14'h2000) ? 14'h1FFF : (~value + 14'd1);
    end
  endgenerate

  // Feed the shared transform, time transforms first, then the forward sets
  // Beats still leaving the ring or the forward step after an abort are kept out of the
  // transform, and results of an earlier estimate are told apart by tag bit 7.
  assign time_live  = ring_valid && (state_reg == TIME);
  assign fwd_live   = fwd_valid && (state_reg == FORWARD);
  assign own_result = fft_m_valid && (fft_m_tag[7] == job_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      fft_s_valid <= 1'b0;
      fft_s_beat  <= 2'd0;
      fft_s_tag   <= 8'd0;
      fft_s_scale <= SCALE_TIME;
    end else begin
      fft_s_valid <= time_live || fwd_live;
      fft_s_beat  <= time_live ? ring_beat : fwd_beat;
      fft_s_tag   <= time_live ? {job_reg, 4'd0, ring_block, ring_pol} : {job_reg, fwd_tag[6:0]};
      fft_s_scale <= time_live ? SCALE_TIME : SCALE_FORWARD;
    end
  end

  always @(posedge clk) begin
    fft_s_re <= time_live ? ring_re : fwd_re;
    fft_s_im <= time_live ? ring_conj_im : fwd_im;
  end

  // Start the correlation only with the word in hand, because the peak can come after the
  // time transforms
  assign corr_start = (state_reg == TIME) && (time_done_reg || time_last) && prepared_reg &&
      corr_ready;

  assign time_last = own_result && !fft_m_tag[6] && (fft_m_tag[2:0] == 3'b101) &&
      (fft_m_beat == LAST_BEAT);

  // Start each step only from the step before it in the same estimate
  assign fit_start = corr_done && (state_reg == CORR);
  assign fwd_start = fit_done && (state_reg == CORR);
  assign comb_start = fwd_done && (state_reg == FORWARD);

  rk_upd_hest_corr #(
      .BLOCK_BEATS(BLOCK_BEATS)
  ) u_corr (
      .clk      (clk),
      .rst_n    (rst_n),
      .abort    (abort),
      .prepare  (angle_done),
      .frame_sym(sym_reg),
      .word     (angle_done ? word_next : word_reg),
      .cap_valid(own_result && !fft_m_tag[6]),
      .cap_beat (fft_m_beat),
      .cap_block(fft_m_tag[2:1]),
      .cap_pol  (fft_m_tag[0]),
      .cap_re   (fft_m_re),
      .cap_im   (fft_m_im),
      .start    (corr_start),
      .ready    (corr_ready),
      .done     (corr_done),
      .tap_index(tap_index),
      .taps_re  (corr_re),
      .taps_im  (corr_im)
  );

  rk_upd_hest_fit u_fit (
      .clk      (clk),
      .rst_n    (rst_n),
      .abort    (abort),
      .frame_sym(sym_reg),
      .start    (fit_start),
      .done     (fit_done),
      .corr_re  (corr_re),
      .corr_im  (corr_im),
      .rd_pol   (tap_pol),
      .rd_train (tap_train),
      .rd_phase (tap_phase),
      .rd_re    (tap_re),
      .rd_im    (tap_im)
  );

  rk_upd_hest_fwd #(
      .BLOCK_BEATS(BLOCK_BEATS)
  ) u_fwd (
      .clk      (clk),
      .rst_n    (rst_n),
      .abort    (abort),
      .start    (fwd_start),
      .done     (fwd_done),
      .feeding  (),
      .tap_index(tap_index),
      .tap_pol  (tap_pol),
      .tap_train(tap_train),
      .tap_phase(tap_phase),
      .tap_re   (tap_re),
      .tap_im   (tap_im),
      .fft_valid(fwd_valid),
      .fft_beat (fwd_beat),
      .fft_tag  (fwd_tag),
      .fft_re   (fwd_re),
      .fft_im   (fwd_im),
      .res_valid(own_result && fft_m_tag[6]),
      .res_beat (fft_m_beat),
      .res_tag  (fft_m_tag[3:0]),
      .res_re   (fft_m_re),
      .res_im   (fft_m_im),
      .rd_index (inv_index),
      .rd_re    (inv_h_re),
      .rd_im    (inv_h_im)
  );

  rk_upd_hest_comb #(
      .BLOCK_BEATS(BLOCK_BEATS),
      .TURN_BINS  (TURN_BINS),
      .GROUP_W    (GROUP_W)
  ) u_comb (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .start        (comb_start),
      .done         (comb_done),
      .rd_index     (inv_index),
      .rd_re        (inv_h_re),
      .rd_im        (inv_h_im),
      .h_valid      (h_valid),
      .h_id         (h_id),
      .h_re         (h_re),
      .h_im         (h_im),
      .hi_valid     (hi_valid),
      .hi_id        (hi_id),
      .hi_singular  (hi_singular),
      .hi_re        (hi_re),
      .hi_im        (hi_im),
      .wr_entry     (w_rd_entry),
      .wr_beat      (w_rd_beat),
      .w_re         (new_re),
      .w_im         (new_im),
      .w_keep       (new_keep),
      .turn_group   (turn_rd_group),
      .turn_re      (turn_rd_re),
      .turn_im      (turn_rd_im),
      .turn_wr_valid(turn_wr_valid),
      .turn_wr_group(turn_wr_group),
      .turn_wr_re   (turn_wr_re),
      .turn_wr_im   (turn_wr_im)
  );

  // Turn the formed weights by the timing advance
  rk_upd_hest_advance #(
      .BLOCK_BEATS(BLOCK_BEATS),
      .TURN_BINS  (TURN_BINS),
      .GROUP_W    (GROUP_W)
  ) u_advance (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (report),
      .start_tag  (det_tag),
      .abort      (abort),
      .distance   (distance_reg),
      .ready      (state_reg == WAIT),
      .phase_valid(tr_phase_valid),
      .phase_tag  (tr_phase_tag),
      .phase      (tr_phase),
      .done       (turned),
      .rd_group   (turn_rd_group),
      .rd_re      (turn_rd_re),
      .rd_im      (turn_rd_im),
      .wr_valid   (turn_wr_valid),
      .wr_group   (turn_wr_group),
      .wr_re      (turn_wr_re),
      .wr_im      (turn_wr_im)
  );

  // Read the active weight, write the shadow one cycle later
  // The first read goes out with the write block itself and reads are not held for swap_pend,
  // because a blind swap at this block keeps swap_pend high for two cycles and the full-width
  // window has only seven. A write is still held under swap_pend and its read repeated, so every
  // write takes a read made after the swap.
  assign write_start = (state_reg == WAIT) && window_block && !dropped_reg && !blind_locked &&
      !conf_lost && turned && !freeze && !det_drop;
  assign write_run = (state_reg == WRITE) || write_start;
  assign issue = write_run && !dropped_reg && !suppress && (issue_count_reg <= {1'b0, SET_LAST});
  assign suppress = wr_valid_reg && swap_pend;
  assign write_now = wr_valid_reg && !swap_pend;
  assign last_write = write_now && (done_count_reg == {1'b0, SET_LAST});

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_count_reg <= 5'd0;
      done_count_reg  <= 5'd0;
      rd_valid_reg    <= 1'b0;
      rd_index_reg    <= 4'd0;
      wr_valid_reg    <= 1'b0;
      wr_index_reg    <= 4'd0;
    end else begin
      rd_valid_reg <= issue;
      wr_valid_reg <= rd_valid_reg && !suppress;
      wr_index_reg <= rd_index_reg;
      if (!write_run) begin
        issue_count_reg <= 5'd0;
        done_count_reg  <= 5'd0;
      end else begin
        if (issue) begin
          rd_index_reg    <= issue_count_reg[3:0];
          issue_count_reg <= issue_count_reg + 5'd1;
        end else if (suppress) begin
          issue_count_reg <= {1'b0, wr_index_reg};
        end
        if (write_now) begin
          done_count_reg <= done_count_reg + 5'd1;
        end
      end
    end
  end

  assign w_active   = state_reg == WRITE;
  assign w_rd_entry = (BLOCK_BEATS == 1) ? rd_index_reg[1:0] : rd_index_reg[3:2];
  assign w_rd_beat  = (BLOCK_BEATS == 1) ? 2'd0 : rd_index_reg[1:0];
  assign w_wr_valid = write_now && (state_reg == WRITE);
  assign w_wr_entry = (BLOCK_BEATS == 1) ? wr_index_reg[1:0] : wr_index_reg[3:2];
  assign w_wr_beat  = (BLOCK_BEATS == 1) ? 2'd0 : wr_index_reg[1:0];

  // Keep the active weight where neither inverse can be used
  generate
    for (lane = 0; lane < BF; lane = lane + 1) begin : g_merge
      assign w_wr_re[lane*WORD_W+:WORD_W] = new_keep[lane] ? w_rd_re[lane*WORD_W+:WORD_W] :
          new_re[lane*WORD_W+:WORD_W];
      assign w_wr_im[lane*WORD_W+:WORD_W] = new_keep[lane] ? w_rd_im[lane*WORD_W+:WORD_W] :
          new_im[lane*WORD_W+:WORD_W];
    end
  endgenerate

  // Count the flags of the inversion job
  always @(posedge clk) begin
    if (!rst_n || report) begin
      flag_count_reg <= 9'd0;
    end else if ((state_reg == INVERT) && !abort) begin
      flag_count_reg <= flag_count_reg + {8'd0, hi_valid[0] && hi_singular[0]} +
          {8'd0, hi_valid[1] && hi_singular[1]};
    end
  end

  // Pass the count on from the write block, two flags per cycle
  // The count of an estimate is released only when its weights are written, so an
  // estimate abandoned during its inversion counts the same in both builds.
  always @(posedge clk) begin
    if (!rst_n) begin
      flag_drain_reg <= 9'd0;
      singular       <= 2'b00;
    end else if ((state_reg == WAIT) && window_block && !dropped_reg && !blind_locked && !conf_lost &&
                 turned && !abort) begin
      flag_drain_reg <= flag_count_reg;
      singular       <= 2'b00;
    end else if (flag_drain_reg >= 9'd2) begin
      flag_drain_reg <= flag_drain_reg - 9'd2;
      singular       <= 2'b11;
    end else begin
      flag_drain_reg <= 9'd0;
      singular       <= {1'b0, flag_drain_reg[0]};
    end
  end

  // Request the swap one block ahead of its tag
  assign swap_req   = request_block && (state_reg == ARMED) && !dropped_reg && !freeze;
  assign swap_train = swap_req;

endmodule
