// rk_cpr_line proof harness

module cpr_line #(
    parameter SY = 1,
    parameter BLOCK_BEATS = 4,
    parameter DELAY_BLOCKS = 3
) (
    input wire            clk,
    input wire            rst_n,
    input wire            in_valid,
    input wire [     7:0] in_tag,
    input wire [     1:0] in_beat,
    input wire [    16:0] in_rest,
    input wire [SY*12-1:0] in_x_re,
    input wire [     1:0] in_offset_x
);

  localparam LABEL_W = 27;

  wire               out_valid;
  wire [LABEL_W-1:0] out_label;
  wire [  SY*12-1:0] out_x_re;

  rk_cpr_line #(
      .SY          (SY),
      .BLOCK_BEATS (BLOCK_BEATS),
      .DELAY_BLOCKS(DELAY_BLOCKS),
      .LABEL_W     (LABEL_W)
  ) u_line (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_label     ({in_tag, in_beat, in_rest}),
      .in_x_re      (in_x_re),
      .in_x_im      ({(SY * 12) {1'b0}}),
      .in_y_re      ({(SY * 12) {1'b0}}),
      .in_y_im      ({(SY * 12) {1'b0}}),
      .in_phase_x   ({(SY * 16) {1'b0}}),
      .in_phase_y   ({(SY * 16) {1'b0}}),
      .in_psi_x     ({(SY * 9) {1'b0}}),
      .in_psi_y     ({(SY * 9) {1'b0}}),
      .in_offset_x  (in_offset_x),
      .in_offset_y  (2'd0),
      .start_set_x  (1'b0),
      .start_value_x(2'd0),
      .start_tag_x  (8'd0),
      .start_set_y  (1'b0),
      .start_value_y(2'd0),
      .start_tag_y  (8'd0),
      .out_valid    (out_valid),
      .out_label    (out_label),
      .out_x_re     (out_x_re),
      .out_x_im     (),
      .out_y_re     (),
      .out_y_im     (),
      .out_dec_x    (),
      .out_dec_y    (),
      .out_phase_x  (),
      .out_phase_y  (),
      .out_psi_x    (),
      .out_psi_y    (),
      .out_jump_x   (),
      .out_jump_y   ()
  );

  // Start in reset
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
  end

  // Beats enter in order with consecutive tags, as rk_cpr_chk asserts at the output of rk_cpr
  localparam [1:0] LAST_BEAT = BLOCK_BEATS - 1;

  reg       entered_reg;
  reg [7:0] next_tag_reg;
  reg [1:0] next_beat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      entered_reg   <= 1'b0;
      next_beat_reg <= 2'd0;
    end else if (in_valid) begin
      entered_reg   <= 1'b1;
      next_beat_reg <= (in_beat == LAST_BEAT) ? 2'd0 : in_beat + 2'd1;
      next_tag_reg  <= (in_beat == LAST_BEAT) ? in_tag + 8'd1 : in_tag;
    end
  end

  always @(*) begin
    if (started_reg && rst_n && in_valid) begin
      assume (in_beat == next_beat_reg);
      assume (!entered_reg || in_tag == next_tag_reg);
    end
  end

  // Keep the beat that enters alongside the beat that leaves
  reg [7:0] in_tag_reg;
  reg [1:0] in_beat_reg;
  reg [7:0] out_tag_reg;
  reg [1:0] out_beat_reg;

  always @(posedge clk) begin
    in_tag_reg   <= in_tag;
    in_beat_reg  <= in_beat;
    out_tag_reg  <= in_tag_reg - DELAY_BLOCKS;
    out_beat_reg <= in_beat_reg;
  end

  // A beat leaves as the beat of the same place DELAY_BLOCKS blocks later enters
  always @(*) begin
    if (started_reg && rst_n && out_valid) begin
      assert (out_label[LABEL_W-1-:8] == out_tag_reg);
      assert (out_label[LABEL_W-9-:2] == out_beat_reg);
    end
  end

endmodule
