// rk_cpr_unwrap proof harness

module cpr_unwrap #(
    parameter SY = 2
) (
    input wire           clk,
    input wire           rst_n,
    input wire           in_valid,
    input wire           in_first,
    input wire [    7:0] in_tag,
    input wire [SY*4-1:0] in_coarse,
    input wire [SY*3-1:0] in_fine,
    input wire           offset_set,
    input wire [    1:0] offset_value,
    input wire [    7:0] offset_tag
);

  wire [SY*9-1:0] unwrapped;
  wire            unwrapped_valid;
  wire            unwrapped_jump;

  rk_cpr_unwrap #(
      .SY(SY)
  ) u_unwrap (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (in_valid),
      .in_first       (in_first),
      .in_tag         (in_tag),
      .in_coarse      (in_coarse),
      .in_fine        (in_fine),
      .in_re          ({(SY * 12) {1'b0}}),
      .in_im          ({(SY * 12) {1'b0}}),
      .in_theta       ({(SY * 16) {1'b0}}),
      .offset_set     (offset_set),
      .offset_value   (offset_value),
      .offset_tag     (offset_tag),
      .out_re         (),
      .out_im         (),
      .out_phase      (),
      .out_psi        (),
      .out_offset     (),
      .unwrapped      (unwrapped),
      .unwrapped_valid(unwrapped_valid),
      .unwrapped_jump (unwrapped_jump)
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

  // Keep the last symbol of the previous beat and count the slips not yet applied
  // The count saturates far above the depth of the queue, so it never falls
  // below the number of offsets that the unwrap still holds.
  reg       seen_reg;
  reg [8:0] last_reg;
  reg [5:0] owed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reg <= 1'b0;
      owed_reg <= 6'd0;
    end else begin
      if (unwrapped_valid) begin
        seen_reg <= 1'b1;
        last_reg <= unwrapped[(SY-1)*9+:9];
      end
      if (offset_set && !u_unwrap.apply_now && owed_reg != 6'd63) begin
        owed_reg <= owed_reg + 6'd1;
      end else if (!offset_set && u_unwrap.apply_now && owed_reg != 6'd0) begin
        owed_reg <= owed_reg - 6'd1;
      end
    end
  end

  // Neighbours differ by at most 45 degrees unless the beat takes a slip
  genvar n;

  generate
    for (n = 0; n < SY; n = n + 1) begin : g_symbol
      wire [8:0] previous = (n == 0) ? last_reg : unwrapped[((n==0)?0:n-1)*9+:9];
      wire [8:0] step = unwrapped[n*9+:9] - previous;
      wire steady = $signed(step) <= 9'sd64 && $signed(step) >= -9'sd64;

      always @(*) begin
        if (started_reg && rst_n && unwrapped_valid && (n > 0 || (seen_reg && !unwrapped_jump))) begin
          assert (steady);
        end
      end
    end
  endgenerate

  // A jump takes a slip that was set and not yet applied
  always @(*) begin
    if (started_reg && rst_n && unwrapped_jump) begin
      assert (unwrapped_valid);
    end
  end

  reg owed_past_reg;

  always @(posedge clk) begin
    owed_past_reg <= rst_n & (owed_reg != 6'd0);
  end

  always @(*) begin
    if (started_reg && rst_n && unwrapped_jump) begin
      assert (owed_past_reg);
    end
  end

endmodule
