// Slip fix at the end of the delay line

module rk_cpr_line_fix #(
    parameter SY = 120
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            in_valid,
    input  wire                            in_first,
    input  wire [                     7:0] in_tag,
    input  wire                            in_qam16,
    input  wire [2*SY*12+SY*16+SY*9+2-1:0] in_data,
    input  wire                            start_set,
    input  wire [                     1:0] start_value,
    input  wire [                     7:0] start_tag,
    output wire [               SY*12-1:0] out_re,
    output wire [               SY*12-1:0] out_im,
    output wire [                SY*4-1:0] out_dec,
    output wire [               SY*16-1:0] out_phase,
    output wire [                SY*9-1:0] out_psi,
    output wire                            out_apply
);

  localparam SYM_W = 12;
  localparam PSI_W = 9;
  localparam signed [SYM_W-1:0] DEC_SPLIT = 512;
  localparam SLOTS = 16;
  localparam SLOT_W = 4;

  reg  [         1:0] true_offset_reg;
  reg  [         1:0] slot_value_reg  [0:SLOTS-1];
  reg  [         7:0] slot_tag_reg    [0:SLOTS-1];
  reg  [  SLOT_W-1:0] head_reg;
  reg  [    SLOT_W:0] count_reg;

  wire [SY*SYM_W-1:0] in_re;
  wire [SY*SYM_W-1:0] in_im;
  wire [   SY*16-1:0] in_phase;
  wire [SY*PSI_W-1:0] in_psi;
  wire [         1:0] in_offset;
  wire [         1:0] true_use;
  wire [         1:0] fix;

  genvar n;

  assign {in_re, in_im, in_phase, in_psi, in_offset} = in_data;

  // Take the true offset from the oldest located block
  wire              pend = count_reg != {(SLOT_W + 1) {1'b0}};
  wire [SLOT_W-1:0] tail = head_reg + count_reg[SLOT_W-1:0];

  assign out_apply = in_valid & in_first & pend & (in_tag == slot_tag_reg[head_reg]);
  assign true_use = out_apply ? slot_value_reg[head_reg] : true_offset_reg;
  assign fix = true_use - in_offset;

  always @(posedge clk) begin
    if (start_set) begin
      slot_value_reg[tail] <= start_value;
      slot_tag_reg[tail]   <= start_tag;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      true_offset_reg <= 2'd0;
      head_reg <= {SLOT_W{1'b0}};
      count_reg <= {(SLOT_W + 1) {1'b0}};
    end else begin
      if (out_apply) begin
        true_offset_reg <= slot_value_reg[head_reg];
        head_reg <= head_reg + 1'b1;
      end
      count_reg <= count_reg + {{SLOT_W{1'b0}}, start_set} - {{SLOT_W{1'b0}}, out_apply};
    end
  end

  function [SYM_W-1:0] negate;
    input [SYM_W-1:0] value;
    begin
      negate = (value == {1'b1, {(SYM_W - 1) {1'b0}}}) ? {1'b0, {(SYM_W - 1) {1'b1}}} : -value;
    end
  endfunction

  function [1:0] decide;
    input [SYM_W-1:0] value;
    input qam16;
    begin
      if (!qam16) begin
        decide = value[SYM_W-1] ? 2'd0 : 2'd3;
      end else if ($signed(value) < -DEC_SPLIT) begin
        decide = 2'd0;
      end else if (value[SYM_W-1]) begin
        decide = 2'd1;
      end else if ($signed(value) < DEC_SPLIT) begin
        decide = 2'd2;
      end else begin
        decide = 2'd3;
      end
    end
  endfunction

  // Turn, decide and add the fix to the phases
  generate
    for (n = 0; n < SY; n = n + 1) begin : g_symbol
      wire [SYM_W-1:0] part_re = in_re[n*SYM_W+:SYM_W];
      wire [SYM_W-1:0] part_im = in_im[n*SYM_W+:SYM_W];
      wire [SYM_W-1:0] minus_re = negate(part_re);
      wire [SYM_W-1:0] minus_im = negate(part_im);
      reg  [SYM_W-1:0] final_re;
      reg  [SYM_W-1:0] final_im;

      always @(*) begin
        case (fix)
          2'd0: begin
            final_re = part_re;
            final_im = part_im;
          end
          2'd1: begin
            final_re = part_im;
            final_im = minus_re;
          end
          2'd2: begin
            final_re = minus_re;
            final_im = minus_im;
          end
          default: begin
            final_re = minus_im;
            final_im = part_re;
          end
        endcase
      end

      assign out_re[n*SYM_W+:SYM_W] = final_re;
      assign out_im[n*SYM_W+:SYM_W] = final_im;
      assign out_dec[n*4+:4] = {decide(final_im, in_qam16), decide(final_re, in_qam16)};
      assign out_phase[n*16+:16] = in_phase[n*16+:16] + {fix, 14'd0};
      assign out_psi[n*PSI_W+:PSI_W] = in_psi[n*PSI_W+:PSI_W] + {fix, 7'd0};
    end
  endgenerate

endmodule
