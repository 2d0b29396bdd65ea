// 2x2 complex inversion engine

module rk_cdiv_engine (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        s_valid,
    input  wire [ 7:0] s_id,
    input  wire [55:0] s_re,
    input  wire [55:0] s_im,
    output wire        m_valid,
    output wire [ 7:0] m_id,
    output reg  [55:0] m_re,
    output reg  [55:0] m_im,
    output reg         m_singular
);

  localparam W = 14;
  localparam PROD_W = 28;
  localparam DET_W = 30;
  localparam LATENCY = 24;
  localparam MANT_LSB = 18;
  localparam SHIFT_W = 4;
  localparam POST_W = 5;
  localparam POST_MIN = 5;
  localparam Q_W = PROD_W + 1 - POST_MIN;
  localparam [W-1:0] SAT_MAX = 14'h1FFF;

  genvar entry;

  // Register a b c d (stage 1)
  reg signed [W-1:0] h_re_reg[0:3];
  reg signed [W-1:0] h_im_reg[0:3];

  generate
    for (entry = 0; entry < 4; entry = entry + 1) begin : g_in
      always @(posedge clk) begin
        h_re_reg[entry] <= s_re[entry*W+:W];
        h_im_reg[entry] <= s_im[entry*W+:W];
      end
    end
  endgenerate

  // Multiply for the det (stage 2)
  reg signed [PROD_W-1:0] ad_rr_reg;
  reg signed [PROD_W-1:0] ad_ii_reg;
  reg signed [PROD_W-1:0] ad_ri_reg;
  reg signed [PROD_W-1:0] ad_ir_reg;
  reg signed [PROD_W-1:0] bc_rr_reg;
  reg signed [PROD_W-1:0] bc_ii_reg;
  reg signed [PROD_W-1:0] bc_ri_reg;
  reg signed [PROD_W-1:0] bc_ir_reg;

  always @(posedge clk) begin
    ad_rr_reg <= h_re_reg[0] * h_re_reg[3];
    ad_ii_reg <= h_im_reg[0] * h_im_reg[3];
    ad_ri_reg <= h_re_reg[0] * h_im_reg[3];
    ad_ir_reg <= h_im_reg[0] * h_re_reg[3];
    bc_rr_reg <= h_re_reg[1] * h_re_reg[2];
    bc_ii_reg <= h_im_reg[1] * h_im_reg[2];
    bc_ri_reg <= h_re_reg[1] * h_im_reg[2];
    bc_ir_reg <= h_im_reg[1] * h_re_reg[2];
  end

  // Form ad and bc (stage 3)
  reg signed [PROD_W:0] ad_re_reg;
  reg signed [PROD_W:0] ad_im_reg;
  reg signed [PROD_W:0] bc_re_reg;
  reg signed [PROD_W:0] bc_im_reg;

  always @(posedge clk) begin
    ad_re_reg <= {ad_rr_reg[PROD_W-1], ad_rr_reg} - {ad_ii_reg[PROD_W-1], ad_ii_reg};
    ad_im_reg <= {ad_ri_reg[PROD_W-1], ad_ri_reg} + {ad_ir_reg[PROD_W-1], ad_ir_reg};
    bc_re_reg <= {bc_rr_reg[PROD_W-1], bc_rr_reg} - {bc_ii_reg[PROD_W-1], bc_ii_reg};
    bc_im_reg <= {bc_ri_reg[PROD_W-1], bc_ri_reg} + {bc_ir_reg[PROD_W-1], bc_ir_reg};
  end

  // Subtract for det (stage 4)
  reg signed [DET_W-1:0] det_re_reg;
  reg signed [DET_W-1:0] det_im_reg;

  always @(posedge clk) begin
    det_re_reg <= {ad_re_reg[PROD_W], ad_re_reg} - {bc_re_reg[PROD_W], bc_re_reg};
    det_im_reg <= {ad_im_reg[PROD_W], ad_im_reg} - {bc_im_reg[PROD_W], bc_im_reg};
  end

  // Find the leading one (stage 5)
  wire       [DET_W-MANT_LSB-2:0] lead_bits;
  reg        [       SHIFT_W-1:0] shift_next;
  reg        [       SHIFT_W-1:0] shift_reg;
  reg                             singular_reg;
  reg signed [         DET_W-1:0] det5_re_reg;
  reg signed [         DET_W-1:0] det5_im_reg;
  integer                         bit_index;

  assign lead_bits = (det_re_reg[DET_W-2:MANT_LSB] ^ det_re_reg[DET_W-1:MANT_LSB+1]) |
      (det_im_reg[DET_W-2:MANT_LSB] ^ det_im_reg[DET_W-1:MANT_LSB+1]);

  always @(*) begin
    shift_next = {SHIFT_W{1'b0}};
    for (bit_index = 0; bit_index < DET_W - MANT_LSB - 1; bit_index = bit_index + 1) begin
      if (lead_bits[bit_index]) begin
        shift_next = 4'd10 - bit_index[SHIFT_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    shift_reg    <= shift_next;
    singular_reg <= ~|lead_bits;
    det5_re_reg  <= det_re_reg;
    det5_im_reg  <= det_im_reg;
  end

  // Shift det left (stage 6)
  reg [DET_W-1:0] norm_re_reg;
  reg [DET_W-1:0] norm_im_reg;

  always @(posedge clk) begin
    norm_re_reg <= det5_re_reg <<< shift_reg;
    norm_im_reg <= det5_im_reg <<< shift_reg;
  end

  // Round the det mantissa (stage 7)
  wire [W-1:0] mant_re_next;
  wire [W-1:0] mant_im_next;
  reg signed [W-1:0] mant_re_reg;
  reg signed [W-1:0] mant_im_reg;

  rk_rsat #(
      .IN_W (DET_W),
      .OUT_W(W),
      .SHIFT(16)
  ) u_mant_re (
      .in_value (norm_re_reg),
      .out_value(mant_re_next),
      .overflow ()
  );

  rk_rsat #(
      .IN_W (DET_W),
      .OUT_W(W),
      .SHIFT(16)
  ) u_mant_im (
      .in_value (norm_im_reg),
      .out_value(mant_im_next),
      .overflow ()
  );

  always @(posedge clk) begin
    mant_re_reg <= mant_re_next;
    mant_im_reg <= mant_im_next;
  end

  // Square the mantissa (stage 8)
  reg signed [PROD_W-1:0] sq_re_reg;
  reg signed [PROD_W-1:0] sq_im_reg;
  reg signed [W-1:0] mant8_re_reg;
  reg signed [W:0] mant8_neg_im_reg;

  always @(posedge clk) begin
    sq_re_reg        <= mant_re_reg * mant_re_reg;
    sq_im_reg        <= mant_im_reg * mant_im_reg;
    mant8_re_reg     <= mant_re_reg;
    mant8_neg_im_reg <= -{mant_im_reg[W-1], mant_im_reg};
  end

  // Sum the modulus (stage 9)
  // The low sum bits only carry into the kept bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ PROD_W-1:0] modulus_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [PROD_W-1:11] modulus_reg;

  assign modulus_full = sq_re_reg + sq_im_reg;

  always @(posedge clk) begin
    modulus_reg <= modulus_full[PROD_W-1:11];
  end

  // Normalize the modulus (stage 10)
  wire [  1:0] mod_exp_next;
  reg  [W-1:0] mod_norm_next;
  reg  [W-1:0] mod_norm_reg;
  reg  [  1:0] mod_exp_reg;

  assign mod_exp_next = modulus_reg[27] ? 2'd3 : (modulus_reg[26] ? 2'd2 : (modulus_reg[25] ? 2'd1 : 2'd0));

  always @(*) begin
    case (mod_exp_next)
      2'd3: mod_norm_next = modulus_reg[27:14];
      2'd2: mod_norm_next = modulus_reg[26:13];
      2'd1: mod_norm_next = modulus_reg[25:12];
      default: mod_norm_next = modulus_reg[24:11];
    endcase
  end

  always @(posedge clk) begin
    mod_norm_reg <= mod_norm_next;
    mod_exp_reg  <= mod_exp_next;
  end

  // Invert the modulus (stages 11 to 17)
  wire [W-1:0] recip_value;

  rk_recip u_recip (
      .clk      (clk),
      .in_value (mod_norm_reg),
      .out_value(recip_value)
  );

  // Compute F - 1 = 15 + k - floor(k/2) - s, from 5 to 17
  wire [SHIFT_W-1:0] shift10;
  wire [ POST_W-1:0] post_next;
  reg  [ POST_W-1:0] post11_reg;
  reg                half11_reg;

  rk_delay #(
      .WIDTH(SHIFT_W),
      .DEPTH(5)
  ) u_shift_delay (
      .clk     (clk),
      .in_data (shift_reg),
      .out_data(shift10)
  );

  assign post_next = 5'd15 + {3'd0, mod_exp_reg} - {4'd0, mod_exp_reg[1]} - {1'b0, shift10};

  always @(posedge clk) begin
    post11_reg <= post_next;
    half11_reg <= mod_exp_reg[1];
  end

  // Delay the mantissa and exponent to meet the reciprocal
  wire [W-1:0] mant17_re;
  wire [W:0] mant17_neg_im;
  wire [POST_W-1:0] post17;
  wire half17;

  rk_delay #(
      .WIDTH(2 * W + 1),
      .DEPTH(9)
  ) u_mant_delay (
      .clk     (clk),
      .in_data ({mant8_re_reg, mant8_neg_im_reg}),
      .out_data({mant17_re, mant17_neg_im})
  );

  rk_delay #(
      .WIDTH(POST_W + 1),
      .DEPTH(6)
  ) u_post_delay (
      .clk     (clk),
      .in_data ({post11_reg, half11_reg}),
      .out_data({post17, half17})
  );

  // Multiply conj(m) by the reciprocal (stage 18)
  reg signed [PROD_W+1:0] zp_re_reg;
  reg signed [PROD_W+1:0] zp_im_reg;
  reg [POST_W-1:0] post18_reg;
  reg half18_reg;

  always @(posedge clk) begin
    zp_re_reg  <= $signed({mant17_re[W-1], mant17_re}) * $signed({1'b0, recip_value});
    zp_im_reg  <= $signed(mant17_neg_im) * $signed({1'b0, recip_value});
    post18_reg <= post17;
    half18_reg <= half17;
  end

  // Round 1/det, one more bit for k of 2 or 3 (stage 19)
  wire [PROD_W+1:0] zs_re;
  wire [PROD_W+1:0] zs_im;
  wire [W-1:0] z_re_next;
  wire [W-1:0] z_im_next;
  reg signed [W-1:0] z_re_reg;
  reg signed [W-1:0] z_im_reg;
  reg [POST_W-1:0] post19_reg;

  assign zs_re = half18_reg ? (zp_re_reg >>> 1) : zp_re_reg;
  assign zs_im = half18_reg ? (zp_im_reg >>> 1) : zp_im_reg;

  rk_rsat #(
      .IN_W (PROD_W + 2),
      .OUT_W(W),
      .SHIFT(14)
  ) u_z_re (
      .in_value (zs_re),
      .out_value(z_re_next),
      .overflow ()
  );

  rk_rsat #(
      .IN_W (PROD_W + 2),
      .OUT_W(W),
      .SHIFT(14)
  ) u_z_im (
      .in_value (zs_im),
      .out_value(z_im_next),
      .overflow ()
  );

  always @(posedge clk) begin
    z_re_reg   <= z_re_next;
    z_im_reg   <= z_im_next;
    post19_reg <= post18_reg;
  end

  // Negate z, exact because |z| stays below 5800 (stage 20)
  reg signed [W-1:0] zpos_re_reg;
  reg signed [W-1:0] zpos_im_reg;
  reg signed [W-1:0] zneg_re_reg;
  reg signed [W-1:0] zneg_im_reg;
  reg [POST_W-1:0] post20_reg;

  always @(posedge clk) begin
    zpos_re_reg <= z_re_reg;
    zpos_im_reg <= z_im_reg;
    zneg_re_reg <= -z_re_reg;
    zneg_im_reg <= -z_im_reg;
    post20_reg  <= post19_reg;
  end

  // Delay H to meet 1/det
  wire [8*W-1:0] h20;

  rk_delay #(
      .WIDTH(8 * W),
      .DEPTH(19)
  ) u_h_delay (
      .clk(clk),
      .in_data({
        h_im_reg[3],
        h_re_reg[3],
        h_im_reg[2],
        h_re_reg[2],
        h_im_reg[1],
        h_re_reg[1],
        h_im_reg[0],
        h_re_reg[0]
      }),
      .out_data(h20)
  );

  // Apply the adjugate and post-scale (stages 21 to 24)
  wire [Q_W-1:0] q_re_next[0:3];
  wire [Q_W-1:0] q_im_next[0:3];
  wire [W-1:0] w_re_next[0:3];
  wire [W-1:0] w_im_next[0:3];
  wire [3:0] ovf_re;
  wire [3:0] ovf_im;
  reg [POST_W-1:0] post21_reg;
  reg [POST_W-1:0] post22_reg;
  wire singular23;

  always @(posedge clk) begin
    post21_reg <= post20_reg;
    post22_reg <= post21_reg;
  end

  rk_delay #(
      .WIDTH(1),
      .DEPTH(18)
  ) u_singular_delay (
      .clk     (clk),
      .in_data (singular_reg),
      .out_data(singular23)
  );

  generate
    for (entry = 0; entry < 4; entry = entry + 1) begin : g_adj
      // Output entry w11 takes d, w12 takes b, w21 takes c, w22 takes a
      localparam SOURCE = (entry == 0) ? 3 : ((entry == 3) ? 0 : entry);
      localparam NEGATE = (entry == 1) || (entry == 2);

      wire signed [W-1:0] h_re = h20[(2*SOURCE)*W+:W];
      wire signed [W-1:0] h_im = h20[(2*SOURCE+1)*W+:W];
      wire signed [W-1:0] z_re = NEGATE ? zneg_re_reg : zpos_re_reg;
      wire signed [W-1:0] z_im = NEGATE ? zneg_im_reg : zpos_im_reg;

      reg signed [PROD_W-1:0] rr_reg;
      reg signed [PROD_W-1:0] ii_reg;
      reg signed [PROD_W-1:0] ri_reg;
      reg signed [PROD_W-1:0] ir_reg;
      // The low sum bits only carry into the kept bits
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PROD_W:0] sum_re_full;
      wire [PROD_W:0] sum_im_full;
      /* verilator lint_on UNUSEDSIGNAL */
      reg signed [PROD_W:POST_MIN] sum_re_reg;
      reg signed [PROD_W:POST_MIN] sum_im_reg;
      reg signed [Q_W-1:0] q_re_reg;
      reg signed [Q_W-1:0] q_im_reg;

      // Multiply (stage 21)
      always @(posedge clk) begin
        rr_reg <= h_re * z_re;
        ii_reg <= h_im * z_im;
        ri_reg <= h_re * z_im;
        ir_reg <= h_im * z_re;
      end

      // Sum, low bits always below the post-scale (stage 22)
      assign sum_re_full = {rr_reg[PROD_W-1], rr_reg} - {ii_reg[PROD_W-1], ii_reg};
      assign sum_im_full = {ri_reg[PROD_W-1], ri_reg} + {ir_reg[PROD_W-1], ir_reg};

      always @(posedge clk) begin
        sum_re_reg <= sum_re_full[PROD_W:POST_MIN];
        sum_im_reg <= sum_im_full[PROD_W:POST_MIN];
      end

      // Shift right by F - 1 (stage 23)
      assign q_re_next[entry] = sum_re_reg >>> (post22_reg - POST_MIN);
      assign q_im_next[entry] = sum_im_reg >>> (post22_reg - POST_MIN);

      always @(posedge clk) begin
        q_re_reg <= q_re_next[entry];
        q_im_reg <= q_im_next[entry];
      end

      // Round the last bit and saturate (stage 24)
      rk_rsat #(
          .IN_W (Q_W),
          .OUT_W(W),
          .SHIFT(1)
      ) u_w_re (
          .in_value (q_re_reg),
          .out_value(w_re_next[entry]),
          .overflow (ovf_re[entry])
      );

      rk_rsat #(
          .IN_W (Q_W),
          .OUT_W(W),
          .SHIFT(1)
      ) u_w_im (
          .in_value (q_im_reg),
          .out_value(w_im_next[entry]),
          .overflow (ovf_im[entry])
      );

      always @(posedge clk) begin
        m_re[entry*W+:W] <= singular23 ? SAT_MAX : w_re_next[entry];
        m_im[entry*W+:W] <= singular23 ? SAT_MAX : w_im_next[entry];
      end
    end
  endgenerate

  always @(posedge clk) begin
    m_singular <= singular23 | (|ovf_re) | (|ovf_im);
  end

  // Delay valid and bin identifier
  rk_delay_ctl #(
      .WIDTH(1),
      .DEPTH(LATENCY)
  ) u_valid_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (s_valid),
      .out_data(m_valid)
  );

  rk_delay #(
      .WIDTH(8),
      .DEPTH(LATENCY)
  ) u_id_delay (
      .clk     (clk),
      .in_data (s_id),
      .out_data(m_id)
  );

endmodule
