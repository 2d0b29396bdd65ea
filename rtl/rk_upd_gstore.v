// Projected gradient store and step

module rk_upd_gstore #(
    parameter BLOCK_BEATS = 4,
    parameter SLOTS       = 4
) (
    input  wire                          clk,
    input  wire                          in_valid,
    // Slot bits above the store size and the beats at full width are unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                   2:0] in_slot,
    input  wire [                   1:0] in_entry,
    input  wire [                   1:0] in_beat,
    input  wire [256/BLOCK_BEATS*14-1:0] in_re,
    input  wire [256/BLOCK_BEATS*14-1:0] in_im,
    input  wire [                   2:0] rd_slot,
    input  wire [                   1:0] rd_entry,
    input  wire [                   1:0] rd_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                   3:0] mu_shift,
    output wire [256/BLOCK_BEATS*14-1:0] step_re,
    output wire [256/BLOCK_BEATS*14-1:0] step_im,
    output wire [   256/BLOCK_BEATS-1:0] step_round_re,
    output wire [   256/BLOCK_BEATS-1:0] step_round_im
);

  localparam WORD_W = 14;
  localparam BF = 256 / BLOCK_BEATS;
  localparam WORDS = SLOTS * 4 * BLOCK_BEATS;
  localparam STEP_W = WORD_W + 1;

  genvar index;

  localparam SLOT_W = $clog2(SLOTS);
  localparam SELECT_W = SLOT_W + 2 + ((BLOCK_BEATS == 1) ? 0 : 2);

  wire [   SELECT_W-1:0] write_select;
  wire [   SELECT_W-1:0] read_select;
  wire [2*BF*WORD_W-1:0] read_word;
  wire [  BF*WORD_W-1:0] read_re;
  wire [  BF*WORD_W-1:0] read_im;
  reg  [            3:0] mu_shift_reg;
  wire [            3:0] round_bit;

  generate
    if (BLOCK_BEATS == 1) begin : g_select_full
      assign write_select = {in_slot[SLOT_W-1:0], in_entry};
      assign read_select  = {rd_slot[SLOT_W-1:0], rd_entry};
    end else begin : g_select_reduced
      assign write_select = {in_slot[SLOT_W-1:0], in_entry, in_beat};
      assign read_select  = {rd_slot[SLOT_W-1:0], rd_entry, rd_beat};
    end
  endgenerate

  // Store a beat as it leaves the transform, index (slot*4 + entry)*B + beat.
  // The store must be read-first, because a beat written in the cycle of its
  // read returns the old word, as the flip-flop array did before.
  rk_ram #(
      .WIDTH (2 * BF * WORD_W),
      .ADDR_W(SELECT_W),
      .DEPTH (WORDS)
  ) u_store (
      .clk    (clk),
      .wr_en  (in_valid),
      .wr_addr(write_select),
      .wr_data({in_im, in_re}),
      .rd_en  (1'b1),
      .rd_addr(read_select),
      .rd_data(read_word)
  );

  // Take mu with its read address
  always @(posedge clk) begin
    mu_shift_reg <= mu_shift;
  end

  assign round_bit = mu_shift_reg - 4'd1;

  assign read_re = read_word[0+:BF*WORD_W];
  assign read_im = read_word[BF*WORD_W+:BF*WORD_W];

  // Shift by mu and pass the bit below the shift on its own. rk_upd_write
  // takes it as the carry of its subtraction, so rounding half up costs no
  // add of its own in this stage.
  generate
    for (index = 0; index < BF; index = index + 1) begin : g_step
      wire signed [STEP_W-1:0] grad_re_ext;
      wire signed [STEP_W-1:0] grad_im_ext;
      // The shifted gradient always fits the word, so the top bit is dropped
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [STEP_W-1:0] shifted_re;
      wire signed [STEP_W-1:0] shifted_im;
      /* verilator lint_on UNUSEDSIGNAL */

      assign grad_re_ext = {read_re[index*WORD_W+WORD_W-1], read_re[index*WORD_W+:WORD_W]};
      assign grad_im_ext = {read_im[index*WORD_W+WORD_W-1], read_im[index*WORD_W+:WORD_W]};
      assign shifted_re = grad_re_ext >>> mu_shift_reg;
      assign shifted_im = grad_im_ext >>> mu_shift_reg;

      assign step_re[index*WORD_W+:WORD_W] = shifted_re[WORD_W-1:0];
      assign step_im[index*WORD_W+:WORD_W] = shifted_im[WORD_W-1:0];
      assign step_round_re[index] = (mu_shift_reg != 4'd0) && grad_re_ext[round_bit];
      assign step_round_im[index] = (mu_shift_reg != 4'd0) && grad_im_ext[round_bit];
    end
  endgenerate

endmodule
