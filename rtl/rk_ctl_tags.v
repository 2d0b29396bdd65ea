// Tags, commands and pending requests

`include "rk_defs.vh"
`include "rk_regs.vh"

module rk_ctl_tags (
    input wire clk,
    input wire rst_n,
    input wire dp_rst_n,
    input wire dp_enabled,
    input wire dp_reset_start,

    // Streams watched for tag allocation
    input wire                  tr_valid,
    input wire [`RK_BEAT_W-1:0] tr_beat,
    input wire [ `RK_TAG_W-1:0] tr_tag,
    input wire                  cdc_valid,
    input wire [`RK_BEAT_W-1:0] cdc_beat,
    input wire [ `RK_TAG_W-1:0] cdc_tag,

    // CMD write, of which only the command bits are decoded
    input  wire        cmd_write,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [31:0] cmd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        full_strobe,
    output wire        cmd_refused,
    output wire        upd_frozen,
    output wire        commit_request,
    output wire        count_clear,

    // Requests and completions of the units
    input  wire                 upd_swap_req,
    input  wire                 upd_swap_train,
    input  wire                 commit_done,
    input  wire                 cd_swap_done,
    input  wire                 mimo_swap_done,
    output wire                 commit_pend,
    output wire [`RK_TAG_W-1:0] commit_tag,
    output wire                 cd_swap_pend,
    output wire [`RK_TAG_W-1:0] cd_swap_tag,
    output wire                 mimo_swap_pend,
    output wire [`RK_TAG_W-1:0] mimo_swap_tag,
    output wire                 cd_bank_sel,
    output wire [          6:0] cdc_last,
    output wire                 swap_blind_done,
    output wire                 swap_train_done,

    // Firmware freeze by tag
    input  wire                 ctrl_write,
    input  wire                 ctrl_freeze_data,
    input  wire                 ctrl_upd_freeze,
    input  wire                 cdc_freeze,
    output wire [`RK_TAG_W-1:0] freeze_tag,
    output wire                 upd_freeze,

    // Mode and step applied to the block on cdc_*
    input  wire       cfg_mode_qam16,
    input  wire [3:0] cfg_upd_cfg_mu_shift,
    input  wire [2:0] cfg_upd_cfg_err_mode,
    output wire       upd_qam16,
    output wire [3:0] upd_mu_shift,
    output wire [2:0] upd_err_mode
);

  localparam TAG_W = `RK_TAG_W;
  localparam FRAME_W = 7;
  localparam [3:0] FROZEN_BLOCKS = 4'd8;

  reg commit_pend_reg;
  reg cd_swap_pend_reg;
  reg mimo_swap_pend_reg;
  reg [TAG_W-1:0] commit_tag_reg;
  reg [TAG_W-1:0] cd_swap_tag_reg;
  reg [TAG_W-1:0] mimo_swap_tag_reg;
  reg [TAG_W-1:0] tr_next_reg;
  reg [TAG_W-1:0] cdc_next_reg;
  reg [FRAME_W-1:0] cdc_last_reg;
  reg cd_bank_reg;
  reg swap_upd_reg;
  reg swap_train_reg;
  reg upd_qam16_reg;
  reg [3:0] upd_mu_shift_reg;
  reg [2:0] upd_err_mode_reg;
  reg freeze_pend_reg;
  reg [TAG_W-1:0] freeze_tag_reg;
  reg upd_freeze_reg;
  reg [3:0] frozen_count_reg;

  wire [TAG_W-1:0] tr_next;
  wire [TAG_W-1:0] cdc_next;
  wire [TAG_W-1:0] request_tag;
  wire cmd_ok;
  wire cd_swap_request;
  wire mimo_swap_request;
  wire upd_request;
  wire cdc_commit;
  wire freeze_request;
  wire tr_freeze;

  // Track the next tags
  assign tr_next  = (tr_valid && tr_beat == {`RK_BEAT_W{1'b0}}) ? tr_tag + 1'b1 : tr_next_reg;
  assign cdc_next = (cdc_valid && cdc_beat == {`RK_BEAT_W{1'b0}}) ? cdc_tag + 1'b1 : cdc_next_reg;

  always @(posedge clk) begin
    if (!dp_enabled) begin
      tr_next_reg  <= {TAG_W{1'b0}};
      cdc_next_reg <= {TAG_W{1'b0}};
      cdc_last_reg <= {FRAME_W{1'b0}};
    end else begin
      tr_next_reg  <= tr_next;
      cdc_next_reg <= cdc_next;
      if (cdc_valid && cdc_beat == {`RK_BEAT_W{1'b0}}) begin
        cdc_last_reg <= cdc_tag[FRAME_W-1:0];
      end
    end
  end

  // Decode commands
  assign cmd_refused = ~full_strobe |
      (cmd_data[`RK_CMD_COMMIT_LSB] & commit_pend_reg) |
      (cmd_data[`RK_CMD_CD_SWAP_LSB] & cd_swap_pend_reg) |
      (cmd_data[`RK_CMD_MIMO_SWAP_LSB] & (mimo_swap_pend_reg | ~upd_frozen));
  assign cmd_ok = cmd_write & ~cmd_refused;
  assign commit_request = cmd_ok & cmd_data[`RK_CMD_COMMIT_LSB];
  assign cd_swap_request = cmd_ok & cmd_data[`RK_CMD_CD_SWAP_LSB];
  assign upd_request = upd_swap_req & ~mimo_swap_pend_reg;
  assign mimo_swap_request = (cmd_ok & cmd_data[`RK_CMD_MIMO_SWAP_LSB]) | upd_request;
  assign count_clear = cmd_ok & cmd_data[`RK_CMD_CNT_CLEAR_LSB];
  assign freeze_request = ctrl_write & (ctrl_freeze_data != ctrl_upd_freeze);

  // Allocate one tag per cycle, rk_cdc input first
  assign request_tag = (cd_swap_request | commit_request | freeze_request) ? tr_next : cdc_next;

  // Hold pending requests, cancelled when the datapath reset starts
  always @(posedge clk) begin
    if (!rst_n) begin
      commit_pend_reg    <= 1'b0;
      cd_swap_pend_reg   <= 1'b0;
      mimo_swap_pend_reg <= 1'b0;
      commit_tag_reg     <= {TAG_W{1'b0}};
      freeze_tag_reg     <= {TAG_W{1'b0}};
      freeze_pend_reg    <= 1'b0;
      cd_swap_tag_reg    <= {TAG_W{1'b0}};
      mimo_swap_tag_reg  <= {TAG_W{1'b0}};
      cd_bank_reg        <= 1'b0;
      swap_upd_reg       <= 1'b0;
      swap_train_reg     <= 1'b0;
    end else begin
      if (commit_request) begin
        commit_tag_reg <= request_tag;
      end
      if (cd_swap_request) begin
        cd_swap_tag_reg <= request_tag;
      end
      if (freeze_request) begin
        freeze_tag_reg <= request_tag;
      end
      if (mimo_swap_request) begin
        mimo_swap_tag_reg <= request_tag;
        swap_upd_reg <= upd_request;
        swap_train_reg <= upd_request & upd_swap_train;
      end

      if (dp_reset_start) begin
        commit_pend_reg <= 1'b0;
      end else if (commit_request) begin
        commit_pend_reg <= 1'b1;
      end else if (commit_done) begin
        commit_pend_reg <= 1'b0;
      end

      if (dp_reset_start) begin
        freeze_pend_reg <= 1'b0;
      end else if (freeze_request) begin
        freeze_pend_reg <= 1'b1;
      end else if (tr_freeze) begin
        freeze_pend_reg <= 1'b0;
      end

      if (dp_reset_start) begin
        cd_swap_pend_reg <= 1'b0;
      end else if (cd_swap_request) begin
        cd_swap_pend_reg <= 1'b1;
      end else if (cd_swap_done) begin
        cd_swap_pend_reg <= 1'b0;
      end

      if (dp_reset_start) begin
        mimo_swap_pend_reg <= 1'b0;
      end else if (mimo_swap_request) begin
        mimo_swap_pend_reg <= 1'b1;
      end else if (mimo_swap_done) begin
        mimo_swap_pend_reg <= 1'b0;
      end

      if (cd_swap_done && cd_swap_pend_reg && !dp_reset_start) begin
        cd_bank_reg <= ~cd_bank_reg;
      end
    end
  end

  // Count applied swaps by their source, a swap of both sources counts as the adaptation's
  assign swap_blind_done = mimo_swap_done & mimo_swap_pend_reg & swap_upd_reg & ~swap_train_reg;
  assign swap_train_done = mimo_swap_done & mimo_swap_pend_reg & swap_train_reg;

  // Apply the mode and step to rk_upd at the commit tag on cdc_*
  assign cdc_commit = cdc_valid & (cdc_beat == {`RK_BEAT_W{1'b0}}) & commit_pend_reg &
      (cdc_tag == commit_tag_reg);

  always @(posedge clk) begin
    if (!dp_rst_n) begin
      upd_qam16_reg    <= cfg_mode_qam16;
      upd_mu_shift_reg <= cfg_upd_cfg_mu_shift;
      upd_err_mode_reg <= cfg_upd_cfg_err_mode;
    end else if (cdc_commit) begin
      upd_qam16_reg    <= cfg_mode_qam16;
      upd_mu_shift_reg <= cfg_upd_cfg_mu_shift;
      upd_err_mode_reg <= cfg_upd_cfg_err_mode;
    end
  end

  assign upd_qam16 = cdc_commit ? cfg_mode_qam16 : upd_qam16_reg;
  assign upd_mu_shift = cdc_commit ? cfg_upd_cfg_mu_shift : upd_mu_shift_reg;
  assign upd_err_mode = cdc_commit ? cfg_upd_cfg_err_mode : upd_err_mode_reg;

  // Apply the firmware freeze at its tag on tr_*. The register already holds the value of the
  // request, because a later request before that block gets the same tag.
  assign tr_freeze = tr_valid & (tr_beat == {`RK_BEAT_W{1'b0}}) & freeze_pend_reg &
      (tr_tag == freeze_tag_reg);

  always @(posedge clk) begin
    if (!dp_rst_n) begin
      upd_freeze_reg <= ctrl_upd_freeze;
    end else if (tr_freeze) begin
      upd_freeze_reg <= ctrl_upd_freeze;
    end
  end

  assign upd_freeze = tr_freeze ? ctrl_upd_freeze : upd_freeze_reg;

  // Count the frozen blocks on cdc_* for firmware swaps
  always @(posedge clk) begin
    if (!dp_rst_n) begin
      frozen_count_reg <= 4'd0;
    end else if (cdc_valid && cdc_beat == {`RK_BEAT_W{1'b0}}) begin
      if (!cdc_freeze) begin
        frozen_count_reg <= 4'd0;
      end else if (frozen_count_reg != FROZEN_BLOCKS) begin
        frozen_count_reg <= frozen_count_reg + 1'b1;
      end
    end
  end

  assign upd_frozen = ctrl_upd_freeze & (frozen_count_reg == FROZEN_BLOCKS);

  assign freeze_tag = freeze_tag_reg;
  assign commit_pend = commit_pend_reg;
  assign commit_tag = commit_tag_reg;
  assign cd_swap_pend = cd_swap_pend_reg;
  assign cd_swap_tag = cd_swap_tag_reg;
  assign mimo_swap_pend = mimo_swap_pend_reg;
  assign mimo_swap_tag = mimo_swap_tag_reg;
  assign cd_bank_sel = cd_bank_reg;
  assign cdc_last = cdc_last_reg;

endmodule
