// Registered eight-to-one adder stage

module rk_tr_sum8 #(
    parameter N_IN = 64,
    parameter IN_W = 28,
    parameter OUT_W = 31,
    parameter [7:0] NEGATE = 8'h00
) (
    input  wire                          clk,
    input  wire [         N_IN*IN_W-1:0] in_data,
    output wire [((N_IN+7)/8)*OUT_W-1:0] out_data
);

  localparam N_OUT = (N_IN + 7) / 8;

  // Count the negated terms of a group
  function automatic [OUT_W-1:0] negated_count;
    input integer group_index;
    integer position;
    begin
      negated_count = {OUT_W{1'b0}};
      for (position = 0; position < 8; position = position + 1) begin
        if (NEGATE[position] && group_index * 8 + position < N_IN) begin
          negated_count = negated_count + 1'b1;
        end
      end
    end
  endfunction

  // Sum row of a 4:2 compressor. The carries out of the top bit are dropped,
  // because the rows wrap modulo 2^OUT_W.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [OUT_W-1:0] compress_sum;
    input [OUT_W-1:0] a;
    input [OUT_W-1:0] b;
    input [OUT_W-1:0] c;
    input [OUT_W-1:0] d;
    input spare;
    reg [OUT_W-1:0] majority;
    reg [OUT_W-1:0] carry_in;
    begin
      majority = (a & b) | (a & c) | (b & c);
      carry_in = {majority[OUT_W-2:0], spare};
      compress_sum = a ^ b ^ c ^ d ^ carry_in;
    end
  endfunction

  // Carry row of a 4:2 compressor, moved up one place
  function automatic [OUT_W-1:0] compress_carry;
    input [OUT_W-1:0] a;
    input [OUT_W-1:0] b;
    input [OUT_W-1:0] c;
    input [OUT_W-1:0] d;
    input spare_in;
    input spare_out;
    reg [OUT_W-1:0] majority;
    reg [OUT_W-1:0] carry_in;
    reg [OUT_W-1:0] odd;
    reg [OUT_W-1:0] carry;
    begin
      majority = (a & b) | (a & c) | (b & c);
      carry_in = {majority[OUT_W-2:0], spare_in};
      odd = a ^ b ^ c ^ d;
      carry = (odd & carry_in) | (~odd & d);
      compress_carry = {carry[OUT_W-2:0], spare_out};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  genvar group;

  generate
    for (group = 0; group < N_OUT; group = group + 1) begin : g_group
      localparam [OUT_W-1:0] BIAS = negated_count(group);
      localparam [OUT_W-1:0] BIAS_LEFT = (BIAS > 6) ? BIAS - 6 : {OUT_W{1'b0}};

      integer term;
      reg [OUT_W-1:0] terms     [0:7];
      reg [OUT_W-1:0] low_sum;
      reg [OUT_W-1:0] low_carry;
      reg [OUT_W-1:0] high_sum;
      reg [OUT_W-1:0] high_carry;
      reg [OUT_W-1:0] final_sum;
      reg [OUT_W-1:0] final_carry;
      reg [OUT_W-1:0] sum_next;
      reg [OUT_W-1:0] sum_reg;

      // Sign-extend up to eight terms. A negated term enters inverted and its
      // one is added in a spare place of the compressors, to keep a carry
      // chain out of the stage.
      always @* begin
        for (term = 0; term < 8; term = term + 1) begin
          terms[term] = {OUT_W{1'b0}};
          if (group * 8 + term < N_IN) begin
            terms[term] = {
              {(OUT_W - IN_W) {in_data[(group*8+term)*IN_W+IN_W-1]}},
              in_data[(group*8+term)*IN_W+:IN_W]
            };
            if (NEGATE[term]) begin
              terms[term] = ~terms[term];
            end
          end
        end
      end

      // Reduce the terms to two rows in two levels of 4:2 compressors ahead
      // of one carry chain, because 3:2 rows left the second stage of the
      // Godard sum short of 1.870 ns. The bias enters as single ones in the
      // six free low places of the compressors and any more in the carry
      // chain. The result equals the plain sum bit for bit.
      always @* begin
        low_sum     = compress_sum(terms[0], terms[1], terms[2], terms[3], BIAS > 0);
        low_carry   = compress_carry(terms[0], terms[1], terms[2], terms[3], BIAS > 0, BIAS > 1);
        high_sum    = compress_sum(terms[4], terms[5], terms[6], terms[7], BIAS > 2);
        high_carry  = compress_carry(terms[4], terms[5], terms[6], terms[7], BIAS > 2, BIAS > 3);

        final_sum   = compress_sum(low_sum, low_carry, high_sum, high_carry, BIAS > 4);
        final_carry = compress_carry(low_sum, low_carry, high_sum, high_carry, BIAS > 4, BIAS > 5);

        sum_next    = final_sum + final_carry + BIAS_LEFT;
      end

      always @(posedge clk) begin
        sum_reg <= sum_next;
      end

      assign out_data[group*OUT_W+:OUT_W] = sum_reg;
    end
  endgenerate

endmodule
