// Frequency-domain weight adaptation

`include "rk_defs.vh"

module rk_upd #(
    // The unit is sized by BLOCK_BEATS alone
    /* verilator lint_off UNUSEDPARAM */
    parameter LANE_SAMPLES = 16,
    /* verilator lint_on UNUSEDPARAM */
    parameter BLOCK_BEATS  = 4
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          cd_valid,
    input  wire [                   1:0] cd_beat,
    input  wire [                   7:0] cd_tag,
    input  wire [256/BLOCK_BEATS*14-1:0] cd_x_re,
    input  wire [256/BLOCK_BEATS*14-1:0] cd_x_im,
    input  wire [256/BLOCK_BEATS*14-1:0] cd_y_re,
    input  wire [256/BLOCK_BEATS*14-1:0] cd_y_im,
    /* verilator lint_off UNUSEDSIGNAL */
    // The blind error does not need the tracker input
    input  wire                          t_valid,
    input  wire [                   1:0] t_beat,
    input  wire [                   7:0] t_tag,
    input  wire [120/BLOCK_BEATS*12-1:0] t_x_re,
    input  wire [120/BLOCK_BEATS*12-1:0] t_x_im,
    input  wire [120/BLOCK_BEATS*12-1:0] t_y_re,
    input  wire [120/BLOCK_BEATS*12-1:0] t_y_im,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                          y_valid,
    input  wire [                   1:0] y_beat,
    input  wire [                   7:0] y_tag,
    input  wire [120/BLOCK_BEATS*12-1:0] y_x_re,
    input  wire [120/BLOCK_BEATS*12-1:0] y_x_im,
    input  wire [120/BLOCK_BEATS*12-1:0] y_y_re,
    input  wire [120/BLOCK_BEATS*12-1:0] y_y_im,
    input  wire [              4*14-1:0] y_trk_re,
    input  wire [              4*14-1:0] y_trk_im,
    input  wire                          p_valid,
    input  wire [                   1:0] p_beat,
    /* verilator lint_off UNUSEDSIGNAL */
    // Decision-directed and pilot error are not built yet
    input  wire [                   7:0] p_tag,
    input  wire [120/BLOCK_BEATS*16-1:0] p_phase_x,
    input  wire [120/BLOCK_BEATS*16-1:0] p_phase_y,
    input  wire [ 120/BLOCK_BEATS*4-1:0] p_dec_x,
    input  wire [ 120/BLOCK_BEATS*4-1:0] p_dec_y,
    input  wire [                  20:0] freq_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                          frame_lock,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                   6:0] frame_sym,
    input  wire [                   7:0] frame_ref_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                          det_valid,
    input  wire [                   6:0] det_sym,
    input  wire [                   7:0] det_tag,
    /* verilator lint_off UNUSEDSIGNAL */
    // A confirming report needs no action of its own
    input  wire                          det_confirm,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                          det_drop,
    input  wire                          det_peak_valid,
    input  wire [                   7:0] det_peak_tag,
    input  wire [                  25:0] det_peak,
    input  wire                          cfg_hest_en,
    input  wire                          cfg_qam16,
    input  wire [                   3:0] cfg_mu_shift,
    input  wire                          freeze,
    input  wire                          report_freeze,
    output wire                          w_wr_valid,
    output wire [                   1:0] w_wr_entry,
    output wire [                   1:0] w_wr_beat,
    output wire [256/BLOCK_BEATS*14-1:0] w_wr_re,
    output wire [256/BLOCK_BEATS*14-1:0] w_wr_im,
    output wire [                   1:0] w_rd_entry,
    output wire [                   1:0] w_rd_beat,
    input  wire [256/BLOCK_BEATS*14-1:0] w_rd_re,
    input  wire [256/BLOCK_BEATS*14-1:0] w_rd_im,
    output wire                          swap_req,
    output wire                          swap_train,
    input  wire                          swap_pend,
    output wire                          busy,
    output reg                           update_event,
    output wire                          hest_drop,
    output wire [                   1:0] singular,
    output wire [                   1:0] h_valid,
    output wire [                  15:0] h_id,
    output wire [            2*4*14-1:0] h_re,
    output wire [            2*4*14-1:0] h_im,
    input  wire [                   1:0] hi_valid,
    input  wire [                  15:0] hi_id,
    input  wire [                   1:0] hi_singular,
    input  wire [            2*4*14-1:0] hi_re,
    input  wire [            2*4*14-1:0] hi_im
);

  localparam WORD_W = 14;
  localparam TAG_W = `RK_TAG_W;
  localparam JOB_W = TAG_W - 3;
  localparam BF = 256 / BLOCK_BEATS;
  localparam SY = 120 / BLOCK_BEATS;
  localparam LAST_BEAT = BLOCK_BEATS - 1;
  localparam SET_LAST = 4 * BLOCK_BEATS - 1;
  localparam ERR_LATENCY = 9;
  localparam GRAD_LATENCY = 3;
  localparam [4:0] CD_SLOTS = (BLOCK_BEATS == 1) ? 5'd16 : 5'd8;
  localparam [3:0] GRAD_SLOTS = (BLOCK_BEATS == 1) ? 4'd8 : 4'd4;
  localparam [TAG_W-1:0] FORWARD_AGE = (BLOCK_BEATS == 1) ? 8'd64 : 8'd96;
  localparam FFT_LATENCY = (BLOCK_BEATS == 1) ? 18 : 22;
  localparam FORWARD_DELAY = FFT_LATENCY + BLOCK_BEATS;
  localparam [TAG_W-1:0] WRITE_AGE = `RK_EP_UPD - 8;
  localparam [TAG_W-1:0] REQUEST_AGE = `RK_EP_UPD - 1;
  localparam [3:0] CD_MASK = CD_SLOTS[3:0] - 4'd1;
  localparam [2:0] GRAD_MASK = GRAD_SLOTS[2:0] - 3'd1;
  localparam [1:0] LAST_BEAT_CODE = LAST_BEAT[1:0];
  localparam [3:0] SET_LAST_CODE = SET_LAST[3:0];
  localparam [7:0] SCALE_INVERSE = 8'h5A;
  localparam [7:0] SCALE_FORWARD = 8'h00;
  localparam [1:0] WRITE_IDLE = 2'd0;
  localparam [1:0] WRITE_RUN = 2'd1;
  localparam [1:0] WRITE_WAIT = 2'd2;

  genvar index;

  // Last block seen at the input of rk_mimo
  reg  [    TAG_W-1:0] last_tag_reg;

  // Snapshot capture
  wire                 snap_start;
  reg                  snap_run_reg;
  wire                 snap_write;
  reg  [          3:0] job_mu            [0:(1<<JOB_W)-1];
  reg                  job_qam16         [0:(1<<JOB_W)-1];

  // Error stage
  wire [    JOB_W-1:0] wait_head;
  wire                 wait_not_empty;
  wire                 err_start;
  reg                  err_run_reg;
  reg  [    JOB_W-1:0] err_job_reg;
  wire [    JOB_W-1:0] err_job;
  wire                 err_load;
  wire [SY*WORD_W-1:0] err_x_re;
  wire [SY*WORD_W-1:0] err_x_im;
  wire [SY*WORD_W-1:0] err_y_re;
  wire [SY*WORD_W-1:0] err_y_im;
  wire                 frame_valid;
  wire [          1:0] frame_beat;
  wire [    JOB_W-1:0] frame_job;

  // Error spectrum
  wire                 spec_done;
  wire [    JOB_W-1:0] spec_job;
  wire [BF*WORD_W-1:0] spec_re;
  wire [BF*WORD_W-1:0] spec_im;

  // Transform sets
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

  // Shadow write
  wire [    JOB_W-1:0] write_head;
  wire                 write_not_empty;
  wire [    TAG_W-1:0] write_tag;
  wire [    TAG_W-1:0] write_age;
  reg  [          1:0] write_state_reg;
  reg  [          3:0] mu_reg;
  reg  [          4:0] issue_count_reg;
  reg  [          4:0] done_count_reg;
  reg                  rd_valid_reg;
  reg  [          3:0] rd_index_reg;
  reg                  wr_valid_reg;
  reg  [          3:0] wr_index_reg;
  wire                 window_block;
  wire                 write_open;
  wire                 write_late;
  wire                 write_drop;
  wire                 issue;
  wire                 suppress;
  wire                 write_now;
  wire                 last_write;
  wire                 all_written;
  wire                 request_block;
  wire                 write_pop;
  wire [BF*WORD_W-1:0] step_re;
  wire [BF*WORD_W-1:0] step_im;
  wire                 blind_swap_req;
  wire [          1:0] blind_rd_entry;
  wire [          1:0] blind_rd_beat;

  // H path
  wire                 hest_hold;
  wire                 hest_w_active;
  wire [          1:0] hest_rd_entry;
  wire [          1:0] hest_rd_beat;
  wire                 hest_wr_valid;
  wire [          1:0] hest_wr_entry;
  wire [          1:0] hest_wr_beat;
  wire [BF*WORD_W-1:0] hest_wr_re;
  wire [BF*WORD_W-1:0] hest_wr_im;
  wire                 hest_swap_req;
  wire                 hest_fft_s_valid;
  wire [          1:0] hest_fft_s_beat;
  wire [    TAG_W-1:0] hest_fft_s_tag;
  wire [          7:0] hest_fft_s_scale;
  wire [BF*WORD_W-1:0] hest_fft_s_re;
  wire [BF*WORD_W-1:0] hest_fft_s_im;
  wire                 hest_fft_m_valid;
  wire [          1:0] hest_fft_m_beat;
  wire [    TAG_W-1:0] hest_fft_m_tag;
  wire [BF*WORD_W-1:0] hest_fft_m_re;
  wire [BF*WORD_W-1:0] hest_fft_m_im;

  // Track the block entering rk_mimo
  always @(posedge clk) begin
    if (!rst_n) begin
      last_tag_reg <= {TAG_W{1'b0}};
    end else if (cd_valid && (cd_beat == 2'd0)) begin
      last_tag_reg <= cd_tag;
    end
  end

  // Start a snapshot on every eighth block unless frozen
  assign snap_start = cd_valid && (cd_beat == 2'd0) && (cd_tag[2:0] == 3'd0) && !freeze && !hest_hold;
  assign snap_write = snap_start || (cd_valid && (cd_beat != 2'd0) && snap_run_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      snap_run_reg <= 1'b0;
    end else if (snap_start) begin
      snap_run_reg <= BLOCK_BEATS > 1;
    end else if (cd_valid && (cd_beat == LAST_BEAT_CODE)) begin
      snap_run_reg <= 1'b0;
    end
  end

  // The 16QAM error is halved, so its step takes one shift less
  wire [3:0] snap_mu = (cfg_qam16 && (cfg_mu_shift != 4'd0)) ? cfg_mu_shift - 4'd1 : cfg_mu_shift;

  always @(posedge clk) begin
    if (snap_start) begin
      job_mu[cd_tag[TAG_W-1:3]]    <= snap_mu;
      job_qam16[cd_tag[TAG_W-1:3]] <= cfg_qam16;
    end
  end

  rk_upd_queue #(
      .WIDTH     (JOB_W),
      .DEPTH_LOG2(3)
  ) u_wait_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (snap_start),
      .push_data(cd_tag[TAG_W-1:3]),
      .pop      (err_start),
      .head     (wait_head),
      .not_empty(wait_not_empty),
      .full     ()
  );

  // Take the tracker output of the oldest snapshot
  assign err_start = y_valid && (y_beat == 2'd0) && wait_not_empty && (y_tag == {wait_head, 3'd0});
  assign err_load  = err_start || (y_valid && (y_beat != 2'd0) && err_run_reg);
  assign err_job   = err_start ? wait_head : err_job_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_run_reg <= 1'b0;
      err_job_reg <= {JOB_W{1'b0}};
    end else begin
      if (err_start) begin
        err_run_reg <= BLOCK_BEATS > 1;
        err_job_reg <= wait_head;
      end else if (y_valid && (y_beat == LAST_BEAT_CODE)) begin
        err_run_reg <= 1'b0;
      end
    end
  end

  rk_upd_err #(
      .SYMBOLS(SY)
  ) u_err (
      .clk   (clk),
      .load  (err_load),
      .qam16 (job_qam16[err_job]),
      .z_x_re(y_x_re),
      .z_x_im(y_x_im),
      .z_y_re(y_y_re),
      .z_y_im(y_y_im),
      .trk_re(y_trk_re),
      .trk_im(y_trk_im),
      .c_x_re(err_x_re),
      .c_x_im(err_x_im),
      .c_y_re(err_y_re),
      .c_y_im(err_y_im)
  );

  rk_delay_ctl #(
      .WIDTH(1 + 2 + JOB_W),
      .DEPTH(ERR_LATENCY)
  ) u_err_ctl (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({err_load, y_beat, err_job}),
      .out_data({frame_valid, frame_beat, frame_job})
  );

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
  assign forward_ready = forward_not_empty && ((last_tag_reg - {forward_head, 3'd0}) >= FORWARD_AGE);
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
      .wr_slot  (cd_tag[6:3] & CD_MASK),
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

  rk_upd_gstore #(
      .BLOCK_BEATS(BLOCK_BEATS),
      .SLOTS      (GRAD_SLOTS)
  ) u_gstore (
      .clk     (clk),
      .in_valid(proj_valid),
      .in_slot (fft_tag[2:0] & GRAD_MASK),
      .in_entry(fft_tag[6:5]),
      .in_beat (fft_beat),
      .in_re   (fft_re),
      .in_im   (fft_im),
      .rd_slot (write_head[2:0] & GRAD_MASK),
      .rd_entry(blind_rd_entry),
      .rd_beat (blind_rd_beat),
      .mu_shift(mu_reg),
      .step_re (step_re),
      .step_im (step_im)
  );

  rk_upd_queue #(
      .WIDTH     (JOB_W),
      .DEPTH_LOG2(3)
  ) u_write_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (proj_done_reg),
      .push_data(done_job_reg),
      .pop      (write_pop),
      .head     (write_head),
      .not_empty(write_not_empty),
      .full     ()
  );

  // Open the write when beat 0 of block s + 112 enters rk_mimo
  assign write_tag = {write_head, 3'd0};
  assign write_age = last_tag_reg - write_tag;
  assign window_block = cd_valid && (cd_beat == 2'd0) && (cd_tag == write_tag + WRITE_AGE);
  assign write_open = (write_state_reg == WRITE_IDLE) && write_not_empty && window_block;
  assign write_late = (write_state_reg == WRITE_IDLE) && write_not_empty && (write_age >= WRITE_AGE);
  assign write_drop = (write_open && freeze) || write_late;
  assign request_block = cd_valid && (cd_beat == 2'd0) && (cd_tag == write_tag + REQUEST_AGE);

  // Read the active weight, write the shadow one cycle later
  assign issue = (write_state_reg == WRITE_RUN) && !swap_pend && !suppress &&
      (issue_count_reg <= {1'b0, SET_LAST_CODE});
  assign suppress = wr_valid_reg && swap_pend;
  assign write_now = wr_valid_reg && !swap_pend;
  assign last_write = write_now && (done_count_reg == {1'b0, SET_LAST_CODE});
  assign all_written = (write_state_reg == WRITE_WAIT) || last_write;
  assign write_pop = write_drop || (request_block && (write_state_reg != WRITE_IDLE));

  always @(posedge clk) begin
    if (!rst_n) begin
      write_state_reg <= WRITE_IDLE;
      mu_reg          <= 4'd0;
      issue_count_reg <= 5'd0;
      done_count_reg  <= 5'd0;
      rd_valid_reg    <= 1'b0;
      rd_index_reg    <= 4'd0;
      wr_valid_reg    <= 1'b0;
      wr_index_reg    <= 4'd0;
    end else begin
      rd_valid_reg <= issue;
      wr_valid_reg <= rd_valid_reg && !suppress;
      wr_index_reg <= rd_index_reg;
      if (issue) begin
        rd_index_reg    <= issue_count_reg[3:0];
        issue_count_reg <= issue_count_reg + 5'd1;
      end else if (suppress) begin
        issue_count_reg <= {1'b0, wr_index_reg};
      end
      if (write_now) begin
        done_count_reg <= done_count_reg + 5'd1;
      end

      case (write_state_reg)
        WRITE_IDLE: begin
          if (write_open && !write_drop) begin
            write_state_reg <= WRITE_RUN;
            mu_reg          <= job_mu[write_head];
            issue_count_reg <= 5'd0;
            done_count_reg  <= 5'd0;
          end
        end
        WRITE_RUN: begin
          if (request_block) begin
            write_state_reg <= WRITE_IDLE;
            rd_valid_reg    <= 1'b0;
            wr_valid_reg    <= 1'b0;
          end else if (last_write) begin
            write_state_reg <= WRITE_WAIT;
          end
        end
        default: begin
          if (request_block) begin
            write_state_reg <= WRITE_IDLE;
          end
        end
      endcase
    end
  end

  // A write cut short by the request block is dropped without a swap
  assign blind_swap_req = request_block && all_written && !freeze;
  assign busy = (write_state_reg == WRITE_RUN) || hest_w_active;
  assign blind_rd_entry = (BLOCK_BEATS == 1) ? rd_index_reg[1:0] : rd_index_reg[3:2];
  assign blind_rd_beat = (BLOCK_BEATS == 1) ? 2'd0 : rd_index_reg[1:0];
  assign w_wr_valid = (write_now && (write_state_reg == WRITE_RUN)) || hest_wr_valid;
  assign w_wr_entry = hest_w_active ? hest_wr_entry :
      ((BLOCK_BEATS == 1) ? wr_index_reg[1:0] : wr_index_reg[3:2]);
  assign w_wr_beat = hest_w_active ? hest_wr_beat : ((BLOCK_BEATS == 1) ? 2'd0 : wr_index_reg[1:0]);
  assign w_rd_entry = hest_w_active ? hest_rd_entry : blind_rd_entry;
  assign w_rd_beat = hest_w_active ? hest_rd_beat : blind_rd_beat;
  assign swap_req = blind_swap_req || hest_swap_req;
  assign swap_train = hest_swap_req;

  always @(posedge clk) begin
    if (!rst_n) begin
      update_event <= 1'b0;
    end else begin
      update_event <= last_write && (write_state_reg == WRITE_RUN);
    end
  end

  // Subtract the step from the active weight
  generate
    for (index = 0; index < 2 * BF; index = index + 1) begin : g_new
      wire signed [WORD_W:0] difference;
      wire [WORD_W-1:0] active;
      wire [WORD_W-1:0] step;
      wire [WORD_W-1:0] weight;

      assign active = (index < BF) ? w_rd_re[(index%BF)*WORD_W+:WORD_W] :
          w_rd_im[(index%BF)*WORD_W+:WORD_W];
      assign step = (index < BF) ? step_re[(index%BF)*WORD_W+:WORD_W] :
          step_im[(index%BF)*WORD_W+:WORD_W];
      assign difference = $signed({active[WORD_W-1], active}) - $signed({step[WORD_W-1], step});

      rk_rsat #(
          .IN_W (WORD_W + 1),
          .OUT_W(WORD_W),
          .SHIFT(0)
      ) u_sat (
          .in_value (difference),
          .out_value(weight),
          .overflow ()
      );

      if (index < BF) begin : g_re
        assign w_wr_re[index*WORD_W+:WORD_W] = hest_w_active ?
            hest_wr_re[index*WORD_W+:WORD_W] : weight;
      end else begin : g_im
        assign w_wr_im[(index-BF)*WORD_W+:WORD_W] = hest_w_active ?
            hest_wr_im[(index-BF)*WORD_W+:WORD_W] : weight;
      end
    end
  endgenerate

  // Estimate H from the training on its own transform
  rk_upd_hest #(
      .BLOCK_BEATS(BLOCK_BEATS)
  ) u_hest (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_hest_en   (cfg_hest_en),
      .freeze        (freeze),
      .report_freeze (report_freeze),
      .cd_valid      (cd_valid),
      .cd_beat       (cd_beat),
      .cd_tag        (cd_tag),
      .cd_x_re       (cd_x_re),
      .cd_x_im       (cd_x_im),
      .cd_y_re       (cd_y_re),
      .cd_y_im       (cd_y_im),
      .p_valid       (p_valid),
      .p_beat        (p_beat),
      .frame_lock    (frame_lock),
      .det_valid     (det_valid),
      .det_sym       (det_sym),
      .det_tag       (det_tag),
      .det_drop      (det_drop),
      .det_peak_valid(det_peak_valid),
      .det_peak_tag  (det_peak_tag),
      .det_peak      (det_peak),
      .fft_req       (),
      .fft_grant     (1'b1),
      .fft_s_valid   (hest_fft_s_valid),
      .fft_s_beat    (hest_fft_s_beat),
      .fft_s_tag     (hest_fft_s_tag),
      .fft_s_scale   (hest_fft_s_scale),
      .fft_s_re      (hest_fft_s_re),
      .fft_s_im      (hest_fft_s_im),
      .fft_m_valid   (hest_fft_m_valid),
      .fft_m_beat    (hest_fft_m_beat),
      .fft_m_tag     (hest_fft_m_tag),
      .fft_m_re      (hest_fft_m_re),
      .fft_m_im      (hest_fft_m_im),
      .h_valid       (h_valid),
      .h_id          (h_id),
      .h_re          (h_re),
      .h_im          (h_im),
      .hi_valid      (hi_valid),
      .hi_id         (hi_id),
      .hi_singular   (hi_singular),
      .hi_re         (hi_re),
      .hi_im         (hi_im),
      .swap_pend     (swap_pend),
      .w_active      (hest_w_active),
      .w_rd_entry    (hest_rd_entry),
      .w_rd_beat     (hest_rd_beat),
      .w_rd_re       (w_rd_re),
      .w_rd_im       (w_rd_im),
      .w_wr_valid    (hest_wr_valid),
      .w_wr_entry    (hest_wr_entry),
      .w_wr_beat     (hest_wr_beat),
      .w_wr_re       (hest_wr_re),
      .w_wr_im       (hest_wr_im),
      .swap_req      (hest_swap_req),
      .swap_train    (),
      .hold          (hest_hold),
      .drop          (hest_drop),
      .singular      (singular)
  );

  rk_fft #(
      .BLOCK_BEATS(BLOCK_BEATS),
      .INVERSE    (0),
      .IN_W       (WORD_W),
      .OUT_W      (WORD_W)
  ) u_hest_fft (
      .clk    (clk),
      .rst_n  (rst_n),
      .scale  (hest_fft_s_scale),
      .s_valid(hest_fft_s_valid),
      .s_beat (hest_fft_s_beat),
      .s_tag  (hest_fft_s_tag),
      .s_re   (hest_fft_s_re),
      .s_im   (hest_fft_s_im),
      .m_valid(hest_fft_m_valid),
      .m_beat (hest_fft_m_beat),
      .m_tag  (hest_fft_m_tag),
      .m_re   (hest_fft_m_re),
      .m_im   (hest_fft_m_im),
      .ovf    ()
  );

endmodule
