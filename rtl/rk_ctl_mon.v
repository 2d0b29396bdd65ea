// Performance monitor

`include "rk_defs.vh"
`include "rk_frame_tab.vh"

module rk_ctl_mon #(
    parameter LANE_SAMPLES = 16,
    parameter BLOCK_BEATS  = 4
) (
    input wire clk,
    input wire rst_n,
    input wire dp_rst_n,
    input wire cfg_qam16,

    // Corrected symbols and decisions from rk_cpr
    input wire                                               s_valid,
    input wire [                             `RK_BEAT_W-1:0] s_beat,
    input wire [                              `RK_TAG_W-1:0] s_tag,
    input wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] s_x_re,
    input wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] s_x_im,
    input wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] s_y_re,
    input wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] s_y_im,
    input wire [        `RK_BLOCK_SYMBOLS/BLOCK_BEATS*4-1:0] s_dec_x,
    input wire [        `RK_BLOCK_SYMBOLS/BLOCK_BEATS*4-1:0] s_dec_y,
    input wire                                               s_qam16,
    input wire                                               s_frame_lock,
    input wire                                               s_frame_conf,
    input wire [                                        6:0] s_frame_sym,
    // The frame block is the tag difference modulo 128
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [                              `RK_TAG_W-1:0] s_frame_ref_tag,
    /* verilator lint_on UNUSEDSIGNAL */

    // Estimated demapper scale and its tag
    output reg                 scale_valid,
    output reg [`RK_TAG_W-1:0] scale_tag,
    output reg [         15:0] scale_x,
    output reg [         15:0] scale_y,

    // Pilot bit errors of this cycle
    output reg [1:0] pilot_errors_x,
    output reg [1:0] pilot_errors_y,

    // Equalizer lock from the decision error and the mode it applies to
    output wire eq_lock_qam16,
    output wire eq_lock,

    // Report registers
    output reg        cpr_lock,
    output reg [31:0] snr_x,
    output reg [31:0] snr_y,
    output reg [31:0] noise_x,
    output reg [31:0] noise_y,
    output reg [15:0] est_x,
    output reg [15:0] est_y,
    output reg [ 9:0] window_errors_x,
    output reg [ 9:0] window_bits_x,
    output reg [ 9:0] window_errors_y,
    output reg [ 9:0] window_bits_y,
    output reg [15:0] snr_windows,
    output reg [15:0] pilot_windows
);

  // Both builds hand every unit the same parameter pair
  /* verilator lint_off UNUSEDPARAM */
  localparam LANE_CHECK = LANE_SAMPLES;
  /* verilator lint_on UNUSEDPARAM */

  localparam SY = `RK_BLOCK_SYMBOLS / BLOCK_BEATS;
  localparam SYM_W = `RK_SYM_W;
  localparam TAG_W = `RK_TAG_W;
  localparam BEAT_W = `RK_BEAT_W;
  localparam TERMS = 2 * SY;
  localparam LEVELS = (TERMS > 128) ? 8 : ((TERMS > 64) ? 7 : 6);
  localparam ERR_LAT = 2 + LEVELS;
  localparam BLOCK_W = 30;
  localparam WINDOW_W = 36;
  localparam RECIP_LAT = 7;
  localparam [5:0] SNR_LAST = 6'd63;
  localparam [TAG_W-1:0] PILOT_LAST = 8'd255;
  localparam [TAG_W-1:0] EFFECT = `RK_EP_NOISE;
  localparam [7:0] LOCK_ERRORS = 8'd8;
  localparam [6:0] SY_SYMBOLS = SY[6:0];
  localparam LAST_INDEX = BLOCK_BEATS - 1;
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_INDEX[BEAT_W-1:0];
  localparam [251:0] PILOT_X = `RK_PILOT_X;
  localparam [251:0] PILOT_Y = `RK_PILOT_Y;
  localparam CTL_W = 1 + 1 + 1 + TAG_W;

  genvar n;

  // Input stage
  reg                in_valid_reg;
  reg [  BEAT_W-1:0] in_beat_reg;
  reg [   TAG_W-1:0] in_tag_reg;
  reg                in_lock_reg;
  reg                in_conf_reg;
  reg [         6:0] in_sym_reg;
  reg [         6:0] in_frame_reg;
  reg                in_qam16_reg;
  reg [SY*SYM_W-1:0] in_x_re_reg;
  reg [SY*SYM_W-1:0] in_x_im_reg;
  reg [SY*SYM_W-1:0] in_y_re_reg;
  reg [SY*SYM_W-1:0] in_y_im_reg;
  reg [    SY*4-1:0] in_dec_x_reg;
  reg [    SY*4-1:0] in_dec_y_reg;

  always @(posedge clk) begin
    if (!dp_rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    in_beat_reg  <= s_beat;
    in_tag_reg   <= s_tag;
    in_lock_reg  <= s_frame_lock;
    in_conf_reg  <= s_frame_conf;
    in_sym_reg   <= s_frame_sym;
    in_frame_reg <= s_tag[6:0] - s_frame_ref_tag[6:0];
    in_qam16_reg <= s_qam16;
    in_x_re_reg  <= s_x_re;
    in_x_im_reg  <= s_x_im;
    in_y_re_reg  <= s_y_re;
    in_y_im_reg  <= s_y_im;
    in_dec_x_reg <= s_dec_x;
    in_dec_y_reg <= s_dec_y;
  end

  // Mark training and pilot symbols as rk_cpr does
  wire [6:0] beat_base = in_beat_reg * SY_SYMBOLS;
  wire [SY-1:0] known;

  generate
    for (n = 0; n < SY; n = n + 1) begin : g_known
      localparam [6:0] OFFSET = n;
      wire [6:0] index = beat_base + OFFSET;

      assign known[n] = in_lock_reg & (((in_frame_reg == 7'd0) & (index >= in_sym_reg)) |
          (in_frame_reg == 7'd1) | ((in_frame_reg == 7'd2) & (index < in_sym_reg)) |
          ((in_frame_reg >= 7'd2) & (index == in_sym_reg)));
    end
  endgenerate

  // Error power per beat
  wire [BLOCK_W-1:0] beat_power_x;
  wire [BLOCK_W-1:0] beat_power_y;

  rk_ctl_mon_err #(
      .SYMBOLS(SY)
  ) u_err_x (
      .clk   (clk),
      .sym_re(in_x_re_reg),
      .sym_im(in_x_im_reg),
      .dec   (in_dec_x_reg),
      .known (known),
      .qam16 (in_qam16_reg),
      .power (beat_power_x)
  );

  rk_ctl_mon_err #(
      .SYMBOLS(SY)
  ) u_err_y (
      .clk   (clk),
      .sym_re(in_y_re_reg),
      .sym_im(in_y_im_reg),
      .dec   (in_dec_y_reg),
      .known (known),
      .qam16 (in_qam16_reg),
      .power (beat_power_y)
  );

  wire [CTL_W-1:0] err_ctl;

  rk_delay_ctl #(
      .WIDTH(CTL_W),
      .DEPTH(ERR_LAT)
  ) u_err_ctl (
      .clk(clk),
      .rst_n(dp_rst_n),
      .in_data({in_valid_reg, in_beat_reg == {BEAT_W{1'b0}}, in_beat_reg == LAST_BEAT, in_tag_reg}),
      .out_data(err_ctl)
  );

  wire             err_valid = err_ctl[CTL_W-1];
  wire             err_first = err_ctl[CTL_W-2];
  wire             err_last = err_ctl[CTL_W-3];
  wire [TAG_W-1:0] err_tag = err_ctl[TAG_W-1:0];

  // Judge the equalizer lock over 32 tags
  rk_ctl_eqlock #(
      .SYMBOLS(SY)
  ) u_eqlock (
      .clk       (clk),
      .dp_rst_n  (dp_rst_n),
      .cfg_qam16 (cfg_qam16),
      .in_valid  (in_valid_reg),
      .in_first  (in_beat_reg == {BEAT_W{1'b0}}),
      .in_last   (in_beat_reg == LAST_BEAT),
      .in_tag    (in_tag_reg[4:0]),
      .in_qam16  (in_qam16_reg),
      .x_re      (in_x_re_reg),
      .x_im      (in_x_im_reg),
      .y_re      (in_y_re_reg),
      .y_im      (in_y_im_reg),
      .lock_qam16(eq_lock_qam16),
      .lock      (eq_lock)
  );

  // Sum the beats of a block
  reg               block_done_reg;
  reg [  TAG_W-1:0] block_tag_reg;
  reg [BLOCK_W-1:0] block_x_reg;
  reg [BLOCK_W-1:0] block_y_reg;

  always @(posedge clk) begin
    if (!dp_rst_n) begin
      block_done_reg <= 1'b0;
    end else begin
      block_done_reg <= err_valid & err_last;
    end
  end

  always @(posedge clk) begin
    if (err_valid) begin
      block_tag_reg <= err_tag;
      block_x_reg   <= (err_first ? {BLOCK_W{1'b0}} : block_x_reg) + beat_power_x;
      block_y_reg   <= (err_first ? {BLOCK_W{1'b0}} : block_y_reg) + beat_power_y;
    end
  end

  // Sum the blocks of a window of 64 tags
  reg                window_done_reg;
  reg [   TAG_W-1:0] window_tag_reg;
  reg [WINDOW_W-1:0] window_x_reg;
  reg [WINDOW_W-1:0] window_y_reg;

  always @(posedge clk) begin
    if (!dp_rst_n) begin
      window_done_reg <= 1'b0;
    end else begin
      window_done_reg <= block_done_reg & (block_tag_reg[5:0] == SNR_LAST);
    end
  end

  always @(posedge clk) begin
    if (block_done_reg) begin
      window_tag_reg <= block_tag_reg;
      window_x_reg <= ((block_tag_reg[5:0] == 6'd0) ? {WINDOW_W{1'b0}} : window_x_reg) +
          {{(WINDOW_W - BLOCK_W) {1'b0}}, block_x_reg};
      window_y_reg <= ((block_tag_reg[5:0] == 6'd0) ? {WINDOW_W{1'b0}} : window_y_reg) +
          {{(WINDOW_W - BLOCK_W) {1'b0}}, block_y_reg};
    end
  end

  // Hold the closed window until its result leaves
  reg [TAG_W-1:0] closed_tag_reg;
  reg [     31:0] closed_x_reg;
  reg [     31:0] closed_y_reg;

  always @(posedge clk) begin
    if (window_done_reg) begin
      closed_tag_reg <= window_tag_reg;
      closed_x_reg   <= window_x_reg[WINDOW_W-1:4];
      closed_y_reg   <= window_y_reg[WINDOW_W-1:4];
    end
  end

  // Normalize the window sums for the reciprocal
  wire [13:0] recip_x;
  wire [13:0] recip_y;
  wire [ 4:0] exp_x;
  wire [ 4:0] exp_y;
  wire        norm_valid;

  rk_ctl_mon_norm u_norm_x (
      .clk      (clk),
      .in_sum   (window_x_reg),
      .out_value(recip_x),
      .out_exp  (exp_x)
  );

  rk_ctl_mon_norm u_norm_y (
      .clk      (clk),
      .in_sum   (window_y_reg),
      .out_value(recip_y),
      .out_exp  (exp_y)
  );

  // Take the reciprocals
  wire [13:0] inverse_x;
  wire [13:0] inverse_y;

  rk_recip u_recip_x (
      .clk      (clk),
      .in_value (recip_x),
      .out_value(inverse_x)
  );

  rk_recip u_recip_y (
      .clk      (clk),
      .in_value (recip_y),
      .out_value(inverse_y)
  );

  wire [4:0] recip_exp_x;
  wire [4:0] recip_exp_y;

  rk_delay #(
      .WIDTH(10),
      .DEPTH(RECIP_LAT)
  ) u_exp_delay (
      .clk     (clk),
      .in_data ({exp_y, exp_x}),
      .out_data({recip_exp_y, recip_exp_x})
  );

  rk_delay_ctl #(
      .WIDTH(1),
      .DEPTH(2 + RECIP_LAT)
  ) u_norm_valid (
      .clk     (clk),
      .rst_n   (dp_rst_n),
      .in_data (window_done_reg),
      .out_data(norm_valid)
  );

  // Scale and SNR from the reciprocal
  wire        result_valid;
  wire [15:0] result_scale_x;
  wire [15:0] result_scale_y;
  wire [31:0] result_snr_x;
  wire [31:0] result_snr_y;

  rk_ctl_mon_scale u_scale_x (
      .clk     (clk),
      .inverse (inverse_x),
      .exponent(recip_exp_x),
      .scale   (result_scale_x),
      .snr     (result_snr_x)
  );

  rk_ctl_mon_scale u_scale_y (
      .clk     (clk),
      .inverse (inverse_y),
      .exponent(recip_exp_y),
      .scale   (result_scale_y),
      .snr     (result_snr_y)
  );

  rk_delay_ctl #(
      .WIDTH(1),
      .DEPTH(4)
  ) u_result_valid (
      .clk     (clk),
      .rst_n   (dp_rst_n),
      .in_data (norm_valid),
      .out_data(result_valid)
  );

  // Report every window that closed, also when a datapath reset drops its
  // estimate, so that the registers always describe one and the same window.
  wire report_valid;

  rk_delay_ctl #(
      .WIDTH(1),
      .DEPTH(2 + RECIP_LAT + 4)
  ) u_report_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (window_done_reg),
      .out_data(report_valid)
  );

  always @(posedge clk) begin
    if (!dp_rst_n) begin
      scale_valid <= 1'b0;
    end else begin
      scale_valid <= result_valid;
    end
  end

  always @(posedge clk) begin
    if (result_valid) begin
      scale_tag <= closed_tag_reg + EFFECT;
      scale_x   <= result_scale_x;
      scale_y   <= result_scale_y;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      noise_x     <= 32'd0;
      noise_y     <= 32'd0;
      snr_x       <= 32'd0;
      snr_y       <= 32'd0;
      est_x       <= 16'd0;
      est_y       <= 16'd0;
      snr_windows <= 16'd0;
    end else if (report_valid) begin
      noise_x     <= closed_x_reg;
      noise_y     <= closed_y_reg;
      snr_x       <= result_snr_x;
      snr_y       <= result_snr_y;
      est_x       <= result_scale_x;
      est_y       <= result_scale_y;
      snr_windows <= snr_windows + 1'b1;
    end
  end

  // Pick the pilot of the beat
  wire [6:0] pilot_offset = in_sym_reg - beat_base;
  wire pilot_here = in_valid_reg & in_conf_reg & (in_frame_reg >= 7'd2) &
      (in_sym_reg >= beat_base) & (in_sym_reg < beat_base + SY_SYMBOLS);
  wire [6:0] pilot_index = in_frame_reg - 7'd2;

  reg pilot_valid_reg;
  reg pilot_here_reg;
  reg pilot_first_reg;
  reg pilot_last_reg;
  reg pilot_lock_reg;
  reg [TAG_W-1:0] pilot_tag_reg;
  reg [1:0] pilot_dec_x_reg;
  reg [1:0] pilot_dec_y_reg;
  reg [1:0] pilot_ref_x_reg;
  reg [1:0] pilot_ref_y_reg;

  always @(posedge clk) begin
    if (!dp_rst_n) begin
      pilot_valid_reg <= 1'b0;
      pilot_here_reg  <= 1'b0;
    end else begin
      pilot_valid_reg <= in_valid_reg;
      pilot_here_reg  <= pilot_here;
    end
  end

  always @(posedge clk) begin
    pilot_first_reg <= in_beat_reg == {BEAT_W{1'b0}};
    pilot_last_reg  <= in_beat_reg == LAST_BEAT;
    pilot_lock_reg  <= in_conf_reg;
    pilot_tag_reg   <= in_tag_reg;
    pilot_dec_x_reg <= {in_dec_x_reg[pilot_offset*4+3], in_dec_x_reg[pilot_offset*4+1]};
    pilot_dec_y_reg <= {in_dec_y_reg[pilot_offset*4+3], in_dec_y_reg[pilot_offset*4+1]};
    pilot_ref_x_reg <= PILOT_X[pilot_index*2+:2];
    pilot_ref_y_reg <= PILOT_Y[pilot_index*2+:2];
  end

  // Count pilot bit errors, a positive decision is bit 0
  wire [1:0] miss_x = pilot_here_reg ? {pilot_dec_x_reg[1] == pilot_ref_x_reg[1],
                                        pilot_dec_x_reg[0] == pilot_ref_x_reg[0]} : 2'b00;
  wire [1:0] miss_y = pilot_here_reg ? {pilot_dec_y_reg[1] == pilot_ref_y_reg[1],
                                        pilot_dec_y_reg[0] == pilot_ref_y_reg[0]} : 2'b00;
  wire [1:0] count_x = {1'b0, miss_x[0]} + {1'b0, miss_x[1]};
  wire [1:0] count_y = {1'b0, miss_y[0]} + {1'b0, miss_y[1]};
  wire [1:0] count_bits = pilot_here_reg ? 2'd2 : 2'd0;

  always @(posedge clk) begin
    if (!dp_rst_n) begin
      pilot_errors_x <= 2'd0;
      pilot_errors_y <= 2'd0;
    end else begin
      pilot_errors_x <= pilot_valid_reg ? count_x : 2'd0;
      pilot_errors_y <= pilot_valid_reg ? count_y : 2'd0;
    end
  end

  // Sum pilot bits over 256 tags and lock errors over 64 tags
  wire       pilot_start = pilot_valid_reg & pilot_first_reg & (pilot_tag_reg == {TAG_W{1'b0}});
  wire       pilot_close = pilot_valid_reg & pilot_last_reg & (pilot_tag_reg == PILOT_LAST);
  wire       lock_start = pilot_valid_reg & pilot_first_reg & (pilot_tag_reg[5:0] == 6'd0);
  wire       lock_close = pilot_valid_reg & pilot_last_reg & (pilot_tag_reg[5:0] == SNR_LAST);

  reg  [9:0] pilot_errors_x_reg;
  reg  [9:0] pilot_errors_y_reg;
  reg  [9:0] pilot_bits_reg;
  reg  [7:0] lock_errors_x_reg;
  reg  [7:0] lock_errors_y_reg;
  reg        lock_held_reg;

  wire [9:0] pilot_errors_x_next = (pilot_start ? 10'd0 : pilot_errors_x_reg) + {8'd0, count_x};
  wire [9:0] pilot_errors_y_next = (pilot_start ? 10'd0 : pilot_errors_y_reg) + {8'd0, count_y};
  wire [9:0] pilot_bits_next = (pilot_start ? 10'd0 : pilot_bits_reg) + {8'd0, count_bits};
  wire [7:0] lock_errors_x_next = (lock_start ? 8'd0 : lock_errors_x_reg) + {6'd0, count_x};
  wire [7:0] lock_errors_y_next = (lock_start ? 8'd0 : lock_errors_y_reg) + {6'd0, count_y};
  wire       lock_held_next = (lock_start | lock_held_reg) & pilot_lock_reg;

  always @(posedge clk) begin
    if (!dp_rst_n) begin
      pilot_errors_x_reg <= 10'd0;
      pilot_errors_y_reg <= 10'd0;
      pilot_bits_reg     <= 10'd0;
      lock_errors_x_reg  <= 8'd0;
      lock_errors_y_reg  <= 8'd0;
      lock_held_reg      <= 1'b0;
      cpr_lock           <= 1'b0;
    end else if (pilot_valid_reg) begin
      pilot_errors_x_reg <= pilot_errors_x_next;
      pilot_errors_y_reg <= pilot_errors_y_next;
      pilot_bits_reg     <= pilot_bits_next;
      lock_errors_x_reg  <= lock_errors_x_next;
      lock_errors_y_reg  <= lock_errors_y_next;
      lock_held_reg      <= lock_held_next;
      if (lock_close) begin
        cpr_lock <= lock_held_next & (lock_errors_x_next <= LOCK_ERRORS) &
            (lock_errors_y_next <= LOCK_ERRORS);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      window_errors_x <= 10'd0;
      window_errors_y <= 10'd0;
      window_bits_x   <= 10'd0;
      window_bits_y   <= 10'd0;
      pilot_windows   <= 16'd0;
    end else if (pilot_close) begin
      window_errors_x <= pilot_errors_x_next;
      window_errors_y <= pilot_errors_y_next;
      window_bits_x   <= pilot_bits_next;
      window_bits_y   <= pilot_bits_next;
      pilot_windows   <= pilot_windows + 1'b1;
    end
  end

endmodule
