// Slip correction delay line

module rk_cpr_line #(
    parameter SY = 120,
    parameter BLOCK_BEATS = 1,
    parameter DELAY_BLOCKS = 28,
    parameter LABEL_W = 27
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               in_valid,
    input  wire [LABEL_W-1:0] in_label,
    input  wire [  SY*12-1:0] in_x_re,
    input  wire [  SY*12-1:0] in_x_im,
    input  wire [  SY*12-1:0] in_y_re,
    input  wire [  SY*12-1:0] in_y_im,
    input  wire [  SY*16-1:0] in_phase_x,
    input  wire [  SY*16-1:0] in_phase_y,
    input  wire [   SY*9-1:0] in_psi_x,
    input  wire [   SY*9-1:0] in_psi_y,
    input  wire [        1:0] in_offset_x,
    input  wire [        1:0] in_offset_y,
    input  wire               start_set_x,
    input  wire [        1:0] start_value_x,
    input  wire [        7:0] start_tag_x,
    input  wire               start_set_y,
    input  wire [        1:0] start_value_y,
    input  wire [        7:0] start_tag_y,
    output reg                out_valid,
    output reg  [LABEL_W-1:0] out_label,
    output reg  [  SY*12-1:0] out_x_re,
    output reg  [  SY*12-1:0] out_x_im,
    output reg  [  SY*12-1:0] out_y_re,
    output reg  [  SY*12-1:0] out_y_im,
    output reg  [   SY*4-1:0] out_dec_x,
    output reg  [   SY*4-1:0] out_dec_y,
    output reg  [  SY*16-1:0] out_phase_x,
    output reg  [  SY*16-1:0] out_phase_y,
    output reg  [   SY*9-1:0] out_psi_x,
    output reg  [   SY*9-1:0] out_psi_y,
    output reg                out_jump_x,
    output reg                out_jump_y
);

  localparam SYM_W = 12;
  localparam DEPTH = DELAY_BLOCKS * BLOCK_BEATS;
  localparam POL_W = 2 * SY * SYM_W + SY * 16 + SY * 9 + 2;
  localparam LINE_W = LABEL_W + 2 * POL_W;
  localparam TAG_W = 8;

  reg  [  DEPTH-1:0] full_reg;
  wire [ LINE_W-1:0] pop_reg;
  reg                pop_valid_reg;

  wire [ LINE_W-1:0] line_in;
  wire [LABEL_W-1:0] pop_label;
  wire [  POL_W-1:0] pop_x;
  wire [  POL_W-1:0] pop_y;
  wire [  TAG_W-1:0] pop_tag;
  wire               pop_first;
  wire               pop_qam16;

  localparam PTR_W = $clog2(DEPTH);
  localparam integer LAST = DEPTH - 1;

  reg  [  PTR_W-1:0] ptr_reg;

  // Pack one beat
  assign line_in = {
    in_label,
    in_x_re,
    in_x_im,
    in_phase_x,
    in_psi_x,
    in_offset_x,
    in_y_re,
    in_y_im,
    in_phase_y,
    in_psi_y,
    in_offset_y
  };

  // Write the newest beat over the oldest, which is read in the same cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      ptr_reg <= {PTR_W{1'b0}};
    end else if (in_valid) begin
      ptr_reg <= (ptr_reg == LAST[PTR_W-1:0]) ? {PTR_W{1'b0}} : ptr_reg + 1'b1;
    end
  end

  rk_ram #(
      .WIDTH (LINE_W),
      .ADDR_W(PTR_W),
      .DEPTH (DEPTH)
  ) u_line (
      .clk    (clk),
      .wr_en  (in_valid),
      .wr_addr(ptr_reg),
      .wr_data(line_in),
      .rd_en  (in_valid),
      .rd_addr(ptr_reg),
      .rd_data(pop_reg)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      full_reg <= {DEPTH{1'b0}};
      pop_valid_reg <= 1'b0;
    end else begin
      pop_valid_reg <= in_valid & full_reg[DEPTH-1];
      if (in_valid) begin
        full_reg <= {full_reg[DEPTH-2:0], 1'b1};
      end
    end
  end

  assign {pop_label, pop_x, pop_y} = pop_reg;
  assign pop_tag = pop_label[LABEL_W-1-:TAG_W];
  assign pop_first = pop_label[LABEL_W-TAG_W-1-:2] == 2'd0;
  assign pop_qam16 = pop_label[0];

  // Turn each polarization by its own fix
  wire [SY*SYM_W-1:0] turned_x_re;
  wire [SY*SYM_W-1:0] turned_x_im;
  wire [SY*SYM_W-1:0] turned_y_re;
  wire [SY*SYM_W-1:0] turned_y_im;
  wire [    SY*4-1:0] turned_dec_x;
  wire [    SY*4-1:0] turned_dec_y;
  wire [   SY*16-1:0] turned_phase_x;
  wire [   SY*16-1:0] turned_phase_y;
  wire [    SY*9-1:0] turned_psi_x;
  wire [    SY*9-1:0] turned_psi_y;
  wire                apply_x;
  wire                apply_y;

  rk_cpr_line_fix #(
      .SY(SY)
  ) u_fix_x (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (pop_valid_reg),
      .in_first   (pop_first),
      .in_tag     (pop_tag),
      .in_qam16   (pop_qam16),
      .in_data    (pop_x),
      .start_set  (start_set_x),
      .start_value(start_value_x),
      .start_tag  (start_tag_x),
      .out_re     (turned_x_re),
      .out_im     (turned_x_im),
      .out_dec    (turned_dec_x),
      .out_phase  (turned_phase_x),
      .out_psi    (turned_psi_x),
      .out_apply  (apply_x)
  );

  rk_cpr_line_fix #(
      .SY(SY)
  ) u_fix_y (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (pop_valid_reg),
      .in_first   (pop_first),
      .in_tag     (pop_tag),
      .in_qam16   (pop_qam16),
      .in_data    (pop_y),
      .start_set  (start_set_y),
      .start_value(start_value_y),
      .start_tag  (start_tag_y),
      .out_re     (turned_y_re),
      .out_im     (turned_y_im),
      .out_dec    (turned_dec_y),
      .out_phase  (turned_phase_y),
      .out_psi    (turned_psi_y),
      .out_apply  (apply_y)
  );

  // Register the corrected beat
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      out_jump_x <= 1'b0;
      out_jump_y <= 1'b0;
    end else begin
      out_valid  <= pop_valid_reg;
      out_jump_x <= pop_valid_reg & apply_x;
      out_jump_y <= pop_valid_reg & apply_y;
    end
  end

  always @(posedge clk) begin
    out_label   <= pop_label;
    out_x_re    <= turned_x_re;
    out_x_im    <= turned_x_im;
    out_y_re    <= turned_y_re;
    out_y_im    <= turned_y_im;
    out_dec_x   <= turned_dec_x;
    out_dec_y   <= turned_dec_y;
    out_phase_x <= turned_phase_x;
    out_phase_y <= turned_phase_y;
    out_psi_x   <= turned_psi_x;
    out_psi_y   <= turned_psi_y;
  end

endmodule
