// Frame lock and detection report

`include "rk_defs.vh"

module rk_sync_lock (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  s_valid,
    input  wire [`RK_BEAT_W-1:0] s_beat,
    input  wire [ `RK_TAG_W-1:0] s_tag,
    input  wire                  s_restart,
    input  wire                  s_hold,
    input  wire [           3:0] cfg_miss_limit,
    input  wire                  result_valid,
    input  wire                  result_found,
    input  wire                  result_cross,
    input  wire [           6:0] result_index,
    input  wire [ `RK_TAG_W-1:0] result_tag,
    input  wire                  coarse_start,
    output reg                   frame_lock,
    output reg                   frame_conf,
    output reg  [           6:0] frame_sym,
    output reg  [ `RK_TAG_W-1:0] frame_ref_tag,
    output reg                   frame_event,
    output reg                   frame_miss_event,
    output reg                   frame_loss_event,
    output reg                   det_valid,
    output reg  [           6:0] det_sym,
    output reg  [ `RK_TAG_W-1:0] det_tag,
    output reg                   det_confirm,
    output reg                   det_drop,
    output wire                  det_first,
    output reg                   exchange_valid,
    output reg  [ `RK_TAG_W-1:0] exchange_tag,
    output wire                  watch,
    output wire [ `RK_TAG_W-1:0] watch_tag,
    output wire [           6:0] watch_index,
    output reg                   measure_valid,
    output reg  [ `RK_TAG_W-1:0] measure_tag,
    output reg  [           6:0] measure_index,
    output reg                   measure_cross,
    output reg  [ `RK_TAG_W-1:0] measure_ref,
    output reg                   measure_word,
    output wire                  coarse_wait,
    output wire [ `RK_TAG_W-1:0] coarse_tag
);

  localparam TAG_W = `RK_TAG_W;
  localparam INDEX_W = 7;
  localparam [TAG_W-1:0] LOCK_EFFECT = 24;
  localparam [TAG_W-1:0] EXCHANGE_EFFECT = `RK_EP_EXCHANGE;
  localparam [TAG_W-1:0] MEASURE_GAP = 64;
  localparam [TAG_W-1:0] FIRST_WORD_EFFECT = `RK_EP_FREQ + 32;
  localparam [TAG_W-1:0] WORD_GUARD = LOCK_EFFECT + `RK_EP_FREQ;
  localparam [TAG_W-1:0] DECISION_GAP = 23;
  localparam [INDEX_W-1:0] LAST_INDEX = 7'd119;

  localparam [1:0] SEARCH = 2'd0;
  localparam [1:0] CONFIRM = 2'd1;
  localparam [1:0] LOCKED = 2'd2;

  reg [1:0] state_reg;
  reg [TAG_W-1:0] expect_tag_reg;
  reg [INDEX_W-1:0] expect_index_reg;
  reg [3:0] miss_reg;
  reg pend_valid_reg;
  reg [TAG_W-1:0] pend_tag_reg;
  reg pend_lock_reg;
  reg pend_conf_reg;
  reg [6:0] pend_sym_reg;
  reg [TAG_W-1:0] pend_ref_reg;
  reg next_valid_reg;
  reg [TAG_W-1:0] next_tag_reg;
  reg next_lock_reg;
  reg next_conf_reg;
  reg [6:0] next_sym_reg;
  reg [TAG_W-1:0] next_ref_reg;
  reg last_valid_reg;
  reg [TAG_W-1:0] last_tag_reg;
  reg last_lock_reg;
  reg last_conf_reg;
  reg [6:0] last_sym_reg;
  reg [TAG_W-1:0] last_ref_reg;
  reg recent_valid_reg;
  reg [TAG_W-1:0] recent_end_reg;
  reg older_valid_reg;
  reg [TAG_W-1:0] older_end_reg;
  reg word_wait_reg;
  reg [TAG_W-1:0] word_end_reg;
  reg coarse_wait_reg;
  reg [TAG_W-1:0] coarse_tag_reg;
  reg exchange_wait_reg;
  reg measure_recent_reg;
  reg [TAG_W-1:0] measure_end_reg;

  wire expected = result_valid & (result_tag == expect_tag_reg);
  wire match = expected & result_found & (result_index == expect_index_reg);
  wire [3:0] miss_next = miss_reg + 4'd1;
  wire lose = miss_next >= cfg_miss_limit;
  wire last_symbol = result_index == LAST_INDEX;
  wire [6:0] found_sym = last_symbol ? 7'd0 : result_index + 7'd1;
  wire [TAG_W-1:0] found_ref = result_tag - (last_symbol ? 8'd1 : 8'd2);
  wire apply_now = s_valid & (s_beat == 2'd0) & pend_valid_reg & (s_tag == pend_tag_reg);

  // Accept the confirming training one symbol either side of the expected position
  wire first_index = expect_index_reg == {INDEX_W{1'b0}};
  wire last_index = expect_index_reg == LAST_INDEX;
  wire near_same = (result_tag == expect_tag_reg) & ((result_index == expect_index_reg) |
      (result_index == expect_index_reg + 7'd1) | (result_index + 7'd1 == expect_index_reg));
  wire near_before = (result_tag + 8'd1 == expect_tag_reg) & first_index & last_symbol;
  wire near_after = (result_tag == expect_tag_reg + 8'd1) & last_index &
      (result_index == {INDEX_W{1'b0}});
  wire near = result_valid & result_found & (state_reg == CONFIRM) &
      (near_same | near_before | near_after);
  wire deadline = result_valid & (result_tag == expect_tag_reg + {7'd0, last_index});

  // Take a new lock only with at most one frame decision on the 23 blocks before it
  wire open = ~(recent_valid_reg & older_valid_reg);
  wire first_found = result_valid & result_found & ~near & open;
  wire word_free = ~word_wait_reg;

  // Keep the restart and hold flags of every block until its result
  wire [1:0] result_flags;

  rk_tag_flags #(
      .WIDTH     (2),
      .DEPTH_LOG2(6),
      .READS     (1)
  ) u_flags (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(s_valid & (s_beat == 2'd0)),
      .wr_tag  (s_tag),
      .wr_flags({s_restart, s_hold}),
      .rd_tag  (result_tag),
      .rd_flags(result_flags)
  );

  wire held = result_valid & (|result_flags);

  // Take a crossed result as a first detection only once the last exchange has reached its block
  wire exchange_free = ~exchange_wait_reg | (result_tag == exchange_tag);
  wire cross_first = result_valid & result_cross & ~held & (state_reg != LOCKED) & exchange_free &
      open;
  assign det_first = (first_found & ~held & (state_reg != LOCKED)) | cross_first;

  // Queue frame outputs for their block, at most three at a time
  wire confirm_push = ~held & near;
  wire withdraw_push = ~held & (state_reg == CONFIRM) & ~near & ~det_first & deadline;
  wire loss_push = result_valid & ~held & (state_reg == LOCKED) & ~match & expected & lose;
  wire drop_push = held & (state_reg != SEARCH);
  wire lock_push = det_first | confirm_push;
  wire pend_push = lock_push | withdraw_push | loss_push | drop_push;
  wire [1:0] queue_count = {1'b0, pend_valid_reg} + {1'b0, next_valid_reg} + {1'b0, last_valid_reg} -
      {1'b0, apply_now};
  wire [TAG_W-1:0] push_tag = result_tag + LOCK_EFFECT;
  wire lock_end = loss_push | (held & (state_reg == LOCKED));

  // Measure a first detection over its own training, at most one in 64 blocks
  wire measure_free = ~measure_recent_reg | (result_tag == measure_end_reg);
  wire measure_go = det_first & measure_free;

  // Step the lock state machine
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= SEARCH;
      expect_tag_reg <= {TAG_W{1'b0}};
      expect_index_reg <= {INDEX_W{1'b0}};
      miss_reg <= 4'd0;
      pend_valid_reg <= 1'b0;
      pend_tag_reg <= {TAG_W{1'b0}};
      pend_lock_reg <= 1'b0;
      pend_conf_reg <= 1'b0;
      pend_sym_reg <= 7'd0;
      pend_ref_reg <= {TAG_W{1'b0}};
      next_valid_reg <= 1'b0;
      next_tag_reg <= {TAG_W{1'b0}};
      next_lock_reg <= 1'b0;
      next_conf_reg <= 1'b0;
      next_sym_reg <= 7'd0;
      next_ref_reg <= {TAG_W{1'b0}};
      last_valid_reg <= 1'b0;
      last_tag_reg <= {TAG_W{1'b0}};
      last_lock_reg <= 1'b0;
      last_conf_reg <= 1'b0;
      last_sym_reg <= 7'd0;
      last_ref_reg <= {TAG_W{1'b0}};
      recent_valid_reg <= 1'b0;
      recent_end_reg <= {TAG_W{1'b0}};
      older_valid_reg <= 1'b0;
      older_end_reg <= {TAG_W{1'b0}};
      word_wait_reg <= 1'b0;
      word_end_reg <= {TAG_W{1'b0}};
      frame_lock <= 1'b0;
      frame_conf <= 1'b0;
      frame_sym <= 7'd0;
      frame_ref_tag <= {TAG_W{1'b0}};
      frame_event <= 1'b0;
      frame_miss_event <= 1'b0;
      frame_loss_event <= 1'b0;
      det_valid <= 1'b0;
      det_sym <= 7'd0;
      det_tag <= {TAG_W{1'b0}};
      det_confirm <= 1'b0;
      det_drop <= 1'b0;
      coarse_wait_reg <= 1'b0;
      coarse_tag_reg <= {TAG_W{1'b0}};
      exchange_valid <= 1'b0;
      exchange_tag <= {TAG_W{1'b0}};
      exchange_wait_reg <= 1'b0;
      measure_valid <= 1'b0;
      measure_tag <= {TAG_W{1'b0}};
      measure_index <= 7'd0;
      measure_cross <= 1'b0;
      measure_ref <= {TAG_W{1'b0}};
      measure_word <= 1'b0;
      measure_recent_reg <= 1'b0;
      measure_end_reg <= {TAG_W{1'b0}};
    end else begin
      frame_event <= 1'b0;
      exchange_valid <= 1'b0;
      frame_miss_event <= 1'b0;
      frame_loss_event <= 1'b0;
      det_valid <= 1'b0;
      det_confirm <= 1'b0;
      det_drop <= 1'b0;

      // Apply a decision at its block, a drop keeping the frame position
      if (apply_now) begin
        frame_lock <= pend_lock_reg;
        frame_conf <= pend_conf_reg;
        if (pend_lock_reg) begin
          frame_sym <= pend_sym_reg;
          frame_ref_tag <= pend_ref_reg;
        end
        pend_valid_reg <= next_valid_reg;
        pend_tag_reg   <= next_tag_reg;
        pend_lock_reg  <= next_lock_reg;
        pend_conf_reg  <= next_conf_reg;
        pend_sym_reg   <= next_sym_reg;
        pend_ref_reg   <= next_ref_reg;
        next_valid_reg <= last_valid_reg;
        next_tag_reg   <= last_tag_reg;
        next_lock_reg  <= last_lock_reg;
        next_conf_reg  <= last_conf_reg;
        next_sym_reg   <= last_sym_reg;
        next_ref_reg   <= last_ref_reg;
        last_valid_reg <= 1'b0;
      end

      if (pend_push && queue_count == 2'd0) begin
        pend_valid_reg <= 1'b1;
        pend_tag_reg   <= push_tag;
        pend_lock_reg  <= lock_push;
        pend_conf_reg  <= confirm_push;
        pend_sym_reg   <= found_sym;
        pend_ref_reg   <= found_ref;
      end else if (pend_push && queue_count == 2'd1) begin
        next_valid_reg <= 1'b1;
        next_tag_reg   <= push_tag;
        next_lock_reg  <= lock_push;
        next_conf_reg  <= confirm_push;
        next_sym_reg   <= found_sym;
        next_ref_reg   <= found_ref;
      end else if (pend_push) begin
        last_valid_reg <= 1'b1;
        last_tag_reg   <= push_tag;
        last_lock_reg  <= lock_push;
        last_conf_reg  <= confirm_push;
        last_sym_reg   <= found_sym;
        last_ref_reg   <= found_ref;
      end

      // Keep the last two decisions for 23 blocks
      if (pend_push) begin
        recent_valid_reg <= 1'b1;
        recent_end_reg <= result_tag + DECISION_GAP;
        older_valid_reg <= recent_valid_reg & (result_tag != recent_end_reg);
        older_end_reg <= recent_end_reg;
      end else if (result_valid) begin
        if (result_tag == recent_end_reg) begin
          recent_valid_reg <= 1'b0;
        end
        if (result_tag == older_end_reg) begin
          older_valid_reg <= 1'b0;
        end
      end

      // Hold back the word of a first detection while an earlier word waits for its block
      if (measure_go && word_free) begin
        word_wait_reg <= 1'b1;
        word_end_reg  <= result_tag + FIRST_WORD_EFFECT;
      end else if (lock_end) begin
        word_wait_reg <= 1'b1;
        word_end_reg  <= result_tag + WORD_GUARD;
      end else if (result_valid && (result_tag == word_end_reg)) begin
        word_wait_reg <= 1'b0;
      end

      if (coarse_start) begin
        coarse_wait_reg <= 1'b0;
      end

      // Request the peak over the training just detected
      measure_valid <= measure_go;
      if (measure_go) begin
        measure_tag <= result_tag;
        measure_index <= result_index;
        measure_cross <= ~result_found;
        measure_ref <= found_ref;
        measure_word <= word_free;
        measure_recent_reg <= 1'b1;
        measure_end_reg <= result_tag + MEASURE_GAP;
      end else if (result_valid && measure_free) begin
        measure_recent_reg <= 1'b0;
      end

      // Request the row exchange, and wait for the result of its block
      if (cross_first) begin
        exchange_valid <= 1'b1;
        exchange_tag <= result_tag + EXCHANGE_EFFECT;
        exchange_wait_reg <= 1'b1;
      end else if (result_valid && (result_tag == exchange_tag)) begin
        exchange_wait_reg <= 1'b0;
      end

      // End the search on a flagged result, the lock falling through the queue
      if (held) begin
        state_reg <= SEARCH;
        frame_loss_event <= state_reg != SEARCH;
        det_drop <= state_reg == CONFIRM;
      end else if (result_valid) begin
        case (state_reg)
          SEARCH: begin
            if (det_first) begin
              state_reg <= CONFIRM;
              expect_tag_reg <= result_tag + 8'd128;
              expect_index_reg <= result_index;
              det_valid <= 1'b1;
              det_sym <= found_sym;
              det_tag <= found_ref;
            end
          end
          CONFIRM: begin
            if (near) begin
              state_reg <= LOCKED;
              expect_tag_reg <= result_tag + 8'd128;
              expect_index_reg <= result_index;
              miss_reg <= 4'd0;
              frame_event <= 1'b1;
              det_valid <= 1'b1;
              det_confirm <= 1'b1;
              det_sym <= found_sym;
              det_tag <= found_ref;
              coarse_wait_reg <= match;
              coarse_tag_reg <= result_tag;
            end else if (det_first) begin
              // A newer first detection replaces the pending one
              expect_tag_reg <= result_tag + 8'd128;
              expect_index_reg <= result_index;
              det_valid <= 1'b1;
              det_sym <= found_sym;
              det_tag <= found_ref;
              det_drop <= 1'b1;
            end else if (deadline) begin
              state_reg <= SEARCH;
              det_drop <= 1'b1;
              frame_loss_event <= 1'b1;
            end
          end
          LOCKED: begin
            if (match) begin
              expect_tag_reg <= result_tag + 8'd128;
              miss_reg <= 4'd0;
              frame_event <= 1'b1;
              det_valid <= 1'b1;
              det_confirm <= 1'b1;
              det_sym <= found_sym;
              det_tag <= found_ref;
            end else if (expected) begin
              expect_tag_reg <= result_tag + 8'd128;
              miss_reg <= miss_next;
              frame_miss_event <= 1'b1;
              if (lose) begin
                state_reg <= SEARCH;
                frame_loss_event <= 1'b1;
              end
            end
          end
          default: begin
            state_reg <= SEARCH;
          end
        endcase
      end
    end
  end

  assign watch = state_reg == CONFIRM;
  assign watch_tag = expect_tag_reg;
  assign watch_index = expect_index_reg;
  assign coarse_wait = coarse_wait_reg;
  assign coarse_tag = coarse_tag_reg;

endmodule
