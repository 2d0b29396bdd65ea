// rk_rx cover points

module rk_rx_cov (
    input logic       clk,
    input logic       dp_rst_n,
    input logic       tr_valid,
    input logic [1:0] tr_beat,
    input logic [7:0] tr_tag,
    input logic       tr_stuff_event,
    input logic       tr_slip_event,
    input logic       cpr_valid,
    input logic [1:0] cpr_beat,
    input logic [7:0] cpr_tag,
    input logic       cpr_frame_lock,
    input logic [6:0] cpr_frame_sym,
    input logic [7:0] cpr_frame_ref_tag
);

  // A stuff or slip moves the interpolant that leaves as symbol 36 of its own block
  localparam int EVENT_SYMBOL = 36;
  localparam int TRAIN_SYMBOLS = 240;

  logic [255:0] stuff_mark;
  logic [255:0] slip_mark;

  // Mark the blocks of rk_tr that carried an event
  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      stuff_mark <= '0;
      slip_mark  <= '0;
    end else begin
      if (tr_valid && tr_beat == 2'd0) begin
        stuff_mark[tr_tag] <= tr_stuff_event;
        slip_mark[tr_tag]  <= tr_slip_event;
      end else begin
        if (tr_stuff_event) stuff_mark[tr_tag] <= 1'b1;
        if (tr_slip_event) slip_mark[tr_tag] <= 1'b1;
      end
    end
  end

  // Place the moved symbol in the frame of the block at the rk_cpr output
  wire [6:0] frame_block = cpr_tag[6:0] - cpr_frame_ref_tag[6:0];
  int position;
  assign position = 120 * int'(frame_block) + EVENT_SYMBOL - int'(cpr_frame_sym);
  wire on_training = cpr_valid && cpr_beat == 2'd0 && cpr_frame_lock &&
      frame_block < 7'd3 && position >= 0 && position < TRAIN_SYMBOLS;

  // Timing events on a training block
  stuff_on_training :
  cover property (@(posedge clk) disable iff (!dp_rst_n) on_training && stuff_mark[cpr_tag]);

  slip_on_training :
  cover property (@(posedge clk) disable iff (!dp_rst_n) on_training && slip_mark[cpr_tag]);

endmodule

bind rk_rx rk_rx_cov u_rk_rx_cov (
    .clk              (clk),
    .dp_rst_n         (dp_rst_n),
    .tr_valid         (tr_valid),
    .tr_beat          (tr_beat),
    .tr_tag           (tr_tag),
    .tr_stuff_event   (tr_stuff_event),
    .tr_slip_event    (tr_slip_event),
    .cpr_valid        (cpr_valid),
    .cpr_beat         (cpr_beat),
    .cpr_tag          (cpr_tag),
    .cpr_frame_lock   (cpr_frame_lock),
    .cpr_frame_sym    (cpr_frame_sym),
    .cpr_frame_ref_tag(cpr_frame_ref_tag)
);
