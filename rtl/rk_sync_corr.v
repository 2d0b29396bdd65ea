// Differential correlation of one output

module rk_sync_corr #(
    parameter SY = 120,
    parameter [479:0] SEQUENCE_A = 480'd0,
    parameter [479:0] SEQUENCE_B = 480'd0
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                in_valid,
    input  wire [(SY+4)*4-1:0] in_re,
    input  wire [(SY+4)*4-1:0] in_im,
    output wire [   SY*12-1:0] out_a_re,
    output wire [   SY*12-1:0] out_a_im,
    output wire [   SY*12-1:0] out_b_re,
    output wire [   SY*12-1:0] out_b_im
);

  localparam GROUPS = 79;
  localparam COMBOS = 16;
  localparam PART_W = 6;
  localparam ENTRY_W = COMBOS * PART_W;
  localparam SPAN = SY + 3 * GROUPS - 3;
  localparam LEAVES = GROUPS + 2;
  localparam LEAF_W = 8;

  // Read one differential code
  function integer code_at;
    input [479:0] codes;
    input integer n;
    begin
      code_at = 0;
      code_at[1:0] = codes[n*2+:2];
    end
  endfunction

  // Count the negated leaves of one sequence
  function [LEAF_W-1:0] negations;
    input [479:0] codes;
    input integer imaginary;
    integer k;
    integer code;
    begin
      negations = {LEAF_W{1'b0}};
      for (k = 0; k < GROUPS; k = k + 1) begin
        code = code_at(codes, 3 * k + 1);
        if (imaginary != 0) begin
          if (code == 1 || code == 2) negations = negations + 1'b1;
        end else begin
          if (code == 2 || code == 3) negations = negations + 1'b1;
        end
      end
    end
  endfunction

  // Add a rotated symbol to a partial sum
  function [PART_W-1:0] add_re;
    input [PART_W-1:0] base;
    input [3:0] re;
    input [3:0] im;
    input integer code;
    reg [PART_W-1:0] wide_re;
    reg [PART_W-1:0] wide_im;
    begin
      wide_re = {{(PART_W - 4) {re[3]}}, re};
      wide_im = {{(PART_W - 4) {im[3]}}, im};
      case (code)
        0: add_re = base + wide_re;
        1: add_re = base + wide_im;
        2: add_re = base - wide_re;
        default: add_re = base - wide_im;
      endcase
    end
  endfunction

  function [PART_W-1:0] add_im;
    input [PART_W-1:0] base;
    input [3:0] re;
    input [3:0] im;
    input integer code;
    reg [PART_W-1:0] wide_re;
    reg [PART_W-1:0] wide_im;
    begin
      wide_re = {{(PART_W - 4) {re[3]}}, re};
      wide_im = {{(PART_W - 4) {im[3]}}, im};
      case (code)
        0: add_im = base + wide_im;
        1: add_im = base - wide_re;
        2: add_im = base - wide_im;
        default: add_im = base + wide_re;
      endcase
    end
  endfunction

  reg  [   ENTRY_W-1:0] triple_re_reg [0:SPAN-1];
  reg  [   ENTRY_W-1:0] triple_im_reg [0:SPAN-1];
  reg  [ SY*PART_W-1:0] pair_a_re_reg;
  reg  [ SY*PART_W-1:0] pair_a_im_reg;
  reg  [ SY*PART_W-1:0] pair_b_re_reg;
  reg  [ SY*PART_W-1:0] pair_b_im_reg;

  wire [SY*ENTRY_W-1:0] triple_re;
  wire [SY*ENTRY_W-1:0] triple_im;
  wire [ SY*PART_W-1:0] pair_a_re;
  wire [ SY*PART_W-1:0] pair_a_im;
  wire [ SY*PART_W-1:0] pair_b_re;
  wire [ SY*PART_W-1:0] pair_b_im;
  wire [   2*SY*12-1:0] sum_re;
  wire [   2*SY*12-1:0] sum_im;

  genvar u;
  genvar c;
  genvar i;
  genvar k;
  genvar s;

  // Form every triple of the new positions
  generate
    for (u = 0; u < SY; u = u + 1) begin : g_new
      wire [3:0] first_re = in_re[u*4+:4];
      wire [3:0] first_im = in_im[u*4+:4];
      wire [3:0] second_re = in_re[(u+1)*4+:4];
      wire [3:0] second_im = in_im[(u+1)*4+:4];
      wire [3:0] third_re = in_re[(u+2)*4+:4];
      wire [3:0] third_im = in_im[(u+2)*4+:4];
      wire [PART_W-1:0] base_re = {{(PART_W - 4) {first_re[3]}}, first_re};
      wire [PART_W-1:0] base_im = {{(PART_W - 4) {first_im[3]}}, first_im};

      for (c = 0; c < COMBOS; c = c + 1) begin : g_combo
        localparam SECOND_CODE = c / 4;
        localparam THIRD_CODE = c % 4;
        wire [PART_W-1:0] double_re = add_re(base_re, second_re, second_im, SECOND_CODE);
        wire [PART_W-1:0] double_im = add_im(base_im, second_re, second_im, SECOND_CODE);

        assign triple_re[(u*COMBOS+c)*PART_W+:PART_W] = add_re(
            double_re, third_re, third_im, THIRD_CODE
        );
        assign triple_im[(u*COMBOS+c)*PART_W+:PART_W] = add_im(
            double_im, third_re, third_im, THIRD_CODE
        );
      end
    end
  endgenerate

  // Form the closing pair of both sequences
  localparam PAIR_A_FIRST = code_at(SEQUENCE_A, 238);
  localparam PAIR_A_SECOND = code_at(SEQUENCE_A, 239);
  localparam PAIR_B_FIRST = code_at(SEQUENCE_B, 238);
  localparam PAIR_B_SECOND = code_at(SEQUENCE_B, 239);

  generate
    for (u = 0; u < SY; u = u + 1) begin : g_pair
      wire [3:0] first_re = in_re[(u+3)*4+:4];
      wire [3:0] first_im = in_im[(u+3)*4+:4];
      wire [3:0] second_re = in_re[(u+4)*4+:4];
      wire [3:0] second_im = in_im[(u+4)*4+:4];
      wire [PART_W-1:0] single_a_re = add_re({PART_W{1'b0}}, first_re, first_im, PAIR_A_FIRST);
      wire [PART_W-1:0] single_a_im = add_im({PART_W{1'b0}}, first_re, first_im, PAIR_A_FIRST);
      wire [PART_W-1:0] single_b_re = add_re({PART_W{1'b0}}, first_re, first_im, PAIR_B_FIRST);
      wire [PART_W-1:0] single_b_im = add_im({PART_W{1'b0}}, first_re, first_im, PAIR_B_FIRST);

      assign pair_a_re[u*PART_W+:PART_W] = add_re(single_a_re, second_re, second_im, PAIR_A_SECOND);
      assign pair_a_im[u*PART_W+:PART_W] = add_im(single_a_im, second_re, second_im, PAIR_A_SECOND);
      assign pair_b_re[u*PART_W+:PART_W] = add_re(single_b_re, second_re, second_im, PAIR_B_SECOND);
      assign pair_b_im[u*PART_W+:PART_W] = add_im(single_b_im, second_re, second_im, PAIR_B_SECOND);
    end
  endgenerate

  // Shift the triples into the window
  generate
    for (u = 0; u < SPAN; u = u + 1) begin : g_window
      wire [ENTRY_W-1:0] next_re;
      wire [ENTRY_W-1:0] next_im;

      if (u < SPAN - SY) begin : g_old
        assign next_re = triple_re_reg[u+SY];
        assign next_im = triple_im_reg[u+SY];
      end else begin : g_new
        assign next_re = triple_re[(u-SPAN+SY)*ENTRY_W+:ENTRY_W];
        assign next_im = triple_im[(u-SPAN+SY)*ENTRY_W+:ENTRY_W];
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          triple_re_reg[u] <= {ENTRY_W{1'b0}};
          triple_im_reg[u] <= {ENTRY_W{1'b0}};
        end else if (in_valid) begin
          triple_re_reg[u] <= next_re;
          triple_im_reg[u] <= next_im;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (in_valid) begin
      pair_a_re_reg <= pair_a_re;
      pair_a_im_reg <= pair_a_im;
      pair_b_re_reg <= pair_b_re;
      pair_b_im_reg <= pair_b_im;
    end
  end

  // Sum the rotated triples of every end position
  generate
    for (s = 0; s < 2; s = s + 1) begin : g_sequence
      localparam [479:0] SEQUENCE = (s == 0) ? SEQUENCE_A : SEQUENCE_B;
      localparam [LEAF_W-1:0] OFFSET_RE = negations(SEQUENCE, 0);
      localparam [LEAF_W-1:0] OFFSET_IM = negations(SEQUENCE, 1);
      wire [SY*PART_W-1:0] pair_re = (s == 0) ? pair_a_re_reg : pair_b_re_reg;
      wire [SY*PART_W-1:0] pair_im = (s == 0) ? pair_a_im_reg : pair_b_im_reg;

      for (i = 0; i < SY; i = i + 1) begin : g_end
        wire [LEAVES*LEAF_W-1:0] leaf_re;
        wire [LEAVES*LEAF_W-1:0] leaf_im;

        // Negate by inversion and add the missing ones as one constant leaf
        for (k = 0; k < GROUPS; k = k + 1) begin : g_group
          localparam FIRST = code_at(SEQUENCE, 3 * k + 1);
          localparam SECOND = (code_at(SEQUENCE, 3 * k + 2) + 4 - FIRST) % 4;
          localparam THIRD = (code_at(SEQUENCE, 3 * k + 3) + 4 - FIRST) % 4;
          localparam COMBO = SECOND * 4 + THIRD;

          if (FIRST == 0) begin : g_rotate0
            assign leaf_re[k*LEAF_W+:LEAF_W] = {
              {(LEAF_W - PART_W) {triple_re_reg[i+3*k][COMBO*PART_W+PART_W-1]}},
              triple_re_reg[i+3*k][COMBO*PART_W+:PART_W]
            };
            assign leaf_im[k*LEAF_W+:LEAF_W] = {
              {(LEAF_W - PART_W) {triple_im_reg[i+3*k][COMBO*PART_W+PART_W-1]}},
              triple_im_reg[i+3*k][COMBO*PART_W+:PART_W]
            };
          end else if (FIRST == 1) begin : g_rotate1
            assign leaf_re[k*LEAF_W+:LEAF_W] = {
              {(LEAF_W - PART_W) {triple_im_reg[i+3*k][COMBO*PART_W+PART_W-1]}},
              triple_im_reg[i+3*k][COMBO*PART_W+:PART_W]
            };
            assign leaf_im[k*LEAF_W+:LEAF_W] = ~{
              {(LEAF_W - PART_W) {triple_re_reg[i+3*k][COMBO*PART_W+PART_W-1]}},
              triple_re_reg[i+3*k][COMBO*PART_W+:PART_W]
            };
          end else if (FIRST == 2) begin : g_rotate2
            assign leaf_re[k*LEAF_W+:LEAF_W] = ~{
              {(LEAF_W - PART_W) {triple_re_reg[i+3*k][COMBO*PART_W+PART_W-1]}},
              triple_re_reg[i+3*k][COMBO*PART_W+:PART_W]
            };
            assign leaf_im[k*LEAF_W+:LEAF_W] = ~{
              {(LEAF_W - PART_W) {triple_im_reg[i+3*k][COMBO*PART_W+PART_W-1]}},
              triple_im_reg[i+3*k][COMBO*PART_W+:PART_W]
            };
          end else begin : g_rotate3
            assign leaf_re[k*LEAF_W+:LEAF_W] = ~{
              {(LEAF_W - PART_W) {triple_im_reg[i+3*k][COMBO*PART_W+PART_W-1]}},
              triple_im_reg[i+3*k][COMBO*PART_W+:PART_W]
            };
            assign leaf_im[k*LEAF_W+:LEAF_W] = {
              {(LEAF_W - PART_W) {triple_re_reg[i+3*k][COMBO*PART_W+PART_W-1]}},
              triple_re_reg[i+3*k][COMBO*PART_W+:PART_W]
            };
          end
        end

        assign leaf_re[GROUPS*LEAF_W+:LEAF_W] = {
          {(LEAF_W - PART_W) {pair_re[i*PART_W+PART_W-1]}}, pair_re[i*PART_W+:PART_W]
        };
        assign leaf_im[GROUPS*LEAF_W+:LEAF_W] = {
          {(LEAF_W - PART_W) {pair_im[i*PART_W+PART_W-1]}}, pair_im[i*PART_W+:PART_W]
        };
        assign leaf_re[(GROUPS+1)*LEAF_W+:LEAF_W] = OFFSET_RE;
        assign leaf_im[(GROUPS+1)*LEAF_W+:LEAF_W] = OFFSET_IM;

        rk_sync_tree #(
            .COUNT(LEAVES),
            .IN_W (LEAF_W),
            .OUT_W(12)
        ) u_tree_re (
            .clk     (clk),
            .in_terms(leaf_re),
            .out_sum (sum_re[(s*SY+i)*12+:12])
        );

        rk_sync_tree #(
            .COUNT(LEAVES),
            .IN_W (LEAF_W),
            .OUT_W(12)
        ) u_tree_im (
            .clk     (clk),
            .in_terms(leaf_im),
            .out_sum (sum_im[(s*SY+i)*12+:12])
        );
      end
    end
  endgenerate

  assign out_a_re = sum_re[SY*12-1:0];
  assign out_a_im = sum_im[SY*12-1:0];
  assign out_b_re = sum_re[2*SY*12-1:SY*12];
  assign out_b_im = sum_im[2*SY*12-1:SY*12];

endmodule
