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
    output wire [256/BLOCK_BEATS*14-1:0] step_im
);

  localparam WORD_W = 14;
  localparam BF = 256 / BLOCK_BEATS;
  localparam WORDS = SLOTS * 4 * BLOCK_BEATS;
  localparam STEP_W = WORD_W + 1;

  genvar word;
  genvar index;

  // Gradient beats, index [(slot*4 + entry)*B + beat]
  reg [BF*WORD_W-1:0] grad_re[0:WORDS-1];
  reg [BF*WORD_W-1:0] grad_im[0:WORDS-1];

  localparam SLOT_W = $clog2(SLOTS);
  localparam SELECT_W = SLOT_W + 2 + ((BLOCK_BEATS == 1) ? 0 : 2);

  wire [SELECT_W-1:0] write_select;
  wire [SELECT_W-1:0] read_select;
  wire [BF*WORD_W-1:0] read_re;
  wire [BF*WORD_W-1:0] read_im;
  wire [   STEP_W-1:0] half;

  generate
    if (BLOCK_BEATS == 1) begin : g_select_full
      assign write_select = {in_slot[SLOT_W-1:0], in_entry};
      assign read_select  = {rd_slot[SLOT_W-1:0], rd_entry};
    end else begin : g_select_reduced
      assign write_select = {in_slot[SLOT_W-1:0], in_entry, in_beat};
      assign read_select  = {rd_slot[SLOT_W-1:0], rd_entry, rd_beat};
    end
  endgenerate

  // Store a beat as it leaves the transform
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      localparam [SELECT_W-1:0] WORD = word;
      always @(posedge clk) begin
        if (in_valid && (write_select == WORD)) begin
          grad_re[word] <= in_re;
          grad_im[word] <= in_im;
        end
      end
    end
  endgenerate

  assign read_re = grad_re[read_select];
  assign read_im = grad_im[read_select];
  assign half = (mu_shift == 4'd0) ? {STEP_W{1'b0}} : ({{(STEP_W - 1) {1'b0}}, 1'b1} << (mu_shift - 4'd1));

  // Round half up after the shift by mu
  generate
    for (index = 0; index < BF; index = index + 1) begin : g_step
      wire signed [STEP_W-1:0] grad_re_ext;
      wire signed [STEP_W-1:0] grad_im_ext;
      wire signed [STEP_W-1:0] sum_re;
      wire signed [STEP_W-1:0] sum_im;
      // The step always fits the word, so the top bit is dropped
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [STEP_W-1:0] shifted_re;
      wire signed [STEP_W-1:0] shifted_im;
      /* verilator lint_on UNUSEDSIGNAL */
      reg         [WORD_W-1:0] step_re_reg;
      reg         [WORD_W-1:0] step_im_reg;

      assign grad_re_ext = {read_re[index*WORD_W+WORD_W-1], read_re[index*WORD_W+:WORD_W]};
      assign grad_im_ext = {read_im[index*WORD_W+WORD_W-1], read_im[index*WORD_W+:WORD_W]};
      assign sum_re = grad_re_ext + half;
      assign sum_im = grad_im_ext + half;
      assign shifted_re = sum_re >>> mu_shift;
      assign shifted_im = sum_im >>> mu_shift;

      always @(posedge clk) begin
        step_re_reg <= shifted_re[WORD_W-1:0];
        step_im_reg <= shifted_im[WORD_W-1:0];
      end

      assign step_re[index*WORD_W+:WORD_W] = step_re_reg;
      assign step_im[index*WORD_W+:WORD_W] = step_im_reg;
    end
  endgenerate

endmodule
