// Error frame and error spectrum

module rk_upd_espec #(
    parameter BLOCK_BEATS = 4
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          in_valid,
    input  wire [                   1:0] in_beat,
    input  wire [                   4:0] in_job,
    input  wire [120/BLOCK_BEATS*14-1:0] in_x_re,
    input  wire [120/BLOCK_BEATS*14-1:0] in_x_im,
    input  wire [120/BLOCK_BEATS*14-1:0] in_y_re,
    input  wire [120/BLOCK_BEATS*14-1:0] in_y_im,
    input  wire                          rd_slot,
    input  wire                          rd_pol,
    // The beat is always 0 at full width
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                   1:0] rd_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [256/BLOCK_BEATS*14-1:0] rd_re,
    output wire [256/BLOCK_BEATS*14-1:0] rd_im,
    output reg                           done_valid,
    output reg  [                   4:0] done_job
);

  localparam WORD_W = 14;
  localparam KEEP = 120;
  localparam FIRST = 36;
  localparam POINTS = 192;
  localparam SY = KEEP / BLOCK_BEATS;
  localparam BI = POINTS / BLOCK_BEATS;
  localparam BF = 256 / BLOCK_BEATS;
  localparam LAST_BEAT = BLOCK_BEATS - 1;
  localparam FEED_LAST = 2 * BLOCK_BEATS - 1;
  localparam [1:0] LAST_BEAT_CODE = LAST_BEAT[1:0];
  localparam [2:0] FEED_LAST_CODE = FEED_LAST[2:0];
  localparam SELECT_W = (BLOCK_BEATS == 1) ? 1 : 3;
  localparam READ_W = (BLOCK_BEATS == 1) ? 2 : 4;
  localparam [7:0] SCALE = 8'h44;

  genvar index;
  genvar slot;
  genvar pol;
  genvar beat;

  // Frame of the kept errors, index [pol*KEEP + symbol]
  reg  [   WORD_W-1:0] frame_re       [  0:2*KEEP-1];
  reg  [   WORD_W-1:0] frame_im       [  0:2*KEEP-1];

  // Error spectrum, index [(slot*2 + pol)*POINTS + bin]
  reg  [   WORD_W-1:0] spec_re        [0:4*POINTS-1];
  reg  [   WORD_W-1:0] spec_im        [0:4*POINTS-1];

  reg                  feed_valid_reg;
  reg  [          2:0] feed_count_reg;
  reg  [          4:0] feed_job_reg;
  wire                 feed_pol;
  wire [          1:0] feed_beat;
  wire [ SELECT_W-1:0] feed_select;
  wire [   READ_W-1:0] read_select;

  wire [BI*WORD_W-1:0] fft_in_re;
  wire [BI*WORD_W-1:0] fft_in_im;
  wire                 fft_valid;
  wire [          1:0] fft_beat;
  // The tag carries the job and the polarization only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          7:0] fft_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BI*WORD_W-1:0] fft_re;
  wire [BI*WORD_W-1:0] fft_im;

  // Store the kept errors beat by beat
  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_frame_pol
      for (index = 0; index < KEEP; index = index + 1) begin : g_frame
        localparam integer BEAT_INDEX = index / SY;
        localparam [1:0] BEAT = BEAT_INDEX[1:0];
        always @(posedge clk) begin
          if (in_valid && (in_beat == BEAT)) begin
            frame_re[pol*KEEP+index] <= (pol == 0) ? in_x_re[(index%SY)*WORD_W+:WORD_W] :
                in_y_re[(index%SY)*WORD_W+:WORD_W];
            frame_im[pol*KEEP+index] <= (pol == 0) ? in_x_im[(index%SY)*WORD_W+:WORD_W] :
                in_y_im[(index%SY)*WORD_W+:WORD_W];
          end
        end
      end
    end
  endgenerate

  // Feed the x frame, then the y frame, after the last beat
  always @(posedge clk) begin
    if (!rst_n) begin
      feed_valid_reg <= 1'b0;
      feed_count_reg <= 3'd0;
      feed_job_reg   <= 5'd0;
    end else if (in_valid && (in_beat == LAST_BEAT_CODE)) begin
      feed_valid_reg <= 1'b1;
      feed_count_reg <= 3'd0;
      feed_job_reg   <= in_job;
    end else if (feed_valid_reg) begin
      feed_valid_reg <= feed_count_reg != FEED_LAST_CODE;
      feed_count_reg <= feed_count_reg + 3'd1;
    end
  end

  generate
    if (BLOCK_BEATS == 1) begin : g_feed_full
      assign feed_pol = feed_count_reg[0];
      assign feed_beat = 2'd0;
      assign feed_select = feed_count_reg[0];
    end else begin : g_feed_reduced
      assign feed_pol = feed_count_reg[2];
      assign feed_beat = feed_count_reg[1:0];
      assign feed_select = feed_count_reg;
    end
  endgenerate

  // Place frame point i*B + beat in element i, zero outside the kept points
  generate
    for (index = 0; index < BI; index = index + 1) begin : g_feed
      wire [WORD_W-1:0] point_re[0:2*BLOCK_BEATS-1];
      wire [WORD_W-1:0] point_im[0:2*BLOCK_BEATS-1];
      for (pol = 0; pol < 2; pol = pol + 1) begin : g_feed_pol
        for (beat = 0; beat < BLOCK_BEATS; beat = beat + 1) begin : g_feed_beat
          localparam POINT = index * BLOCK_BEATS + beat;
          if ((POINT >= FIRST) && (POINT < FIRST + KEEP)) begin : g_kept
            assign point_re[pol*BLOCK_BEATS+beat] = frame_re[pol*KEEP+POINT-FIRST];
            assign point_im[pol*BLOCK_BEATS+beat] = frame_im[pol*KEEP+POINT-FIRST];
          end else begin : g_zero
            assign point_re[pol*BLOCK_BEATS+beat] = {WORD_W{1'b0}};
            assign point_im[pol*BLOCK_BEATS+beat] = {WORD_W{1'b0}};
          end
        end
      end
      assign fft_in_re[index*WORD_W+:WORD_W] = point_re[feed_select];
      assign fft_in_im[index*WORD_W+:WORD_W] = point_im[feed_select];
    end
  endgenerate

  rk_fft #(
      .BLOCK_BEATS(BLOCK_BEATS),
      .INVERSE    (1),
      .IN_W       (WORD_W),
      .OUT_W      (WORD_W)
  ) u_fft (
      .clk    (clk),
      .rst_n  (rst_n),
      .scale  (SCALE),
      .s_valid(feed_valid_reg),
      .s_beat (feed_beat),
      .s_tag  ({2'b00, feed_pol, feed_job_reg}),
      .s_re   (fft_in_re),
      .s_im   (fft_in_im),
      .m_valid(fft_valid),
      .m_beat (fft_beat),
      .m_tag  (fft_tag),
      .m_re   (fft_re),
      .m_im   (fft_im),
      .ovf    ()
  );

  // Capture the spectrum of both frames
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_spec_slot
      for (pol = 0; pol < 2; pol = pol + 1) begin : g_spec_pol
        for (index = 0; index < POINTS; index = index + 1) begin : g_spec
          localparam integer BEAT_INDEX = index / BI;
          localparam [1:0] BEAT = BEAT_INDEX[1:0];
          always @(posedge clk) begin
            if (fft_valid && (fft_tag[0] == slot) && (fft_tag[5] == pol) && (fft_beat == BEAT)) begin
              spec_re[(slot*2+pol)*POINTS+index] <= fft_re[(index%BI)*WORD_W+:WORD_W];
              spec_im[(slot*2+pol)*POINTS+index] <= fft_im[(index%BI)*WORD_W+:WORD_W];
            end
          end
        end
      end
    end
  endgenerate

  // Report the job once its x spectrum is in, because the y spectrum follows B cycles
  // later and is first read 2*B cycles after the gradient set starts
  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      done_job   <= 5'd0;
    end else begin
      done_valid <= fft_valid && !fft_tag[5] && (fft_beat == LAST_BEAT_CODE);
      done_job   <= fft_tag[4:0];
    end
  end

  generate
    if (BLOCK_BEATS == 1) begin : g_read_full
      assign read_select = {rd_slot, rd_pol};
    end else begin : g_read_reduced
      assign read_select = {rd_slot, rd_pol, rd_beat};
    end
  endgenerate

  // Read bins BF*beat to BF*beat + BF - 1 through the unfold
  generate
    for (index = 0; index < BF; index = index + 1) begin : g_read
      wire [WORD_W-1:0] bin_re[0:4*BLOCK_BEATS-1];
      wire [WORD_W-1:0] bin_im[0:4*BLOCK_BEATS-1];
      for (slot = 0; slot < 2; slot = slot + 1) begin : g_read_slot
        for (pol = 0; pol < 2; pol = pol + 1) begin : g_read_pol
          for (beat = 0; beat < BLOCK_BEATS; beat = beat + 1) begin : g_read_beat
            localparam BIN = beat * BF + index;
            localparam ERROR_BIN = (BIN < 128) ? BIN : BIN - 64;
            assign bin_re[(slot*2+pol)*BLOCK_BEATS+beat] = spec_re[(slot*2+pol)*POINTS+ERROR_BIN];
            assign bin_im[(slot*2+pol)*BLOCK_BEATS+beat] = spec_im[(slot*2+pol)*POINTS+ERROR_BIN];
          end
        end
      end
      assign rd_re[index*WORD_W+:WORD_W] = bin_re[read_select];
      assign rd_im[index*WORD_W+:WORD_W] = bin_im[read_select];
    end
  endgenerate

endmodule
