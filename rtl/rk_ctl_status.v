// Status, interrupt and event counters

`include "rk_defs.vh"
`include "rk_regs.vh"

module rk_ctl_status #(
    parameter BLOCK_BEATS = 1
) (
    input wire clk,
    input wire rst_n,
    input wire dp_rst_n,

    // Register side
    input  wire         count_clear,
    input  wire [  8:0] status_clear,
    input  wire [  8:0] irq_en,
    output wire [  8:0] status,
    output wire [767:0] counts,

    // Events
    input wire        ev_stuff,
    input wire        ev_tr_slip,
    input wire        ev_block,
    input wire        ev_ovf,
    input wire        ev_tr_repeat,
    input wire        ev_clip_valid,
    input wire [31:0] ev_clip_count,
    input wire        ev_clip_status,
    input wire        ev_los_status,
    input wire        ev_los,
    input wire        ev_frame,
    input wire        ev_frame_miss,
    input wire        ev_frame_loss,
    input wire        ev_frame_lock,
    input wire        ev_eq_lock,
    input wire        power_lock_qam16,
    input wire        power_lock,
    input wire [ 1:0] ev_cycle_slip,
    input wire [ 1:0] ev_singular,
    input wire        ev_update,
    input wire        ev_cpr_lock,
    input wire [ 1:0] ev_pilot_x,
    input wire [ 1:0] ev_pilot_y,
    input wire        ev_swap_blind,
    input wire        ev_swap_train,
    input wire        ev_llr_block,
    input wire        cd_swap_done,
    input wire        mimo_swap_done,

    // Mode of the blocks leaving rk_mimo
    input wire                  cfg_qam16,
    input wire                  commit_pend,
    input wire [ `RK_TAG_W-1:0] commit_tag,
    input wire                  eq_valid,
    input wire [`RK_BEAT_W-1:0] eq_beat,
    input wire [ `RK_TAG_W-1:0] eq_tag,

    // Status port
    output reg st_frame_lock,
    output reg st_eq_lock,
    output reg st_slip,
    output reg st_clip,
    output reg st_los,
    output reg irq
);

  localparam STATUS_W = 9;
  localparam SLIP_PEND_W = 3;

  reg  [   STATUS_W-1:0] status_reg;
  reg                    frame_lock_prev_reg;
  reg                    eq_lock_prev_reg;
  reg                    clip_prev_reg;
  reg                    cpr_lock_prev_reg;
  reg  [SLIP_PEND_W-1:0] slip_pend_reg;
  wire [   STATUS_W-1:0] status_set;
  wire [            1:0] slip_count;
  wire [            1:0] singular_count;
  wire [  SLIP_PEND_W:0] slip_pend_sum;
  wire [           31:0] clip_lane;

  // Follow the mode of the block on eq_*, as rk_mimo takes it at the commit tag
  localparam [`RK_BEAT_W-1:0] LAST_BEAT = (BLOCK_BEATS == 4) ? 2'd3 : 2'd0;
  localparam MIMO_JUDGE_DELAY = 8;

  reg  eq_qam16_reg;
  wire eq_first = eq_valid & (eq_beat == {`RK_BEAT_W{1'b0}});
  wire eq_commit = eq_first & commit_pend & (eq_tag == commit_tag);
  wire eq_block_qam16 = eq_commit ? cfg_qam16 : eq_qam16_reg;

  always @(posedge clk) begin
    if (!dp_rst_n) begin
      eq_qam16_reg <= cfg_qam16;
    end else if (eq_first) begin
      eq_qam16_reg <= eq_block_qam16;
    end
  end

  // rk_mimo shows the lock judged on a block 9 cycles after the block's last beat leaves on eq_*, so the
  // mode goes through a matching delay. rk_mimo's lock is kept as it stood after the last DP-QPSK block.
  wire mimo_done;
  wire mimo_done_qam16;
  reg  mimo_judged_qam16_reg;
  reg  mimo_lock_held_reg;

  rk_delay_ctl #(
      .WIDTH(2),
      .DEPTH(MIMO_JUDGE_DELAY)
  ) u_mimo_judge (
      .clk     (clk),
      .rst_n   (dp_rst_n),
      .in_data ({eq_valid & (eq_beat == LAST_BEAT), eq_block_qam16}),
      .out_data({mimo_done, mimo_done_qam16})
  );

  wire mimo_lock = mimo_judged_qam16_reg ? mimo_lock_held_reg : ev_eq_lock;

  always @(posedge clk) begin
    if (!dp_rst_n) begin
      mimo_judged_qam16_reg <= 1'b0;
      mimo_lock_held_reg    <= 1'b0;
    end else begin
      if (mimo_done) begin
        mimo_judged_qam16_reg <= mimo_done_qam16;
      end
      mimo_lock_held_reg <= mimo_lock;
    end
  end

  // Take the power lock in DP-16QAM and rk_mimo's lock in DP-QPSK
  wire eq_lock = power_lock_qam16 ? power_lock : mimo_lock;

  // Set sticky status
  assign slip_count = {1'b0, ev_cycle_slip[0]} + {1'b0, ev_cycle_slip[1]};
  assign singular_count = {1'b0, ev_singular[0]} + {1'b0, ev_singular[1]};
  assign status_set[`RK_STATUS_FRAME_LOCK_LSB] = ev_frame_lock & ~frame_lock_prev_reg;
  assign status_set[`RK_STATUS_EQ_LOCK_LSB] = eq_lock & ~eq_lock_prev_reg;
  assign status_set[`RK_STATUS_CYCLE_SLIP_LSB] = |ev_cycle_slip;
  assign status_set[`RK_STATUS_CLIP_LSB] = ev_clip_status & ~clip_prev_reg;
  assign status_set[`RK_STATUS_LOS_LSB] = ev_los;
  assign status_set[`RK_STATUS_ELASTIC_OVF_LSB] = ev_ovf;
  assign status_set[`RK_STATUS_SINGULAR_LSB] = |ev_singular;
  assign status_set[`RK_STATUS_FRAME_LOSS_LSB] = ev_frame_loss;
  assign status_set[`RK_STATUS_CPR_LOCK_LSB] = ev_cpr_lock & ~cpr_lock_prev_reg;

  // A pulse leaves for every counted slip, two slips take two cycles
  assign slip_pend_sum = {1'b0, slip_pend_reg} + {{(SLIP_PEND_W - 1) {1'b0}}, slip_count} -
      {{SLIP_PEND_W{1'b0}}, (slip_pend_reg != {SLIP_PEND_W{1'b0}})};

  always @(posedge clk) begin
    if (!rst_n) begin
      status_reg          <= {STATUS_W{1'b0}};
      frame_lock_prev_reg <= 1'b0;
      eq_lock_prev_reg    <= 1'b0;
      clip_prev_reg       <= 1'b0;
      cpr_lock_prev_reg   <= 1'b0;
      slip_pend_reg       <= {SLIP_PEND_W{1'b0}};
      irq                 <= 1'b0;
      st_frame_lock       <= 1'b0;
      st_eq_lock          <= 1'b0;
      st_slip             <= 1'b0;
      st_clip             <= 1'b0;
      st_los              <= 1'b0;
    end else begin
      status_reg <= (status_reg & ~status_clear) | status_set;
      frame_lock_prev_reg <= ev_frame_lock;
      eq_lock_prev_reg <= eq_lock;
      clip_prev_reg <= ev_clip_status;
      cpr_lock_prev_reg <= ev_cpr_lock;
      slip_pend_reg       <= slip_pend_sum[SLIP_PEND_W] ? {SLIP_PEND_W{1'b1}} :
          slip_pend_sum[SLIP_PEND_W-1:0];
      irq <= |(status_reg & irq_en);
      st_frame_lock <= ev_frame_lock;
      st_eq_lock <= eq_lock;
      st_slip <= slip_pend_reg != {SLIP_PEND_W{1'b0}};
      st_clip <= ev_clip_status;
      st_los <= ev_los_status;
    end
  end

  assign status = status_reg;

  // Count events
  assign clip_lane = ev_clip_valid ? ev_clip_count : 32'd0;

  rk_ctl_counter u_count_stuff (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (count_clear),
      .increment(ev_stuff),
      .count    (counts[0*32+:32])
  );

  rk_ctl_counter u_count_tr_slip (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (count_clear),
      .increment(ev_tr_slip),
      .count    (counts[1*32+:32])
  );

  rk_ctl_counter u_count_block (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (count_clear),
      .increment(ev_block),
      .count    (counts[2*32+:32])
  );

  rk_ctl_counter u_count_ovf (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (count_clear),
      .increment(ev_ovf),
      .count    (counts[3*32+:32])
  );

  rk_ctl_counter #(
      .INC_W(2)
  ) u_count_cycle_slip (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (count_clear),
      .increment(slip_count),
      .count    (counts[4*32+:32])
  );

  rk_ctl_counter #(
      .INC_W(8)
  ) u_count_clip_xi (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (count_clear),
      .increment(clip_lane[7:0]),
      .count    (counts[5*32+:32])
  );

  rk_ctl_counter #(
      .INC_W(8)
  ) u_count_clip_xq (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (count_clear),
      .increment(clip_lane[15:8]),
      .count    (counts[6*32+:32])
  );

  rk_ctl_counter #(
      .INC_W(8)
  ) u_count_clip_yi (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (count_clear),
      .increment(clip_lane[23:16]),
      .count    (counts[7*32+:32])
  );

  rk_ctl_counter #(
      .INC_W(8)
  ) u_count_clip_yq (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (count_clear),
      .increment(clip_lane[31:24]),
      .count    (counts[8*32+:32])
  );

  rk_ctl_counter u_count_los (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (count_clear),
      .increment(ev_los),
      .count    (counts[9*32+:32])
  );

  rk_ctl_counter #(
      .INC_W(2)
  ) u_count_singular (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (count_clear),
      .increment(singular_count),
      .count    (counts[10*32+:32])
  );

  rk_ctl_counter u_count_cd_swap (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (count_clear),
      .increment(cd_swap_done),
      .count    (counts[11*32+:32])
  );

  rk_ctl_counter u_count_mimo_swap (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (count_clear),
      .increment(mimo_swap_done),
      .count    (counts[12*32+:32])
  );

  rk_ctl_counter u_count_frame (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (count_clear),
      .increment(ev_frame),
      .count    (counts[13*32+:32])
  );

  rk_ctl_counter u_count_frame_miss (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (count_clear),
      .increment(ev_frame_miss),
      .count    (counts[14*32+:32])
  );

  rk_ctl_counter u_count_update (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (count_clear),
      .increment(ev_update),
      .count    (counts[15*32+:32])
  );

  rk_ctl_counter u_count_frame_loss (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (count_clear),
      .increment(ev_frame_loss),
      .count    (counts[16*32+:32])
  );

  rk_ctl_counter u_count_eq_loss (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (count_clear),
      .increment(eq_lock_prev_reg & ~eq_lock),
      .count    (counts[17*32+:32])
  );

  rk_ctl_counter #(
      .INC_W(2)
  ) u_count_pilot_x (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (count_clear),
      .increment(ev_pilot_x),
      .count    (counts[18*32+:32])
  );

  rk_ctl_counter #(
      .INC_W(2)
  ) u_count_pilot_y (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (count_clear),
      .increment(ev_pilot_y),
      .count    (counts[19*32+:32])
  );

  rk_ctl_counter u_count_swap_blind (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (count_clear),
      .increment(ev_swap_blind),
      .count    (counts[20*32+:32])
  );

  rk_ctl_counter u_count_swap_train (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (count_clear),
      .increment(ev_swap_train),
      .count    (counts[21*32+:32])
  );

  rk_ctl_counter u_count_llr_block (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (count_clear),
      .increment(ev_llr_block),
      .count    (counts[22*32+:32])
  );

  rk_ctl_counter u_count_tr_repeat (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (count_clear),
      .increment(ev_tr_repeat),
      .count    (counts[23*32+:32])
  );

endmodule
