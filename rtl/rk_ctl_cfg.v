// Shadow and active configuration, control and resets

`include "rk_defs.vh"
`include "rk_regs.vh"

module rk_ctl_cfg #(
    parameter SHADOWS = 14
) (
    input wire clk,
    input wire rst_n,

    // Register writes
    input wire        write_fire,
    input wire [11:0] write_addr,
    input wire [31:0] write_data,
    input wire [31:0] byte_mask,
    input wire        ctrl_write,
    input wire        commit,

    // Loss of signal freezes the adaptation
    input wire ev_los_status,

    // Copies, word i of register i in the shadow order
    output wire [SHADOWS*32-1:0] shadow_words,
    output wire [SHADOWS*32-1:0] active_words,

    // Control and datapath reset
    output wire ctrl_dp_en,
    output wire ctrl_upd_freeze,
    output wire soft_busy,
    output wire dp_enabled,
    output wire dp_reset_start,
    output wire freeze
);

  localparam SOFT_W = 7;
  localparam [SOFT_W-1:0] SOFT_LEN = `RK_SOFT_RST_LEN;

  // Address, reset value and field mask of each shadowed register
  function [11:0] shadow_addr;
    input integer index;
    begin
      case (index)
        0: shadow_addr = `RK_REG_MODE;
        1: shadow_addr = `RK_REG_NOISE_SCALE;
        2: shadow_addr = `RK_REG_FFT_SCALE;
        3: shadow_addr = `RK_REG_DESKEW_XI;
        4: shadow_addr = `RK_REG_DESKEW_XQ;
        5: shadow_addr = `RK_REG_DESKEW_YI;
        6: shadow_addr = `RK_REG_DESKEW_YQ;
        7: shadow_addr = `RK_REG_INGEST_CFG;
        8: shadow_addr = `RK_REG_CLIP_CFG;
        9: shadow_addr = `RK_REG_LOS_CFG;
        10: shadow_addr = `RK_REG_TR_CFG;
        11: shadow_addr = `RK_REG_SYNC_CFG;
        12: shadow_addr = `RK_REG_CPR_CFG;
        default: shadow_addr = `RK_REG_UPD_CFG;
      endcase
    end
  endfunction

  function [31:0] shadow_reset;
    input integer index;
    begin
      case (index)
        0: shadow_reset = `RK_REG_MODE_RESET;
        1: shadow_reset = `RK_REG_NOISE_SCALE_RESET;
        2: shadow_reset = `RK_REG_FFT_SCALE_RESET;
        3: shadow_reset = `RK_REG_DESKEW_XI_RESET;
        4: shadow_reset = `RK_REG_DESKEW_XQ_RESET;
        5: shadow_reset = `RK_REG_DESKEW_YI_RESET;
        6: shadow_reset = `RK_REG_DESKEW_YQ_RESET;
        7: shadow_reset = `RK_REG_INGEST_CFG_RESET;
        8: shadow_reset = `RK_REG_CLIP_CFG_RESET;
        9: shadow_reset = `RK_REG_LOS_CFG_RESET;
        10: shadow_reset = `RK_REG_TR_CFG_RESET;
        11: shadow_reset = `RK_REG_SYNC_CFG_RESET;
        12: shadow_reset = `RK_REG_CPR_CFG_RESET;
        default: shadow_reset = `RK_REG_UPD_CFG_RESET;
      endcase
    end
  endfunction

  function [31:0] field;
    input integer msb;
    input integer lsb;
    begin
      field = ({32{1'b1}} >> (31 - msb)) & ({32{1'b1}} << lsb);
    end
  endfunction

  function [31:0] shadow_mask;
    input integer index;
    begin
      case (index)
        0:
        shadow_mask = field(`RK_MODE_QAM16_MSB, `RK_MODE_QAM16_LSB) |
            field(`RK_MODE_NOISE_OVR_MSB, `RK_MODE_NOISE_OVR_LSB);
        1: shadow_mask = field(`RK_NOISE_SCALE_VALUE_MSB, `RK_NOISE_SCALE_VALUE_LSB);
        2:
        shadow_mask = field(`RK_FFT_SCALE_CD_FWD_MSB, `RK_FFT_SCALE_CD_FWD_LSB) |
            field(`RK_FFT_SCALE_MIMO_INV_MSB, `RK_FFT_SCALE_MIMO_INV_LSB);
        3, 4, 5, 6:
        shadow_mask = field(`RK_DESKEW_XI_INT_MSB, `RK_DESKEW_XI_INT_LSB) |
            field(`RK_DESKEW_XI_FRAC_MSB, `RK_DESKEW_XI_FRAC_LSB);
        7:
        shadow_mask = field(`RK_INGEST_CFG_DC_EN_MSB, `RK_INGEST_CFG_DC_EN_LSB) |
            field(`RK_INGEST_CFG_IQ_EN_MSB, `RK_INGEST_CFG_IQ_EN_LSB) |
            field(`RK_INGEST_CFG_GAIN_EN_MSB, `RK_INGEST_CFG_GAIN_EN_LSB) |
            field(`RK_INGEST_CFG_DC_SHIFT_MSB, `RK_INGEST_CFG_DC_SHIFT_LSB) |
            field(`RK_INGEST_CFG_IQ_SHIFT_MSB, `RK_INGEST_CFG_IQ_SHIFT_LSB) |
            field(`RK_INGEST_CFG_GAIN_SHIFT_MSB, `RK_INGEST_CFG_GAIN_SHIFT_LSB);
        8:
        shadow_mask = field(`RK_CLIP_CFG_THRESH_MSB, `RK_CLIP_CFG_THRESH_LSB) |
            field(`RK_CLIP_CFG_WIN_LOG2_MSB, `RK_CLIP_CFG_WIN_LOG2_LSB);
        9:
        shadow_mask = field(`RK_LOS_CFG_ON_MSB, `RK_LOS_CFG_ON_LSB) |
            field(`RK_LOS_CFG_OFF_MSB, `RK_LOS_CFG_OFF_LSB) |
            field(`RK_LOS_CFG_BLOCKS_MSB, `RK_LOS_CFG_BLOCKS_LSB);
        10:
        shadow_mask = field(`RK_TR_CFG_KP_WIDE_MSB, `RK_TR_CFG_KP_WIDE_LSB) |
            field(`RK_TR_CFG_KI_WIDE_MSB, `RK_TR_CFG_KI_WIDE_LSB) |
            field(`RK_TR_CFG_KP_NARROW_MSB, `RK_TR_CFG_KP_NARROW_LSB) |
            field(`RK_TR_CFG_KI_NARROW_MSB, `RK_TR_CFG_KI_NARROW_LSB) |
            field(`RK_TR_CFG_ACQ_LOG2_MSB, `RK_TR_CFG_ACQ_LOG2_LSB) |
            field(`RK_TR_CFG_GEAR_BLOCKS_MSB, `RK_TR_CFG_GEAR_BLOCKS_LSB);
        11:
        shadow_mask = field(`RK_SYNC_CFG_THRESH_MSB, `RK_SYNC_CFG_THRESH_LSB) |
            field(`RK_SYNC_CFG_MISS_LIMIT_MSB, `RK_SYNC_CFG_MISS_LIMIT_LSB);
        12: shadow_mask = field(`RK_CPR_CFG_SLIP_BLOCKS_LOG2_MSB, `RK_CPR_CFG_SLIP_BLOCKS_LOG2_LSB);
        default:
        shadow_mask = field(`RK_UPD_CFG_MU_SHIFT_MSB, `RK_UPD_CFG_MU_SHIFT_LSB) |
            field(`RK_UPD_CFG_TRK_SHIFT_MSB, `RK_UPD_CFG_TRK_SHIFT_LSB) |
            field(`RK_UPD_CFG_EQ_LOCK_THRESH_MSB, `RK_UPD_CFG_EQ_LOCK_THRESH_LSB) |
            field(`RK_UPD_CFG_HEST_EN_MSB, `RK_UPD_CFG_HEST_EN_LSB) |
            field(`RK_UPD_CFG_ERR_MODE_MSB, `RK_UPD_CFG_ERR_MODE_LSB);
      endcase
    end
  endfunction

  genvar index;

  reg [31:0] shadow_reg[0:SHADOWS-1];
  reg [31:0] active_reg[0:SHADOWS-1];
  reg ctrl_dp_en_reg;
  reg ctrl_upd_freeze_reg;
  reg [SOFT_W-1:0] soft_count_reg;
  reg dp_rst_n_reg;
  reg freeze_reg;

  wire soft_start;
  wire dp_en_next;
  wire [SOFT_W-1:0] soft_count_next;
  wire dp_rst_n_next;

  // Drive the datapath reset
  assign soft_start = ctrl_write & write_data[`RK_CTRL_SOFT_RST_LSB];
  assign dp_en_next = ctrl_write ? write_data[`RK_CTRL_DP_EN_LSB] : ctrl_dp_en_reg;
  assign soft_count_next = soft_start ? SOFT_LEN :
      ((soft_count_reg != {SOFT_W{1'b0}}) ? soft_count_reg - 1'b1 : soft_count_reg);
  assign dp_rst_n_next = dp_en_next & (soft_count_next == {SOFT_W{1'b0}});
  assign dp_reset_start = dp_rst_n_reg & ~dp_rst_n_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_dp_en_reg      <= 1'b0;
      ctrl_upd_freeze_reg <= 1'b0;
      soft_count_reg      <= {SOFT_W{1'b0}};
      dp_rst_n_reg        <= 1'b0;
      freeze_reg          <= 1'b0;
    end else begin
      ctrl_dp_en_reg <= dp_en_next;
      if (ctrl_write) begin
        ctrl_upd_freeze_reg <= write_data[`RK_CTRL_UPD_FREEZE_LSB];
      end
      soft_count_reg <= soft_count_next;
      dp_rst_n_reg <= dp_rst_n_next;
      freeze_reg     <= (ctrl_write ? write_data[`RK_CTRL_UPD_FREEZE_LSB] : ctrl_upd_freeze_reg) |
          ev_los_status;
    end
  end

  // Update shadow and active copies
  generate
    for (index = 0; index < SHADOWS; index = index + 1) begin : g_shadow
      localparam [11:0] ADDR = shadow_addr(index);
      localparam [31:0] RESET = shadow_reset(index);
      localparam [31:0] MASK = shadow_mask(index);

      always @(posedge clk) begin
        if (!rst_n) begin
          shadow_reg[index] <= RESET;
          active_reg[index] <= RESET;
        end else begin
          if (write_fire && write_addr == ADDR) begin
            shadow_reg[index] <= ((shadow_reg[index] & ~byte_mask) | (write_data & byte_mask)) & MASK;
          end
          if (commit) begin
            active_reg[index] <= shadow_reg[index];
          end
        end
      end

      assign shadow_words[index*32+:32] = shadow_reg[index];
      assign active_words[index*32+:32] = active_reg[index];
    end
  endgenerate

  assign ctrl_dp_en = ctrl_dp_en_reg;
  assign ctrl_upd_freeze = ctrl_upd_freeze_reg;
  assign soft_busy = soft_count_reg != {SOFT_W{1'b0}};
  assign dp_enabled = dp_rst_n_reg;
  assign freeze = freeze_reg;

endmodule
