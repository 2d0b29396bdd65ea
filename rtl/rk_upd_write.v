// Shadow weight writer

`include "rk_defs.vh"

module rk_upd_write #(
    parameter BLOCK_BEATS = 4
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          cd_valid,
    input  wire [                   1:0] cd_beat,
    input  wire [                   7:0] cd_tag,
    input  wire [                   7:0] last_tag,
    input  wire                          freeze,
    input  wire                          swap_pend,
    input  wire                          done_valid,
    input  wire [                  31:0] carrier_jobs,
    input  wire [                  31:0] cancel_jobs,
    output wire [                   2:0] write_slot,
    input  wire [                   4:0] done_job,
    output wire [                   4:0] write_head,
    input  wire [                   3:0] mu_shift,
    output wire [                   3:0] step_mu_shift,
    output wire [                   1:0] rd_entry,
    output wire [                   1:0] rd_beat,
    input  wire [256/BLOCK_BEATS*14-1:0] step_re,
    input  wire [256/BLOCK_BEATS*14-1:0] step_im,
    input  wire [   256/BLOCK_BEATS-1:0] step_round_re,
    input  wire [   256/BLOCK_BEATS-1:0] step_round_im,
    input  wire [256/BLOCK_BEATS*14-1:0] w_rd_re,
    input  wire [256/BLOCK_BEATS*14-1:0] w_rd_im,
    output wire                          wr_valid,
    output wire [                   1:0] wr_entry,
    output wire [                   1:0] wr_beat,
    output wire [256/BLOCK_BEATS*14-1:0] wr_re,
    output wire [256/BLOCK_BEATS*14-1:0] wr_im,
    output wire                          swap_req,
    output wire                          busy,
    output reg                           update_event
);

  localparam WORD_W = 14;
  localparam TAG_W = `RK_TAG_W;
  localparam JOB_W = TAG_W - 3;
  localparam BF = 256 / BLOCK_BEATS;
  localparam SET_LAST = 4 * BLOCK_BEATS - 1;
  localparam [TAG_W-1:0] WRITE_AGE = `RK_EP_UPD - 8;
  localparam [TAG_W-1:0] REQUEST_AGE = `RK_EP_UPD - 1;
  localparam [TAG_W-1:0] ROUTE_GAP = 8'd48;
  localparam [3:0] SET_LAST_CODE = SET_LAST[3:0];
  localparam [1:0] WRITE_IDLE = 2'd0;
  localparam [1:0] WRITE_RUN = 2'd1;
  localparam [1:0] WRITE_WAIT = 2'd2;

  genvar index;

  wire             write_not_empty;
  wire [TAG_W-1:0] write_tag;
  wire [TAG_W-1:0] write_age;
  reg  [      1:0] write_state_reg;
  reg  [      3:0] mu_reg;
  reg  [      4:0] issue_count_reg;
  reg  [      4:0] done_count_reg;
  reg              rd_valid_reg;
  reg  [      3:0] rd_index_reg;
  reg              wr_valid_reg;
  reg  [      3:0] wr_index_reg;
  wire             window_block;
  wire             write_open;
  wire             write_late;
  wire             write_drop;
  wire             issue;
  wire             suppress;
  wire             write_now;
  wire             last_write;
  wire             all_written;
  wire             request_block;
  wire             write_pop;

  rk_upd_queue #(
      .WIDTH     (JOB_W),
      .DEPTH_LOG2(3)
  ) u_write_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (done_valid),
      .push_data(done_job),
      .pop      (write_pop),
      .head     (write_head),
      .not_empty(write_not_empty),
      .full     ()
  );

  // Open the write when beat 0 of block s + 112 enters rk_mimo. A carrier job takes the window and
  // request blocks of tag s + 48.
  assign write_tag = {write_head, 3'd0} + (carrier_jobs[write_head] ? ROUTE_GAP : {TAG_W{1'b0}});
  assign write_slot = write_tag[5:3];
  assign write_age = last_tag - write_tag;
  assign window_block = cd_valid && (cd_beat == 2'd0) && (cd_tag == write_tag + WRITE_AGE);
  assign write_open = (write_state_reg == WRITE_IDLE) && write_not_empty && window_block;
  assign write_late = (write_state_reg == WRITE_IDLE) && write_not_empty && (write_age >= WRITE_AGE);
  assign write_drop = (write_open && (freeze || (carrier_jobs[write_head] && cancel_jobs[write_head]))) || write_late;
  assign request_block = cd_valid && (cd_beat == 2'd0) && (cd_tag == write_tag + REQUEST_AGE);

  // Read the active weight, write the shadow one cycle later
  assign issue = (write_state_reg == WRITE_RUN) && !swap_pend && !suppress &&
      (issue_count_reg <= {1'b0, SET_LAST_CODE});
  assign suppress = wr_valid_reg && swap_pend;
  assign write_now = wr_valid_reg && !swap_pend;
  assign last_write = write_now && (done_count_reg == {1'b0, SET_LAST_CODE});
  assign all_written = (write_state_reg == WRITE_WAIT) || last_write;
  assign write_pop = write_drop || (request_block && (write_state_reg != WRITE_IDLE));

  always @(posedge clk) begin
    if (!rst_n) begin
      write_state_reg <= WRITE_IDLE;
      mu_reg          <= 4'd0;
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
      if (issue) begin
        rd_index_reg    <= issue_count_reg[3:0];
        issue_count_reg <= issue_count_reg + 5'd1;
      end else if (suppress) begin
        issue_count_reg <= {1'b0, wr_index_reg};
      end
      if (write_now) begin
        done_count_reg <= done_count_reg + 5'd1;
      end

      case (write_state_reg)
        WRITE_IDLE: begin
          if (write_open && !write_drop) begin
            write_state_reg <= WRITE_RUN;
            mu_reg          <= mu_shift;
            issue_count_reg <= 5'd0;
            done_count_reg  <= 5'd0;
          end
        end
        WRITE_RUN: begin
          if (request_block) begin
            write_state_reg <= WRITE_IDLE;
            rd_valid_reg    <= 1'b0;
            wr_valid_reg    <= 1'b0;
          end else if (last_write) begin
            write_state_reg <= WRITE_WAIT;
          end
        end
        default: begin
          if (request_block) begin
            write_state_reg <= WRITE_IDLE;
          end
        end
      endcase
    end
  end

  // A write cut short by the request block is dropped without a swap
  assign swap_req = request_block && all_written && !freeze;
  assign busy = write_state_reg == WRITE_RUN;
  assign step_mu_shift = mu_reg;
  assign rd_entry = (BLOCK_BEATS == 1) ? rd_index_reg[1:0] : rd_index_reg[3:2];
  assign rd_beat = (BLOCK_BEATS == 1) ? 2'd0 : rd_index_reg[1:0];
  assign wr_valid = write_now && (write_state_reg == WRITE_RUN);
  assign wr_entry = (BLOCK_BEATS == 1) ? wr_index_reg[1:0] : wr_index_reg[3:2];
  assign wr_beat = (BLOCK_BEATS == 1) ? 2'd0 : wr_index_reg[1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      update_event <= 1'b0;
    end else begin
      update_event <= last_write && (write_state_reg == WRITE_RUN);
    end
  end

  // Subtract the rounded step from the active weight in one add. The low bit
  // of each operand carries the inverted rounding bit into the difference.
  generate
    for (index = 0; index < 2 * BF; index = index + 1) begin : g_new
      wire [WORD_W-1:0] active;
      wire [WORD_W-1:0] step;
      wire              round;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [WORD_W+1:0] total;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [WORD_W:0] difference;
      wire [WORD_W-1:0] weight;

      assign active = (index < BF) ? w_rd_re[(index%BF)*WORD_W+:WORD_W] :
          w_rd_im[(index%BF)*WORD_W+:WORD_W];
      assign step = (index < BF) ? step_re[(index%BF)*WORD_W+:WORD_W] :
          step_im[(index%BF)*WORD_W+:WORD_W];
      assign round = (index < BF) ? step_round_re[index%BF] : step_round_im[index%BF];
      assign total = {active[WORD_W-1], active, 1'b1} + {~step[WORD_W-1], ~step, ~round};
      assign difference = total[WORD_W+1:1];

      rk_rsat #(
          .IN_W (WORD_W + 1),
          .OUT_W(WORD_W),
          .SHIFT(0)
      ) u_sat (
          .in_value (difference),
          .out_value(weight),
          .overflow ()
      );

      if (index < BF) begin : g_re
        assign wr_re[index*WORD_W+:WORD_W] = weight;
      end else begin : g_im
        assign wr_im[(index-BF)*WORD_W+:WORD_W] = weight;
      end
    end
  endgenerate

endmodule
