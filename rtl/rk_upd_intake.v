// Update snapshot and error intake

`include "rk_defs.vh"

module rk_upd_intake #(
    parameter BLOCK_BEATS = 4
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          cd_valid,
    input  wire [                   1:0] cd_beat,
    input  wire [                   7:0] cd_tag,
    input  wire                          y_valid,
    input  wire [                   1:0] y_beat,
    input  wire [                   7:0] y_tag,
    input  wire [120/BLOCK_BEATS*12-1:0] y_x_re,
    input  wire [120/BLOCK_BEATS*12-1:0] y_x_im,
    input  wire [120/BLOCK_BEATS*12-1:0] y_y_re,
    input  wire [120/BLOCK_BEATS*12-1:0] y_y_im,
    input  wire [              4*14-1:0] y_trk_re,
    input  wire [              4*14-1:0] y_trk_im,
    input  wire                          y_frame_lock,
    input  wire                          c_valid,
    input  wire [                   1:0] c_beat,
    input  wire [                   7:0] c_tag,
    input  wire                          c_frame_lock,
    input  wire                          c_frame_conf,
    input  wire [                   6:0] c_frame_sym,
    input  wire [                   7:0] c_frame_ref_tag,
    input  wire                          c_qam16,
    input  wire [120/BLOCK_BEATS*12-1:0] c_x_re,
    input  wire [120/BLOCK_BEATS*12-1:0] c_x_im,
    input  wire [120/BLOCK_BEATS*12-1:0] c_y_re,
    input  wire [120/BLOCK_BEATS*12-1:0] c_y_im,
    input  wire [120/BLOCK_BEATS*16-1:0] c_phase_x,
    input  wire [120/BLOCK_BEATS*16-1:0] c_phase_y,
    input  wire                          cfg_qam16,
    input  wire [                   3:0] cfg_mu_shift,
    input  wire [                   2:0] cfg_err_mode,
    input  wire                          freeze,
    input  wire                          hest_hold,
    input  wire [                   4:0] mu_job,
    output wire [                   3:0] mu_shift,
    output wire [                  31:0] carrier_jobs,
    output wire [                  31:0] cancel_jobs,
    output wire [                   3:0] lock_results,
    output wire [                   7:0] last_tag,
    output wire                          snap_write,
    output wire [                   3:0] snap_slot,
    output wire                          frame_valid,
    output wire [                   1:0] frame_beat,
    output wire [                   4:0] frame_job,
    output wire [120/BLOCK_BEATS*14-1:0] err_x_re,
    output wire [120/BLOCK_BEATS*14-1:0] err_x_im,
    output wire [120/BLOCK_BEATS*14-1:0] err_y_re,
    output wire [120/BLOCK_BEATS*14-1:0] err_y_im
);

  localparam TAG_W = `RK_TAG_W;
  localparam JOB_W = TAG_W - 3;
  localparam SY = 120 / BLOCK_BEATS;
  localparam LAST_BEAT = BLOCK_BEATS - 1;
  localparam ERR_LATENCY = 9;
  localparam BACK_LATENCY = 4;
  localparam [TAG_W-1:0] ROUTE_GAP = 8'd48;
  localparam [1:0] LAST_BEAT_CODE = LAST_BEAT[1:0];

  reg  [TAG_W-1:0] last_tag_reg;
  wire             snap_start;
  reg              snap_run_reg;
  reg  [      3:0] job_mu         [0:(1<<JOB_W)-1];
  reg              job_qam16      [0:(1<<JOB_W)-1];
  reg              job_radius     [0:(1<<JOB_W)-1];
  reg              job_decision   [0:(1<<JOB_W)-1];
  reg  [(1<<JOB_W)-1:0] job_carrier_reg;
  reg  [(1<<JOB_W)-1:0] job_cancel_reg;
  // The job is named by the tag bits above the snapshot spacing
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    TAG_W-1:0] cancel_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [TAG_W-1:0] last_carrier_reg;
  reg              recent_carrier_reg;
  wire             recent_carrier;
  wire             route_carrier;
  wire             route_tracker;
  reg  [4*14-1:0]  store_re       [0:7];
  reg  [4*14-1:0]  store_im       [0:7];
  wire [JOB_W-1:0] carrier_head;
  wire             carrier_not_empty;
  wire             carrier_start;
  wire             carrier_load;
  reg              carrier_run_reg;
  reg  [JOB_W-1:0] carrier_job_reg;
  wire [JOB_W-1:0] carrier_job;
  wire             back_valid;
  wire [      1:0] back_beat;
  wire [JOB_W-1:0] back_job;
  wire [120/BLOCK_BEATS*14-1:0] back_x_re;
  wire [120/BLOCK_BEATS*14-1:0] back_x_im;
  wire [120/BLOCK_BEATS*14-1:0] back_y_re;
  wire [120/BLOCK_BEATS*14-1:0] back_y_im;
  wire             tracker_valid;
  wire [      1:0] tracker_beat;
  wire [JOB_W-1:0] tracker_job;
  wire             carrier_valid;
  wire [      1:0] carrier_beat;
  wire [JOB_W-1:0] carrier_frame_job;
  wire [JOB_W-1:0] wait_head;
  wire             wait_not_empty;
  wire             err_start;
  reg              err_run_reg;
  reg  [JOB_W-1:0] err_job_reg;
  wire [JOB_W-1:0] err_job;
  wire             err_load;

  // Track the block entering rk_mimo
  always @(posedge clk) begin
    if (!rst_n) begin
      last_tag_reg <= {TAG_W{1'b0}};
    end else if (cd_valid && (cd_beat == 2'd0)) begin
      last_tag_reg <= cd_tag;
    end
  end

  assign last_tag = last_tag_reg;

  // Start a snapshot on every eighth block unless frozen
  assign snap_start = cd_valid && (cd_beat == 2'd0) && (cd_tag[2:0] == 3'd0) && !freeze && !hest_hold;
  assign snap_write = snap_start || (cd_valid && (cd_beat != 2'd0) && snap_run_reg);
  assign snap_slot = cd_tag[6:3];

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

  // Take the rings of 16QAM only for the radius-directed code, every other code is constant-modulus
  wire snap_radius = cfg_qam16 && (cfg_err_mode == `RK_ERR_MODE_RADIUS);

  // Keep the step and mode of each job
  always @(posedge clk) begin
    if (snap_start) begin
      job_mu[cd_tag[TAG_W-1:3]]       <= snap_mu;
      job_qam16[cd_tag[TAG_W-1:3]]    <= cfg_qam16;
      job_radius[cd_tag[TAG_W-1:3]]   <= snap_radius;
      job_decision[cd_tag[TAG_W-1:3]] <= cfg_err_mode == `RK_ERR_MODE_DECISION;
    end
  end

  assign mu_shift = job_mu[mu_job];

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

  // Route the oldest snapshot on the frame lock of its block. A snapshot without frame lock within 48
  // blocks after a carrier snapshot is skipped, so the two effect points keep the updates in order.
  assign err_start = y_valid && (y_beat == 2'd0) && wait_not_empty && (y_tag == {wait_head, 3'd0});
  assign recent_carrier = recent_carrier_reg && ((y_tag - last_carrier_reg) <= ROUTE_GAP);
  assign route_carrier = err_start && y_frame_lock;
  assign route_tracker = err_start && !y_frame_lock && !recent_carrier;
  assign err_load  = route_tracker || (y_valid && (y_beat != 2'd0) && err_run_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      recent_carrier_reg <= 1'b0;
      last_carrier_reg   <= {TAG_W{1'b0}};
      job_carrier_reg    <= {(1 << JOB_W) {1'b0}};
    end else begin
      if (route_carrier) begin
        recent_carrier_reg <= 1'b1;
        last_carrier_reg   <= y_tag;
      end else if (y_valid && (y_beat == 2'd0)) begin
        recent_carrier_reg <= recent_carrier;
      end
      if (err_start) begin
        job_carrier_reg[wait_head] <= y_frame_lock;
      end
    end
  end

  assign carrier_jobs = job_carrier_reg;

  // A carrier job whose block s + 48 falls in the hold of the H path is cancelled, because its write
  // would meet the training write. Tracker jobs land before the hold ends.
  assign cancel_tag = cd_tag - ROUTE_GAP;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_cancel_reg <= {(1 << JOB_W) {1'b0}};
    end else if (cd_valid && (cd_beat == 2'd0) && (cd_tag[2:0] == 3'd0)) begin
      job_cancel_reg[cancel_tag[TAG_W-1:3]] <= hest_hold;
    end
  end

  assign cancel_jobs = job_cancel_reg;

  // Hold the tracker matrix of a carrier snapshot until rk_cpr delivers its block
  always @(posedge clk) begin
    if (route_carrier) begin
      store_re[y_tag[5:3]] <= y_trk_re;
      store_im[y_tag[5:3]] <= y_trk_im;
    end
  end

  rk_upd_queue #(
      .WIDTH     (JOB_W),
      .DEPTH_LOG2(3)
  ) u_carrier_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (route_carrier),
      .push_data(wait_head),
      .pop      (carrier_start),
      .head     (carrier_head),
      .not_empty(carrier_not_empty),
      .full     ()
  );

  // Take rk_cpr's block of the oldest carrier snapshot
  assign carrier_start = c_valid && (c_beat == 2'd0) && carrier_not_empty && (c_tag == {carrier_head, 3'd0});
  assign carrier_load = carrier_start || (c_valid && (c_beat != 2'd0) && carrier_run_reg);
  assign carrier_job = carrier_start ? carrier_head : carrier_job_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      carrier_run_reg <= 1'b0;
      carrier_job_reg <= {JOB_W{1'b0}};
    end else begin
      if (carrier_start) begin
        carrier_run_reg <= BLOCK_BEATS > 1;
        carrier_job_reg <= carrier_head;
      end else if (c_valid && (c_beat == LAST_BEAT_CODE)) begin
        carrier_run_reg <= 1'b0;
      end
    end
  end

  rk_upd_carrier #(
      .BLOCK_BEATS(BLOCK_BEATS)
  ) u_carrier (
      .clk            (clk),
      .rst_n          (rst_n),
      .c_valid        (c_valid),
      .c_beat         (c_beat),
      .c_tag          (c_tag),
      .c_frame_lock   (c_frame_lock),
      .c_frame_conf   (c_frame_conf),
      .c_frame_sym    (c_frame_sym),
      .c_frame_ref_tag(c_frame_ref_tag),
      .c_qam16        (c_qam16),
      .c_x_re         (c_x_re),
      .c_x_im         (c_x_im),
      .c_y_re         (c_y_re),
      .c_y_im         (c_y_im),
      .c_phase_x      (c_phase_x),
      .c_phase_y      (c_phase_y),
      .load           (carrier_load),
      .load_job       (carrier_job),
      .job_qam16      (job_qam16[carrier_job]),
      .job_radius     (job_radius[carrier_job]),
      .job_decision   (job_decision[carrier_job]),
      .e_valid        (back_valid),
      .e_beat         (back_beat),
      .e_job          (back_job),
      .e_x_re         (back_x_re),
      .e_x_im         (back_x_im),
      .e_y_re         (back_y_re),
      .e_y_im         (back_y_im),
      .lock_results   (lock_results)
  );

  assign err_job   = err_start ? wait_head : err_job_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_run_reg <= 1'b0;
      err_job_reg <= {JOB_W{1'b0}};
    end else begin
      if (route_tracker) begin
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
      .radius(job_radius[err_job]),
      .z_x_re(y_x_re),
      .z_x_im(y_x_im),
      .z_y_re(y_y_re),
      .z_y_im(y_y_im),
      .trk_re(y_trk_re),
      .trk_im(y_trk_im),
      .back_load(back_valid),
      .back_x_re(back_x_re),
      .back_x_im(back_x_im),
      .back_y_re(back_y_re),
      .back_y_im(back_y_im),
      .back_trk_re(store_re[back_job[2:0]]),
      .back_trk_im(store_im[back_job[2:0]]),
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
      .out_data({tracker_valid, tracker_beat, tracker_job})
  );

  rk_delay_ctl #(
      .WIDTH(1 + 2 + JOB_W),
      .DEPTH(BACK_LATENCY)
  ) u_back_ctl (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({back_valid, back_beat, back_job}),
      .out_data({carrier_valid, carrier_beat, carrier_frame_job})
  );

  assign frame_valid = tracker_valid || carrier_valid;
  assign frame_beat  = carrier_valid ? carrier_beat : tracker_beat;
  assign frame_job   = carrier_valid ? carrier_frame_job : tracker_job;

endmodule
