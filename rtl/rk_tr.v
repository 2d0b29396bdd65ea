// Timing recovery

`include "rk_defs.vh"

// Groups are not needed, because the NCO counts samples
/* verilator lint_off UNUSEDSIGNAL */
module rk_tr #(
    parameter LANE_SAMPLES = 16,
    parameter BLOCK_BEATS  = 4
) (
    input  wire                                                 clk,
    input  wire                                                 rst_n,
    input  wire                                                 s_valid,
    input  wire                                                 s_group_first,
    input  wire                                                 s_los,
    input  wire [                   LANE_SAMPLES*`RK_SMP_W-1:0] s_x_re,
    input  wire [                   LANE_SAMPLES*`RK_SMP_W-1:0] s_x_im,
    input  wire [                   LANE_SAMPLES*`RK_SMP_W-1:0] s_y_re,
    input  wire [                   LANE_SAMPLES*`RK_SMP_W-1:0] s_y_im,
    input  wire                                                 cd_valid,
    input  wire [                               `RK_BEAT_W-1:0] cd_beat,
    input  wire [                                `RK_TAG_W-1:0] cd_tag,
    input  wire [  (`RK_FWD_POINTS/BLOCK_BEATS)*`RK_SPEC_W-1:0] cd_x_re,
    input  wire [  (`RK_FWD_POINTS/BLOCK_BEATS)*`RK_SPEC_W-1:0] cd_x_im,
    input  wire [  (`RK_FWD_POINTS/BLOCK_BEATS)*`RK_SPEC_W-1:0] cd_y_re,
    input  wire [  (`RK_FWD_POINTS/BLOCK_BEATS)*`RK_SPEC_W-1:0] cd_y_im,
    input  wire [                                          3:0] cfg_kp_wide,
    input  wire [                                          3:0] cfg_ki_wide,
    input  wire [                                          3:0] cfg_kp_narrow,
    input  wire [                                          3:0] cfg_ki_narrow,
    input  wire [                                          3:0] cfg_acq_log2,
    input  wire [                                          7:0] cfg_gear_blocks,
    input  wire                                                 hold,
    output wire                                                 m_valid,
    output wire [                               `RK_BEAT_W-1:0] m_beat,
    output wire [                                `RK_TAG_W-1:0] m_tag,
    output wire                                                 m_los,
    output wire                                                 m_search,
    output wire [(`RK_BLOCK_SAMPLES/BLOCK_BEATS)*`RK_INT_W-1:0] m_x_re,
    output wire [(`RK_BLOCK_SAMPLES/BLOCK_BEATS)*`RK_INT_W-1:0] m_x_im,
    output wire [(`RK_BLOCK_SAMPLES/BLOCK_BEATS)*`RK_INT_W-1:0] m_y_re,
    output wire [(`RK_BLOCK_SAMPLES/BLOCK_BEATS)*`RK_INT_W-1:0] m_y_im,
    output wire                                                 stuff_event,
    output wire                                                 slip_event,
    output wire                                                 block_event,
    output wire                                                 ovf_event,
    output wire                                                 restart,
    output wire                                                 repeat_event,
    output wire [                                `RK_CNT_W-1:0] nco_step,
    output wire                                                 phase_valid,
    output wire [                                `RK_TAG_W-1:0] phase_tag,
    output wire [                                         19:0] phase
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam L = LANE_SAMPLES;
  localparam IP = `RK_BLOCK_SAMPLES / BLOCK_BEATS;
  localparam REACH = 3;
  localparam WIN = IP + 2 * REACH;
  localparam SMP_W = `RK_SMP_W;
  localparam INT_W = `RK_INT_W;
  localparam TAG_W = `RK_TAG_W;
  localparam BEAT_W = `RK_BEAT_W;
  localparam WORD_W = 4 * SMP_W;
  localparam SLOTS = (BLOCK_BEATS == 1) ? 4 : 2 * `RK_BLOCK_SAMPLES / LANE_SAMPLES;
  localparam N = SLOTS * L;
  localparam POS_W = $clog2(N);
  localparam SLOT_W = $clog2(SLOTS);
  localparam EXT = WIN + (1 << POS_W) - 1;
  localparam BACKLOG_W = POS_W + 2;
  localparam PHI_W = 24;
  localparam Q_W = PHI_W + 2;
  localparam DELTA_W = 15;
  localparam STEP_W = 22;
  localparam MU_W = 10;
  localparam QUEUE_DEPTH = 64;
  localparam QUEUE_W = 6;
  localparam ENTRY_W = TAG_W + DELTA_W + STEP_W + 2;
  localparam signed [Q_W-1:0] HALF_STEP = 26'sd11184811;
  localparam OUT_DELAY = 10;

  localparam [BACKLOG_W-1:0] NEEDED = `RK_BLOCK_SAMPLES + 2 * REACH;
  localparam [BACKLOG_W-1:0] LEAD = REACH - 1;
  localparam [BACKLOG_W-1:0] LANE_COUNT = L[BACKLOG_W-1:0];
  localparam [BACKLOG_W-1:0] STORE_SIZE = N[BACKLOG_W-1:0];
  localparam [BACKLOG_W-1:0] BEAT_SAMPLES = IP[BACKLOG_W-1:0];
  localparam [POS_W:0] POS_SIZE = N[POS_W:0];
  localparam DROP = 2 * L;
  localparam [POS_W:0] POS_DROP = DROP[POS_W:0];
  localparam [BACKLOG_W-1:0] DROP_COUNT = DROP[BACKLOG_W-1:0];
  localparam [SLOT_W-1:0] LAST_SLOT = SLOTS[SLOT_W-1:0] - 1'b1;
  localparam [BEAT_W-1:0] LAST_BEAT = BLOCK_BEATS[BEAT_W-1:0] - 1'b1;

  genvar lane;
  genvar slot;
  genvar tap;
  integer word_index;

  // ---------------------------------------------------------------------
  // Elastic store, written one beat at a time

  reg [WORD_W-1:0] store_reg[0:N-1];
  reg [SLOTS-1:0] slot_los_reg;
  reg [SLOT_W-1:0] write_slot_reg;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      for (lane = 0; lane < L; lane = lane + 1) begin : g_lane
        always @(posedge clk) begin
          if (s_valid && write_slot_reg == slot) begin
            store_reg[slot*L+lane] <= {
              s_x_re[lane*SMP_W+:SMP_W],
              s_x_im[lane*SMP_W+:SMP_W],
              s_y_re[lane*SMP_W+:SMP_W],
              s_y_im[lane*SMP_W+:SMP_W]
            };
          end
        end
      end
    end
  endgenerate

  // Keep the loss-of-signal flag of every written beat
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_los_reg <= {SLOTS{1'b0}};
    end else if (s_valid) begin
      slot_los_reg[write_slot_reg] <= s_los;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_slot_reg <= {SLOT_W{1'b0}};
    end else if (s_valid) begin
      write_slot_reg <= (write_slot_reg == LAST_SLOT) ? {SLOT_W{1'b0}} : write_slot_reg + 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Result queue with a registered head

  wire result_valid;
  wire [TAG_W-1:0] result_tag;
  wire [DELTA_W-1:0] result_delta;
  wire [STEP_W-1:0] result_step;
  wire result_half;
  wire result_search;

  reg [ENTRY_W-1:0] queue_reg[0:QUEUE_DEPTH-1];
  reg [QUEUE_W:0] queue_write_reg;
  reg [QUEUE_W:0] queue_read_reg;
  reg head_valid_reg;
  reg [TAG_W-1:0] head_tag_reg;
  reg [DELTA_W-1:0] head_delta_reg;
  reg [STEP_W-1:0] head_step_reg;
  reg head_half_reg;
  reg head_search_reg;
  reg [Q_W-1:0] head_last_reg;

  wire [ENTRY_W-1:0] result_entry = {
    result_search, result_tag, result_delta, result_step, result_half
  };
  wire [ENTRY_W-1:0] head_source;
  wire [DELTA_W-1:0] source_delta;
  wire [STEP_W-1:0] source_step;

  wire queue_empty = queue_write_reg == queue_read_reg;
  wire [TAG_W-1:0] head_age;
  wire head_match;
  wire head_late;
  wire head_pop;
  wire head_load;
  wire head_bypass;
  wire overflow_now;
  wire issue;
  wire issue_first;

  reg [TAG_W-1:0] block_reg;

  assign head_match = head_valid_reg && head_tag_reg == block_reg;
  assign head_age = block_reg - head_tag_reg;
  assign head_late = head_valid_reg && !head_age[TAG_W-1] && head_age != {TAG_W{1'b0}};
  assign head_pop = (issue_first && head_match) || head_late;
  assign head_load = (!head_valid_reg || head_pop) && (!queue_empty || result_valid);
  assign head_bypass = head_load && queue_empty;

  always @(posedge clk) begin
    if (!rst_n || overflow_now) begin
      queue_write_reg <= {(QUEUE_W + 1) {1'b0}};
      queue_read_reg  <= {(QUEUE_W + 1) {1'b0}};
      head_valid_reg  <= 1'b0;
    end else begin
      if (result_valid && !head_bypass) begin
        queue_write_reg <= queue_write_reg + 1'b1;
      end
      if (head_load && !queue_empty) begin
        queue_read_reg <= queue_read_reg + 1'b1;
      end
      if (head_load) begin
        head_valid_reg <= 1'b1;
      end else if (head_pop) begin
        head_valid_reg <= 1'b0;
      end
    end
  end

  assign head_source  = queue_empty ? result_entry : queue_reg[queue_read_reg[QUEUE_W-1:0]];
  assign source_delta = head_source[STEP_W+1+:DELTA_W];
  assign source_step  = head_source[1+:STEP_W];

  always @(posedge clk) begin
    if (result_valid && !head_bypass) begin
      queue_reg[queue_write_reg[QUEUE_W-1:0]] <= result_entry;
    end
    if (head_load) begin
      {head_search_reg, head_tag_reg, head_delta_reg, head_step_reg, head_half_reg} <= head_source;
    end
  end

  // Add the half-symbol step to the last beat's step, with the sign of delta
  always @(posedge clk) begin
    if (head_load) begin
      head_last_reg <= $signed({{(Q_W - STEP_W) {source_step[STEP_W-1]}}, source_step}) +
          (source_delta[DELTA_W-1] ? -HALF_STEP : HALF_STEP);
    end
  end

  // ---------------------------------------------------------------------
  // NCO and read control

  reg         [    POS_W-1:0] position_reg;
  reg         [    PHI_W-1:0] phi_reg;
  reg         [BACKLOG_W-1:0] backlog_reg;
  reg         [   BEAT_W-1:0] beat_reg;
  reg         [  DELTA_W-1:0] delta_reg;
  reg         [   STEP_W-1:0] step_reg;
  reg                         half_reg;
  reg                         search_reg;
  reg         [      Q_W-1:0] last_step_reg;
  reg                         restart_pending_reg;
  reg                         overflow_pending_reg;
  reg                         first_block_reg;

  wire        [  DELTA_W-1:0] delta_use;
  wire        [   STEP_W-1:0] step_use;
  wire                        half_head;
  wire                        half_use;
  wire                        search_use;
  wire        [      Q_W-1:0] last_use;
  wire        [      Q_W-1:0] phase_step;
  wire signed [      Q_W-1:0] phi_sum;
  wire signed [          1:0] carry;
  wire        [BACKLOG_W-1:0] consumed;
  wire        [      POS_W:0] position_sum;
  wire        [      POS_W:0] position_skip;
  // The wrapped positions are below the store size
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [      POS_W:0] position_wrap;
  wire        [      POS_W:0] position_skip_wrap;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [BACKLOG_W-1:0] backlog_in;

  assign overflow_now = s_valid && (backlog_reg + LANE_COUNT > STORE_SIZE);
  assign issue_first = beat_reg == {BEAT_W{1'b0}} && backlog_reg >= NEEDED && !overflow_now;
  assign issue = issue_first || beat_reg != {BEAT_W{1'b0}};

  // Pick the step of the block: queued result, restart or the last one
  assign delta_use = (beat_reg != {BEAT_W{1'b0}}) ? delta_reg :
      restart_pending_reg ? {DELTA_W{1'b0}} : head_match ? head_delta_reg : delta_reg;
  assign step_use = (beat_reg != {BEAT_W{1'b0}}) ? step_reg :
      restart_pending_reg ? {STEP_W{1'b0}} : head_match ? head_step_reg : step_reg;

  // Take the half-symbol step on the last beat of its block
  assign half_head = !restart_pending_reg && head_match && head_half_reg;
  assign half_use = (beat_reg != {BEAT_W{1'b0}}) ? half_reg : half_head;

  // Flag the blocks from a preset on for the frame search
  assign search_use = restart_pending_reg ? 1'b0 : head_match ? head_search_reg : search_reg;
  assign last_use = (beat_reg != {BEAT_W{1'b0}}) ? last_step_reg : head_last_reg;
  assign phase_step = (half_use && beat_reg == LAST_BEAT) ? last_use :
      {{(Q_W - STEP_W) {step_use[STEP_W-1]}}, step_use};

  // Advance the phase by one beat of interpolants
  assign phi_sum = $signed({2'b00, phi_reg}) + $signed(phase_step);
  assign carry = phi_sum[Q_W-1:PHI_W];
  assign consumed = BEAT_SAMPLES + {{(BACKLOG_W - 2) {carry[1]}}, carry};

  // Move the read position, wrapping around the store
  assign position_sum = {1'b0, position_reg} + consumed[POS_W:0];
  assign position_wrap = (position_sum >= POS_SIZE) ? position_sum - POS_SIZE : position_sum;
  assign position_skip = {1'b0, position_reg} + POS_DROP;
  assign position_skip_wrap = (position_skip >= POS_SIZE) ? position_skip - POS_SIZE : position_skip;
  assign backlog_in = s_valid ? LANE_COUNT : {BACKLOG_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      position_reg         <= POS_SIZE[POS_W-1:0] - LEAD[POS_W-1:0];
      phi_reg              <= {PHI_W{1'b0}};
      backlog_reg          <= LEAD;
      beat_reg             <= {BEAT_W{1'b0}};
      block_reg            <= {TAG_W{1'b0}};
      delta_reg            <= {DELTA_W{1'b0}};
      step_reg             <= {STEP_W{1'b0}};
      half_reg             <= 1'b0;
      search_reg           <= 1'b0;
      last_step_reg        <= {Q_W{1'b0}};
      restart_pending_reg  <= 1'b0;
      overflow_pending_reg <= 1'b0;
      first_block_reg      <= 1'b1;
    end else if (overflow_now) begin
      // Drop two beats: one holds the overwritten samples, and the other
      // keeps the next cycle from overflowing again
      position_reg         <= position_skip_wrap[POS_W-1:0];
      backlog_reg          <= backlog_reg + backlog_in - DROP_COUNT;
      restart_pending_reg  <= 1'b1;
      overflow_pending_reg <= 1'b1;
    end else if (issue) begin
      position_reg  <= position_wrap[POS_W-1:0];
      phi_reg       <= phi_sum[PHI_W-1:0];
      backlog_reg   <= backlog_reg + backlog_in - consumed;
      delta_reg     <= delta_use;
      step_reg      <= step_use;
      half_reg      <= half_use;
      last_step_reg <= last_use;
      if (beat_reg == LAST_BEAT) begin
        beat_reg  <= {BEAT_W{1'b0}};
        block_reg <= block_reg + 1'b1;
      end else begin
        beat_reg <= beat_reg + 1'b1;
      end
      if (issue_first) begin
        search_reg           <= search_use;
        restart_pending_reg  <= 1'b0;
        overflow_pending_reg <= 1'b0;
        first_block_reg      <= 1'b0;
      end
    end else begin
      backlog_reg <= backlog_reg + backlog_in;
    end
  end

  // ---------------------------------------------------------------------
  // Read stage registers

  reg                read_valid_reg;
  reg  [ BEAT_W-1:0] read_beat_reg;
  reg  [  TAG_W-1:0] read_tag_reg;
  reg  [  POS_W-1:0] read_position_reg;
  reg  [  PHI_W-1:0] read_phi_reg;
  reg  [DELTA_W-1:0] read_delta_reg;
  reg                read_mask_reg;
  reg                read_los_reg;
  reg                read_search_reg;
  reg  [        3:0] read_event_reg;

  // Find the slot of the block's first base sample, two samples past the read position
  wire [    POS_W:0] base_sum = {1'b0, position_reg} + LEAD[POS_W:0];
  wire [    POS_W:0] base_wrap = (base_sum >= POS_SIZE) ? base_sum - POS_SIZE : base_sum;
  wire [  SLOTS-1:0] base_slot;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_base_slot
      localparam integer START = slot * L;
      localparam integer END = (slot + 1) * L;
      localparam [POS_W:0] SLOT_START = START[POS_W:0];
      localparam [POS_W:0] SLOT_END = END[POS_W:0];

      if (slot == 0) begin : g_first
        assign base_slot[slot] = base_wrap < SLOT_END;
      end else begin : g_next
        assign base_slot[slot] = (base_wrap >= SLOT_START) && (base_wrap < SLOT_END);
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
      read_event_reg <= 4'd0;
    end else begin
      read_valid_reg <= issue;
      read_event_reg <= {
        issue_first && overflow_pending_reg,
        issue_first,
        issue && carry == -2'sd1,
        issue && carry == 2'sd1
      };
    end
  end

  always @(posedge clk) begin
    read_beat_reg     <= beat_reg;
    read_tag_reg      <= block_reg;
    read_position_reg <= position_reg;
    read_phi_reg      <= phi_reg;
    read_delta_reg    <= delta_use;
    read_mask_reg     <= issue_first && first_block_reg;
  end

  // A block carries the flag of the beat that holds its first base sample
  always @(posedge clk) begin
    if (!rst_n) begin
      read_los_reg <= 1'b0;
      read_search_reg <= 1'b0;
    end else if (issue_first) begin
      read_los_reg <= |(base_slot & slot_los_reg);
      read_search_reg <= search_use;
    end
  end

  // ---------------------------------------------------------------------
  // Window: one barrel shift of the store by the read position

  wire [EXT*WORD_W-1:0] extended;
  wire [EXT*WORD_W-1:0] shifted;
  reg  [    WORD_W-1:0] window_reg[0:WIN-1];

  genvar level;
  genvar entry;

  generate
    for (entry = 0; entry < EXT; entry = entry + 1) begin : g_extend
      assign extended[entry*WORD_W+:WORD_W] = store_reg[entry%N];
    end

    // Shift by the high position bits first
    for (level = POS_W - 1; level >= 0; level = level - 1) begin : g_level
      wire [EXT*WORD_W-1:0] source;
      wire [EXT*WORD_W-1:0] words;

      if (level == POS_W - 1) begin : g_top
        assign source = extended;
      end else begin : g_next
        assign source = g_level[level+1].words;
      end

      for (entry = 0; entry < EXT; entry = entry + 1) begin : g_entry
        if (entry + (1 << level) < EXT) begin : g_move
          assign words[entry*WORD_W+:WORD_W] = read_position_reg[level] ?
              source[(entry+(1<<level))*WORD_W+:WORD_W] : source[entry*WORD_W+:WORD_W];
        end else begin : g_keep
          assign words[entry*WORD_W+:WORD_W] = source[entry*WORD_W+:WORD_W];
        end
      end
    end
  endgenerate

  assign shifted = g_level[0].words;

  // Zero the samples before sample 0
  always @(posedge clk) begin
    for (word_index = 0; word_index < WIN; word_index = word_index + 1) begin
      if (read_mask_reg && word_index < REACH - 1) begin
        window_reg[word_index] <= {WORD_W{1'b0}};
      end else begin
        window_reg[word_index] <= shifted[word_index*WORD_W+:WORD_W];
      end
    end
  end

  // ---------------------------------------------------------------------
  // Lanes: position, neighbour choice and Farrow interpolator

  wire signed [Q_W-1:0] read_phi_ext = {2'b00, read_phi_reg};
  wire signed [Q_W-1:0] read_delta_ext = {
    {(Q_W - DELTA_W) {read_delta_reg[DELTA_W-1]}}, read_delta_reg
  };

  generate
    for (lane = 0; lane < IP; lane = lane + 1) begin : g_interp
      localparam signed [Q_W-1:0] LANE_INDEX = lane;

      // Only the top fraction bits set the interpolation point
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [           Q_W-1:0] lane_q = read_phi_ext + LANE_INDEX * read_delta_ext;
      /* verilator lint_on UNUSEDSIGNAL */
      reg         [               1:0] choice_reg;
      reg         [          MU_W-1:0] mu_reg;
      reg         [2*REACH*WORD_W-1:0] span;
      integer                          span_index;
      wire        [ 2*REACH*SMP_W-1:0] taps_x_re;
      wire        [ 2*REACH*SMP_W-1:0] taps_x_im;
      wire        [ 2*REACH*SMP_W-1:0] taps_y_re;
      wire        [ 2*REACH*SMP_W-1:0] taps_y_im;

      // Keep the whole-sample part and the top fraction bits
      always @(posedge clk) begin
        choice_reg <= lane_q[Q_W-1:PHI_W];
        mu_reg     <= lane_q[PHI_W-1:PHI_W-MU_W];
      end

      // Choose the span of six neighbours
      always @* begin
        for (span_index = 0; span_index < 2 * REACH; span_index = span_index + 1) begin
          if (choice_reg == 2'b11 && lane > 0) begin
            span[span_index*WORD_W+:WORD_W] = window_reg[(lane>0)?lane-1+span_index : span_index];
          end else if (choice_reg == 2'b01) begin
            span[span_index*WORD_W+:WORD_W] = window_reg[lane+1+span_index];
          end else begin
            span[span_index*WORD_W+:WORD_W] = window_reg[lane+span_index];
          end
        end
      end

      for (tap = 0; tap < 2 * REACH; tap = tap + 1) begin : g_tap
        assign taps_x_re[tap*SMP_W+:SMP_W] = span[tap*WORD_W+3*SMP_W+:SMP_W];
        assign taps_x_im[tap*SMP_W+:SMP_W] = span[tap*WORD_W+2*SMP_W+:SMP_W];
        assign taps_y_re[tap*SMP_W+:SMP_W] = span[tap*WORD_W+SMP_W+:SMP_W];
        assign taps_y_im[tap*SMP_W+:SMP_W] = span[tap*WORD_W+:SMP_W];
      end

      rk_tr_farrow #(
          .IN_W (SMP_W),
          .MU_W (MU_W),
          .OUT_W(INT_W)
      ) u_x_re (
          .clk (clk),
          .taps(taps_x_re),
          .mu  (mu_reg),
          .y   (m_x_re[lane*INT_W+:INT_W])
      );

      rk_tr_farrow #(
          .IN_W (SMP_W),
          .MU_W (MU_W),
          .OUT_W(INT_W)
      ) u_x_im (
          .clk (clk),
          .taps(taps_x_im),
          .mu  (mu_reg),
          .y   (m_x_im[lane*INT_W+:INT_W])
      );

      rk_tr_farrow #(
          .IN_W (SMP_W),
          .MU_W (MU_W),
          .OUT_W(INT_W)
      ) u_y_re (
          .clk (clk),
          .taps(taps_y_re),
          .mu  (mu_reg),
          .y   (m_y_re[lane*INT_W+:INT_W])
      );

      rk_tr_farrow #(
          .IN_W (SMP_W),
          .MU_W (MU_W),
          .OUT_W(INT_W)
      ) u_y_im (
          .clk (clk),
          .taps(taps_y_im),
          .mu  (mu_reg),
          .y   (m_y_im[lane*INT_W+:INT_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Stream control and events alongside the interpolator

  wire [3:0] out_event;

  rk_delay_ctl #(
      .WIDTH(5),
      .DEPTH(OUT_DELAY)
  ) u_valid_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({read_valid_reg, read_event_reg}),
      .out_data({m_valid, out_event})
  );

  rk_delay #(
      .WIDTH(BEAT_W + TAG_W + 2),
      .DEPTH(OUT_DELAY)
  ) u_tag_delay (
      .clk     (clk),
      .in_data ({read_beat_reg, read_tag_reg, read_los_reg, read_search_reg}),
      .out_data({m_beat, m_tag, m_los, m_search})
  );

  assign ovf_event   = out_event[3];
  assign restart     = out_event[3];
  assign block_event = out_event[2];
  assign slip_event  = out_event[1];
  assign stuff_event = out_event[0];
  assign nco_step    = {{(`RK_CNT_W - DELTA_W) {delta_reg[DELTA_W-1]}}, delta_reg};

  // ---------------------------------------------------------------------
  // Timing error detector and loop

  rk_tr_ted #(
      .BLOCK_BEATS(BLOCK_BEATS)
  ) u_ted (
      .clk            (clk),
      .rst_n          (rst_n),
      .cd_valid       (cd_valid),
      .cd_beat        (cd_beat),
      .cd_tag         (cd_tag),
      .cd_x_re        (cd_x_re),
      .cd_x_im        (cd_x_im),
      .cd_y_re        (cd_y_re),
      .cd_y_im        (cd_y_im),
      .cfg_kp_wide    (cfg_kp_wide),
      .cfg_ki_wide    (cfg_ki_wide),
      .cfg_kp_narrow  (cfg_kp_narrow),
      .cfg_ki_narrow  (cfg_ki_narrow),
      .cfg_acq_log2   (cfg_acq_log2),
      .cfg_gear_blocks(cfg_gear_blocks),
      .hold           (hold),
      .restart_req    (overflow_now),
      .restart_tag    (block_reg),
      .res_valid      (result_valid),
      .res_tag        (result_tag),
      .res_delta      (result_delta),
      .res_step       (result_step),
      .res_half       (result_half),
      .res_search     (result_search),
      .repeat_event   (repeat_event),
      .phase_valid    (phase_valid),
      .phase_tag      (phase_tag),
      .phase          (phase)
  );

endmodule
