// rk_tr elastic stage proof harness

`include "rk_defs.vh"

module tr_accounting #(
    parameter LANE_SAMPLES = 16,
    parameter BLOCK_BEATS  = 4
) (
    input wire clk,
    input wire rst_n,
    input wire s_valid,
    input wire s_los
);

  localparam L = LANE_SAMPLES;
  localparam SAMPLES = L * `RK_SMP_W;
  localparam SPECS = `RK_FWD_POINTS / BLOCK_BEATS * `RK_SPEC_W;
  localparam IP = `RK_BLOCK_SAMPLES / BLOCK_BEATS;
  localparam SLOTS = (BLOCK_BEATS == 1) ? 4 : 2 * `RK_BLOCK_SAMPLES / LANE_SAMPLES;
  localparam N = SLOTS * L;
  localparam LEAD = 2;
  localparam DROP = 2 * L;

  wire stuff_event;
  wire slip_event;
  wire ovf_event;

  rk_tr #(
      .LANE_SAMPLES(LANE_SAMPLES),
      .BLOCK_BEATS (BLOCK_BEATS)
  ) u_tr (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_valid        (s_valid),
      .s_group_first  (1'b0),
      .s_los          (s_los),
      .s_x_re         ({SAMPLES{1'b0}}),
      .s_x_im         ({SAMPLES{1'b0}}),
      .s_y_re         ({SAMPLES{1'b0}}),
      .s_y_im         ({SAMPLES{1'b0}}),
      .cd_valid       (1'b0),
      .cd_beat        (2'd0),
      .cd_tag         (8'd0),
      .cd_x_re        ({SPECS{1'b0}}),
      .cd_x_im        ({SPECS{1'b0}}),
      .cd_y_re        ({SPECS{1'b0}}),
      .cd_y_im        ({SPECS{1'b0}}),
      .cfg_kp_wide    (4'd0),
      .cfg_ki_wide    (4'd0),
      .cfg_kp_narrow  (4'd0),
      .cfg_ki_narrow  (4'd0),
      .cfg_acq_log2   (4'd0),
      .cfg_gear_blocks(8'd0),
      .hold           (1'b0),
      .m_valid        (),
      .m_beat         (),
      .m_tag          (),
      .m_los          (),
      .m_x_re         (),
      .m_x_im         (),
      .m_y_re         (),
      .m_y_im         (),
      .stuff_event    (stuff_event),
      .slip_event     (slip_event),
      .block_event    (),
      .ovf_event      (ovf_event),
      .restart        (),
      .nco_step       ()
  );

  // Start in reset
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
  end

  // The phase carry is cut free. A step is below 2^21 and the half-symbol
  // step below 2^24 in magnitude, so the carry is never -2.
  always @(*) begin
    assume (u_tr.carry != 2'b10);
  end

  // Count the samples written, read with their events, and dropped
  reg [11:0] written_reg;
  reg [11:0] read_reg;
  reg [11:0] dropped_reg;
  reg        owed_reg;

  wire [11:0] beat_samples = IP + {11'd0, u_tr.read_event_reg[0]} - {11'd0, u_tr.read_event_reg[1]};

  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg <= 12'd0;
      read_reg    <= 12'd0;
      dropped_reg <= 12'd0;
      owed_reg    <= 1'b0;
    end else begin
      if (s_valid) begin
        written_reg <= written_reg + L;
      end
      if (u_tr.read_valid_reg) begin
        read_reg <= read_reg + beat_samples;
      end
      if (u_tr.overflow_now) begin
        dropped_reg <= dropped_reg + DROP;
        owed_reg    <= 1'b1;
      end else if (u_tr.issue_first) begin
        owed_reg <= 1'b0;
      end
    end
  end

  // Every written sample is unread, dropped, or read once with its events
  wire [11:0] in_read = u_tr.read_valid_reg ? beat_samples : 12'd0;
  wire [11:0] unread = written_reg - read_reg - in_read - dropped_reg + LEAD;

  // The read position is the backlog behind the write position
  wire [11:0] backlog = u_tr.backlog_reg;
  wire [11:0] position = u_tr.position_reg;
  wire [11:0] write_slot = u_tr.write_slot_reg;
  wire [11:0] distance = position + backlog - write_slot * L;

  always @(*) begin
    if (started_reg && rst_n) begin
      assert (unread == backlog);
      assert (backlog <= N);
      assert (distance == 0 || distance == N);
      assert (u_tr.overflow_pending_reg == owed_reg);
      assert (BLOCK_BEATS == 1 || !u_tr.overflow_now);
    end
  end

  // Flag an overflow on the first beat of the next block
  reg flag_due_reg;

  always @(posedge clk) begin
    flag_due_reg <= u_tr.issue_first && owed_reg;
  end

  always @(*) begin
    if (started_reg && rst_n && u_tr.read_valid_reg) begin
      assert (u_tr.read_event_reg[3] == flag_due_reg);
    end
  end

endmodule
