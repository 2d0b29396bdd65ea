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

  reg  [         1:0] true_offset_reg;
  reg                 pend_reg;
  reg  [         1:0] pend_value_reg;
  reg  [         7:0] pend_tag_reg;

  wire [SY*SYM_W-1:0] in_re;
  wire [SY*SYM_W-1:0] in_im;
  wire [   SY*16-1:0] in_phase;
  wire [SY*PSI_W-1:0] in_psi;
  wire [         1:0] in_offset;
  wire [         1:0] true_use;
  wire [         1:0] fix;

  genvar n;

  assign {in_re, in_im, in_phase, in_psi, in_offset} = in_data;

  // Take the true offset from the located block
  assign out_apply = in_valid & in_first & pend_reg & (in_tag == pend_tag_reg);
  assign true_use = out_apply ? pend_value_reg : true_offset_reg;
  assign fix = true_use - in_offset;

  always @(posedge clk) begin
    if (!rst_n) begin
      true_offset_reg <= 2'd0;
      pend_reg <= 1'b0;
      pend_value_reg <= 2'd0;
      pend_tag_reg <= 8'd0;
    end else begin
      if (out_apply) begin
        true_offset_reg <= pend_value_reg;
        pend_reg <= 1'b0;
      end
      if (start_set) begin
        pend_reg <= 1'b1;
        pend_value_reg <= start_value;
        pend_tag_reg <= start_tag;
      end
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
