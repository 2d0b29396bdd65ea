// rk_cpr assertions

module rk_cpr_chk #(
    parameter BLOCK_BEATS = 1
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           s_valid,
    input logic [                    1:0] s_beat,
    input logic                           m_valid,
    input logic [                    1:0] m_beat,
    input logic [                    7:0] m_tag,
    input logic [                    1:0] slip_event,
    input logic [(120/BLOCK_BEATS)*9-1:0] unwrapped_x,
    input logic [(120/BLOCK_BEATS)*9-1:0] unwrapped_y,
    input logic                           unwrapped_valid_x,
    input logic                           unwrapped_valid_y,
    input logic                           unwrapped_jump_x,
    input logic                           unwrapped_jump_y,
    input logic [(120/BLOCK_BEATS)*9-1:0] fixed_x,
    input logic [(120/BLOCK_BEATS)*9-1:0] fixed_y,
    input logic                           line_valid,
    input logic                           fixed_jump_x,
    input logic                           fixed_jump_y
);

  localparam SY = 120 / BLOCK_BEATS;
  localparam [1:0] LAST_BEAT = 2'(BLOCK_BEATS - 1);

  logic [8:0] last_x;
  logic [8:0] last_y;
  logic       seen_x;
  logic       seen_y;
  int         slips_x;
  int         slips_y;
  int         jumps_x;
  int         jumps_y;
  logic [8:0] fixed_last_x;
  logic [8:0] fixed_last_y;
  logic       fixed_seen;
  int         starts_x;
  int         starts_y;
  logic [1:0] next_beat;
  logic [7:0] next_tag;
  logic       started;

  // A step of more than 45 degrees between neighbours is a jump
  function automatic logic steady(input logic [SY*9-1:0] psi, input logic [8:0] previous,
                                  input logic check_first);
    logic [8:0] step;
    steady = 1'b1;
    for (int n = 0; n < SY; n++) begin
      step = psi[n*9+:9] - ((n == 0) ? previous : psi[(n-1)*9+:9]);
      if ((n > 0 || check_first) && ($signed(step) > 64 || $signed(step) < -64)) begin
        steady = 1'b0;
      end
    end
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_x  <= 1'b0;
      seen_y  <= 1'b0;
      slips_x <= 0;
      slips_y <= 0;
      jumps_x <= 0;
      jumps_y <= 0;
    end else begin
      if (unwrapped_valid_x) begin
        last_x <= unwrapped_x[(SY-1)*9+:9];
        seen_x <= 1'b1;
        if (unwrapped_jump_x) jumps_x <= jumps_x + 1;
      end
      if (unwrapped_valid_y) begin
        last_y <= unwrapped_y[(SY-1)*9+:9];
        seen_y <= 1'b1;
        if (unwrapped_jump_y) jumps_y <= jumps_y + 1;
      end
      if (slip_event[0]) slips_x <= slips_x + 1;
      if (slip_event[1]) slips_y <= slips_y + 1;
    end
  end

  // Track the output of the delay line
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fixed_seen <= 1'b0;
      starts_x   <= 0;
      starts_y   <= 0;
    end else if (line_valid) begin
      fixed_last_x <= fixed_x[(SY-1)*9+:9];
      fixed_last_y <= fixed_y[(SY-1)*9+:9];
      fixed_seen   <= 1'b1;
      if (fixed_jump_x) starts_x <= starts_x + 1;
      if (fixed_jump_y) starts_y <= starts_y + 1;
    end
  end

  // The corrected phase turns only at the located start of a counted slip
  fixed_steady_x :
  assert property (@(posedge clk) disable iff (!rst_n) line_valid |-> steady(
      fixed_x, fixed_last_x, fixed_seen && !fixed_jump_x
  ))
  else $error("rk_cpr: corrected phase of X jumped without a slip");

  fixed_steady_y :
  assert property (@(posedge clk) disable iff (!rst_n) line_valid |-> steady(
      fixed_y, fixed_last_y, fixed_seen && !fixed_jump_y
  ))
  else $error("rk_cpr: corrected phase of Y jumped without a slip");

  start_counted_x :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_valid && fixed_jump_x |-> starts_x < slips_x)
  else $error("rk_cpr: X turned in the line without a counted slip");

  start_counted_y :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_valid && fixed_jump_y |-> starts_y < slips_y)
  else $error("rk_cpr: Y turned in the line without a counted slip");

  // The unwrapped phase never jumps without a counted slip
  unwrap_steady_x :
  assert property (@(posedge clk) disable iff (!rst_n) unwrapped_valid_x |-> steady(
      unwrapped_x, last_x, seen_x && !unwrapped_jump_x
  ))
  else $error("rk_cpr: unwrapped phase of X jumped without a slip");

  unwrap_steady_y :
  assert property (@(posedge clk) disable iff (!rst_n) unwrapped_valid_y |-> steady(
      unwrapped_y, last_y, seen_y && !unwrapped_jump_y
  ))
  else $error("rk_cpr: unwrapped phase of Y jumped without a slip");

  jump_counted_x :
  assert property (@(posedge clk) disable iff (!rst_n)
      unwrapped_valid_x && unwrapped_jump_x |-> jumps_x < slips_x)
  else $error("rk_cpr: X offset changed without a counted slip");

  jump_counted_y :
  assert property (@(posedge clk) disable iff (!rst_n)
      unwrapped_valid_y && unwrapped_jump_y |-> jumps_y < slips_y)
  else $error("rk_cpr: Y offset changed without a counted slip");

  // Output beats keep their order and tags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started   <= 1'b0;
      next_beat <= 2'd0;
      next_tag  <= 8'd0;
    end else if (m_valid) begin
      started   <= 1'b1;
      next_beat <= (m_beat == LAST_BEAT) ? 2'd0 : m_beat + 2'd1;
      next_tag  <= (m_beat == LAST_BEAT) ? m_tag + 8'd1 : m_tag;
    end
  end

  beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && started |-> m_beat == next_beat && m_tag == next_tag)
  else $error("rk_cpr: output beat out of order");

  input_beat_range :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |-> s_beat <= LAST_BEAT)
  else $error("rk_cpr: input beat out of range");

endmodule

bind rk_cpr rk_cpr_chk #(
    .BLOCK_BEATS(BLOCK_BEATS)
) u_rk_cpr_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_valid          (s_valid),
    .s_beat           (s_beat),
    .m_valid          (m_valid),
    .m_beat           (m_beat),
    .m_tag            (m_tag),
    .slip_event       (slip_event),
    .unwrapped_x      (unwrapped_x),
    .unwrapped_y      (unwrapped_y),
    .unwrapped_valid_x(unwrapped_valid_x),
    .unwrapped_valid_y(unwrapped_valid_y),
    .unwrapped_jump_x (unwrapped_jump_x),
    .unwrapped_jump_y (unwrapped_jump_y),
    .fixed_x          (fixed_x),
    .fixed_y          (fixed_y),
    .line_valid       (line_valid),
    .fixed_jump_x     (fixed_jump_x),
    .fixed_jump_y     (fixed_jump_y)
);

// Slip delay line order
module rk_cpr_line_chk #(
    parameter DELAY_BLOCKS = 28,
    parameter LABEL_W = 27
) (
    input logic               clk,
    input logic               rst_n,
    input logic [LABEL_W-1:0] in_label,
    input logic               out_valid,
    input logic [LABEL_W-1:0] out_label
);

  // A beat leaves as the beat of its place DELAY_BLOCKS blocks later enters
  a_line_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_label[LABEL_W-1-:8] == 8'($past(in_label[LABEL_W-1-:8], 2) - DELAY_BLOCKS) &&
      out_label[LABEL_W-9-:2] == $past(in_label[LABEL_W-9-:2], 2))
  else $error("rk_cpr_line: tag %0d left the line out of place", out_label[LABEL_W-1-:8]);

endmodule

bind rk_cpr_line rk_cpr_line_chk #(
    .DELAY_BLOCKS(DELAY_BLOCKS),
    .LABEL_W     (LABEL_W)
) u_rk_cpr_line_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_label (in_label),
    .out_valid(out_valid),
    .out_label(out_label)
);

// Slip offset queue of the unwrap
module rk_cpr_unwrap_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       offset_set,
    input logic       apply_now,
    input logic [4:0] slot_count_reg
);

  // Decisions are two blocks apart and reach the unwrap before their own block,
  // so at most 16 offsets wait
  offset_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      offset_set && !apply_now |-> slot_count_reg < 5'd16)
  else $error("rk_cpr_unwrap: slip offset queue overflowed");

endmodule

bind rk_cpr_unwrap rk_cpr_unwrap_chk u_rk_cpr_unwrap_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .offset_set    (offset_set),
    .apply_now     (apply_now),
    .slot_count_reg(slot_count_reg)
);
