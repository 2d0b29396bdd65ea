// Tracker preset at a training swap

`include "rk_defs.vh"

module rk_mimo_trk_preset (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    det_valid,
    input  wire                    det_confirm,
    input  wire [   `RK_TAG_W-1:0] det_tag,
    input  wire                    frame_valid,
    input  wire [   `RK_TAG_W-1:0] frame_tag,
    input  wire [            10:0] frame,
    input  wire                    store_valid,
    input  wire [   `RK_TAG_W-1:0] store_tag,
    input  wire [8*`RK_COEF_W-1:0] store_matrix,
    input  wire [4*`RK_COEF_W-1:0] r_re,
    input  wire [4*`RK_COEF_W-1:0] r_im,
    input  wire                    rate_last,
    input  wire [   `RK_TAG_W-1:0] rate_tag,
    input  wire [        8*24-1:0] rate,
    input  wire                    restart,
    input  wire [   `RK_TAG_W-1:0] restart_tag,
    output wire                    preset,
    output wire                    preset_rate_valid,
    output wire [        8*20-1:0] preset_acc,
    output wire [        8*24-1:0] preset_rate,
    output wire [        4*24-1:0] preset_skew
);

  localparam COEF_W = `RK_COEF_W;
  localparam TAG_W = `RK_TAG_W;
  localparam COMPONENTS = 8;
  localparam STORE_ADDR_W = 6;
  localparam STORE_DEPTH = 1 << STORE_ADDR_W;
  localparam MATRIX_W = COMPONENTS * COEF_W;
  localparam SQUARE_W = 2 * COEF_W;
  localparam POWER_W = SQUARE_W + 3;
  localparam SCALED_W = COEF_W + COEF_W + 1;
  localparam RECIP_DELAY = 7;
  localparam SCALE_DELAY = RECIP_DELAY + 5;
  localparam [TAG_W-1:0] AHEAD = 64;
  localparam [TAG_W-1:0] PRODUCT_AHEAD = AHEAD - 4;
  localparam [TAG_W-1:0] RATE_AHEAD = AHEAD - 20;
  localparam [COEF_W-1:0] ONE = 1 << 12;
  localparam [COEF_W-1:0] ZERO = 0;

  // Place re and im of each entry side by side, as the accumulator does
  function [COMPONENTS*COEF_W-1:0] interleave;
    input [4*COEF_W-1:0] part_re;
    input [4*COEF_W-1:0] part_im;
    integer entry;
    begin
      for (entry = 0; entry < 4; entry = entry + 1) begin
        interleave[(2*entry)*COEF_W+:COEF_W]   = part_re[entry*COEF_W+:COEF_W];
        interleave[(2*entry+1)*COEF_W+:COEF_W] = part_im[entry*COEF_W+:COEF_W];
      end
    end
  endfunction

  // Store of the applied matrices by tag
  reg [STORE_DEPTH-1:0] store_filled_reg;
  wire [TAG_W+MATRIX_W-1:0] store_word;

  rk_ram #(
      .WIDTH (TAG_W + MATRIX_W),
      .ADDR_W(STORE_ADDR_W)
  ) u_store (
      .clk    (clk),
      .wr_en  (store_valid),
      .wr_addr(store_tag[STORE_ADDR_W-1:0]),
      .wr_data({store_tag, store_matrix}),
      .rd_en  (det_valid),
      .rd_addr(det_tag[STORE_ADDR_W-1:0]),
      .rd_data(store_word)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      store_filled_reg <= {STORE_DEPTH{1'b0}};
    end else if (store_valid) begin
      store_filled_reg[store_tag[STORE_ADDR_W-1:0]] <= 1'b1;
    end
  end

  // Look up the training block of a first detection
  reg             read_reg;
  reg [TAG_W-1:0] read_tag_reg;
  reg             read_filled_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_reg <= 1'b0;
    end else begin
      read_reg <= det_valid && !det_confirm;
    end
  end

  always @(posedge clk) begin
    read_tag_reg    <= det_tag;
    read_filled_reg <= store_filled_reg[det_tag[STORE_ADDR_W-1:0]];
  end

  wire [MATRIX_W-1:0] found = store_word[MATRIX_W-1:0];
  wire found_ok = read_filled_reg && (store_word[TAG_W+MATRIX_W-1:MATRIX_W] == read_tag_reg);

  // Square the components
  reg [COMPONENTS*SQUARE_W-1:0] square_reg;

  genvar component;

  generate
    for (component = 0; component < COMPONENTS; component = component + 1) begin : g_square
      wire signed [COEF_W-1:0] value = found[component*COEF_W+:COEF_W];

      always @(posedge clk) begin
        square_reg[component*SQUARE_W+:SQUARE_W] <= value * value;
      end
    end
  endgenerate

  // Add the squares in three levels
  reg [4*(SQUARE_W+1)-1:0] pair_reg;
  reg [2*(SQUARE_W+2)-1:0] quad_reg;
  // The bits below the operand are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg [POWER_W-1:0] power_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (component = 0; component < 4; component = component + 1) begin : g_pair
      always @(posedge clk) begin
        pair_reg[component*(SQUARE_W+1)+:SQUARE_W+1] <=
            {1'b0, square_reg[(2*component)*SQUARE_W+:SQUARE_W]} +
            {1'b0, square_reg[(2*component+1)*SQUARE_W+:SQUARE_W]};
      end
    end
  endgenerate

  always @(posedge clk) begin
    quad_reg[0+:SQUARE_W+2] <= {1'b0, pair_reg[0+:SQUARE_W+1]} +
        {1'b0, pair_reg[(SQUARE_W+1)+:SQUARE_W+1]};
    quad_reg[(SQUARE_W+2)+:SQUARE_W+2] <= {1'b0, pair_reg[2*(SQUARE_W+1)+:SQUARE_W+1]} +
        {1'b0, pair_reg[3*(SQUARE_W+1)+:SQUARE_W+1]};
    power_reg <= {1'b0, quad_reg[0+:SQUARE_W+2]} + {1'b0, quad_reg[(SQUARE_W+2)+:SQUARE_W+2]};
  end

  // Normalize half the power for the reciprocal
  // A power from 2^25 takes the operand P >> 12 and one below it P >> 11, so the operand always
  // has its top bit set. Outside 2^24 to 2^26 the capture fails.
  reg  [COEF_W-1:0] operand_reg;
  reg               high_reg;
  reg               in_range_reg;

  wire              power_high = power_reg[25];
  wire              power_in_range = (power_reg[POWER_W-1:26] == 0) && (power_reg[25:24] != 2'b00);

  always @(posedge clk) begin
    operand_reg  <= power_high ? power_reg[25:12] : power_reg[24:11];
    high_reg     <= power_high;
    in_range_reg <= power_in_range;
  end

  wire [COEF_W-1:0] reciprocal;

  rk_recip u_recip (
      .clk      (clk),
      .in_value (operand_reg),
      .out_value(reciprocal)
  );

  // Carry the matrix, the tag and the checks to the reciprocal
  wire [MATRIX_W-1:0] matrix_late;
  wire [TAG_W-1:0] tag_late;
  wire found_late;
  wire high_late;
  wire in_range_late;
  wire read_late;

  rk_delay #(
      .WIDTH(MATRIX_W + TAG_W + 1),
      .DEPTH(SCALE_DELAY)
  ) u_matrix_late (
      .clk     (clk),
      .in_data ({found, read_tag_reg, found_ok}),
      .out_data({matrix_late, tag_late, found_late})
  );

  rk_delay #(
      .WIDTH(2),
      .DEPTH(RECIP_DELAY)
  ) u_range_late (
      .clk     (clk),
      .in_data ({high_reg, in_range_reg}),
      .out_data({high_late, in_range_late})
  );

  rk_delay_ctl #(
      .WIDTH(1),
      .DEPTH(SCALE_DELAY)
  ) u_read_late (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (read_reg),
      .out_data(read_late)
  );

  // Scale the conjugate transpose by the reciprocal
  // The reciprocal lies from 8192 to 16384, so it enters the product with a zero sign bit.
  reg  [COMPONENTS*SCALED_W-1:0] scaled_reg;
  reg                            scaled_high_reg;
  reg                            scaled_ok_reg;
  reg                            scaled_valid_reg;
  reg  [              TAG_W-1:0] scaled_tag_reg;
  wire [  COMPONENTS*COEF_W-1:0] inverse_next;

  generate
    for (component = 0; component < COMPONENTS; component = component + 1) begin : g_scale
      localparam ENTRY = component / 2;
      localparam IMAG = component % 2;
      localparam SOURCE_ENTRY = (ENTRY == 1) ? 2 : ((ENTRY == 2) ? 1 : ENTRY);
      localparam SOURCE = 2 * SOURCE_ENTRY + IMAG;

      wire signed [COEF_W-1:0] value = matrix_late[SOURCE*COEF_W+:COEF_W];
      wire signed [COEF_W:0] factor = {1'b0, reciprocal};
      wire signed [SCALED_W-1:0] product = value * factor;

      always @(posedge clk) begin
        scaled_reg[component*SCALED_W+:SCALED_W] <= (IMAG == 1) ? -product : product;
      end

      wire [COEF_W-1:0] rounded_high;
      wire [COEF_W-1:0] rounded_low;

      rk_rsat #(
          .IN_W (SCALED_W),
          .OUT_W(COEF_W),
          .SHIFT(14)
      ) u_round_high (
          .in_value (scaled_reg[component*SCALED_W+:SCALED_W]),
          .out_value(rounded_high),
          .overflow ()
      );

      rk_rsat #(
          .IN_W (SCALED_W),
          .OUT_W(COEF_W),
          .SHIFT(13)
      ) u_round_low (
          .in_value (scaled_reg[component*SCALED_W+:SCALED_W]),
          .out_value(rounded_low),
          .overflow ()
      );

      assign inverse_next[component*COEF_W+:COEF_W] = scaled_high_reg ? rounded_high : rounded_low;
    end
  endgenerate

  always @(posedge clk) begin
    scaled_high_reg <= high_late;
    scaled_ok_reg   <= found_late && in_range_late;
    scaled_tag_reg  <= tag_late;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      scaled_valid_reg <= 1'b0;
    end else begin
      scaled_valid_reg <= read_late;
    end
  end

  // Hold the capture until its swap or the next first detection
  reg [COMPONENTS*COEF_W-1:0] inverse_reg;
  reg                         capture_reg;
  reg [            TAG_W-1:0] capture_tag_reg;
  reg                         product_ready_reg;
  reg                         rate_ready_reg;

  always @(posedge clk) begin
    if (scaled_valid_reg) begin
      inverse_reg     <= inverse_next;
      capture_tag_reg <= scaled_tag_reg;
    end
  end

  // Turn the inverse into the frame of the blind response that rk_sync measured
  reg                 frame_start_reg;
  reg  [   TAG_W-1:0] frame_tag_reg;
  reg                 frame_cross_reg;
  reg  [         9:0] frame_angle_reg;
  reg                 frame_ready_reg;
  wire                frame_done;
  wire [MATRIX_W-1:0] inverse_x;
  wire [MATRIX_W-1:0] inverse_y;
  wire [2*COEF_W-1:0] skew_unit;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_start_reg <= 1'b0;
    end else begin
      frame_start_reg <= frame_valid;
    end
  end

  always @(posedge clk) begin
    if (frame_valid) begin
      frame_tag_reg   <= frame_tag;
      frame_cross_reg <= frame[10];
      frame_angle_reg <= frame[9:0];
    end
  end

  rk_mimo_trk_frame u_frame (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (frame_start_reg),
      .crossed  (frame_cross_reg),
      .angle    (frame_angle_reg),
      .inverse  (inverse_reg),
      .done     (frame_done),
      .n_x      (inverse_x),
      .n_y      (inverse_y),
      .skew_unit(skew_unit)
  );

  // The frame comes long after the capture, so the products wait for it
  always @(posedge clk) begin
    if (!rst_n || restart || scaled_valid_reg) begin
      frame_ready_reg <= 1'b0;
    end else if (frame_done && capture_reg && (frame_tag_reg == capture_tag_reg)) begin
      frame_ready_reg <= 1'b1;
    end
  end

  // Take the matrix of the block four tags before the swap and the rate of the block 20 tags before
  reg  product_take_reg;
  reg  product_sum_reg;
  reg  rate_take_reg;
  reg  rate_sum_reg;
  wire held = capture_reg && frame_ready_reg;
  wire product_hit = held && store_valid && (store_tag == capture_tag_reg + PRODUCT_AHEAD);
  wire rate_hit = held && rate_last && (rate_tag == capture_tag_reg + RATE_AHEAD);

  always @(posedge clk) begin
    if (!rst_n || restart || scaled_valid_reg) begin
      product_take_reg <= 1'b0;
      product_sum_reg  <= 1'b0;
      rate_take_reg    <= 1'b0;
      rate_sum_reg     <= 1'b0;
    end else begin
      product_take_reg <= product_hit;
      product_sum_reg  <= product_take_reg;
      rate_take_reg    <= rate_hit;
      rate_sum_reg     <= rate_take_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      capture_reg       <= 1'b0;
      product_ready_reg <= 1'b0;
      rate_ready_reg    <= 1'b0;
    end else if (scaled_valid_reg) begin
      capture_reg       <= scaled_ok_reg;
      product_ready_reg <= 1'b0;
      rate_ready_reg    <= 1'b0;
    end else begin
      if (product_sum_reg) begin
        product_ready_reg <= 1'b1;
      end
      if (rate_sum_reg) begin
        rate_ready_reg <= 1'b1;
      end
    end
  end

  rk_mimo_trk_turn #(
      .X_W  (COEF_W),
      .SHIFT(6),
      .OUT_W(20)
  ) u_product (
      .clk   (clk),
      .sum_en(product_take_reg),
      .out_en(product_sum_reg),
      .x     (interleave(r_re, r_im)),
      .n_x   (inverse_x),
      .n_y   (inverse_y),
      .out   (preset_acc)
  );

  rk_mimo_trk_turn #(
      .X_W  (24),
      .SHIFT(12),
      .OUT_W(24)
  ) u_rate (
      .clk   (clk),
      .sum_en(rate_take_reg),
      .out_en(rate_sum_reg),
      .x     (rate),
      .n_x   (inverse_x),
      .n_y   (inverse_y),
      .out   (preset_rate)
  );

  // Turn the off-diagonal component of the 16QAM skew rate with the same rate
  // The real parts of xx, yx and yy are not skew values
  /* verilator lint_off UNUSEDSIGNAL */
  wire [8*24-1:0] skew_turned;
  /* verilator lint_on UNUSEDSIGNAL */

  rk_mimo_trk_turn #(
      .X_W  (24),
      .SHIFT(12),
      .OUT_W(24)
  ) u_skew (
      .clk   (clk),
      .sum_en(rate_take_reg),
      .out_en(rate_sum_reg),
      .x     (rate),
      .n_x   ({skew_unit, ZERO, ZERO, ZERO, ZERO, ZERO, ONE}),
      .n_y   ({ZERO, ONE, ZERO, ZERO, ZERO, ZERO, ZERO, ONE}),
      .out   (skew_turned)
  );

  // Keep the skew values p, a, b and q, which sit in xx im, xy re, xy im and yy im
  assign preset_skew = {
    skew_turned[7*24+:24], skew_turned[3*24+:24], skew_turned[2*24+:24], skew_turned[1*24+:24]
  };

  // Preset a training swap on the tag 64 after the captured training block
  assign preset = capture_reg && product_ready_reg && (restart_tag == capture_tag_reg + AHEAD);
  assign preset_rate_valid = rate_ready_reg;

endmodule
