// Gradient transform sets

`include "rk_defs.vh"

module rk_upd_transform #(
    parameter BLOCK_BEATS = 4
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire [                   7:0] last_tag,
    input  wire [                  31:0] carrier_jobs,
    input  wire                          snap_write,
    input  wire [                   3:0] snap_slot,
    input  wire [                   1:0] cd_beat,
    input  wire [256/BLOCK_BEATS*14-1:0] cd_x_re,
    input  wire [256/BLOCK_BEATS*14-1:0] cd_x_im,
    input  wire [256/BLOCK_BEATS*14-1:0] cd_y_re,
    input  wire [256/BLOCK_BEATS*14-1:0] cd_y_im,
    input  wire                          frame_valid,
    input  wire [                   1:0] frame_beat,
    input  wire [                   4:0] frame_job,
    input  wire [120/BLOCK_BEATS*14-1:0] err_x_re,
    input  wire [120/BLOCK_BEATS*14-1:0] err_x_im,
    input  wire [120/BLOCK_BEATS*14-1:0] err_y_re,
    input  wire [120/BLOCK_BEATS*14-1:0] err_y_im,
    output wire                          done_valid,
    output wire [                   4:0] done_job,
    input  wire [                   2:0] step_slot,
    input  wire [                   1:0] step_entry,
    input  wire [                   1:0] step_beat,
    input  wire [                   3:0] step_mu_shift,
    output wire [256/BLOCK_BEATS*14-1:0] step_re,
    output wire [256/BLOCK_BEATS*14-1:0] step_im,
    output wire [   256/BLOCK_BEATS-1:0] step_round_re,
    output wire [   256/BLOCK_BEATS-1:0] step_round_im
);

  localparam WORD_W = 14;
  localparam TAG_W = `RK_TAG_W;
  localparam JOB_W = TAG_W - 3;
  localparam BF = 256 / BLOCK_BEATS;
  localparam LAST_BEAT = BLOCK_BEATS - 1;
  localparam SET_LAST = 4 * BLOCK_BEATS - 1;
  localparam GRAD_LATENCY = 3;
  localparam [4:0] CD_SLOTS = (BLOCK_BEATS == 1) ? 5'd16 : 5'd8;
  localparam [3:0] GRAD_SLOTS = 4'd8;
  localparam [TAG_W-1:0] FORWARD_AGE = (BLOCK_BEATS == 1) ? 8'd64 : 8'd96;
  localparam [TAG_W-1:0] CARRIER_AGE = 8'd112;
  localparam FFT_LATENCY = (BLOCK_BEATS == 1) ? 18 : 22;
  localparam FORWARD_DELAY = FFT_LATENCY + BLOCK_BEATS;
  localparam [3:0] CD_MASK = CD_SLOTS[3:0] - 4'd1;
  localparam [2:0] GRAD_MASK = GRAD_SLOTS[2:0] - 3'd1;
  localparam [1:0] LAST_BEAT_CODE = LAST_BEAT[1:0];
  localparam [3:0] SET_LAST_CODE = SET_LAST[3:0];
  localparam [7:0] SCALE_INVERSE = 8'h5A;
  localparam [7:0] SCALE_FORWARD = 8'h00;

  // Error spectrum
  wire                 spec_done;
  wire [    JOB_W-1:0] spec_job;
  wire [BF*WORD_W-1:0] spec_re;
  wire [BF*WORD_W-1:0] spec_im;

  // Set commands
  wire [    JOB_W-1:0] inverse_head;
  wire                 inverse_not_empty;
  wire [    JOB_W-1:0] forward_head;
  wire                 forward_not_empty;
  wire                 forward_ready;
  wire                 set_free;
  wire                 start_forward;
  wire                 start_inverse;
  wire                 inverse_push;
  wire [    JOB_W-1:0] inverse_job;
  wire                 taps_ready;
  wire [    JOB_W-1:0] taps_job;
  reg                  cmd_valid_reg;
  reg                  cmd_forward_reg;
  reg  [    JOB_W-1:0] cmd_job_reg;
  reg  [          3:0] cmd_count_reg;
  wire [          1:0] cmd_entry;
  wire [          1:0] cmd_beat;

  // Transform feed and output
  wire [    JOB_W+5:0] feed_cmd;
  wire                 feed_valid;
  wire                 feed_forward;
  wire [          1:0] feed_entry;
  wire [          1:0] feed_beat;
  wire [    JOB_W-1:0] feed_job;
  wire [BF*WORD_W-1:0] grad_re;
  wire [BF*WORD_W-1:0] grad_im;
  wire [BF*WORD_W-1:0] taps_re;
  wire [BF*WORD_W-1:0] taps_im;
  wire                 fft_valid;
  wire [          1:0] fft_beat;
  wire [    TAG_W-1:0] fft_tag;
  wire [BF*WORD_W-1:0] fft_re;
  wire [BF*WORD_W-1:0] fft_im;
  wire                 taps_valid;
  wire                 proj_valid;
  reg                  proj_done_reg;
  reg  [    JOB_W-1:0] done_job_reg;

  rk_upd_espec #(
      .BLOCK_BEATS(BLOCK_BEATS)
  ) u_espec (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (frame_valid),
      .in_beat   (frame_beat),
      .in_job    (frame_job),
      .in_x_re   (err_x_re),
      .in_x_im   (err_x_im),
      .in_y_re   (err_y_re),
      .in_y_im   (err_y_im),
      .rd_slot   (cmd_job_reg[0]),
      .rd_pol    (cmd_entry[1]),
      .rd_beat   (cmd_beat),
      .rd_re     (spec_re),
      .rd_im     (spec_im),
      .done_valid(spec_done),
      .done_job  (spec_job)
  );

  rk_upd_queue #(
      .WIDTH     (JOB_W),
      .DEPTH_LOG2(2)
  ) u_inverse_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (inverse_push),
      .push_data(spec_job),
      .pop      (start_inverse && inverse_not_empty),
      .head     (inverse_head),
      .not_empty(inverse_not_empty),
      .full     ()
  );

  rk_upd_queue #(
      .WIDTH     (JOB_W),
      .DEPTH_LOG2(4)
  ) u_forward_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (taps_ready),
      .push_data(taps_job),
      .pop      (start_forward),
      .head     (forward_head),
      .not_empty(forward_not_empty),
      .full     ()
  );

  // Run one set of four transforms at a time, forward sets first
  assign forward_ready = forward_not_empty && ((last_tag - {forward_head, 3'd0}) >=
      (carrier_jobs[forward_head] ? CARRIER_AGE : FORWARD_AGE));
  assign set_free = !cmd_valid_reg || (cmd_count_reg == SET_LAST_CODE);
  assign start_forward = set_free && forward_ready;
  assign start_inverse = set_free && !forward_ready && (inverse_not_empty || spec_done);
  assign inverse_job = inverse_not_empty ? inverse_head : spec_job;
  assign inverse_push = spec_done && !(start_inverse && !inverse_not_empty);

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid_reg   <= 1'b0;
      cmd_forward_reg <= 1'b0;
      cmd_job_reg     <= {JOB_W{1'b0}};
      cmd_count_reg   <= 4'd0;
    end else if (start_forward || start_inverse) begin
      cmd_valid_reg   <= 1'b1;
      cmd_forward_reg <= start_forward;
      cmd_job_reg     <= start_forward ? forward_head : inverse_job;
      cmd_count_reg   <= 4'd0;
    end else if (set_free) begin
      cmd_valid_reg <= 1'b0;
    end else begin
      cmd_count_reg <= cmd_count_reg + 4'd1;
    end
  end

  // Queue the forward set once the first taps of a set can be read. The delay
  // matches the 256-point latency, and at full width it also puts the forward
  // set four cycles after the inverse set of a later job, so they do not collide.
  rk_delay_ctl #(
      .WIDTH(1 + JOB_W),
      .DEPTH(FORWARD_DELAY)
  ) u_forward_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({start_inverse, inverse_job}),
      .out_data({taps_ready, taps_job})
  );

  assign cmd_entry = (BLOCK_BEATS == 1) ? cmd_count_reg[1:0] : cmd_count_reg[3:2];
  assign cmd_beat  = (BLOCK_BEATS == 1) ? 2'd0 : cmd_count_reg[1:0];

  rk_upd_grad #(
      .BLOCK_BEATS(BLOCK_BEATS),
      .SLOTS      (CD_SLOTS)
  ) u_grad (
      .clk      (clk),
      .wr_enable(snap_write),
      .wr_slot  (snap_slot & CD_MASK),
      .wr_beat  (cd_beat),
      .wr_x_re  (cd_x_re),
      .wr_x_im  (cd_x_im),
      .wr_y_re  (cd_y_re),
      .wr_y_im  (cd_y_im),
      .rd_slot  (cmd_job_reg[3:0] & CD_MASK),
      .rd_pol   (cmd_entry[0]),
      .rd_beat  (cmd_beat),
      .err_re   (spec_re),
      .err_im   (spec_im),
      .h_re     (grad_re),
      .h_im     (grad_im)
  );

  // Align the command with the gradient products
  rk_delay_ctl #(
      .WIDTH(JOB_W + 6),
      .DEPTH(GRAD_LATENCY)
  ) u_feed_ctl (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({cmd_valid_reg, cmd_forward_reg, cmd_entry, cmd_beat, cmd_job_reg}),
      .out_data(feed_cmd)
  );

  assign feed_valid   = feed_cmd[JOB_W+5];
  assign feed_forward = feed_cmd[JOB_W+4];
  assign feed_entry   = feed_cmd[JOB_W+3:JOB_W+2];
  assign feed_beat    = feed_cmd[JOB_W+1:JOB_W];
  assign feed_job     = feed_cmd[JOB_W-1:0];

  rk_upd_taps #(
      .BLOCK_BEATS(BLOCK_BEATS)
  ) u_taps (
      .clk     (clk),
      .in_valid(taps_valid),
      .in_slot (fft_tag[3:0]),
      .in_entry(fft_tag[6:5]),
      .in_beat (fft_beat),
      .in_re   (fft_re),
      .in_im   (fft_im),
      .rd_slot (feed_job[3:0]),
      .rd_entry(feed_entry),
      .rd_beat (feed_beat),
      .rd_re   (taps_re),
      .rd_im   (taps_im)
  );

  rk_fft #(
      .BLOCK_BEATS(BLOCK_BEATS),
      .INVERSE    (0),
      .IN_W       (WORD_W),
      .OUT_W      (WORD_W)
  ) u_fft (
      .clk    (clk),
      .rst_n  (rst_n),
      .scale  (feed_forward ? SCALE_FORWARD : SCALE_INVERSE),
      .s_valid(feed_valid),
      .s_beat (feed_beat),
      .s_tag  ({feed_forward, feed_entry, feed_job}),
      .s_re   (feed_forward ? taps_re : grad_re),
      .s_im   (feed_forward ? taps_im : grad_im),
      .m_valid(fft_valid),
      .m_beat (fft_beat),
      .m_tag  (fft_tag),
      .m_re   (fft_re),
      .m_im   (fft_im),
      .ovf    ()
  );

  assign taps_valid = fft_valid && !fft_tag[7];
  assign proj_valid = fft_valid && fft_tag[7];

  // Hand a job on after its fourth entry
  always @(posedge clk) begin
    if (!rst_n) begin
      proj_done_reg <= 1'b0;
      done_job_reg  <= {JOB_W{1'b0}};
    end else begin
      proj_done_reg <= proj_valid && (fft_tag[6:5] == 2'd3) && (fft_beat == LAST_BEAT_CODE);
      done_job_reg  <= fft_tag[JOB_W-1:0];
    end
  end

  // A carrier job takes the slot of tag s + 48, which the skip rule leaves free
  wire [2:0] grad_slot = fft_tag[2:0] + (carrier_jobs[fft_tag[4:0]] ? 3'd6 : 3'd0);

  assign done_valid = proj_done_reg;
  assign done_job   = done_job_reg;

  rk_upd_gstore #(
      .BLOCK_BEATS(BLOCK_BEATS),
      .SLOTS      (GRAD_SLOTS)
  ) u_gstore (
      .clk          (clk),
      .in_valid     (proj_valid),
      .in_slot      (grad_slot & GRAD_MASK),
      .in_entry     (fft_tag[6:5]),
      .in_beat      (fft_beat),
      .in_re        (fft_re),
      .in_im        (fft_im),
      .rd_slot      (step_slot & GRAD_MASK),
      .rd_entry     (step_entry),
      .rd_beat      (step_beat),
      .mu_shift     (step_mu_shift),
      .step_re      (step_re),
      .step_im      (step_im),
      .step_round_re(step_round_re),
      .step_round_im(step_round_im)
  );

endmodule
