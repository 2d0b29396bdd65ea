// Fine frequency from the reference symbols

`include "rk_defs.vh"
`include "rk_sync_tab.vh"

module rk_sync_fine #(
    parameter SY = 120,
    parameter BLOCK_BEATS = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    input  wire [      1:0] s_beat,
    input  wire             s_restart,
    input  wire             s_hold,
    input  wire             frame_lock,
    input  wire [      6:0] frame_sym,
    input  wire [      7:0] frame_ref_tag,
    input  wire             in_valid,
    input  wire [      7:0] in_tag,
    input  wire [      1:0] in_beat,
    input  wire [SY*12-1:0] in_x_re,
    input  wire [SY*12-1:0] in_x_im,
    input  wire [SY*12-1:0] in_y_re,
    input  wire [SY*12-1:0] in_y_im,
    output reg              fine_start,
    output wire [     25:0] fine_re,
    output wire [     25:0] fine_im,
    output reg  [      7:0] fine_tag
);

  localparam SYM_W = 12;
  localparam signed [8:0] SY_POSITION = {2'b00, SY[6:0]};
  localparam [7:0] SY_INDEX = {1'b0, SY[6:0]};
  localparam TAG_W = 8;
  localparam [1:0] LAST_BEAT = (BLOCK_BEATS == 4) ? 2'd3 : 2'd0;
  localparam [TAG_W-1:0] FREQ_EFFECT = `RK_EP_FREQ;

  genvar n;

  // Take the block context with beat 0, a flagged block as if unlocked
  localparam GROUPS = (SY + 15) / 16;
  localparam [255:0] REF_X = `RK_SYNC_REF_X;
  localparam [255:0] REF_Y = `RK_SYNC_REF_Y;

  reg             ctx_lock_reg;
  reg [      6:0] ctx_sym_reg;
  reg [TAG_W-1:0] ctx_ref_reg;
  reg             ref_lock_reg;
  reg [      6:0] ref_sym_reg;
  reg [TAG_W-1:0] ref_ref_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_lock_reg <= 1'b0;
      ctx_sym_reg  <= 7'd0;
      ctx_ref_reg  <= {TAG_W{1'b0}};
    end else if (s_valid && s_beat == 2'd0) begin
      ctx_lock_reg <= frame_lock & ~s_restart & ~s_hold;
      ctx_sym_reg  <= frame_sym;
      ctx_ref_reg  <= frame_ref_tag;
    end
  end

  // Beat 0 uses the values sampled with it, later beats the held ones
  wire             beat0_reg = in_beat == 2'd0;
  wire             use_lock = beat0_reg ? ctx_lock_reg : ref_lock_reg;
  wire [      6:0] use_sym = beat0_reg ? ctx_sym_reg : ref_sym_reg;
  wire [TAG_W-1:0] use_ref = beat0_reg ? ctx_ref_reg : ref_ref_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_lock_reg <= 1'b0;
      ref_sym_reg  <= 7'd0;
      ref_ref_reg  <= {TAG_W{1'b0}};
    end else if (in_valid) begin
      ref_lock_reg <= use_lock;
      ref_sym_reg  <= use_sym;
      ref_ref_reg  <= use_ref;
    end
  end

  wire signed [8:0] ref_position = {2'b00, use_sym} - {2'b00, in_beat * SY[6:0]};
  wire ref_hit = in_valid & use_lock & (ref_position >= 9'sd0) & (ref_position < SY_POSITION);
  wire [6:0] ref_block = in_tag[6:0] - use_ref[6:0];

  reg [GROUPS*4*SYM_W-1:0] ref_group_reg;
  reg [2:0] ref_group_sel_reg;
  reg ref_hit_reg;
  reg [6:0] ref_block_reg;
  reg [4*SYM_W-1:0] ref_symbol_reg;
  reg [3:0] ref_code_reg;
  reg ref_symbol_hit_reg;

  generate
    for (n = 0; n < GROUPS; n = n + 1) begin : g_ref_group
      localparam [7:0] BASE = n * 16;
      wire [7:0] index = BASE + {4'd0, ref_position[3:0]};
      wire [7:0] safe = (index < SY_INDEX) ? index : 8'd0;

      always @(posedge clk) begin
        ref_group_reg[n*4*SYM_W+:4*SYM_W] <= {
          in_x_re[safe*SYM_W+:SYM_W],
          in_x_im[safe*SYM_W+:SYM_W],
          in_y_re[safe*SYM_W+:SYM_W],
          in_y_im[safe*SYM_W+:SYM_W]
        };
      end
    end
  endgenerate

  always @(posedge clk) begin
    ref_group_sel_reg <= ref_position[6:4];
    ref_block_reg <= ref_block;
    ref_symbol_reg <= ref_group_reg[ref_group_sel_reg*4*SYM_W+:4*SYM_W];
    ref_code_reg <= {REF_Y[ref_block_reg*2+:2], REF_X[ref_block_reg*2+:2]};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_hit_reg <= 1'b0;
      ref_symbol_hit_reg <= 1'b0;
    end else begin
      ref_hit_reg <= ref_hit;
      ref_symbol_hit_reg <= ref_hit_reg;
    end
  end

  // Strip the modulation and reduce to eight bits
  function [13:0] strip_re;
    input [11:0] re;
    input [11:0] im;
    input [1:0] code;
    reg signed [13:0] part_re;
    reg signed [13:0] part_im;
    begin
      part_re  = code[0] ? -$signed({{2{re[11]}}, re}) : $signed({{2{re[11]}}, re});
      part_im  = code[1] ? -$signed({{2{im[11]}}, im}) : $signed({{2{im[11]}}, im});
      strip_re = part_re + part_im;
    end
  endfunction

  function [13:0] strip_im;
    input [11:0] re;
    input [11:0] im;
    input [1:0] code;
    reg signed [13:0] part_re;
    reg signed [13:0] part_im;
    begin
      part_re  = code[1] ? -$signed({{2{re[11]}}, re}) : $signed({{2{re[11]}}, re});
      part_im  = code[0] ? -$signed({{2{im[11]}}, im}) : $signed({{2{im[11]}}, im});
      strip_im = part_im - part_re;
    end
  endfunction

  wire [13:0] z_x_re_wide = strip_re(
      ref_symbol_reg[3*SYM_W+:SYM_W], ref_symbol_reg[2*SYM_W+:SYM_W], ref_code_reg[1:0]
  );
  wire [13:0] z_x_im_wide = strip_im(
      ref_symbol_reg[3*SYM_W+:SYM_W], ref_symbol_reg[2*SYM_W+:SYM_W], ref_code_reg[1:0]
  );
  wire [13:0] z_y_re_wide = strip_re(
      ref_symbol_reg[SYM_W+:SYM_W], ref_symbol_reg[0+:SYM_W], ref_code_reg[3:2]
  );
  wire [13:0] z_y_im_wide = strip_im(
      ref_symbol_reg[SYM_W+:SYM_W], ref_symbol_reg[0+:SYM_W], ref_code_reg[3:2]
  );
  wire [7:0] z_x_re;
  wire [7:0] z_x_im;
  wire [7:0] z_y_re;
  wire [7:0] z_y_im;

  rk_rsat #(
      .IN_W (14),
      .OUT_W(8),
      .SHIFT(4)
  ) u_z_x_re (
      .in_value (z_x_re_wide),
      .out_value(z_x_re),
      .overflow ()
  );

  rk_rsat #(
      .IN_W (14),
      .OUT_W(8),
      .SHIFT(4)
  ) u_z_x_im (
      .in_value (z_x_im_wide),
      .out_value(z_x_im),
      .overflow ()
  );

  rk_rsat #(
      .IN_W (14),
      .OUT_W(8),
      .SHIFT(4)
  ) u_z_y_re (
      .in_value (z_y_re_wide),
      .out_value(z_y_re),
      .overflow ()
  );

  rk_rsat #(
      .IN_W (14),
      .OUT_W(8),
      .SHIFT(4)
  ) u_z_y_im (
      .in_value (z_y_im_wide),
      .out_value(z_y_im),
      .overflow ()
  );

  // Multiply by the previous reference
  reg [     31:0] z_now_reg;
  reg [     31:0] z_prev_reg;
  reg             prev_ok_reg;
  reg [      6:0] prev_block_reg;
  reg [    127:0] product_reg;
  reg [      6:0] product_block_reg;
  reg [TAG_W-1:0] product_tag_reg;
  reg             product_valid_reg;
  reg             product_clear_reg;
  reg             advance_clear_reg;
  reg             sum_clear_reg;
  reg [     67:0] advance_reg;
  reg             advance_valid_reg;
  reg [      6:0] advance_block_reg;
  reg [TAG_W-1:0] advance_tag_reg;
  reg [     17:0] advance_sum_re_reg;
  reg [     17:0] advance_sum_im_reg;
  reg             sum_valid_reg;
  reg [      6:0] sum_block_reg;
  reg [TAG_W-1:0] sum_tag_reg;
  reg [     25:0] fine_re_reg;
  reg [     25:0] fine_im_reg;
  reg [      6:0] fine_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      z_now_reg <= 32'd0;
    end else if (ref_symbol_hit_reg) begin
      z_now_reg <= {z_x_re, z_x_im, z_y_re, z_y_im};
    end
  end

  // Mark the block boundary
  wire ref_done;
  wire ref_done_lock;
  wire [TAG_W-1:0] ref_done_tag;
  wire [6:0] ref_done_block;

  rk_delay_ctl #(
      .WIDTH(1),
      .DEPTH(3)
  ) u_ref_done (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (in_valid & (in_beat == LAST_BEAT)),
      .out_data(ref_done)
  );

  rk_delay #(
      .WIDTH(1 + TAG_W + 7),
      .DEPTH(3)
  ) u_ref_done_label (
      .clk     (clk),
      .in_data ({use_lock, in_tag, ref_block}),
      .out_data({ref_done_lock, ref_done_tag, ref_done_block})
  );

  wire product_go = ref_done & ref_done_lock & prev_ok_reg & (ref_done_block != 7'd0) &
      (ref_done_block == prev_block_reg + 7'd1);

  // Clear the sum on every block without a product, in step with the products
  wire clear_go = ref_done & ~product_go;

  always @(posedge clk) begin
    if (!rst_n) begin
      prev_ok_reg <= 1'b0;
      prev_block_reg <= 7'd0;
      product_valid_reg <= 1'b0;
      advance_valid_reg <= 1'b0;
      sum_valid_reg <= 1'b0;
      product_clear_reg <= 1'b0;
      advance_clear_reg <= 1'b0;
      sum_clear_reg <= 1'b0;
    end else begin
      product_valid_reg <= product_go;
      advance_valid_reg <= product_valid_reg;
      sum_valid_reg <= advance_valid_reg;
      product_clear_reg <= clear_go;
      advance_clear_reg <= product_clear_reg;
      sum_clear_reg <= advance_clear_reg;
      if (ref_done) begin
        prev_ok_reg <= ref_done_lock;
        prev_block_reg <= ref_done_block;
      end
    end
  end

  always @(posedge clk) begin
    if (ref_done) begin
      z_prev_reg <= z_now_reg;
    end
  end

  generate
    for (n = 0; n < 2; n = n + 1) begin : g_advance
      wire signed [ 7:0] now_re = z_now_reg[(1-n)*16+8+:8];
      wire signed [ 7:0] now_im = z_now_reg[(1-n)*16+:8];
      wire signed [ 7:0] prev_re = z_prev_reg[(1-n)*16+8+:8];
      wire signed [ 7:0] prev_im = z_prev_reg[(1-n)*16+:8];
      wire signed [15:0] rr = $signed(product_reg[n*64+48+:16]);
      wire signed [15:0] ii = $signed(product_reg[n*64+32+:16]);
      wire signed [15:0] ir = $signed(product_reg[n*64+16+:16]);
      wire signed [15:0] ri = $signed(product_reg[n*64+:16]);
      wire signed [15:0] mul_rr = now_re * prev_re;
      wire signed [15:0] mul_ii = now_im * prev_im;
      wire signed [15:0] mul_ir = now_im * prev_re;
      wire signed [15:0] mul_ri = now_re * prev_im;
      wire signed [16:0] adv_re = rr + ii;
      wire signed [16:0] adv_im = ir - ri;

      always @(posedge clk) begin
        product_reg[n*64+:64] <= {mul_rr, mul_ii, mul_ir, mul_ri};
        advance_reg[n*34+:34] <= {adv_re, adv_im};
      end
    end
  endgenerate

  // Add polarizations and accumulate
  always @(posedge clk) begin
    product_block_reg <= ref_done_block;
    product_tag_reg <= ref_done_tag;
    advance_block_reg <= product_block_reg;
    advance_tag_reg <= product_tag_reg;
    advance_sum_re_reg <= {advance_reg[33], advance_reg[33:17]} + {advance_reg[67], advance_reg[67:51]};
    advance_sum_im_reg <= {advance_reg[16], advance_reg[16:0]} + {advance_reg[50], advance_reg[50:34]};
    sum_block_reg <= advance_block_reg;
    sum_tag_reg <= advance_tag_reg;
  end

  wire [25:0] sum_re_wide = {{8{advance_sum_re_reg[17]}}, advance_sum_re_reg};
  wire [25:0] sum_im_wide = {{8{advance_sum_im_reg[17]}}, advance_sum_im_reg};
  wire [ 6:0] fine_count_next = fine_count_reg + 7'd1;
  wire [25:0] fine_re_next = fine_re_reg + sum_re_wide;
  wire [25:0] fine_im_next = fine_im_reg + sum_im_wide;

  always @(posedge clk) begin
    if (!rst_n) begin
      fine_count_reg <= 7'd0;
      fine_start <= 1'b0;
      fine_tag <= {TAG_W{1'b0}};
    end else begin
      fine_start <= 1'b0;
      if (sum_clear_reg) begin
        fine_count_reg <= 7'd0;
      end else if (sum_valid_reg) begin
        fine_count_reg <= fine_count_next;
        if (sum_block_reg == 7'd127 && fine_count_next == 7'd127) begin
          fine_start <= 1'b1;
          fine_tag   <= sum_tag_reg + FREQ_EFFECT;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || sum_clear_reg) begin
      fine_re_reg <= 26'd0;
      fine_im_reg <= 26'd0;
    end else if (sum_valid_reg) begin
      fine_re_reg <= fine_re_next;
      fine_im_reg <= fine_im_next;
    end
  end

  assign fine_re = fine_re_reg;
  assign fine_im = fine_im_reg;

endmodule
