// Control register map

`include "rk_defs.vh"
`include "rk_regs.vh"

module rk_ctl_regs #(
    parameter LANE_SAMPLES = 160,
    parameter BLOCK_BEATS  = 1,
    parameter SHADOWS      = 14,
    parameter STATUS_W     = 9,
    parameter COUNTERS     = 23
) (
    input wire clk,
    input wire rst_n,

    // Accesses from the slave
    input  wire        write_fire,
    input  wire [11:0] write_addr,
    input  wire [31:0] write_data,
    input  wire [ 3:0] write_strobe,
    output wire        write_wait,
    output reg  [ 1:0] write_resp,
    input  wire        read_fire,
    input  wire [11:0] read_addr,
    output wire [ 1:0] read_kind,
    output reg  [31:0] read_value,
    output reg  [ 1:0] read_resp,

    // Decoded writes
    output wire                full_strobe,
    output wire [        31:0] byte_mask,
    output wire                cmd_write,
    output wire                ctrl_write,
    output wire [STATUS_W-1:0] status_clear,
    output reg  [STATUS_W-1:0] irq_en,
    output wire                cd_data_ok,
    output wire                tap_addr_write,

    // Single weight access
    output reg                   w_one_valid,
    output reg  [           7:0] w_one_bin,
    output reg  [           1:0] w_one_entry,
    output reg  [`RK_COEF_W-1:0] w_one_re,
    output reg  [`RK_COEF_W-1:0] w_one_im,
    output wire [           7:0] tap_rd_bin,
    output wire [           1:0] tap_rd_entry,

    // CD store and tap readout addresses
    output reg  [7:0] cd_addr,
    output wire       cd_rd_bank,
    output wire [7:0] cd_rd_bin,
    output wire       tap_read,
    input  wire [9:0] tap_index,
    input  wire [1:0] tap_space,
    input  wire [7:0] tap_gen,
    input  wire [7:0] tap_trk_tag,
    input  wire       tap_met,

    // Control and pending state
    input wire                  ctrl_dp_en,
    input wire                  ctrl_upd_freeze,
    input wire                  soft_busy,
    input wire                  dp_enabled,
    input wire                  freeze,
    input wire                  upd_busy,
    input wire                  cmd_refused,
    input wire                  cd_bank_sel,
    input wire                  cd_swap_pend,
    input wire [ `RK_TAG_W-1:0] cd_swap_tag,
    input wire                  mimo_swap_pend,
    input wire [ `RK_TAG_W-1:0] mimo_swap_tag,
    input wire                  commit_pend,
    input wire [ `RK_TAG_W-1:0] commit_tag,
    input wire [ `RK_TAG_W-1:0] freeze_tag,
    input wire                  upd_frozen,
    input wire [SHADOWS*32-1:0] shadow_words,

    // Status, counters and unit readings
    input wire [   STATUS_W-1:0] status_value,
    input wire [COUNTERS*32-1:0] counts,
    input wire                   st_frame_lock,
    input wire                   st_eq_lock,
    input wire                   st_clip,
    input wire                   st_los,
    input wire [           31:0] ev_nco_step,
    input wire [ `RK_FREQ_W-1:0] ev_freq_word,
    input wire [            6:0] ev_frame_sym,
    input wire [            6:0] frame_block,
    input wire [           15:0] ev_phase_mon,

    // Monitor registers
    input wire        mon_cpr_lock,
    input wire [31:0] mon_snr_x,
    input wire [31:0] mon_snr_y,
    input wire [31:0] mon_noise_x,
    input wire [31:0] mon_noise_y,
    input wire [15:0] mon_est_x,
    input wire [15:0] mon_est_y,
    input wire [ 9:0] mon_errors_x,
    input wire [ 9:0] mon_bits_x,
    input wire [ 9:0] mon_errors_y,
    input wire [ 9:0] mon_bits_y,
    input wire [15:0] mon_snr_windows,
    input wire [15:0] mon_pilot_windows
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [7:0] BUILD_LANES = LANE_SAMPLES[7:0];
  localparam [3:0] BUILD_BEATS = BLOCK_BEATS[3:0];

  localparam [1:0] READ_REG = 2'd0;
  localparam [1:0] READ_CD = 2'd1;
  localparam [1:0] READ_W = 2'd2;
  localparam [1:0] READ_TRK = 2'd3;
  localparam [1:0] SPACE_W = 2'd0;
  localparam [1:0] SPACE_CD1 = 2'd2;
  localparam [1:0] SPACE_TRK = 2'd3;

  genvar index;

  wire [31:0] shadow_word[0:SHADOWS-1];
  wire cd_data_write;
  wire w_data_write;
  wire w_data_ok;
  reg [7:0] w_addr_bin_reg;
  reg [1:0] w_addr_entry_reg;
  wire tap_refused;
  wire w_data_read;

  // Padding bits of the data registers are not stored
  wire unused_data = ^{write_data[31:30], write_data[15:14]};

  generate
    for (index = 0; index < SHADOWS; index = index + 1) begin : g_word
      assign shadow_word[index] = shadow_words[index*32+:32];
    end
  endgenerate

  // Expand the strobes
  assign byte_mask = {
    {8{write_strobe[3]}}, {8{write_strobe[2]}}, {8{write_strobe[1]}}, {8{write_strobe[0]}}
  };
  assign full_strobe = &write_strobe;

  // Hold W_DATA writes through a soft reset
  assign write_wait = (write_addr == `RK_REG_W_DATA) & soft_busy;

  // Decode the CMD and CTRL writes
  assign cmd_write = write_fire & (write_addr == `RK_REG_CMD);
  assign ctrl_write = write_fire & (write_addr == `RK_REG_CTRL) & write_strobe[0];

  // Decode the other writes
  assign cd_data_write = write_fire & (write_addr == `RK_REG_CD_DATA);
  assign cd_data_ok = cd_data_write & full_strobe & ~cd_swap_pend;
  assign w_data_write = write_fire & (write_addr == `RK_REG_W_DATA);
  assign w_data_ok = w_data_write & full_strobe & upd_frozen & ~upd_busy & ~mimo_swap_pend &
      ctrl_dp_en;
  assign status_clear = (write_fire && write_addr == `RK_REG_STATUS) ?
      write_data[STATUS_W-1:0] & byte_mask[STATUS_W-1:0] : {STATUS_W{1'b0}};
  assign tap_addr_write = write_fire & (write_addr == `RK_REG_TAP_ADDR);

  // Update the interrupt enable and the address registers
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_en           <= {STATUS_W{1'b0}};
      cd_addr          <= 8'd0;
      w_addr_bin_reg   <= 8'd0;
      w_addr_entry_reg <= 2'd0;
    end else begin
      if (write_fire && write_addr == `RK_REG_IRQ_EN) begin
        irq_en <= (irq_en & ~byte_mask[STATUS_W-1:0]) |
            (write_data[`RK_IRQ_EN_MASK_MSB:`RK_IRQ_EN_MASK_LSB] & byte_mask[STATUS_W-1:0]);
      end

      if (write_fire && write_addr == `RK_REG_CD_ADDR && write_strobe[0]) begin
        cd_addr <= write_data[`RK_CD_ADDR_BIN_MSB:`RK_CD_ADDR_BIN_LSB];
      end else if (cd_data_ok || (read_fire && read_addr == `RK_REG_CD_DATA)) begin
        cd_addr <= cd_addr + 1'b1;
      end

      if (write_fire && write_addr == `RK_REG_W_ADDR) begin
        if (write_strobe[0]) begin
          w_addr_bin_reg <= write_data[`RK_W_ADDR_BIN_MSB:`RK_W_ADDR_BIN_LSB];
        end
        if (write_strobe[1]) begin
          w_addr_entry_reg <= write_data[`RK_W_ADDR_ENTRY_MSB:`RK_W_ADDR_ENTRY_LSB];
        end
      end else if (w_data_ok || w_data_read) begin
        w_addr_bin_reg <= w_addr_bin_reg + 1'b1;
      end
    end
  end

  // Send the single weight write
  always @(posedge clk) begin
    if (!rst_n) begin
      w_one_valid <= 1'b0;
    end else begin
      w_one_valid <= w_data_ok;
    end
  end

  always @(posedge clk) begin
    if (w_data_ok) begin
      w_one_bin   <= w_addr_bin_reg;
      w_one_entry <= w_addr_entry_reg;
      w_one_re    <= write_data[`RK_W_DATA_RE_MSB:`RK_W_DATA_RE_LSB];
      w_one_im    <= write_data[`RK_W_DATA_IM_MSB:`RK_W_DATA_IM_LSB];
    end
  end

  // Serve the weight port and the CD store from W_ADDR and CD_ADDR or from TAP_ADDR
  assign w_data_read = read_fire & (read_addr == `RK_REG_W_DATA) & dp_enabled;
  assign tap_read = read_fire & (read_addr == `RK_REG_TAP_DATA) & ~tap_refused;
  assign tap_refused = ((tap_space == SPACE_W) | (tap_space == SPACE_TRK)) & ~dp_enabled;
  assign tap_rd_bin = (read_addr == `RK_REG_TAP_DATA) ? tap_index[7:0] : w_addr_bin_reg;
  assign tap_rd_entry = (read_addr == `RK_REG_TAP_DATA) ? tap_index[9:8] : w_addr_entry_reg;
  assign cd_rd_bank = (read_addr == `RK_REG_TAP_DATA) ? (tap_space == SPACE_CD1) : ~cd_bank_sel;
  assign cd_rd_bin = (read_addr == `RK_REG_TAP_DATA) ? tap_index[7:0] : cd_addr;

  // Select the write response
  always @(*) begin
    case (write_addr)
      `RK_REG_CTRL, `RK_REG_IRQ_EN, `RK_REG_STATUS, `RK_REG_CD_ADDR, `RK_REG_W_ADDR,
      `RK_REG_MODE, `RK_REG_NOISE_SCALE, `RK_REG_FFT_SCALE, `RK_REG_DESKEW_XI,
      `RK_REG_DESKEW_XQ, `RK_REG_DESKEW_YI, `RK_REG_DESKEW_YQ, `RK_REG_INGEST_CFG,
      `RK_REG_CLIP_CFG, `RK_REG_LOS_CFG, `RK_REG_TR_CFG, `RK_REG_SYNC_CFG, `RK_REG_CPR_CFG,
      `RK_REG_UPD_CFG, `RK_REG_TAP_ADDR:
      write_resp = RESP_OKAY;
      `RK_REG_CMD: write_resp = cmd_refused ? RESP_SLVERR : RESP_OKAY;
      `RK_REG_CD_DATA: write_resp = (full_strobe && !cd_swap_pend) ? RESP_OKAY : RESP_SLVERR;
      `RK_REG_W_DATA:
      write_resp = (full_strobe && upd_frozen && !upd_busy && !mimo_swap_pend &&
                    ctrl_dp_en) ? RESP_OKAY : RESP_SLVERR;
      default: write_resp = RESP_SLVERR;
    endcase
  end

  // Select read data
  assign read_kind = (read_addr == `RK_REG_CD_DATA) ? READ_CD :
      ((read_addr == `RK_REG_W_DATA) ? (dp_enabled ? READ_W : READ_REG) :
      ((read_addr != `RK_REG_TAP_DATA || tap_refused) ? READ_REG :
      ((tap_space == SPACE_W) ? READ_W : ((tap_space == SPACE_TRK) ? READ_TRK : READ_CD))));

  always @(*) begin
    read_value = 32'd0;
    read_resp  = RESP_OKAY;
    case (read_addr)
      `RK_REG_ID: read_value = `RK_REG_ID_RESET;
      `RK_REG_BUILD: begin
        read_value[`RK_BUILD_LANE_SAMPLES_MSB:`RK_BUILD_LANE_SAMPLES_LSB] = BUILD_LANES;
        read_value[`RK_BUILD_BLOCK_BEATS_MSB:`RK_BUILD_BLOCK_BEATS_LSB]   = BUILD_BEATS;
      end
      `RK_REG_CTRL: begin
        read_value[`RK_CTRL_DP_EN_LSB] = ctrl_dp_en;
        read_value[`RK_CTRL_SOFT_RST_LSB] = soft_busy;
        read_value[`RK_CTRL_UPD_FREEZE_LSB] = ctrl_upd_freeze;
      end
      `RK_REG_CMD: read_value = 32'd0;
      `RK_REG_STATUS: read_value[STATUS_W-1:0] = status_value;
      `RK_REG_IRQ_EN: read_value[STATUS_W-1:0] = irq_en;
      `RK_REG_LIVE: begin
        read_value[`RK_LIVE_FRAME_LOCK_LSB] = st_frame_lock;
        read_value[`RK_LIVE_EQ_LOCK_LSB] = st_eq_lock;
        read_value[`RK_LIVE_CLIP_LSB] = st_clip;
        read_value[`RK_LIVE_LOS_LSB] = st_los;
        read_value[`RK_LIVE_CD_SWAP_PEND_LSB] = cd_swap_pend;
        read_value[`RK_LIVE_MIMO_SWAP_PEND_LSB] = mimo_swap_pend;
        read_value[`RK_LIVE_COMMIT_PEND_LSB] = commit_pend;
        read_value[`RK_LIVE_SOFT_RST_LSB] = soft_busy;
        read_value[`RK_LIVE_CD_BANK_LSB] = cd_bank_sel;
        read_value[`RK_LIVE_FREEZE_LSB] = freeze;
        read_value[`RK_LIVE_CPR_LOCK_LSB] = mon_cpr_lock;
        read_value[`RK_LIVE_UPD_FROZEN_LSB] = upd_frozen;
      end
      `RK_REG_CMD_TAG: begin
        read_value[`RK_CMD_TAG_CD_SWAP_MSB:`RK_CMD_TAG_CD_SWAP_LSB] = cd_swap_tag;
        read_value[`RK_CMD_TAG_MIMO_SWAP_MSB:`RK_CMD_TAG_MIMO_SWAP_LSB] = mimo_swap_tag;
        read_value[`RK_CMD_TAG_COMMIT_MSB:`RK_CMD_TAG_COMMIT_LSB] = commit_tag;
        read_value[`RK_CMD_TAG_FREEZE_MSB:`RK_CMD_TAG_FREEZE_LSB] = freeze_tag;
      end
      `RK_REG_MODE: read_value = shadow_word[0];
      `RK_REG_NOISE_SCALE: read_value = shadow_word[1];
      `RK_REG_FFT_SCALE: read_value = shadow_word[2];
      `RK_REG_DESKEW_XI: read_value = shadow_word[3];
      `RK_REG_DESKEW_XQ: read_value = shadow_word[4];
      `RK_REG_DESKEW_YI: read_value = shadow_word[5];
      `RK_REG_DESKEW_YQ: read_value = shadow_word[6];
      `RK_REG_INGEST_CFG: read_value = shadow_word[7];
      `RK_REG_CLIP_CFG: read_value = shadow_word[8];
      `RK_REG_LOS_CFG: read_value = shadow_word[9];
      `RK_REG_TR_CFG: read_value = shadow_word[10];
      `RK_REG_TR_NCO: read_value = ev_nco_step;
      `RK_REG_SYNC_CFG: read_value = shadow_word[11];
      `RK_REG_FREQ: read_value[`RK_FREQ_WORD_MSB:`RK_FREQ_WORD_LSB] = ev_freq_word;
      `RK_REG_FRAME_POS: begin
        read_value[`RK_FRAME_POS_SYMBOL_MSB:`RK_FRAME_POS_SYMBOL_LSB] = ev_frame_sym;
        read_value[`RK_FRAME_POS_BLOCK_MSB:`RK_FRAME_POS_BLOCK_LSB]   = frame_block;
      end
      `RK_REG_CPR_CFG: read_value = shadow_word[12];
      `RK_REG_CPR_PHASE: read_value[`RK_CPR_PHASE_PHASE_MSB:`RK_CPR_PHASE_PHASE_LSB] = ev_phase_mon;
      `RK_REG_UPD_CFG: read_value = shadow_word[13];
      `RK_REG_CD_ADDR: read_value[`RK_CD_ADDR_BIN_MSB:`RK_CD_ADDR_BIN_LSB] = cd_addr;
      `RK_REG_CD_DATA: read_value = 32'd0;
      `RK_REG_W_ADDR: begin
        read_value[`RK_W_ADDR_BIN_MSB:`RK_W_ADDR_BIN_LSB] = w_addr_bin_reg;
        read_value[`RK_W_ADDR_ENTRY_MSB:`RK_W_ADDR_ENTRY_LSB] = w_addr_entry_reg;
      end
      `RK_REG_W_DATA: read_resp = dp_enabled ? RESP_OKAY : RESP_SLVERR;
      `RK_REG_CNT_STUFF: read_value = counts[0*32+:32];
      `RK_REG_CNT_TR_SLIP: read_value = counts[1*32+:32];
      `RK_REG_CNT_BLOCK: read_value = counts[2*32+:32];
      `RK_REG_CNT_OVF: read_value = counts[3*32+:32];
      `RK_REG_CNT_CYCLE_SLIP: read_value = counts[4*32+:32];
      `RK_REG_CNT_CLIP_XI: read_value = counts[5*32+:32];
      `RK_REG_CNT_CLIP_XQ: read_value = counts[6*32+:32];
      `RK_REG_CNT_CLIP_YI: read_value = counts[7*32+:32];
      `RK_REG_CNT_CLIP_YQ: read_value = counts[8*32+:32];
      `RK_REG_CNT_LOS: read_value = counts[9*32+:32];
      `RK_REG_CNT_SINGULAR: read_value = counts[10*32+:32];
      `RK_REG_CNT_CD_SWAP: read_value = counts[11*32+:32];
      `RK_REG_CNT_MIMO_SWAP: read_value = counts[12*32+:32];
      `RK_REG_CNT_FRAME: read_value = counts[13*32+:32];
      `RK_REG_CNT_FRAME_MISS: read_value = counts[14*32+:32];
      `RK_REG_CNT_UPDATE: read_value = counts[15*32+:32];
      `RK_REG_CNT_FRAME_LOSS: read_value = counts[16*32+:32];
      `RK_REG_CNT_EQ_LOSS: read_value = counts[17*32+:32];
      `RK_REG_CNT_PILOT_ERR_X: read_value = counts[18*32+:32];
      `RK_REG_CNT_PILOT_ERR_Y: read_value = counts[19*32+:32];
      `RK_REG_CNT_SWAP_BLIND: read_value = counts[20*32+:32];
      `RK_REG_CNT_SWAP_TRAIN: read_value = counts[21*32+:32];
      `RK_REG_CNT_LLR_BLOCK: read_value = counts[22*32+:32];
      `RK_REG_CNT_TR_REPEAT: read_value = counts[23*32+:32];
      `RK_REG_TAP_ADDR: begin
        read_value[`RK_TAP_ADDR_INDEX_MSB:`RK_TAP_ADDR_INDEX_LSB] = tap_index;
        read_value[`RK_TAP_ADDR_SPACE_MSB:`RK_TAP_ADDR_SPACE_LSB] = tap_space;
      end
      `RK_REG_TAP_DATA: read_resp = tap_refused ? RESP_SLVERR : RESP_OKAY;
      `RK_REG_TAP_STAT: begin
        read_value[`RK_TAP_STAT_GEN_MSB:`RK_TAP_STAT_GEN_LSB] = tap_gen;
        read_value[`RK_TAP_STAT_TRK_TAG_MSB:`RK_TAP_STAT_TRK_TAG_LSB] = tap_trk_tag;
        read_value[`RK_TAP_STAT_MET_LSB] = tap_met;
      end
      `RK_REG_MON_SNR_X: read_value = mon_snr_x;
      `RK_REG_MON_SNR_Y: read_value = mon_snr_y;
      `RK_REG_MON_NOISE_X: read_value = mon_noise_x;
      `RK_REG_MON_NOISE_Y: read_value = mon_noise_y;
      `RK_REG_MON_SCALE: read_value = {mon_est_y, mon_est_x};
      `RK_REG_MON_PILOT_X: begin
        read_value[`RK_MON_PILOT_X_ERRORS_MSB:`RK_MON_PILOT_X_ERRORS_LSB] = mon_errors_x;
        read_value[`RK_MON_PILOT_X_BITS_MSB:`RK_MON_PILOT_X_BITS_LSB] = mon_bits_x;
      end
      `RK_REG_MON_PILOT_Y: begin
        read_value[`RK_MON_PILOT_Y_ERRORS_MSB:`RK_MON_PILOT_Y_ERRORS_LSB] = mon_errors_y;
        read_value[`RK_MON_PILOT_Y_BITS_MSB:`RK_MON_PILOT_Y_BITS_LSB] = mon_bits_y;
      end
      `RK_REG_MON_WIN: read_value = {mon_pilot_windows, mon_snr_windows};
      default: read_resp = RESP_SLVERR;
    endcase
  end

endmodule
