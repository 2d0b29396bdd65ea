// Overlap-save chromatic dispersion filter

`include "rk_defs.vh"

module rk_cdc #(
    // Every unit takes LANE_SAMPLES, but the block stream widths here follow BLOCK_BEATS alone
    /* verilator lint_off UNUSEDPARAM */
    parameter LANE_SAMPLES = 16,
    /* verilator lint_on UNUSEDPARAM */
    parameter BLOCK_BEATS  = 4
) (
    input  wire                                                 clk,
    input  wire                                                 rst_n,
    input  wire                                                 s_valid,
    input  wire [                               `RK_BEAT_W-1:0] s_beat,
    input  wire [                                `RK_TAG_W-1:0] s_tag,
    input  wire [(`RK_BLOCK_SAMPLES/BLOCK_BEATS)*`RK_INT_W-1:0] s_x_re,
    input  wire [(`RK_BLOCK_SAMPLES/BLOCK_BEATS)*`RK_INT_W-1:0] s_x_im,
    input  wire [(`RK_BLOCK_SAMPLES/BLOCK_BEATS)*`RK_INT_W-1:0] s_y_re,
    input  wire [(`RK_BLOCK_SAMPLES/BLOCK_BEATS)*`RK_INT_W-1:0] s_y_im,
    input  wire [                                          7:0] cfg_fft_scale,
    input  wire                                                 commit_pend,
    input  wire [                                `RK_TAG_W-1:0] commit_tag,
    input  wire [                `RK_FWD_POINTS*`RK_COEF_W-1:0] cd_coef0_re,
    input  wire [                `RK_FWD_POINTS*`RK_COEF_W-1:0] cd_coef0_im,
    input  wire [                `RK_FWD_POINTS*`RK_COEF_W-1:0] cd_coef1_re,
    input  wire [                `RK_FWD_POINTS*`RK_COEF_W-1:0] cd_coef1_im,
    input  wire                                                 cd_bank_sel,
    input  wire                                                 cd_swap_pend,
    input  wire [                                `RK_TAG_W-1:0] cd_swap_tag,
    output wire                                                 cd_swap_done,
    output wire                                                 m_valid,
    output wire [                               `RK_BEAT_W-1:0] m_beat,
    output wire [                                `RK_TAG_W-1:0] m_tag,
    output wire [  (`RK_FWD_POINTS/BLOCK_BEATS)*`RK_SPEC_W-1:0] m_x_re,
    output wire [  (`RK_FWD_POINTS/BLOCK_BEATS)*`RK_SPEC_W-1:0] m_x_im,
    output wire [  (`RK_FWD_POINTS/BLOCK_BEATS)*`RK_SPEC_W-1:0] m_y_re,
    output wire [  (`RK_FWD_POINTS/BLOCK_BEATS)*`RK_SPEC_W-1:0] m_y_im
);

  localparam INT_W = `RK_INT_W;
  localparam SPEC_W = `RK_SPEC_W;
  localparam COEF_W = `RK_COEF_W;
  localparam TAG_W = `RK_TAG_W;
  localparam POINTS = `RK_FWD_POINTS;
  localparam NEW = `RK_BLOCK_SAMPLES;
  localparam OLD = `RK_BLOCK_OVERLAP;
  localparam IP = NEW / BLOCK_BEATS;
  localparam BF = POINTS / BLOCK_BEATS;
  localparam OLD_START = NEW - OLD;
  localparam CMUL_LATENCY = 3;
  localparam [1:0] LAST_BEAT = (BLOCK_BEATS == 1) ? 2'd0 : 2'd3;

  // Four real components travel side by side: x_re, x_im, y_re, y_im
  localparam PARTS = 4;

  wire                 commit_hit;
  wire [          7:0] block_scale;
  reg  [          7:0] scale_applied_reg;

  wire                 fft_s_valid;
  wire [          1:0] fft_s_beat;
  wire [    TAG_W-1:0] fft_s_tag;
  wire [          7:0] fft_scale;
  wire [ BF*INT_W-1:0] fft_s_data        [0:PARTS-1];

  wire                 fft_m_valid;
  wire [          1:0] fft_m_beat;
  wire [    TAG_W-1:0] fft_m_tag;
  wire [BF*SPEC_W-1:0] fft_m_data        [0:PARTS-1];

  reg                  old_valid_reg;
  reg                  dec_valid_reg;
  reg  [          1:0] dec_beat_reg;
  reg  [    TAG_W-1:0] dec_tag_reg;
  reg  [BF*SPEC_W-1:0] dec_data_reg      [0:PARTS-1];
  reg                  block_bank_reg;
  reg                  follow_reg;
  reg                  follow_bank_reg;
  reg                  swap_done_reg;
  wire                 current_bank;
  wire                 swap_take;
  wire                 block_start;

  wire [BF*SPEC_W-1:0] product           [0:PARTS-1];

  genvar part;
  genvar i;

  // Take the tagged scale at beat 0 of the commit block
  assign commit_hit  = s_valid && (s_beat == 2'd0) && commit_pend && (s_tag == commit_tag);
  assign block_scale = commit_hit ? cfg_fft_scale : scale_applied_reg;

  // The applied copy follows the active value during reset, so a soft reset keeps the current scale
  always @(posedge clk) begin
    if (!rst_n) begin
      scale_applied_reg <= cfg_fft_scale;
    end else if (commit_hit) begin
      scale_applied_reg <= cfg_fft_scale;
    end
  end

  generate
    if (BLOCK_BEATS == 1) begin : g_window_full
      reg [OLD*INT_W-1:0] old_reg[0:PARTS-1];

      assign fft_s_valid = s_valid;
      assign fft_s_beat  = s_beat;
      assign fft_s_tag   = s_tag;
      assign fft_scale   = block_scale;

      for (part = 0; part < PARTS; part = part + 1) begin : g_part
        wire [NEW*INT_W-1:0] fresh;

        assign fresh = (part == 0) ? s_x_re : (part == 1) ? s_x_im : (part == 2) ? s_y_re : s_y_im;

        // Window is the old part (zero before the first block) then the new block
        assign fft_s_data[part] = {fresh, old_reg[part] & {(OLD * INT_W) {old_valid_reg}}};

        always @(posedge clk) begin
          if (s_valid) begin
            old_reg[part] <= fresh[OLD_START*INT_W+:OLD*INT_W];
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          old_valid_reg <= 1'b0;
        end else if (s_valid) begin
          old_valid_reg <= 1'b1;
        end
      end

    end else begin : g_window_beats
      localparam WINDOW_BEAT = POINTS / BLOCK_BEATS;
      localparam FRESH_IN_BEAT1 = WINDOW_BEAT - (OLD - WINDOW_BEAT);

      reg              rebeat_valid_reg;
      reg  [      1:0] rebeat_beat_reg;
      reg  [TAG_W-1:0] rebeat_tag_reg;
      reg  [      7:0] rebeat_scale_reg;
      wire             old_load;

      assign fft_s_valid = rebeat_valid_reg;
      assign fft_s_beat  = rebeat_beat_reg;
      assign fft_s_tag   = rebeat_tag_reg;
      assign fft_scale   = rebeat_scale_reg;

      // Window beats run one cycle behind the input beats
      always @(posedge clk) begin
        if (!rst_n) begin
          rebeat_valid_reg <= 1'b0;
          rebeat_beat_reg  <= 2'd0;
          rebeat_tag_reg   <= {TAG_W{1'b0}};
          rebeat_scale_reg <= 8'd0;
        end else begin
          rebeat_valid_reg <= s_valid;
          rebeat_beat_reg  <= s_beat;
          rebeat_tag_reg   <= s_tag;
          rebeat_scale_reg <= block_scale;
        end
      end

      // Keep the old part once window beat 3 has gone, when beat 1 has already read it
      assign old_load = rebeat_valid_reg && (rebeat_beat_reg == LAST_BEAT);

      always @(posedge clk) begin
        if (!rst_n) begin
          old_valid_reg <= 1'b0;
        end else if (old_load) begin
          old_valid_reg <= 1'b1;
        end
      end

      for (part = 0; part < PARTS; part = part + 1) begin : g_part
        wire [ IP*INT_W-1:0] fresh;
        reg  [NEW*INT_W-1:0] new_reg;
        reg  [OLD*INT_W-1:0] old_reg;
        wire [OLD*INT_W-1:0] old_gated;
        reg  [ BF*INT_W-1:0] window_beat;

        assign fresh = (part == 0) ? s_x_re : (part == 1) ? s_x_im : (part == 2) ? s_y_re : s_y_im;
        assign old_gated = old_reg & {(OLD * INT_W) {old_valid_reg}};

        // Store each input beat in its slot
        for (i = 0; i < BLOCK_BEATS; i = i + 1) begin : g_slot
          always @(posedge clk) begin
            if (s_valid && (s_beat == i)) begin
              new_reg[i*IP*INT_W+:IP*INT_W] <= fresh;
            end
          end
        end

        always @(posedge clk) begin
          if (old_load) begin
            old_reg <= new_reg[OLD_START*INT_W+:OLD*INT_W];
          end
        end

        // Cut the window into beats of 64 samples
        always @(*) begin
          case (rebeat_beat_reg)
            2'd0: window_beat = old_gated[0+:BF*INT_W];
            2'd1:
            window_beat = {new_reg[0+:FRESH_IN_BEAT1*INT_W], old_gated[BF*INT_W+:(OLD-BF)*INT_W]};
            2'd2: window_beat = new_reg[FRESH_IN_BEAT1*INT_W+:BF*INT_W];
            default: window_beat = new_reg[(FRESH_IN_BEAT1+BF)*INT_W+:BF*INT_W];
          endcase
        end

        assign fft_s_data[part] = window_beat;
      end
    end
  endgenerate

  // Forward transforms, the Y instance only carries data
  rk_fft #(
      .BLOCK_BEATS(BLOCK_BEATS),
      .INVERSE    (0),
      .IN_W       (INT_W),
      .OUT_W      (SPEC_W)
  ) u_fft_x (
      .clk    (clk),
      .rst_n  (rst_n),
      .scale  (fft_scale),
      .s_valid(fft_s_valid),
      .s_beat (fft_s_beat),
      .s_tag  (fft_s_tag),
      .s_re   (fft_s_data[0]),
      .s_im   (fft_s_data[1]),
      .m_valid(fft_m_valid),
      .m_beat (fft_m_beat),
      .m_tag  (fft_m_tag),
      .m_re   (fft_m_data[0]),
      .m_im   (fft_m_data[1]),
      .ovf    ()
  );

  rk_fft #(
      .BLOCK_BEATS(BLOCK_BEATS),
      .INVERSE    (0),
      .IN_W       (INT_W),
      .OUT_W      (SPEC_W)
  ) u_fft_y (
      .clk    (clk),
      .rst_n  (rst_n),
      .scale  (fft_scale),
      .s_valid(fft_s_valid),
      .s_beat (fft_s_beat),
      .s_tag  (fft_s_tag),
      .s_re   (fft_s_data[2]),
      .s_im   (fft_s_data[3]),
      .m_valid(),
      .m_beat (),
      .m_tag  (),
      .m_re   (fft_m_data[2]),
      .m_im   (fft_m_data[3]),
      .ovf    ()
  );

  // Decide the bank once per block at beat 0
  assign block_start = fft_m_valid && (fft_m_beat == 2'd0);
  assign current_bank = follow_reg ? follow_bank_reg : cd_bank_sel;
  assign swap_take = block_start && cd_swap_pend && (fft_m_tag == cd_swap_tag);

  always @(posedge clk) begin
    if (!rst_n) begin
      dec_valid_reg  <= 1'b0;
      dec_beat_reg   <= 2'd0;
      dec_tag_reg    <= {TAG_W{1'b0}};
      block_bank_reg <= 1'b0;
      swap_done_reg  <= 1'b0;
    end else begin
      dec_valid_reg <= fft_m_valid;
      dec_beat_reg  <= fft_m_beat;
      dec_tag_reg   <= fft_m_tag;
      swap_done_reg <= swap_take;
      if (block_start) begin
        block_bank_reg <= swap_take ? ~current_bank : current_bank;
      end
    end
  end

  // Stay on the new bank until the bank select shows it, because the flip arrives some cycles after the pulse
  always @(posedge clk) begin
    if (!rst_n) begin
      follow_reg      <= 1'b0;
      follow_bank_reg <= 1'b0;
    end else if (swap_take) begin
      follow_reg      <= 1'b1;
      follow_bank_reg <= ~current_bank;
    end else if (follow_reg && (cd_bank_sel == follow_bank_reg)) begin
      follow_reg <= 1'b0;
    end
  end

  assign cd_swap_done = swap_done_reg;

  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_dec
      always @(posedge clk) begin
        dec_data_reg[part] <= fft_m_data[part];
      end
    end
  endgenerate

  // Multiply each bin by the coefficient of its bank
  generate
    for (i = 0; i < BF; i = i + 1) begin : g_bin
      reg [COEF_W-1:0] coef_re;
      reg [COEF_W-1:0] coef_im;
      integer beat;

      always @(*) begin
        coef_re = {COEF_W{1'b0}};
        coef_im = {COEF_W{1'b0}};
        for (beat = 0; beat < BLOCK_BEATS; beat = beat + 1) begin
          if (dec_beat_reg == beat[1:0]) begin
            coef_re = block_bank_reg ? cd_coef1_re[(i*BLOCK_BEATS+beat)*COEF_W+:COEF_W] :
                cd_coef0_re[(i*BLOCK_BEATS+beat)*COEF_W+:COEF_W];
            coef_im = block_bank_reg ? cd_coef1_im[(i*BLOCK_BEATS+beat)*COEF_W+:COEF_W] :
                cd_coef0_im[(i*BLOCK_BEATS+beat)*COEF_W+:COEF_W];
          end
        end
      end

      rk_cmul #(
          .A_W  (SPEC_W),
          .B_W  (COEF_W),
          .OUT_W(SPEC_W),
          .SHIFT(12)
      ) u_cmul_x (
          .clk (clk),
          .a_re(dec_data_reg[0][i*SPEC_W+:SPEC_W]),
          .a_im(dec_data_reg[1][i*SPEC_W+:SPEC_W]),
          .b_re(coef_re),
          .b_im(coef_im),
          .p_re(product[0][i*SPEC_W+:SPEC_W]),
          .p_im(product[1][i*SPEC_W+:SPEC_W])
      );

      rk_cmul #(
          .A_W  (SPEC_W),
          .B_W  (COEF_W),
          .OUT_W(SPEC_W),
          .SHIFT(12)
      ) u_cmul_y (
          .clk (clk),
          .a_re(dec_data_reg[2][i*SPEC_W+:SPEC_W]),
          .a_im(dec_data_reg[3][i*SPEC_W+:SPEC_W]),
          .b_re(coef_re),
          .b_im(coef_im),
          .p_re(product[2][i*SPEC_W+:SPEC_W]),
          .p_im(product[3][i*SPEC_W+:SPEC_W])
      );
    end
  endgenerate

  // Output stream
  rk_delay_ctl #(
      .WIDTH(1 + 2 + TAG_W),
      .DEPTH(CMUL_LATENCY)
  ) u_out_label (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({dec_valid_reg, dec_beat_reg, dec_tag_reg}),
      .out_data({m_valid, m_beat, m_tag})
  );

  assign m_x_re = product[0];
  assign m_x_im = product[1];
  assign m_y_re = product[2];
  assign m_y_im = product[3];

endmodule
