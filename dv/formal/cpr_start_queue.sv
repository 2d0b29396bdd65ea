// rk_cpr_line_fix slip start queue proof harness

module cpr_start_queue (
    input wire       clk,
    input wire       rst_n,
    input wire       enter,
    input wire       in_qam16,
    input wire       start_set,
    input wire [1:0] start_value,
    input wire [7:0] start_tag
);

  localparam SY = 1;
  localparam LINE_BLOCKS = 28;
  localparam GROUP_BLOCKS = 2;

  // Release block k as block k + 28 enters, as the delay line does
  reg  [7:0] enter_tag_reg;
  reg  [7:0] leave_tag_reg;
  reg  [4:0] fill_reg;
  wire       filled = fill_reg == LINE_BLOCKS;
  wire       leave = rst_n && enter && filled;

  always @(posedge clk) begin
    if (!rst_n) begin
      enter_tag_reg <= 8'd0;
      leave_tag_reg <= 8'd0;
      fill_reg      <= 5'd0;
    end else if (enter) begin
      enter_tag_reg <= enter_tag_reg + 8'd1;
      if (filled) begin
        leave_tag_reg <= leave_tag_reg + 8'd1;
      end else begin
        fill_reg <= fill_reg + 5'd1;
      end
    end
  end

  wire out_apply;

  rk_cpr_line_fix #(
      .SY(SY)
  ) u_fix (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (leave),
      .in_first   (1'b1),
      .in_tag     (leave_tag_reg),
      .in_qam16   (in_qam16),
      .in_data    ({(2 * SY * 12 + SY * 16 + SY * 9 + 2) {1'b0}}),
      .start_set  (start_set),
      .start_value(start_value),
      .start_tag  (start_tag),
      .out_re     (),
      .out_im     (),
      .out_dec    (),
      .out_phase  (),
      .out_psi    (),
      .out_apply  (out_apply)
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

  // Keep the newest start and count the blocks entered since
  reg       last_waiting_reg;
  reg [7:0] last_start_reg;
  reg [7:0] since_start_reg;
  reg       any_start_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_waiting_reg <= 1'b0;
      any_start_reg    <= 1'b0;
      since_start_reg  <= 8'd0;
    end else begin
      if (start_set) begin
        last_waiting_reg <= 1'b1;
        last_start_reg   <= start_tag;
        any_start_reg    <= 1'b1;
        since_start_reg  <= 8'd0;
      end else begin
        if (leave && leave_tag_reg == last_start_reg) begin
          last_waiting_reg <= 1'b0;
        end
        if (enter && since_start_reg != 8'hff) begin
          since_start_reg <= since_start_reg + 8'd1;
        end
      end
    end
  end

  // Starts are decided at least a group apart, their block is still in the
  // line, and each lies after the starts that still wait
  wire [7:0] start_age = enter_tag_reg - 8'd1 - start_tag;
  wire [7:0] start_ahead = start_tag - leave_tag_reg;
  wire [7:0] last_ahead = last_start_reg - leave_tag_reg;

  always @(*) begin
    if (started_reg && rst_n && start_set) begin
      assume (!any_start_reg || since_start_reg >= GROUP_BLOCKS);
      assume (start_age < {3'd0, fill_reg});
      assume (!leave || start_tag != leave_tag_reg);
      assume (!last_waiting_reg || start_ahead > last_ahead);
    end
  end

  // Count for every slot the blocks entered since its start was set
  localparam SLOTS = 16;

  wire [3:0] head = u_fix.head_reg;
  wire [4:0] count = u_fix.count_reg;
  wire [3:0] tail = head + count[3:0];

  genvar slot;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam [3:0] SLOT = slot;

      reg  [4:0] since_reg;
      wire [3:0] place = SLOT - head;
      wire       held = {1'b0, place} < count;
      wire [7:0] tag = u_fix.slot_tag_reg[slot];
      wire [7:0] age = enter_tag_reg - 8'd1 - tag;

      always @(posedge clk) begin
        if (start_set && tail == SLOT) begin
          since_reg <= 5'd0;
        end else if (enter && since_reg != 5'd31) begin
          since_reg <= since_reg + 5'd1;
        end
      end
    end
  endgenerate

  // A waiting start entered the line no earlier than its block, its block has
  // not left, and each start is at least a group younger and nearer the end
  // than the one before it
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_check
      localparam NEXT = (slot + 1) % SLOTS;

      always @(*) begin
        if (started_reg && rst_n && g_slot[slot].held) begin
          assert (g_slot[slot].age < {3'd0, fill_reg});
          assert ({3'd0, g_slot[slot].since_reg} <= g_slot[slot].age);
        end
        if (started_reg && rst_n && g_slot[slot].held && {1'b0, g_slot[slot].place} == count - 5'd1) begin
          assert ({3'd0, g_slot[slot].since_reg} == (since_start_reg > 8'd31 ? 8'd31 : since_start_reg));
          assert (g_slot[slot].tag == last_start_reg);
        end
        if (started_reg && rst_n && g_slot[slot].held && g_slot[NEXT].held && g_slot[NEXT].place != 4'd0) begin
          assert (g_slot[slot].age > g_slot[NEXT].age);
          assert (g_slot[slot].since_reg >= g_slot[NEXT].since_reg + 5'd2);
        end
      end
    end
  endgenerate

  // Hold at most 15 starts and apply each at its own block
  always @(*) begin
    if (started_reg && rst_n) begin
      assert (fill_reg <= LINE_BLOCKS);
      assert (enter_tag_reg - leave_tag_reg == {3'd0, fill_reg});
      assert (count <= 5'd15);
      assert (!out_apply || leave);
      assert (count == 5'd0 || (last_waiting_reg && any_start_reg));
      if (leave && count != 5'd0) begin
        assert (out_apply == (leave_tag_reg == u_fix.slot_tag_reg[head]));
      end
    end
  end

endmodule
