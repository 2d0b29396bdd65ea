// Coarse and fine frequency word

`include "rk_defs.vh"

module rk_sync_freq #(
    parameter SY = 120,
    parameter BLOCK_BEATS = 1
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    s_valid,
    input  wire [  `RK_BEAT_W-1:0] s_beat,
    input  wire                    s_restart,
    input  wire                    s_hold,
    input  wire                    in_valid,
    input  wire [   `RK_TAG_W-1:0] in_tag,
    input  wire [             1:0] in_beat,
    input  wire [SY*`RK_SYM_W-1:0] in_x_re,
    input  wire [SY*`RK_SYM_W-1:0] in_x_im,
    input  wire [SY*`RK_SYM_W-1:0] in_y_re,
    input  wire [SY*`RK_SYM_W-1:0] in_y_im,
    input  wire                    frame_conf,
    input  wire [             6:0] frame_sym,
    input  wire [   `RK_TAG_W-1:0] frame_ref_tag,
    input  wire                    watch,
    input  wire [   `RK_TAG_W-1:0] watch_tag,
    input  wire [             6:0] watch_index,
    input  wire                    measure_valid,
    input  wire [   `RK_TAG_W-1:0] measure_tag,
    input  wire [             6:0] measure_index,
    input  wire                    measure_cross,
    input  wire [   `RK_TAG_W-1:0] measure_ref,
    input  wire                    measure_word,
    input  wire                    det_first,
    input  wire                    coarse_wait,
    input  wire [   `RK_TAG_W-1:0] coarse_tag,
    output wire                    coarse_start,
    output reg                     det_peak_valid,
    output reg  [   `RK_TAG_W-1:0] det_peak_tag,
    output reg  [            25:0] det_peak,
    output reg                     det_frame_valid,
    output reg  [   `RK_TAG_W-1:0] det_frame_tag,
    output reg  [            10:0] det_frame,
    output wire [  `RK_FREQ_W-1:0] freq_word,
    output reg  [   `RK_TAG_W-1:0] freq_tag,
    output reg                     freq_upd
);

  localparam TAG_W = `RK_TAG_W;
  localparam [TAG_W-1:0] FREQ_EFFECT = `RK_EP_FREQ;
  localparam [TAG_W-1:0] FIRST_WORD_EFFECT = `RK_EP_FREQ + 32;

  wire peak_done;
  wire [TAG_W-1:0] peak_tag;
  wire [25:0] peak_re;
  wire [25:0] peak_im;
  reg peak_ready_reg;
  reg [TAG_W-1:0] peak_ready_tag_reg;

  assign coarse_start = coarse_wait & peak_ready_reg & (peak_ready_tag_reg == coarse_tag);

  // Keep both outputs by tag and replay the training just detected
  wire             replay_valid;
  wire [TAG_W-1:0] replay_tag;
  wire [      1:0] replay_beat;
  wire [SY*32-1:0] replay_entries;
  wire [SY*32-1:0] live_entries;
  wire [TAG_W-1:0] first_tag;
  wire [      6:0] first_index;
  wire             first_cross;
  wire [TAG_W-1:0] first_ref;

  rk_sync_line #(
      .SY         (SY),
      .BLOCK_BEATS(BLOCK_BEATS)
  ) u_line (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid),
      .in_tag        (in_tag),
      .in_beat       (in_beat),
      .in_x_re       (in_x_re),
      .in_x_im       (in_x_im),
      .in_y_re       (in_y_re),
      .in_y_im       (in_y_im),
      .measure_valid (measure_valid),
      .measure_tag   (measure_tag),
      .measure_index (measure_index),
      .measure_cross (measure_cross),
      .measure_ref   (measure_ref),
      .replay_valid  (replay_valid),
      .replay_tag    (replay_tag),
      .replay_beat   (replay_beat),
      .replay_entries(replay_entries),
      .live_entries  (live_entries),
      .watch_tag     (first_tag),
      .watch_index   (first_index),
      .watch_cross   (first_cross),
      .watch_ref     (first_ref)
  );

  // Correlate at full precision where the confirming detection is expected
  rk_sync_peak #(
      .SY         (SY),
      .BLOCK_BEATS(BLOCK_BEATS)
  ) u_peak (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_tag     (in_tag),
      .in_beat    (in_beat),
      .in_entries (live_entries),
      .watch      (watch),
      .watch_tag  (watch_tag),
      .watch_index(watch_index),
      .watch_cross(1'b0),
      .done       (peak_done),
      .done_tag   (peak_tag),
      .peak_re    (peak_re),
      .peak_im    (peak_im),
      .frame_re   (),
      .frame_im   ()
  );

  // Correlate the replayed training of a first detection
  wire        first_done;
  wire [25:0] first_re;
  wire [25:0] first_im;
  wire [25:0] frame_re;
  wire [25:0] frame_im;

  rk_sync_peak #(
      .SY         (SY),
      .BLOCK_BEATS(BLOCK_BEATS),
      .FRAME      (1)
  ) u_first_peak (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (replay_valid),
      .in_tag     (replay_tag),
      .in_beat    (replay_beat),
      .in_entries (replay_entries),
      .watch      (1'b1),
      .watch_tag  (first_tag),
      .watch_index(first_index),
      .watch_cross(first_cross),
      .done       (first_done),
      .done_tag   (),
      .peak_re    (first_re),
      .peak_im    (first_im),
      .frame_re   (frame_re),
      .frame_im   (frame_im)
  );

  // The peak and the confirming result can come in either order
  always @(posedge clk) begin
    if (!rst_n) begin
      peak_ready_reg <= 1'b0;
      peak_ready_tag_reg <= {TAG_W{1'b0}};
    end else if (peak_done) begin
      peak_ready_reg <= 1'b1;
      peak_ready_tag_reg <= peak_tag;
    end else if (coarse_start || det_first) begin
      peak_ready_reg <= 1'b0;
    end
  end

  // Give a first detection its coarse word from the same peak
  reg first_word_reg;
  reg [TAG_W-1:0] first_word_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_word_reg <= 1'b0;
      first_word_tag_reg <= {TAG_W{1'b0}};
    end else if (measure_valid) begin
      first_word_reg <= measure_word;
      first_word_tag_reg <= measure_tag + FIRST_WORD_EFFECT;
    end else if (first_done) begin
      first_word_reg <= 1'b0;
    end
  end

  wire first_start = first_done & first_word_reg;

  // Normalize the peak of a first detection for the H path
  // The peak is shifted right one bit per cycle until both parts fit 13 bits. The report is
  // an event, so the few cycles cost nothing and keep the shifter out of the timing path.
  reg normalize_busy_reg;
  reg [25:0] normalize_re_reg;
  reg [25:0] normalize_im_reg;
  reg [TAG_W-1:0] normalize_tag_reg;

  wire re_fits = (&normalize_re_reg[25:12]) | ~(|normalize_re_reg[25:12]);
  wire im_fits = (&normalize_im_reg[25:12]) | ~(|normalize_im_reg[25:12]);

  always @(posedge clk) begin
    if (!rst_n) begin
      normalize_busy_reg <= 1'b0;
      normalize_re_reg <= 26'd0;
      normalize_im_reg <= 26'd0;
      normalize_tag_reg <= {TAG_W{1'b0}};
      det_peak_valid <= 1'b0;
      det_peak_tag <= {TAG_W{1'b0}};
      det_peak <= 26'd0;
    end else begin
      det_peak_valid <= 1'b0;
      if (first_done) begin
        normalize_busy_reg <= 1'b1;
        normalize_re_reg   <= first_re;
        normalize_im_reg   <= first_im;
        normalize_tag_reg  <= first_ref;
      end else if (normalize_busy_reg) begin
        if (re_fits && im_fits) begin
          normalize_busy_reg <= 1'b0;
          det_peak_valid <= 1'b1;
          det_peak_tag <= normalize_tag_reg;
          det_peak <= {normalize_re_reg[12:0], normalize_im_reg[12:0]};
        end else begin
          normalize_re_reg <= {normalize_re_reg[25], normalize_re_reg[25:1]};
          normalize_im_reg <= {normalize_im_reg[25], normalize_im_reg[25:1]};
        end
      end
    end
  end

  // Normalize the frame correlation of a first detection like its peak
  reg frame_busy_reg;
  reg [25:0] frame_re_reg;
  reg [25:0] frame_im_reg;
  reg [TAG_W-1:0] frame_tag_reg;
  reg frame_cross_reg;
  reg frame_start_reg;

  wire frame_re_fits = (&frame_re_reg[25:12]) | ~(|frame_re_reg[25:12]);
  wire frame_im_fits = (&frame_im_reg[25:12]) | ~(|frame_im_reg[25:12]);

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_busy_reg  <= 1'b0;
      frame_start_reg <= 1'b0;
      frame_re_reg    <= 26'd0;
      frame_im_reg    <= 26'd0;
      frame_tag_reg   <= {TAG_W{1'b0}};
      frame_cross_reg <= 1'b0;
    end else begin
      frame_start_reg <= 1'b0;
      if (first_done) begin
        frame_busy_reg  <= 1'b1;
        frame_re_reg    <= frame_re;
        frame_im_reg    <= frame_im;
        frame_tag_reg   <= first_ref;
        frame_cross_reg <= first_cross;
      end else if (frame_busy_reg) begin
        if (frame_re_fits && frame_im_fits) begin
          frame_busy_reg  <= 1'b0;
          frame_start_reg <= 1'b1;
        end else begin
          frame_re_reg <= {frame_re_reg[25], frame_re_reg[25:1]};
          frame_im_reg <= {frame_im_reg[25], frame_im_reg[25:1]};
        end
      end
    end
  end

  // Take the angle of the frame correlation to 2^-10 cycles
  wire        frame_done;
  wire [17:0] frame_angle;
  // The bits below the rounding point are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [17:0] frame_rounded = frame_angle + 18'd128;
  /* verilator lint_on UNUSEDSIGNAL */

  rk_sync_cordic #(
      .IN_W(13)
  ) u_frame_angle (
      .clk  (clk),
      .rst_n(rst_n),
      .start(frame_start_reg),
      .in_x (frame_re_reg[12:0]),
      .in_y (frame_im_reg[12:0]),
      .done (frame_done),
      .angle(frame_angle)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      det_frame_valid <= 1'b0;
      det_frame_tag <= {TAG_W{1'b0}};
      det_frame <= 11'd0;
    end else begin
      det_frame_valid <= frame_done;
      if (frame_done) begin
        det_frame_tag <= frame_tag_reg;
        det_frame <= {frame_cross_reg, frame_rounded[17:8]};
      end
    end
  end

  // Measure the frame-long phase advance
  wire             fine_start;
  wire [     25:0] fine_re;
  wire [     25:0] fine_im;
  wire [TAG_W-1:0] fine_tag;

  rk_sync_fine #(
      .SY         (SY),
      .BLOCK_BEATS(BLOCK_BEATS)
  ) u_fine (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (s_valid),
      .s_beat       (s_beat),
      .s_restart    (s_restart),
      .s_hold       (s_hold),
      .frame_lock   (frame_conf),
      .frame_sym    (frame_sym),
      .frame_ref_tag(frame_ref_tag),
      .in_valid     (in_valid),
      .in_tag       (in_tag),
      .in_beat      (in_beat),
      .in_x_re      (in_x_re),
      .in_x_im      (in_x_im),
      .in_y_re      (in_y_re),
      .in_y_im      (in_y_im),
      .fine_start   (fine_start),
      .fine_re      (fine_re),
      .fine_im      (fine_im),
      .fine_tag     (fine_tag)
  );

  // Compute angles and the word
  wire             coarse_done;
  wire [     17:0] coarse_angle;
  wire             fine_done;
  wire [     17:0] fine_angle;
  wire             word_done;
  wire [     20:0] word_value;
  reg  [TAG_W-1:0] word_tag_reg;
  reg  [TAG_W-1:0] coarse_word_tag_reg;

  always @(posedge clk) begin
    if (coarse_start) begin
      coarse_word_tag_reg <= coarse_tag + FREQ_EFFECT;
    end else if (first_start) begin
      coarse_word_tag_reg <= first_word_tag_reg;
    end
  end

  rk_sync_cordic #(
      .IN_W(26)
  ) u_coarse_angle (
      .clk  (clk),
      .rst_n(rst_n),
      .start(coarse_start | first_start),
      .in_x (first_start ? first_re : peak_re),
      .in_y (first_start ? first_im : peak_im),
      .done (coarse_done),
      .angle(coarse_angle)
  );

  rk_sync_cordic #(
      .IN_W(26)
  ) u_fine_angle (
      .clk  (clk),
      .rst_n(rst_n),
      .start(fine_start),
      .in_x (fine_re),
      .in_y (fine_im),
      .done (fine_done),
      .angle(fine_angle)
  );

  rk_sync_word u_word (
      .clk         (clk),
      .rst_n       (rst_n),
      .coarse_start(coarse_done),
      .fine_start  (fine_done),
      .angle       (coarse_done ? coarse_angle : fine_angle),
      .word_now    (word_value),
      .done        (word_done),
      .word        (word_value)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      word_tag_reg <= {TAG_W{1'b0}};
      freq_tag <= {TAG_W{1'b0}};
      freq_upd <= 1'b0;
    end else begin
      freq_upd <= word_done;
      if (coarse_done) begin
        word_tag_reg <= coarse_word_tag_reg;
      end else if (fine_done) begin
        word_tag_reg <= fine_tag;
      end
      if (word_done) begin
        freq_tag <= word_tag_reg;
      end
    end
  end

  assign freq_word = word_value;

endmodule
