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
    input  wire                          cfg_qam16,
    input  wire [                   3:0] cfg_mu_shift,
    input  wire [                   2:0] cfg_err_mode,
    input  wire                          freeze,
    input  wire                          hest_hold,
    input  wire [                   4:0] mu_job,
    output wire [                   3:0] mu_shift,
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
  localparam [1:0] LAST_BEAT_CODE = LAST_BEAT[1:0];

  reg  [TAG_W-1:0] last_tag_reg;
  wire             snap_start;
  reg              snap_run_reg;
  reg  [      3:0] job_mu         [0:(1<<JOB_W)-1];
  reg              job_qam16      [0:(1<<JOB_W)-1];
  reg              job_radius     [0:(1<<JOB_W)-1];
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
      job_mu[cd_tag[TAG_W-1:3]]     <= snap_mu;
      job_qam16[cd_tag[TAG_W-1:3]]  <= cfg_qam16;
      job_radius[cd_tag[TAG_W-1:3]] <= snap_radius;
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
      .radius(job_radius[err_job]),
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

endmodule
