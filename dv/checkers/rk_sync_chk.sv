// rk_sync assertions

module rk_sync_chk #(
    parameter BLOCK_BEATS = 1
) (
    input logic       clk,
    input logic       rst_n,
    input logic       s_valid,
    input logic [1:0] s_beat,
    input logic       frame_lock,
    input logic       frame_conf,
    input logic [6:0] frame_sym,
    input logic       frame_event,
    input logic       frame_miss_event,
    input logic       frame_loss_event,
    input logic       freq_upd,
    input logic       det_valid,
    input logic [6:0] det_sym,
    input logic       det_confirm,
    input logic       det_drop,
    input logic       det_peak_valid,
    input logic [7:0] det_peak_tag,
    input logic       det_frame_valid,
    input logic [7:0] det_frame_tag,
    input logic       exchange_valid
);

  localparam [1:0] LAST_BEAT = 2'(BLOCK_BEATS - 1);

  // Lock moves only at a block boundary
  lock_at_block :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      frame_lock
  ) |-> $past(
      s_valid && s_beat == 2'd0
  ))
  else $error("rk_sync: frame_lock changed between blocks");

  conf_in_lock :
  assert property (@(posedge clk) disable iff (!rst_n) frame_conf |-> frame_lock)
  else $error("rk_sync: confirmed frame lock without frame lock");

  lock_position :
  assert property (@(posedge clk) disable iff (!rst_n) frame_lock |-> frame_sym <= 7'd119)
  else $error("rk_sync: frame_sym out of range");

  // One result per frame
  frame_or_miss :
  assert property (@(posedge clk) disable iff (!rst_n) !(frame_event && frame_miss_event))
  else $error("rk_sync: frame and miss in one cycle");

  loss_drops_lock :
  assert property (@(posedge clk) disable iff (!rst_n) frame_loss_event |-> !frame_event)
  else $error("rk_sync: loss together with a frame event");

  freq_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) freq_upd |=> !freq_upd)
  else $error("rk_sync: freq_upd longer than one cycle");

  // Every first detection ends in exactly one confirmation or drop
  logic outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 1'b0;
    end else if (det_valid && !det_confirm) begin
      outstanding <= 1'b1;
    end else if (det_drop || det_valid) begin
      outstanding <= 1'b0;
    end
  end

  drop_has_detection :
  assert property (@(posedge clk) disable iff (!rst_n) det_drop |-> outstanding)
  else $error("rk_sync: det_drop without a pending first detection");

  confirm_has_detection :
  assert property (@(posedge clk) disable iff (!rst_n)
      det_valid && det_confirm |-> outstanding || frame_lock)
  else $error("rk_sync: det_confirm without a first detection");

  confirm_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) det_confirm |-> det_valid)
  else $error("rk_sync: det_confirm without det_valid");

  det_position :
  assert property (@(posedge clk) disable iff (!rst_n) det_valid |-> det_sym <= 7'd119)
  else $error("rk_sync: det_sym out of range");

  det_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) det_valid |=> !det_valid)
  else $error("rk_sync: det_valid longer than one cycle");

  det_peak_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) det_peak_valid |=> !det_peak_valid)
  else $error("rk_sync: det_peak_valid longer than one cycle");

  // Every blind response follows the peak of its own detection, once
  logic       response_open;
  logic [7:0] response_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_open <= 1'b0;
      response_tag  <= 8'd0;
    end else if (det_peak_valid) begin
      response_open <= 1'b1;
      response_tag  <= det_peak_tag;
    end else if (det_frame_valid) begin
      response_open <= 1'b0;
    end
  end

  response_after_peak :
  assert property (@(posedge clk) disable iff (!rst_n)
      det_frame_valid |-> response_open && det_frame_tag == response_tag)
  else $error("rk_sync: blind response without the peak of its detection");

  exchange_with_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      exchange_valid |-> det_valid && !det_confirm)
  else $error("rk_sync: exchange request without a first detection");

  input_beat_range :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |-> s_beat <= LAST_BEAT)
  else $error("rk_sync: input beat out of range");

endmodule

bind rk_sync rk_sync_chk #(
    .BLOCK_BEATS(BLOCK_BEATS)
) u_rk_sync_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_valid         (s_valid),
    .s_beat          (s_beat),
    .frame_lock      (frame_lock),
    .frame_conf      (frame_conf),
    .frame_sym       (frame_sym),
    .frame_event     (frame_event),
    .frame_miss_event(frame_miss_event),
    .frame_loss_event(frame_loss_event),
    .freq_upd        (freq_upd),
    .det_peak_tag    (det_peak_tag),
    .det_frame_valid (det_frame_valid),
    .det_frame_tag   (det_frame_tag),
    .det_valid       (det_valid),
    .det_sym         (det_sym),
    .det_confirm     (det_confirm),
    .det_drop        (det_drop),
    .det_peak_valid  (det_peak_valid),
    .exchange_valid  (exchange_valid)
);
