// rk_ctl cover points

`include "rk_regs.vh"

module rk_ctl_cov (
    input logic        clk,
    input logic        rst_n,
    input logic        dp_rst_n,
    input logic        s_axil_awvalid,
    input logic        s_axil_wvalid,
    input logic        s_axil_arvalid,
    input logic        write_fire,
    input logic [11:0] write_addr,
    input logic        read_fire,
    input logic [11:0] read_addr,
    input logic        cmd_write,
    input logic        tr_valid,
    input logic        cd_swap_pend,
    input logic [ 7:0] cd_swap_tag,
    input logic        cd_swap_done,
    input logic        mimo_swap_pend,
    input logic [ 7:0] mimo_swap_tag,
    input logic        mimo_swap_done,
    input logic        upd_swap_req,
    input logic        tap_met
);

  // Start as after a long reset, because the first cycles must not look like a reset edge
  logic       traffic = 1'b0;
  logic       hw_reset_prev = 1'b1;
  logic       dp_reset_prev = 1'b1;
  logic       hw_reset_mid = 1'b0;
  logic       dp_reset_mid = 1'b0;
  logic       joint_cd_done;
  logic [7:0] joint_tag;
  logic [2:0] w_read_age;

  wire        hw_reset_start = !rst_n && !hw_reset_prev;
  wire        dp_reset_start = rst_n && !dp_rst_n && !dp_reset_prev;

  // Track traffic since the datapath left reset
  always_ff @(posedge clk) begin
    if (!dp_rst_n) traffic <= 1'b0;
    else if (tr_valid) traffic <= 1'b1;
  end

  // Remember a reset that began in traffic until the first cycle after it
  always_ff @(posedge clk) begin
    hw_reset_prev <= !rst_n;
    dp_reset_prev <= !dp_rst_n;
    if (hw_reset_start) hw_reset_mid <= traffic;
    else if (rst_n && !hw_reset_prev) hw_reset_mid <= 1'b0;
    if (dp_reset_start) dp_reset_mid <= traffic;
    else if (dp_rst_n && !dp_reset_prev) dp_reset_mid <= 1'b0;
  end

  // Remember a CD swap taken while a weight swap waits on the same tag
  always_ff @(posedge clk) begin
    if (!rst_n || !dp_rst_n) begin
      joint_cd_done <= 1'b0;
    end else if (cd_swap_done && mimo_swap_pend && cd_swap_tag == mimo_swap_tag) begin
      joint_cd_done <= 1'b1;
      joint_tag <= cd_swap_tag;
    end else if (mimo_swap_done) begin
      joint_cd_done <= 1'b0;
    end
  end

  // Age the W_DATA reads until their value returns
  always_ff @(posedge clk) begin
    w_read_age <= {w_read_age[1:0], read_fire && read_addr == `RK_REG_W_DATA};
  end

  wire access = s_axil_awvalid || s_axil_wvalid || s_axil_arvalid;

  // Swaps of both kinds in one block
  joint_swap :
  cover property (@(posedge clk) disable iff (!rst_n)
      mimo_swap_done && joint_cd_done && mimo_swap_tag == joint_tag);

  // Accesses against a swap of the same register
  cd_data_write_in_swap :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_fire && write_addr == `RK_REG_CD_DATA && cd_swap_pend);

  cd_data_read_in_swap :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_fire && read_addr == `RK_REG_CD_DATA && cd_swap_pend);

  w_data_write_in_swap :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_fire && write_addr == `RK_REG_W_DATA && mimo_swap_pend);

  w_data_read_at_swap :
  cover property (@(posedge clk) disable iff (!rst_n) (|w_read_age) && mimo_swap_done);

  tap_read_at_swap :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(tap_met));

  cmd_with_upd_swap :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_write && upd_swap_req);

  // Resets in mid-traffic
  hw_reset_in_traffic :
  cover property (@(posedge clk) hw_reset_start && traffic);

  dp_reset_in_traffic :
  cover property (@(posedge clk) dp_reset_start && traffic);

  // Accesses in the first cycle after a reset in mid-traffic
  access_after_hw_reset :
  cover property (@(posedge clk) rst_n && hw_reset_prev && hw_reset_mid && access);

  access_after_dp_reset :
  cover property (@(posedge clk) rst_n && dp_rst_n && dp_reset_prev && dp_reset_mid && access);

endmodule

bind rk_ctl rk_ctl_cov u_rk_ctl_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .dp_rst_n      (dp_rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_arvalid(s_axil_arvalid),
    .write_fire    (write_fire),
    .write_addr    (write_addr),
    .read_fire     (read_fire),
    .read_addr     (read_addr),
    .cmd_write     (cmd_write),
    .tr_valid      (tr_valid),
    .cd_swap_pend  (cd_swap_pend),
    .cd_swap_tag   (cd_swap_tag),
    .cd_swap_done  (cd_swap_done),
    .mimo_swap_pend(mimo_swap_pend),
    .mimo_swap_tag (mimo_swap_tag),
    .mimo_swap_done(mimo_swap_done),
    .upd_swap_req  (upd_swap_req),
    .tap_met       (tap_met)
);

module rk_ctl_status_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       count_clear,
    input logic [8:0] status_clear,
    input logic [8:0] status_set,
    input logic       ev_frame_loss,
    input logic       ev_llr_block,
    input logic       ev_block
);

  // Register writes against a hardware update of the same register
  status_clear_at_set :
  cover property (@(posedge clk) disable iff (!rst_n) |(status_clear & status_set));

  count_clear_at_event :
  cover property (@(posedge clk) disable iff (!rst_n)
      count_clear && (ev_frame_loss || ev_llr_block || ev_block));

endmodule

bind rk_ctl_status rk_ctl_status_cov u_rk_ctl_status_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .count_clear  (count_clear),
    .status_clear (status_clear),
    .status_set   (status_set),
    .ev_frame_loss(ev_frame_loss),
    .ev_llr_block (ev_llr_block),
    .ev_block     (ev_block)
);
