// Polarization tracker

`include "rk_defs.vh"

module rk_mimo_trk #(
    parameter BLOCK_BEATS = 4
) (
    input  wire                                               clk,
    input  wire                                               rst_n,
    input  wire                                               s_valid,
    input  wire [                             `RK_BEAT_W-1:0] s_beat,
    input  wire [                              `RK_TAG_W-1:0] s_tag,
    input  wire                                               s_qam16,
    input  wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] s_x_re,
    input  wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] s_x_im,
    input  wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] s_y_re,
    input  wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] s_y_im,
    input  wire [                                        3:0] cfg_trk_shift,
    input  wire [                                       15:0] cfg_eq_lock_thresh,
    input  wire                                               freeze,
    input  wire                                               train_swap,
    input  wire [                              `RK_TAG_W-1:0] train_tag,
    input  wire                                               det_valid,
    input  wire                                               det_confirm,
    input  wire [                              `RK_TAG_W-1:0] det_tag,
    input  wire                                               frame_valid,
    input  wire [                              `RK_TAG_W-1:0] frame_tag,
    input  wire [                                       10:0] frame,
    input  wire                                               exchange_valid,
    input  wire [                              `RK_TAG_W-1:0] exchange_tag,
    output wire                                               m_valid,
    output wire [                             `RK_BEAT_W-1:0] m_beat,
    output wire [                              `RK_TAG_W-1:0] m_tag,
    output wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] m_x_re,
    output wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] m_x_im,
    output wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] m_y_re,
    output wire [`RK_BLOCK_SYMBOLS/BLOCK_BEATS*`RK_SYM_W-1:0] m_y_im,
    output wire [                           4*`RK_COEF_W-1:0] m_trk_re,
    output wire [                           4*`RK_COEF_W-1:0] m_trk_im,
    output reg                                                eq_lock,
    output reg                                                eq_lock_valid,
    output reg  [                              `RK_TAG_W-1:0] eq_lock_tag
);

  localparam SY = `RK_BLOCK_SYMBOLS / BLOCK_BEATS;
  localparam SYM_W = `RK_SYM_W;
  localparam COEF_W = `RK_COEF_W;
  localparam TAG_W = `RK_TAG_W;
  localparam BEAT_W = `RK_BEAT_W;
  localparam LAST = BLOCK_BEATS - 1;
  localparam [BEAT_W-1:0] LAST_BEAT = LAST[BEAT_W-1:0];
  localparam ACC_W = 20;
  localparam ACC_FRACTION = 18;
  localparam LEAK_W = 12;
  localparam COMPONENTS = 8;
  localparam SLOTS = 16;
  localparam [`RK_TAG_W-1:0] STALE_SPAN = SLOTS;
  localparam GRAD_W = 34;
  localparam STEP_W = 24;
  localparam R_LATE = 8;
  localparam LEAK_LATE = 7;
  localparam POWER_W = 19;
  localparam POWER_SUM_W = 27;
  localparam BLOCK_POWER_W = POWER_SUM_W - 8;
  localparam WINDOW = 16;
  localparam WINDOW_SUM_W = BLOCK_POWER_W + 4;
  localparam POWER_TERMS = 2 * SY;
  localparam SPLIT = 6;
  localparam DEPTH = 14;
  localparam [ACC_W-1:0] ACC_ONE = 1 << ACC_FRACTION;
  localparam [ACC_W-1:0] ACC_ZERO = 0;
  localparam [8*ACC_W-1:0] ACC_IDENTITY = {
    ACC_ZERO, ACC_ONE, ACC_ZERO, ACC_ZERO, ACC_ZERO, ACC_ZERO, ACC_ZERO, ACC_ONE
  };

  // Exchange the rows, xx xy in the low half and yx yy in the high half
  function [COMPONENTS*ACC_W-1:0] exchange_rows;
    input [COMPONENTS*ACC_W-1:0] matrix;
    begin
      exchange_rows = {
        matrix[COMPONENTS/2*ACC_W-1:0], matrix[COMPONENTS*ACC_W-1:COMPONENTS/2*ACC_W]
      };
    end
  endfunction

  // Matrix accumulator and update slots
  reg [COMPONENTS*ACC_W-1:0] acc_reg;
  reg [SLOTS*COMPONENTS*ACC_W-1:0] slot_reg;
  reg [SLOTS-1:0] slot_valid_reg;
  reg [4*COEF_W-1:0] r_re_reg;
  reg [4*COEF_W-1:0] r_im_reg;
  reg [3:0] shift_reg;
  reg [3:0] step_shift_reg;
  reg freeze_reg;
  reg step_freeze_reg;
  reg exchange_reg;
  reg step_exchange_reg;
  reg preset_rate_reg;
  reg step_preset_rate_reg;
  reg block_start_reg;
  reg [`RK_TAG_W-1:0] block_tag_reg;

  wire block_start = s_valid && (s_beat == {BEAT_W{1'b0}});
  wire [3:0] slot_index = s_tag[3:0];
  wire [COMPONENTS*ACC_W-1:0] slot_word = slot_reg[slot_index*COMPONENTS*ACC_W+:COMPONENTS*ACC_W];
  wire [COMPONENTS*ACC_W-1:0] acc_next;
  wire [COMPONENTS*COEF_W-1:0] r_next;

  genvar component;

  generate
    for (component = 0; component < COMPONENTS; component = component + 1) begin : g_acc
      wire signed [ACC_W-1:0] acc = acc_reg[component*ACC_W+:ACC_W];
      wire signed [ACC_W-1:0] update = slot_valid_reg[slot_index] ?
          slot_word[component*ACC_W+:ACC_W] : {ACC_W{1'b0}};
      wire signed [ACC_W:0] acc_sum = {acc[ACC_W-1], acc} + {update[ACC_W-1], update};

      // Add the update of the block sixteen tags back
      rk_rsat #(
          .IN_W (ACC_W + 1),
          .OUT_W(ACC_W),
          .SHIFT(0)
      ) u_acc_sat (
          .in_value (acc_sum),
          .out_value(acc_next[component*ACC_W+:ACC_W]),
          .overflow ()
      );

      // Round the applied matrix
      rk_rsat #(
          .IN_W (ACC_W),
          .OUT_W(COEF_W),
          .SHIFT(ACC_FRACTION - 12)
      ) u_r_round (
          .in_value (acc),
          .out_value(r_next[component*COEF_W+:COEF_W]),
          .overflow ()
      );
    end
  endgenerate

  // Hold a training swap until its block reaches the tracker
  reg              restart_pend_reg;
  reg  [TAG_W-1:0] restart_tag_reg;
  reg              discard_reg;
  wire             restart = block_start && restart_pend_reg && (s_tag == restart_tag_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      restart_pend_reg <= 1'b0;
      restart_tag_reg  <= {TAG_W{1'b0}};
    end else if (train_swap) begin
      restart_pend_reg <= 1'b1;
      restart_tag_reg  <= train_tag;
    end else if (restart) begin
      restart_pend_reg <= 1'b0;
    end
  end

  // Hold a row exchange until its block reaches the tracker
  reg              exchange_pend_reg;
  reg  [TAG_W-1:0] exchange_tag_reg;
  reg              exchange_open_reg;
  wire             exchange_hit = block_start && exchange_pend_reg && (s_tag == exchange_tag_reg);
  wire             exchange = exchange_hit && !restart;

  always @(posedge clk) begin
    if (!rst_n) begin
      exchange_pend_reg <= 1'b0;
      exchange_tag_reg  <= {TAG_W{1'b0}};
    end else if (exchange_valid) begin
      exchange_pend_reg <= 1'b1;
      exchange_tag_reg  <= exchange_tag;
    end else if (exchange_hit) begin
      exchange_pend_reg <= 1'b0;
    end
  end

  // Preset of a training restart
  wire                         preset;
  wire                         preset_rate_valid;
  wire [ COMPONENTS*ACC_W-1:0] preset_acc;
  wire [COMPONENTS*STEP_W-1:0] preset_rate;
  wire [         4*STEP_W-1:0] preset_skew;
  wire [COMPONENTS*STEP_W-1:0] rate;

  // Step the matrix once per block
  // A training restart on the exchange block wins, because the new weights are already aligned.
  always @(posedge clk) begin
    if (!rst_n) begin
      acc_reg         <= ACC_IDENTITY;
      block_start_reg <= 1'b0;
      block_tag_reg   <= {TAG_W{1'b0}};
      shift_reg       <= 4'd0;
      freeze_reg      <= 1'b0;
      exchange_reg    <= 1'b0;
      preset_rate_reg <= 1'b0;
    end else begin
      block_start_reg <= block_start;
      if (block_start) begin
        block_tag_reg   <= s_tag;
        shift_reg       <= cfg_trk_shift;
        freeze_reg      <= freeze;
        exchange_reg    <= exchange;
        preset_rate_reg <= restart && preset && preset_rate_valid;
        if (restart) begin
          acc_reg <= preset ? preset_acc : ACC_IDENTITY;
        end else if (exchange) begin
          acc_reg <= exchange_rows(freeze ? acc_reg : acc_next);
        end else if (!freeze) begin
          acc_reg <= acc_next;
        end
      end
    end
  end

  // Apply the new matrix from the next cycle
  genvar entry;

  generate
    for (entry = 0; entry < 4; entry = entry + 1) begin : g_entry
      always @(posedge clk) begin
        if (block_start_reg) begin
          r_re_reg[entry*COEF_W+:COEF_W] <= r_next[(2*entry)*COEF_W+:COEF_W];
          r_im_reg[entry*COEF_W+:COEF_W] <= r_next[(2*entry+1)*COEF_W+:COEF_W];
        end
      end
    end
  endgenerate

  // Hold the step, the freeze and the exchange with the matrix, so a back-to-back block cannot
  // change them early
  always @(posedge clk) begin
    if (!rst_n) begin
      step_shift_reg       <= 4'd0;
      step_freeze_reg      <= 1'b0;
      step_exchange_reg    <= 1'b0;
      step_preset_rate_reg <= 1'b0;
    end else if (block_start_reg) begin
      step_shift_reg       <= shift_reg;
      step_freeze_reg      <= freeze_reg;
      step_exchange_reg    <= exchange_reg;
      step_preset_rate_reg <= preset_rate_reg;
    end
  end

  // Operand stage, two cycles after the input
  reg [4*SY*SYM_W-1:0] data_d1_reg;
  reg [4*SY*SYM_W-1:0] data_d2_reg;

  always @(posedge clk) begin
    data_d1_reg <= {s_y_im, s_y_re, s_x_im, s_x_re};
    data_d2_reg <= data_d1_reg;
  end

  // Control of each beat from the operand stage on
  localparam CTL_W = 1 + BEAT_W + TAG_W + 1 + 4 + 3;

  wire [CTL_W-1:0] ctl_entry;
  wire [CTL_W-1:0] ctl_pipe[0:DEPTH];
  wire [1 + BEAT_W + TAG_W + 1-1:0] beat_d2;

  rk_delay_ctl #(
      .WIDTH(1 + BEAT_W + TAG_W + 1),
      .DEPTH(2)
  ) u_beat_d2 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({s_valid, s_beat, s_tag, s_qam16}),
      .out_data(beat_d2)
  );

  assign ctl_entry = {
    beat_d2, step_shift_reg, step_freeze_reg, step_exchange_reg, step_preset_rate_reg
  };
  assign ctl_pipe[0] = ctl_entry;

  genvar stage;

  generate
    for (stage = 1; stage <= DEPTH; stage = stage + 1) begin : g_ctl
      rk_delay_ctl #(
          .WIDTH(CTL_W),
          .DEPTH(1)
      ) u_stage (
          .clk     (clk),
          .rst_n   (rst_n),
          .in_data (ctl_pipe[stage-1]),
          .out_data(ctl_pipe[stage])
      );
    end
  endgenerate

  // Fields of the control word
  localparam BEAT_LSB = CTL_W - 1 - BEAT_W;
  localparam TAG_LSB = BEAT_LSB - TAG_W;

  `define RK_TRK_VALID(k) ctl_pipe[k][CTL_W-1]
  `define RK_TRK_BEAT(k) ctl_pipe[k][BEAT_LSB+:BEAT_W]
  `define RK_TRK_TAG(k) ctl_pipe[k][TAG_LSB+:TAG_W]
  `define RK_TRK_SLOT(k) ctl_pipe[k][TAG_LSB+:4]
  `define RK_TRK_QAM16(k) ctl_pipe[k][TAG_LSB-1]
  `define RK_TRK_SHIFT(k) ctl_pipe[k][3+:4]
  `define RK_TRK_FREEZE(k) ctl_pipe[k][2]
  `define RK_TRK_EXCHANGE(k) ctl_pipe[k][1]
  `define RK_TRK_PRESET_RATE(k) ctl_pipe[k][0]

  // Symbol slices
  wire [SY*2*POWER_W-1:0] power;
  wire [SY*16*GRAD_W-1:0] gradient;
  wire [  4*SY*SYM_W-1:0] z_out;

  genvar symbol;

  generate
    for (symbol = 0; symbol < SY; symbol = symbol + 1) begin : g_symbol
      rk_mimo_sym u_sym (
          .clk          (clk),
          .qam16        (`RK_TRK_QAM16(4)),
          .qam16_product(`RK_TRK_QAM16(6)),
          .t_x_re       (data_d2_reg[(0*SY+symbol)*SYM_W+:SYM_W]),
          .t_x_im       (data_d2_reg[(1*SY+symbol)*SYM_W+:SYM_W]),
          .t_y_re       (data_d2_reg[(2*SY+symbol)*SYM_W+:SYM_W]),
          .t_y_im       (data_d2_reg[(3*SY+symbol)*SYM_W+:SYM_W]),
          .r_re         (r_re_reg),
          .r_im         (r_im_reg),
          .z_x_re       (z_out[(0*SY+symbol)*SYM_W+:SYM_W]),
          .z_x_im       (z_out[(1*SY+symbol)*SYM_W+:SYM_W]),
          .z_y_re       (z_out[(2*SY+symbol)*SYM_W+:SYM_W]),
          .z_y_im       (z_out[(3*SY+symbol)*SYM_W+:SYM_W]),
          .power        (power[symbol*2*POWER_W+:2*POWER_W]),
          .gradient     (gradient[symbol*16*GRAD_W+:16*GRAD_W])
      );
    end
  endgenerate

  // Output stream
  wire [4*COEF_W*2-1:0] r_out;

  rk_delay #(
      .WIDTH(8 * COEF_W),
      .DEPTH(3)
  ) u_r_out (
      .clk     (clk),
      .in_data ({r_im_reg, r_re_reg}),
      .out_data(r_out)
  );

  assign m_valid = `RK_TRK_VALID(3);
  assign m_beat = `RK_TRK_BEAT(3);
  assign m_tag = `RK_TRK_TAG(3);
  assign {m_y_im, m_y_re, m_x_im, m_x_re} = z_out;
  assign {m_trk_im, m_trk_re} = r_out;

  // Matrix of the block at the step product
  wire [4*COEF_W*2-1:0] r_late;

  rk_delay #(
      .WIDTH(8 * COEF_W),
      .DEPTH(R_LATE)
  ) u_r_late (
      .clk     (clk),
      .in_data (r_out),
      .out_data(r_late)
  );

  wire [         4*COEF_W-1:0] r_late_re = r_late[4*COEF_W-1:0];
  wire [         4*COEF_W-1:0] r_late_im = r_late[8*COEF_W-1:4*COEF_W];

  // Gradient and skew sums over the block
  wire [COMPONENTS*STEP_W-1:0] step;

  rk_mimo_trk_grad #(
      .SY(SY)
  ) u_grad (
      .clk       (clk),
      .gradient  (gradient),
      .first     (`RK_TRK_BEAT(8) == {BEAT_W{1'b0}}),
      .qam16     (`RK_TRK_QAM16(8)),
      .shift     (`RK_TRK_SHIFT(8)),
      .qam16_late(`RK_TRK_QAM16(10)),
      .shift_late(`RK_TRK_SHIFT(10)),
      .step      (step)
  );

  // Leak of the applied matrix
  wire [COMPONENTS*LEAK_W-1:0] leak;
  wire [COMPONENTS*LEAK_W-1:0] leak_late;

  rk_mimo_trk_leak u_leak (
      .clk (clk),
      .r_re(r_re_reg),
      .r_im(r_im_reg),
      .leak(leak)
  );

  rk_delay #(
      .WIDTH(COMPONENTS * LEAK_W),
      .DEPTH(LEAK_LATE)
  ) u_leak_late (
      .clk     (clk),
      .in_data (leak),
      .out_data(leak_late)
  );

  // Rate and update of the block
  wire [COMPONENTS*ACC_W-1:0] update_next;

  rk_mimo_trk_rate u_rate (
      .clk         (clk),
      .rst_n       (rst_n),
      .last        (`RK_TRK_VALID(11) && (`RK_TRK_BEAT(11) == LAST_BEAT)),
      .qam16       (`RK_TRK_QAM16(11)),
      .freeze      (`RK_TRK_FREEZE(11)),
      .exchange    (`RK_TRK_EXCHANGE(11)),
      .preset      (`RK_TRK_PRESET_RATE(11)),
      .preset_rate (preset_rate),
      .preset_skew (preset_skew),
      .current_rate(rate),
      .qam16_late  (`RK_TRK_QAM16(12)),
      .step        (step),
      .leak        (leak_late),
      .r_re        (r_late_re),
      .r_im        (r_late_im),
      .update      (update_next)
  );

  // Capture, inverse and products of the preset
  rk_mimo_trk_preset u_preset (
      .clk              (clk),
      .rst_n            (rst_n),
      .det_valid        (det_valid),
      .det_confirm      (det_confirm),
      .det_tag          (det_tag),
      .frame_valid      (frame_valid),
      .frame_tag        (frame_tag),
      .frame            (frame),
      .store_valid      (block_start_reg),
      .store_tag        (block_tag_reg),
      .store_matrix     (r_next),
      .r_re             (r_re_reg),
      .r_im             (r_im_reg),
      .rate_last        (`RK_TRK_VALID(11) && (`RK_TRK_BEAT(11) == LAST_BEAT)),
      .rate_tag         (`RK_TRK_TAG(11)),
      .rate             (rate),
      .restart          (restart),
      .restart_tag      (s_tag),
      .preset           (preset),
      .preset_rate_valid(preset_rate_valid),
      .preset_acc       (preset_acc),
      .preset_rate      (preset_rate),
      .preset_skew      (preset_skew)
  );

  // Write the update into the slot of its tag, one cycle before block tag + 16 can read it.
  // Updates of blocks ahead of a restart are still in the pipe and are dropped.
  wire write_last = `RK_TRK_VALID(13) && (`RK_TRK_BEAT(13) == LAST_BEAT);
  wire [TAG_W-1:0] write_age = restart_tag_reg - `RK_TRK_TAG(13);
  wire write_stale = discard_reg && (write_age != {TAG_W{1'b0}}) && (write_age <= STALE_SPAN);
  wire write_update = write_last && !write_stale;
  wire [3:0] write_index = `RK_TRK_SLOT(13);

  // Updates of blocks ahead of an exchange that leave the pipe after it take the new row order
  wire [TAG_W-1:0] exchange_age = exchange_tag_reg - `RK_TRK_TAG(13);
  wire exchange_late = (exchange_open_reg || exchange) && (exchange_age != {TAG_W{1'b0}}) &&
      (exchange_age <= STALE_SPAN);
  wire [COMPONENTS*ACC_W-1:0] write_word = exchange_late ? exchange_rows(update_next) : update_next;

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      exchange_open_reg <= 1'b0;
    end else if (exchange) begin
      exchange_open_reg <= 1'b1;
    end else if (write_last && (exchange_age == {TAG_W{1'b0}})) begin
      exchange_open_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      discard_reg <= 1'b0;
    end else if (restart) begin
      discard_reg <= 1'b1;
    end else if (write_last && (write_age == {TAG_W{1'b0}})) begin
      discard_reg <= 1'b0;
    end
  end

  genvar slot;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      always @(posedge clk) begin
        if (write_update && (write_index == slot)) begin
          slot_reg[slot*COMPONENTS*ACC_W+:COMPONENTS*ACC_W] <= write_word;
        end else if (exchange) begin
          slot_reg[slot*COMPONENTS*ACC_W+:COMPONENTS*ACC_W] <=
              exchange_rows(slot_reg[slot*COMPONENTS*ACC_W+:COMPONENTS*ACC_W]);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      slot_valid_reg <= {SLOTS{1'b0}};
    end else if (write_update) begin
      slot_valid_reg[write_index] <= 1'b1;
    end
  end

  // Error power of the beat
  wire [POWER_TERMS*POWER_SUM_W-1:0] power_terms;
  wire [POWER_SUM_W-1:0] power_sum;
  wire [POWER_SUM_W-1:0] power_carry;
  reg [POWER_SUM_W-1:0] power_sum_reg;
  reg [POWER_SUM_W-1:0] power_carry_reg;
  reg [POWER_SUM_W-1:0] power_acc_reg;

  generate
    for (symbol = 0; symbol < POWER_TERMS; symbol = symbol + 1) begin : g_power
      assign power_terms[symbol*POWER_SUM_W+:POWER_SUM_W] = {
        {(POWER_SUM_W - POWER_W) {1'b0}}, power[symbol*POWER_W+:POWER_W]
      };
    end
  endgenerate

  rk_mimo_csa #(
      .COUNT      (POWER_TERMS),
      .WIDTH      (POWER_SUM_W),
      .SPLIT_LEVEL(SPLIT)
  ) u_power_csa (
      .clk      (clk),
      .in_terms (power_terms),
      .out_sum  (power_sum),
      .out_carry(power_carry)
  );

  always @(posedge clk) begin
    power_sum_reg   <= power_sum;
    power_carry_reg <= power_carry;
  end

  // Accumulate the block power
  wire power_first = (`RK_TRK_BEAT(9) == {BEAT_W{1'b0}});

  always @(posedge clk) begin
    power_acc_reg <= (power_first ? {POWER_SUM_W{1'b0}} : power_acc_reg) + power_sum_reg +
        power_carry_reg;
  end

  // Slide the lock window
  reg [WINDOW*BLOCK_POWER_W-1:0] window_reg;
  reg [WINDOW_SUM_W-1:0] window_sum_reg;
  reg [4:0] block_count_reg;
  reg window_update_reg;

  wire block_done = `RK_TRK_VALID(10) && (`RK_TRK_BEAT(10) == LAST_BEAT);
  wire [BLOCK_POWER_W-1:0] block_power = power_acc_reg[POWER_SUM_W-1:8];
  wire [BLOCK_POWER_W-1:0] oldest_power = window_reg[(WINDOW-1)*BLOCK_POWER_W+:BLOCK_POWER_W];
  wire [WINDOW_SUM_W-1:0] lock_limit = {{(WINDOW_SUM_W - 20) {1'b0}}, cfg_eq_lock_thresh, 4'd0};
  wire [WINDOW_SUM_W-1:0] release_limit = {{(WINDOW_SUM_W - 21) {1'b0}}, cfg_eq_lock_thresh, 5'd0};
  wire [WINDOW_SUM_W-1:0] window_sum;
  wire [WINDOW_SUM_W-1:0] window_carry;

  // Add the new block power and drop the oldest, as sum + new + ~old + 1
  rk_mimo_csa #(
      .COUNT      (4),
      .WIDTH      (WINDOW_SUM_W),
      .SPLIT_LEVEL(0)
  ) u_window_csa (
      .clk(clk),
      .in_terms({
        {{(WINDOW_SUM_W - 1) {1'b0}}, 1'b1},
        ~{4'd0, oldest_power},
        {4'd0, block_power},
        window_sum_reg
      }),
      .out_sum(window_sum),
      .out_carry(window_carry)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      window_reg        <= {WINDOW * BLOCK_POWER_W{1'b0}};
      window_sum_reg    <= {WINDOW_SUM_W{1'b0}};
      block_count_reg   <= 5'd0;
      window_update_reg <= 1'b0;
    end else begin
      window_update_reg <= block_done;
      if (block_done) begin
        window_reg <= {window_reg[(WINDOW-1)*BLOCK_POWER_W-1:0], block_power};
        window_sum_reg <= window_sum + window_carry;
        if (block_count_reg != WINDOW[4:0]) begin
          block_count_reg <= block_count_reg + 5'd1;
        end
      end
    end
  end

  // Lock and release
  always @(posedge clk) begin
    if (!rst_n) begin
      eq_lock <= 1'b0;
    end else if (window_update_reg && (block_count_reg == WINDOW[4:0])) begin
      if (window_sum_reg < lock_limit) begin
        eq_lock <= 1'b1;
      end else if (window_sum_reg >= release_limit) begin
        eq_lock <= 1'b0;
      end
    end
  end

  // Mark the lock of each block with its tag
  always @(posedge clk) begin
    if (!rst_n) begin
      eq_lock_valid <= 1'b0;
      eq_lock_tag   <= {TAG_W{1'b0}};
    end else begin
      eq_lock_valid <= window_update_reg;
      if (window_update_reg) begin
        eq_lock_tag <= `RK_TRK_TAG(11);
      end
    end
  end

  `undef RK_TRK_VALID
  `undef RK_TRK_BEAT
  `undef RK_TRK_TAG
  `undef RK_TRK_SLOT
  `undef RK_TRK_QAM16
  `undef RK_TRK_SHIFT
  `undef RK_TRK_FREEZE
  `undef RK_TRK_EXCHANGE
  `undef RK_TRK_PRESET_RATE

endmodule
