// rk_sync cover points

module rk_sync_cov (
    input logic clk,
    input logic rst_n,
    input logic exchange_valid,
    input logic frame_lock,
    input logic frame_conf,
    input logic frame_loss_event,
    input logic det_drop
);

  // Detection on the crossed outputs
  crossed_detection :
  cover property (@(posedge clk) disable iff (!rst_n) exchange_valid);

  // Lock held before its confirmation
  unconfirmed_lock :
  cover property (@(posedge clk) disable iff (!rst_n) frame_lock && !frame_conf);

  // Unconfirmed lock withdrawn
  withdrawn_lock :
  cover property (@(posedge clk) disable iff (!rst_n) det_drop && frame_loss_event);

endmodule

bind rk_sync rk_sync_cov u_rk_sync_cov (
    .clk             (clk),
    .rst_n           (rst_n),
    .exchange_valid  (exchange_valid),
    .frame_lock      (frame_lock),
    .frame_conf      (frame_conf),
    .frame_loss_event(frame_loss_event),
    .det_drop        (det_drop)
);
