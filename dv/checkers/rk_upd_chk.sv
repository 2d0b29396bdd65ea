// Adaptation engine checks

module rk_upd_chk #(
    parameter BLOCK_BEATS = 4
) (
    input logic       clk,
    input logic       rst_n,
    input logic       freeze,
    input logic       cd_valid,
    input logic [1:0] cd_beat,
    input logic [7:0] cd_tag,
    input logic       swap_req,
    input logic       swap_train,
    input logic       blind_request,
    input logic       hest_armed,
    input logic       swap_pend,
    input logic       busy,
    input logic       hest_active,
    input logic       update_event,
    input logic       w_wr_valid,
    input logic [1:0] w_wr_entry,
    input logic [1:0] w_wr_beat,
    input logic       snap_start,
    input logic       write_late,
    input logic [1:0] write_state,
    input logic       request_block,
    input logic       cmd_valid,
    input logic       cmd_forward,
    input logic [3:0] cmd_count,
    input logic [4:0] cmd_job,
    input logic       proj_done,
    input logic [4:0] done_job,
    input logic [4:0] write_head,
    input logic       feed_valid,
    input logic       feed_forward,
    input logic [1:0] feed_entry,
    input logic [1:0] feed_beat,
    input logic [4:0] feed_job,
    input logic       taps_valid,
    input logic [1:0] fft_beat,
    input logic [7:0] fft_tag,
    input logic [4:0] queue_push,
    input logic [4:0] queue_pop,
    input logic [4:0] queue_full,
    input logic [31:0] carrier_jobs,
    input logic       tracker_load,
    input logic [1:0] tracker_beat,
    input logic       carrier_back,
    input logic       tracker_frame,
    input logic [1:0] tracker_frame_beat,
    input logic       carrier_frame,
    input logic [1:0] carrier_frame_beat,
    input logic       c_valid,
    input logic [1:0] c_beat,
    input logic [7:0] c_tag,
    input logic       carrier_waiting,
    input logic [4:0] carrier_head,
    input logic       blk_valid,
    input logic [7:0] blk_tag,
    input logic       lock_valid,
    input logic [7:0] lock_tag,
    input logic [63:0] conf_record,
    input logic [63:0] eq_record,
    input logic       conf_read,
    input logic       eq_read
);

  localparam int CD_SLOTS = (BLOCK_BEATS == 1) ? 16 : 8;
  localparam int GRAD_SLOTS = 8;
  localparam logic [1:0] WRITE_RUN = 2'd1;
  localparam logic [1:0] LAST_BEAT = 2'(BLOCK_BEATS - 1);
  localparam int MATRIX_HOLD = 5;
  localparam int FEED_HOLD = 2 * BLOCK_BEATS - 1;

  logic [4:0] cd_owner  [  CD_SLOTS];
  logic [4:0] grad_owner[GRAD_SLOTS];
  logic [4:0] tap_owner [        64];
  logic       pend_seen;
  logic       matrix_open;
  logic       tracker_frame_open;
  logic       carrier_frame_open;
  int         since_matrix;
  int         since_tracker_frame;
  int         since_carrier_frame;
  logic       matrix_tracker;
  logic       frame_tracker;
  logic       frame_carrier;
  logic       conf_written[64];
  logic [7:0] conf_tag    [64];
  logic       eq_written  [64];
  logic [7:0] eq_tag      [64];
  logic [7:0] next_cd_tag;
  int         blocks_seen;
  logic       block_start;
  logic [7:0] record_tag;
  logic [5:0] record_slot;

  // A carrier job takes the gradient slot of tag s + 48
  function automatic logic [2:0] grad_slot(input logic [4:0] job);
    return job[2:0] + (carrier_jobs[job] ? 3'd6 : 3'd0);
  endfunction

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Keep the owner of every ring slot
  always_ff @(posedge clk) begin
    if (snap_start) cd_owner[cd_tag[7:3]%CD_SLOTS] <= cd_tag[7:3];
    if (proj_done) grad_owner[grad_slot(done_job)] <= done_job;
    if (taps_valid && fft_beat == 2'(BLOCK_BEATS - 1))
      tap_owner[{fft_tag[3:0], fft_tag[6:5]}] <= fft_tag[4:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || write_state != WRITE_RUN) pend_seen <= 1'b0;
    else if (swap_pend) pend_seen <= 1'b1;
  end

  // The shadow bank is never written under a pending swap
  no_write_while_pending :
  assert property (w_wr_valid |-> !swap_pend)
  else $error("rk_upd: shadow write while swap_pend is high");

  // Swap requests come with the request block and never while frozen
  request_not_frozen :
  assert property (swap_req |-> !freeze)
  else $error("rk_upd: swap request while frozen");

  request_on_beat_zero :
  assert property (swap_req |-> cd_valid && cd_beat == 2'd0)
  else $error("rk_upd: swap request away from beat 0");

  request_after_writes :
  assert property (swap_req && !swap_train |-> write_state != 2'd0)
  else $error("rk_upd: swap request without a written update");

  train_after_writes :
  assert property (swap_train |-> swap_req && hest_armed)
  else $error("rk_upd: training swap request without written weights");

  one_request :
  assert property (!(blind_request && swap_train))
  else $error("rk_upd: blind and training swap requests in one cycle");

  // Writes and busy agree
  write_when_busy :
  assert property (w_wr_valid |-> busy)
  else $error("rk_upd: shadow write while not busy");

  update_after_write :
  assert property (update_event |-> $past(w_wr_valid))
  else $error("rk_upd: update event without a write");

  // No gradient reaches its window late
  gradient_in_time :
  assert property (!write_late)
  else $error("rk_upd: gradient of job %0d missed its write window", write_head);

  // A request block that cuts the writes short needs a pending swap to blame
  writes_finish :
  assert property (request_block && write_state == WRITE_RUN |-> pend_seen)
  else $error("rk_upd: writes not done by the request block");

  // The queues never overflow
  queues_hold :
  assert property ((queue_push & queue_full & ~queue_pop) == 5'd0)
  else $error("rk_upd: job queue overflow %b", queue_push & queue_full);

  // Every ring slot still belongs to the job that reads it
  cd_slot_owned :
  assert property (cmd_valid && !cmd_forward && cmd_count == 4'd0 |->
      cd_owner[cmd_job%CD_SLOTS] == cmd_job)
  else $error("rk_upd: snapshot slot of job %0d overwritten", cmd_job);

  taps_complete :
  assert property (feed_valid && feed_forward && feed_beat == 2'd0 |->
      tap_owner[{feed_job[3:0], feed_entry}] == feed_job)
  else $error("rk_upd: forward set of job %0d entry %0d before its taps", feed_job, feed_entry);

  // The H path writes with the blind queue empty, so only a blind write owns a slot
  grad_slot_owned :
  assert property (write_state == WRITE_RUN |-> grad_owner[grad_slot(write_head)] == write_head)
  else $error("rk_upd: gradient slot of job %0d overwritten", write_head);

  // The blind and training writes never share the weight port
  writes_apart :
  assert property (!(hest_active && write_state != 2'd0))
  else $error("rk_upd: training write during a blind write");

  // Follow the shared stages of the two routes
  // A tracker block holds the matrix register of rk_upd_err from the load of its first beat until
  // the product stage of its last beat, five cycles after that beat is loaded. A frame holds the
  // frame store of rk_upd_espec from its first beat until the feed of its last point, 2B - 1 cycles
  // after its last beat.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      matrix_open         <= 1'b0;
      tracker_frame_open  <= 1'b0;
      carrier_frame_open  <= 1'b0;
      since_matrix        <= 100;
      since_tracker_frame <= 100;
      since_carrier_frame <= 100;
    end else begin
      if (tracker_load) matrix_open <= tracker_beat != LAST_BEAT;
      if (tracker_frame) tracker_frame_open <= tracker_frame_beat != LAST_BEAT;
      if (carrier_frame) carrier_frame_open <= carrier_frame_beat != LAST_BEAT;
      since_matrix <= (tracker_load && tracker_beat == LAST_BEAT) ? 0 :
          ((since_matrix < 100) ? since_matrix + 1 : since_matrix);
      since_tracker_frame <= (tracker_frame && tracker_frame_beat == LAST_BEAT) ? 0 :
          ((since_tracker_frame < 100) ? since_tracker_frame + 1 : since_tracker_frame);
      since_carrier_frame <= (carrier_frame && carrier_frame_beat == LAST_BEAT) ? 0 :
          ((since_carrier_frame < 100) ? since_carrier_frame + 1 : since_carrier_frame);
    end
  end

  assign matrix_tracker = tracker_load || matrix_open || since_matrix < MATRIX_HOLD;
  assign frame_tracker = tracker_frame || tracker_frame_open || since_tracker_frame < FEED_HOLD;
  assign frame_carrier = carrier_frame || carrier_frame_open || since_carrier_frame < FEED_HOLD;

  // No carrier beat loads the matrix register under a tracker block
  routes_apart :
  assert property (!(carrier_back && matrix_tracker))
  else $error("rk_upd: carrier error loads the tracker matrix of a tracker block in flight");

  // No beat enters the frame store while the other route holds it
  frames_apart :
  assert property (!(tracker_frame && frame_carrier) && !(carrier_frame && frame_tracker))
  else $error("rk_upd: tracker and carrier error frames meet in the frame store");

  // The block of a waiting carrier job is never passed on c_*
  carrier_block_taken :
  assert property (c_valid && c_beat == 2'd0 && carrier_waiting |->
      $signed(8'(c_tag - {carrier_head, 3'd0})) <= 0)
  else $error("rk_upd: block %0d of a carrier job passed on c_*", {carrier_head, 3'd0});

  // Keep the tag of every record slot of the H path
  assign block_start = cd_valid && cd_beat == 2'd0;
  assign record_tag  = cd_tag - 8'd48;
  assign record_slot = record_tag[5:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < 64; slot++) begin
        conf_written[slot] <= 1'b0;
        eq_written[slot]   <= 1'b0;
      end
      next_cd_tag <= 8'd0;
      blocks_seen <= 0;
    end else begin
      if (blk_valid) begin
        conf_written[blk_tag[5:0]] <= 1'b1;
        conf_tag[blk_tag[5:0]]     <= blk_tag;
      end
      if (lock_valid) begin
        eq_written[lock_tag[5:0]] <= 1'b1;
        eq_tag[lock_tag[5:0]]     <= lock_tag;
      end
      if (block_start) begin
        next_cd_tag <= cd_tag + 8'd1;
        if (blocks_seen < 48) blocks_seen <= blocks_seen + 1;
      end
    end
  end

  // The record is read a cycle early on the next tag, so tags must count up from 0
  cd_tags_in_order :
  assert property (block_start |-> cd_tag == next_cd_tag)
  else $error("rk_upd: block %0d on cd_* where the record read expects %0d", cd_tag, next_cd_tag);

  // The early read equals a read of the record in the cycle of the block
  record_read_early :
  assert property (block_start |-> conf_read == conf_record[record_slot] &&
      eq_read == eq_record[record_slot])
  else $error("rk_upd: record read of block %0d differs from its slot", record_tag);

  // Both bits of block t - 48 are in by block t, once that block has passed cd_*
  record_in_time :
  assert property (block_start && blocks_seen >= 48 |->
      conf_written[record_slot] && conf_tag[record_slot] == record_tag &&
      eq_written[record_slot] && eq_tag[record_slot] == record_tag)
  else $error("rk_upd: record of block %0d not in at block %0d (confirmed lock of %0d, equalizer lock of %0d)",
              record_tag, cd_tag, conf_tag[record_slot], eq_tag[record_slot]);

  // No record write meets the slot read at the block
  record_writes_apart :
  assert property (block_start |-> !(blk_valid && blk_tag[5:0] == record_slot) &&
      !(lock_valid && lock_tag[5:0] == record_slot))
  else $error("rk_upd: record slot of block %0d written at block %0d", record_tag, cd_tag);

  // Writes walk the entries and beats
  write_beat_range :
  assert property (w_wr_valid |-> w_wr_beat <= 2'(BLOCK_BEATS - 1))
  else $error("rk_upd: write beat %0d out of range", w_wr_beat);

  outputs_known :
  assert property (!$isunknown(
      {swap_req, busy, update_event, w_wr_valid}
  ) && (!w_wr_valid || !$isunknown(
      {w_wr_entry, w_wr_beat}
  )))
  else $error("rk_upd: unknown control output");

endmodule

bind rk_upd rk_upd_chk #(
    .BLOCK_BEATS(BLOCK_BEATS)
) u_rk_upd_chk (
    .clk(clk),
    .rst_n(rst_n),
    .freeze(freeze),
    .cd_valid(cd_valid),
    .cd_beat(cd_beat),
    .cd_tag(cd_tag),
    .swap_req(swap_req),
    .swap_train(swap_train),
    .blind_request(u_write.swap_req),
    .hest_armed(u_hest.state_reg == 4'd8),
    .swap_pend(swap_pend),
    .busy(busy),
    .hest_active(hest_w_active),
    .update_event(update_event),
    .w_wr_valid(w_wr_valid),
    .w_wr_entry(w_wr_entry),
    .w_wr_beat(w_wr_beat),
    .snap_start(u_intake.snap_start),
    .write_late(u_write.write_late),
    .write_state(u_write.write_state_reg),
    .request_block(u_write.request_block),
    .cmd_valid(u_transform.cmd_valid_reg),
    .cmd_forward(u_transform.cmd_forward_reg),
    .cmd_count(u_transform.cmd_count_reg),
    .cmd_job(u_transform.cmd_job_reg),
    .proj_done(u_transform.proj_done_reg),
    .done_job(u_transform.done_job_reg),
    .write_head(write_head),
    .feed_valid(u_transform.feed_valid),
    .feed_forward(u_transform.feed_forward),
    .feed_entry(u_transform.feed_entry),
    .feed_beat(u_transform.feed_beat),
    .feed_job(u_transform.feed_job),
    .taps_valid(u_transform.taps_valid),
    .fft_beat(u_transform.fft_beat),
    .fft_tag(u_transform.fft_tag),
    .queue_push({
      u_intake.u_carrier_queue.push,
      u_write.u_write_queue.push,
      u_transform.u_forward_queue.push,
      u_transform.u_inverse_queue.push,
      u_intake.u_wait_queue.push
    }),
    .queue_pop({
      u_intake.u_carrier_queue.pop,
      u_write.u_write_queue.pop,
      u_transform.u_forward_queue.pop,
      u_transform.u_inverse_queue.pop,
      u_intake.u_wait_queue.pop
    }),
    .queue_full({
      u_intake.u_carrier_queue.full,
      u_write.u_write_queue.full,
      u_transform.u_forward_queue.full,
      u_transform.u_inverse_queue.full,
      u_intake.u_wait_queue.full
    }),
    .carrier_jobs(carrier_jobs),
    .tracker_load(u_intake.err_load),
    .tracker_beat(u_intake.y_beat),
    .carrier_back(u_intake.back_valid),
    .tracker_frame(u_intake.tracker_valid),
    .tracker_frame_beat(u_intake.tracker_beat),
    .carrier_frame(u_intake.carrier_valid),
    .carrier_frame_beat(u_intake.carrier_beat),
    .c_valid(c_valid),
    .c_beat(c_beat),
    .c_tag(c_tag),
    .carrier_waiting(u_intake.carrier_not_empty),
    .carrier_head(u_intake.carrier_head),
    .blk_valid(y_valid && y_beat == 2'd0),
    .blk_tag(y_tag),
    .lock_valid(mimo_lock_valid),
    .lock_tag(mimo_lock_tag),
    .conf_record(u_hest.conf_record_reg),
    .eq_record(u_hest.eq_record_reg),
    .conf_read(u_hest.conf_read_reg),
    .eq_read(u_hest.eq_read_reg)
);

// H ring reads by tag
module rk_upd_ring_chk #(
    parameter ADDR_W = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              cd_valid,
    input logic [       7:0] cd_tag,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              run_reg,
    input logic [ADDR_W-1:0] rd_addr,
    input logic [       7:0] want_tag,
    input logic              read_valid_reg,
    input logic              read_hit_reg
);

  localparam int WORDS = 1 << ADDR_W;

  logic       written [WORDS];
  logic [7:0] tag     [WORDS];
  logic       right;

  // Keep the tag of every word and judge each read before its write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int word = 0; word < WORDS; word++) written[word] <= 1'b0;
    end else if (cd_valid) begin
      written[wr_addr] <= 1'b1;
      tag[wr_addr]     <= cd_tag;
    end
    right <= run_reg && written[rd_addr] && tag[rd_addr] == want_tag;
  end

  // A hit returns the block of its tag
  a_hit_of_tag :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && read_valid_reg && read_hit_reg |-> right)
  else $error("rk_upd_ring: hit on a word not written for tag %0d", $past(want_tag));

endmodule

bind rk_upd_ring rk_upd_ring_chk #(
    .ADDR_W(ADDR_W)
) u_rk_upd_ring_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cd_valid      (cd_valid),
    .cd_tag        (cd_tag),
    .wr_addr       (wr_addr),
    .run_reg       (run_reg),
    .rd_addr       (rd_addr),
    .want_tag      (want_tag),
    .read_valid_reg(read_valid_reg),
    .read_hit_reg  (read_hit_reg)
);
