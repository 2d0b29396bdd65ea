// Quadrant unwrap and symbol correction

`include "rk_cpr_tab.vh"

module rk_cpr_unwrap #(
    parameter SY = 120
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire             in_first,
    input  wire [      7:0] in_tag,
    input  wire [ SY*4-1:0] in_coarse,
    input  wire [ SY*3-1:0] in_fine,
    input  wire [SY*12-1:0] in_re,
    input  wire [SY*12-1:0] in_im,
    input  wire [SY*16-1:0] in_theta,
    input  wire             offset_set,
    input  wire [      1:0] offset_value,
    input  wire [      7:0] offset_tag,
    output reg  [SY*12-1:0] out_re,
    output reg  [SY*12-1:0] out_im,
    output reg  [SY*16-1:0] out_phase,
    output reg  [ SY*9-1:0] out_psi,
    output wire [      1:0] out_offset,
    output wire [ SY*9-1:0] unwrapped,
    output reg              unwrapped_valid,
    output reg              unwrapped_jump
);

  localparam SYM_W = 12;
  localparam P_W = 8;
  localparam PSI_W = 9;
  localparam SLOTS = 16;
  localparam COUNT_W = 5;

  function integer clog2;
    input integer value;
    integer shifted;
    begin
      clog2   = 0;
      shifted = value - 1;
      while (shifted > 0) begin
        clog2   = clog2 + 1;
        shifted = shifted >> 1;
      end
    end
  endfunction

  localparam LEVELS = clog2(SY);

  localparam [128*14-1:0] PHASE_COS = `RK_CPR_PHASE_C;
  localparam [128*14-1:0] PHASE_SIN = `RK_CPR_PHASE_S;

  reg  [  SY*P_W-1:0] estimate_reg;
  reg  [  SY*P_W-1:0] estimate_late_reg;
  reg  [  SY*P_W-1:0] estimate_psi_reg;
  reg  [    SY*2-1:0] step_reg;
  reg  [    SY*2-1:0] prefix_reg;
  reg  [    SY*2-1:0] quadrant_reg;
  reg  [    SY*2-1:0] quadrant_late_reg;
  reg  [SY*PSI_W-1:0] psi_reg;
  reg  [SY*PSI_W-1:0] psi_late_reg;
  reg  [   SY*14-1:0] cos_reg;
  reg  [   SY*14-1:0] sin_reg;
  reg  [     P_W-1:0] last_estimate_reg;
  reg  [         1:0] carry_reg;
  reg  [         1:0] offset_reg;
  reg  [ SLOTS*2-1:0] slot_value_reg;
  reg  [ SLOTS*8-1:0] slot_tag_reg;
  reg  [ COUNT_W-1:0] slot_count_reg;

  wire [SY*SYM_W-1:0] late_re;
  wire [SY*SYM_W-1:0] late_im;
  wire [SY*SYM_W-1:0] turned_re;
  wire [SY*SYM_W-1:0] turned_im;
  wire [   SY*16-1:0] late_theta;
  wire [   SY*16-1:0] turn_theta;
  wire [    SY*2-1:0] scan              [0:LEVELS];
  wire                prefix_valid;
  wire                prefix_first;
  wire [         7:0] prefix_tag;
  wire                apply_now;
  wire [         1:0] offset_use;

  genvar n;
  genvar level;

  // Form the phase estimate
  generate
    for (n = 0; n < SY; n = n + 1) begin : g_estimate
      always @(posedge clk) begin
        estimate_reg[n*P_W+:P_W] <= {1'b0, in_coarse[n*4+:4], 3'b000} +
            {5'b00000, in_fine[n*3+:3]} - 8'd68;
      end
    end
  endgenerate

  // Detect quadrant steps
  wire estimate_valid;

  rk_delay_ctl #(
      .WIDTH(1),
      .DEPTH(1)
  ) u_estimate_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (in_valid),
      .out_data(estimate_valid)
  );

  generate
    for (n = 0; n < SY; n = n + 1) begin : g_step
      wire signed [P_W-1:0] previous = (n == 0) ? last_estimate_reg :
          estimate_reg[((n==0)?0:(n-1))*P_W+:P_W];
      wire signed [P_W-1:0] current = estimate_reg[n*P_W+:P_W];
      wire signed [P_W:0] delta = {current[P_W-1], current} - {previous[P_W-1], previous};

      always @(posedge clk) begin
        step_reg[n*2+:2] <= delta < -9'sd64 ? 2'd1 : (delta > 9'sd64 ? 2'd3 : 2'd0);
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      last_estimate_reg <= {P_W{1'b0}};
    end else if (estimate_valid) begin
      last_estimate_reg <= estimate_reg[(SY-1)*P_W+:P_W];
    end
  end

  // Sum the steps within the beat
  assign scan[0] = step_reg;

  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      for (n = 0; n < SY; n = n + 1) begin : g_node
        if (n >= (1 << level)) begin : g_add
          assign scan[level+1][n*2+:2] = scan[level][n*2+:2] + scan[level][(n-(1<<level))*2+:2];
        end else begin : g_pass
          assign scan[level+1][n*2+:2] = scan[level][n*2+:2];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    prefix_reg <= scan[LEVELS];
  end

  rk_delay_ctl #(
      .WIDTH(2),
      .DEPTH(3)
  ) u_prefix_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({in_valid, in_valid & in_first}),
      .out_data({prefix_valid, prefix_first})
  );

  rk_delay #(
      .WIDTH(8),
      .DEPTH(3)
  ) u_prefix_tag (
      .clk     (clk),
      .in_data (in_tag),
      .out_data(prefix_tag)
  );

  // Apply the oldest slip offset at its block
  // The offsets wait in the order of their blocks, the oldest in slot 0. An
  // offset set into a full queue is dropped, and the bound checker flags it.
  wire slot_pend = slot_count_reg != {COUNT_W{1'b0}};
  wire slot_full = slot_count_reg == SLOTS[COUNT_W-1:0];
  wire slot_take = offset_set & ~(slot_full & ~apply_now);

  assign apply_now  = slot_pend & prefix_valid & prefix_first & (prefix_tag == slot_tag_reg[7:0]);
  assign offset_use = apply_now ? slot_value_reg[1:0] : offset_reg;

  // Shift the queue on every applied offset
  generate
    for (n = 0; n < SLOTS; n = n + 1) begin : g_slot
      localparam [COUNT_W-1:0] SLOT = n;
      localparam [COUNT_W-1:0] SLOT_ABOVE = n + 1;
      localparam LATER = (n == SLOTS - 1) ? n : n + 1;
      wire [1:0] later_value = (n == SLOTS - 1) ? 2'd0 : slot_value_reg[LATER*2+:2];
      wire [7:0] later_tag = (n == SLOTS - 1) ? 8'd0 : slot_tag_reg[LATER*8+:8];
      wire write_here = apply_now ? slot_count_reg == SLOT_ABOVE : slot_count_reg == SLOT;

      always @(posedge clk) begin
        if (slot_take && write_here) begin
          slot_value_reg[n*2+:2] <= offset_value;
          slot_tag_reg[n*8+:8]   <= offset_tag;
        end else if (apply_now) begin
          slot_value_reg[n*2+:2] <= later_value;
          slot_tag_reg[n*8+:8]   <= later_tag;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      offset_reg <= 2'd0;
      slot_count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (apply_now) begin
        offset_reg <= slot_value_reg[1:0];
      end
      slot_count_reg <= slot_count_reg - {{(COUNT_W - 1) {1'b0}}, apply_now} +
          {{(COUNT_W - 1) {1'b0}}, slot_take};
    end
  end

  rk_delay #(
      .WIDTH(2),
      .DEPTH(3)
  ) u_out_offset (
      .clk     (clk),
      .in_data (offset_use),
      .out_data(out_offset)
  );

  // Carry the quadrant count across beats
  always @(posedge clk) begin
    if (!rst_n) begin
      carry_reg <= 2'd0;
    end else if (prefix_valid) begin
      carry_reg <= carry_reg + prefix_reg[(SY-1)*2+:2];
    end
  end

  always @(posedge clk) begin
    estimate_late_reg <= estimate_reg;
    estimate_psi_reg  <= estimate_late_reg;
  end

  generate
    for (n = 0; n < SY; n = n + 1) begin : g_quadrant
      wire [1:0] quadrant = carry_reg + prefix_reg[n*2+:2] + offset_use;

      always @(posedge clk) begin
        quadrant_reg[n*2+:2] <= quadrant;
        psi_reg[n*PSI_W+:PSI_W] <= {estimate_psi_reg[n*P_W+P_W-1], estimate_psi_reg[n*P_W+:P_W]} +
            {quadrant, 7'd0};
      end
    end
  endgenerate

  assign unwrapped = psi_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      unwrapped_valid <= 1'b0;
      unwrapped_jump  <= 1'b0;
    end else begin
      unwrapped_valid <= prefix_valid;
      unwrapped_jump  <= apply_now;
    end
  end

  // Rotate by the estimate
  generate
    for (n = 0; n < SY; n = n + 1) begin : g_rotate
      // The estimate spans 128 entries, so the top bit of the index is always 0
      /* verilator lint_off UNUSEDSIGNAL */
      wire [P_W-1:0] entry = estimate_reg[n*P_W+:P_W] + 8'd68;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        cos_reg[n*14+:14] <= PHASE_COS[entry[6:0]*14+:14];
        sin_reg[n*14+:14] <= -PHASE_SIN[entry[6:0]*14+:14];
      end

      rk_cmul #(
          .A_W  (SYM_W),
          .B_W  (14),
          .OUT_W(SYM_W),
          .SHIFT(12)
      ) u_rotate (
          .clk (clk),
          .a_re(late_re[n*SYM_W+:SYM_W]),
          .a_im(late_im[n*SYM_W+:SYM_W]),
          .b_re(cos_reg[n*14+:14]),
          .b_im(sin_reg[n*14+:14]),
          .p_re(turned_re[n*SYM_W+:SYM_W]),
          .p_im(turned_im[n*SYM_W+:SYM_W])
      );
    end
  endgenerate

  rk_delay #(
      .WIDTH(2 * SY * SYM_W),
      .DEPTH(2)
  ) u_late_symbols (
      .clk     (clk),
      .in_data ({in_re, in_im}),
      .out_data({late_re, late_im})
  );

  rk_delay #(
      .WIDTH(SY * 16),
      .DEPTH(4)
  ) u_late_theta (
      .clk     (clk),
      .in_data (in_theta),
      .out_data(late_theta)
  );

  rk_delay #(
      .WIDTH(SY * 16),
      .DEPTH(1)
  ) u_turn_theta (
      .clk     (clk),
      .in_data (late_theta),
      .out_data(turn_theta)
  );

  // Turn and add the phase
  always @(posedge clk) begin
    quadrant_late_reg <= quadrant_reg;
    psi_late_reg <= psi_reg;
  end

  function [SYM_W-1:0] negate;
    input [SYM_W-1:0] value;
    begin
      negate = (value == {1'b1, {(SYM_W - 1) {1'b0}}}) ? {1'b0, {(SYM_W - 1) {1'b1}}} : -value;
    end
  endfunction

  generate
    for (n = 0; n < SY; n = n + 1) begin : g_output
      wire [SYM_W-1:0] part_re = turned_re[n*SYM_W+:SYM_W];
      wire [SYM_W-1:0] part_im = turned_im[n*SYM_W+:SYM_W];
      wire [SYM_W-1:0] minus_re = negate(part_re);
      wire [SYM_W-1:0] minus_im = negate(part_im);
      reg  [SYM_W-1:0] final_re;
      reg  [SYM_W-1:0] final_im;

      always @(*) begin
        case (quadrant_late_reg[n*2+:2])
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

      always @(posedge clk) begin
        out_re[n*SYM_W+:SYM_W] <= final_re;
        out_im[n*SYM_W+:SYM_W] <= final_im;
        out_psi[n*PSI_W+:PSI_W] <= psi_late_reg[n*PSI_W+:PSI_W];
        out_phase[n*16+:16] <= turn_theta[n*16+:16] + {psi_late_reg[n*PSI_W+:PSI_W], 7'd0};
      end
    end
  endgenerate

endmodule
