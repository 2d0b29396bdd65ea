// Training correlation for H estimation

`include "rk_defs.vh"
`include "rk_frame_tab.vh"

module rk_upd_hest_corr #(
    parameter BLOCK_BEATS = 4
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          abort,
    input  wire                          prepare,
    input  wire [                   6:0] frame_sym,
    input  wire [                  20:0] word,
    input  wire                          cap_valid,
    input  wire [                   1:0] cap_beat,
    input  wire [                   1:0] cap_block,
    input  wire                          cap_pol,
    // Window samples outside 42 to 213 are not kept
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [256/BLOCK_BEATS*14-1:0] cap_re,
    input  wire [256/BLOCK_BEATS*14-1:0] cap_im,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                          start,
    output wire                          ready,
    output reg                           done,
    output wire [             39*10-1:0] tap_index,
    output wire [          12*13*14-1:0] taps_re,
    output wire [          12*13*14-1:0] taps_im
);

  `include "rk_upd_hest_tab.vh"

  localparam WORD_W = 14;
  localparam BF = 256 / BLOCK_BEATS;
  localparam SAMPLES = 492;
  localparam PADDED = 523;
  localparam WINDOW = 41;
  localparam COARSE = 75;
  localparam LAGS = 13;
  localparam TERMS = 8;
  localparam PHASE_W = 25;
  localparam ACC_W = 22;
  localparam PIPE = 9;
  localparam SYMBOL_DELAY = 5;
  localparam [3:0] LAST_CHUNK = 4'd9;
  localparam [5:0] LAST_OFFSET = 6'd40;
  localparam [PHASE_W-1:0] PHASE_HALF = 25'd16384;

  genvar entry;
  genvar lane;
  genvar train;
  genvar lag;
  genvar term;

  // Sample buffers, index j + 6
  reg  [SAMPLES*WORD_W-1:0] buf_x_re;
  reg  [SAMPLES*WORD_W-1:0] buf_x_im;
  reg  [SAMPLES*WORD_W-1:0] buf_y_re;
  reg  [SAMPLES*WORD_W-1:0] buf_y_im;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     BF*WORD_W-1:0] cap_conj_im;
  /* verilator lint_on UNUSEDSIGNAL */

  // Preparation
  reg                       prep_run_reg;
  reg  [               5:0] prep_count_reg;
  reg  [       PHASE_W-1:0] offset_acc_reg;
  reg  [       PHASE_W-1:0] kappa_acc_reg;
  reg  [WINDOW*PHASE_W-1:0] offset_reg;
  reg  [         39*10-1:0] kappa_reg;
  reg  [       PHASE_W-1:0] word3_reg;
  reg  [               5:0] third_reg;
  reg  [               1:0] rest_reg;
  reg  [       PHASE_W-1:0] base_half_reg;
  reg  [       PHASE_W-1:0] extra_reg       [0:2];
  reg  [       PHASE_W-1:0] base_phase_reg  [0:2];
  reg  [               6:0] first_a_reg     [0:2];
  reg  [               1:0] first_n_reg     [0:2];
  // Only the quotient bits of the product and the low 25 bits of the phase are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              12:0] third_product;
  wire [       PHASE_W+9:0] base_product;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [               9:0] base_lag;
  wire [       PHASE_W-1:0] word_ext;

  // Pass control
  reg                       run_reg;
  reg                       pol_reg;
  reg  [               1:0] phase_reg;
  reg  [               3:0] chunk_reg;
  reg  [               6:0] a_reg;
  reg  [       PHASE_W-1:0] phase_acc_reg;
  reg  [             479:0] train_x_reg;
  reg  [             479:0] train_y_reg;
  wire                      last_pass;
  wire                      pass_end;
  wire                      pass_load;
  wire [               1:0] load_phase;

  // Window pipeline
  reg  [ COARSE*WORD_W-1:0] coarse_re_reg;
  reg  [ COARSE*WORD_W-1:0] coarse_im_reg;
  reg  [               2:0] fine_a_reg;
  reg  [               1:0] fine_phase_reg;
  reg  [ WINDOW*WORD_W-1:0] win_re_reg;
  reg  [ WINDOW*WORD_W-1:0] win_im_reg;
  // The rounding drops the low 15 bits of each angle
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [WINDOW*PHASE_W-1:0] angle_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  // The shifted buffers are cut to the window
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ PADDED*WORD_W-1:0] coarse_re;
  wire [ PADDED*WORD_W-1:0] coarse_im;
  wire [ COARSE*WORD_W-1:0] fine_re;
  wire [ COARSE*WORD_W-1:0] fine_im;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [ WINDOW*WORD_W-1:0] rot_re_reg;
  reg  [ WINDOW*WORD_W-1:0] rot_im_reg;
  wire [ WINDOW*WORD_W-1:0] derot_re;
  wire [ WINDOW*WORD_W-1:0] derot_im;
  wire [     2*TERMS*2-1:0] symbols;
  wire [     2*TERMS*2-1:0] symbols_late;
  wire                      pipe_valid;
  wire                      pipe_first;
  wire                      pipe_last;
  wire                      pipe_pol;
  wire [               1:0] pipe_phase;
  reg                       store_reg;
  reg                       store_pol_reg;
  reg  [               1:0] store_phase_reg;
  reg                       store_last_reg;

  // Tap store, index ((pol*2 + train)*3 + phase)*13 + lag
  reg  [12*LAGS*WORD_W-1:0] taps_re_reg;
  reg  [12*LAGS*WORD_W-1:0] taps_im_reg;

  assign tap_index = kappa_reg;
  assign ready = !prep_run_reg;

  // Conjugate the transform output
  generate
    for (lane = 0; lane < BF; lane = lane + 1) begin : g_conj
      wire [WORD_W-1:0] value;
      assign value = cap_im[lane*WORD_W+:WORD_W];
      assign cap_conj_im[lane*WORD_W+:WORD_W] = (value == 14'h2000) ? 14'h1FFF : (~value + 14'd1);
    end
  endgenerate

  // Capture window sample 48 + j - 160 q of block q as entry j + 6
  generate
    for (entry = 0; entry < SAMPLES; entry = entry + 1) begin : g_capture
      localparam integer J = entry - 6;
      localparam integer Q = (J < 160) ? 0 : ((J < 320) ? 1 : 2);
      localparam integer N = 48 + J - 160 * Q;
      localparam integer BEAT_INT = N % BLOCK_BEATS;
      localparam integer ELEM = N / BLOCK_BEATS;
      localparam [1:0] BLOCK = Q[1:0];
      localparam [1:0] BEAT = BEAT_INT[1:0];
      always @(posedge clk) begin
        if (cap_valid && (cap_block == BLOCK) && (cap_beat == BEAT)) begin
          if (cap_pol) begin
            buf_y_re[entry*WORD_W+:WORD_W] <= cap_re[ELEM*WORD_W+:WORD_W];
            buf_y_im[entry*WORD_W+:WORD_W] <= cap_conj_im[ELEM*WORD_W+:WORD_W];
          end else begin
            buf_x_re[entry*WORD_W+:WORD_W] <= cap_re[ELEM*WORD_W+:WORD_W];
            buf_x_im[entry*WORD_W+:WORD_W] <= cap_conj_im[ELEM*WORD_W+:WORD_W];
          end
        end
      end
    end
  endgenerate

  // Split the frame symbol into thirds; f * 43 >> 7 equals f / 3 below 128
  assign third_product = ({6'd0, frame_sym} << 5) + ({6'd0, frame_sym} << 3) +
      ({6'd0, frame_sym} << 1) + {6'd0, frame_sym};
  assign base_lag = {2'd0, third_reg, 2'b00} - 10'd6;
  assign word_ext = {{4{word[20]}}, word};

  // Phase of sample j = 4 f/3 - 6, that is 3 w j
  rk_mul #(
      .A_W(PHASE_W),
      .B_W(10)
  ) u_base (
      .clk(clk),
      .a  (word3_reg),
      .b  (base_lag),
      .p  (base_product)
  );

  // Step the sample offsets 3 w k and the tap offsets w m
  always @(posedge clk) begin
    if (!rst_n) begin
      prep_run_reg   <= 1'b0;
      prep_count_reg <= 6'd0;
    end else if (abort) begin
      prep_run_reg <= 1'b0;
    end else if (prepare) begin
      prep_run_reg   <= 1'b1;
      prep_count_reg <= 6'd0;
    end else if (prep_run_reg) begin
      prep_count_reg <= prep_count_reg + 6'd1;
      if (prep_count_reg == LAST_OFFSET) begin
        prep_run_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (prepare) begin
      word3_reg      <= word_ext + {word_ext[PHASE_W-2:0], 1'b0};
      offset_acc_reg <= {PHASE_W{1'b0}};
      kappa_acc_reg  <= {PHASE_W{1'b0}} - {word_ext[PHASE_W-5:0], 4'd0};
      third_reg      <= third_product[12:7];
    end else if (prep_run_reg) begin
      offset_acc_reg <= offset_acc_reg + word3_reg;
      if (prep_count_reg == 6'd0) begin
        kappa_acc_reg <= kappa_acc_reg - {word_ext[PHASE_W-3:0], 2'd0};
        rest_reg      <= frame_sym[1:0] - ({third_reg[0], 1'b0} + third_reg[1:0]);
      end else begin
        kappa_acc_reg <= kappa_acc_reg + word_ext;
      end
    end
  end

  generate
    for (lane = 0; lane < WINDOW; lane = lane + 1) begin : g_offset
      localparam [5:0] LANE = lane;
      always @(posedge clk) begin
        if (prep_run_reg && (prep_count_reg == LANE)) begin
          offset_reg[lane*PHASE_W+:PHASE_W] <= offset_acc_reg;
        end
      end
    end

    // Tap rotation index of m = lane - 20, written at count lane + 1
    for (lane = 0; lane < 39; lane = lane + 1) begin : g_kappa
      localparam [5:0] LANE = lane + 1;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PHASE_W-1:0] rounded;
      /* verilator lint_on UNUSEDSIGNAL */
      assign rounded = kappa_acc_reg + PHASE_HALF;
      always @(posedge clk) begin
        if (prep_run_reg && (prep_count_reg == LANE)) begin
          kappa_reg[lane*10+:10] <= rounded[24:15];
        end
      end
    end
  endgenerate

  // First a, training start and phase of each polyphase
  always @(posedge clk) begin
    if (prep_run_reg && (prep_count_reg == 6'd4)) begin
      first_a_reg[0] <= {1'b0, third_reg} + {6'd0, rest_reg > 2'd0};
      first_a_reg[1] <= {1'b0, third_reg} + {6'd0, rest_reg > 2'd1};
      first_a_reg[2] <= {1'b0, third_reg};
      first_n_reg[0] <= (rest_reg > 2'd0) ? (2'd3 - rest_reg) : 2'd0;
      first_n_reg[1] <= (rest_reg > 2'd1) ? 2'd2 : (2'd1 - rest_reg);
      first_n_reg[2] <= 2'd2 - rest_reg;
      base_half_reg <= base_product[PHASE_W-1:0] + PHASE_HALF;
      extra_reg[0] <= (rest_reg > 2'd0) ? {word3_reg[PHASE_W-3:0], 2'b00} : {PHASE_W{1'b0}};
      extra_reg[1]   <= word3_reg + ((rest_reg > 2'd1) ? {word3_reg[PHASE_W-3:0], 2'b00} : {PHASE_W{1'b0}});
      extra_reg[2] <= {word3_reg[PHASE_W-2:0], 1'b0};
    end
    if (prep_run_reg && (prep_count_reg == 6'd5)) begin
      base_phase_reg[0] <= base_half_reg + extra_reg[0];
      base_phase_reg[1] <= base_half_reg + extra_reg[1];
      base_phase_reg[2] <= base_half_reg + extra_reg[2];
    end
  end

  // Run six passes of ten chunks, X then Y, phases 0 to 2
  assign last_pass = pol_reg && (phase_reg == 2'd2);
  assign pass_end  = chunk_reg == LAST_CHUNK;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg   <= 1'b0;
      pol_reg   <= 1'b0;
      phase_reg <= 2'd0;
      chunk_reg <= 4'd0;
    end else if (abort) begin
      run_reg <= 1'b0;
    end else if (start && !run_reg) begin
      run_reg   <= 1'b1;
      pol_reg   <= 1'b0;
      phase_reg <= 2'd0;
      chunk_reg <= 4'd0;
    end else if (run_reg) begin
      if (pass_end) begin
        chunk_reg <= 4'd0;
        if (last_pass) begin
          run_reg <= 1'b0;
        end
        if (phase_reg == 2'd2) begin
          phase_reg <= 2'd0;
          pol_reg   <= 1'b1;
        end else begin
          phase_reg <= phase_reg + 2'd1;
        end
      end else begin
        chunk_reg <= chunk_reg + 4'd1;
      end
    end
  end

  // Load a pass, or step a chunk by 8 symbols, 32 samples and 24 training symbols
  assign pass_load  = (start && !run_reg) || (run_reg && pass_end && !last_pass);
  assign load_phase = (!run_reg || (phase_reg == 2'd2)) ? 2'd0 : (phase_reg + 2'd1);

  always @(posedge clk) begin
    if (pass_load) begin
      a_reg         <= first_a_reg[load_phase];
      phase_acc_reg <= base_phase_reg[load_phase];
      train_x_reg   <= `RK_TRAIN_X >> {first_n_reg[load_phase], 1'b0};
      train_y_reg   <= `RK_TRAIN_Y >> {first_n_reg[load_phase], 1'b0};
    end else if (run_reg) begin
      a_reg         <= a_reg + 7'd8;
      phase_acc_reg <= phase_acc_reg + {word3_reg[PHASE_W-6:0], 5'd0};
      train_x_reg   <= train_x_reg >> 48;
      train_y_reg   <= train_y_reg >> 48;
    end
  end

  // Training symbols 3i of the chunk
  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_symbols
      assign symbols[term*2+:2] = train_x_reg[term*6+:2];
      assign symbols[(TERMS+term)*2+:2] = train_y_reg[term*6+:2];
    end
  endgenerate

  // Select 75 samples from a multiple of 32, then 41 from 4 a_lo + phase
  assign coarse_re = (pol_reg ? {{(PADDED - SAMPLES) * WORD_W{1'b0}}, buf_y_re} :
      {{(PADDED - SAMPLES) * WORD_W{1'b0}}, buf_x_re}) >> (a_reg[6:3] * 32 * WORD_W);
  assign coarse_im = (pol_reg ? {{(PADDED - SAMPLES) * WORD_W{1'b0}}, buf_y_im} :
      {{(PADDED - SAMPLES) * WORD_W{1'b0}}, buf_x_im}) >> (a_reg[6:3] * 32 * WORD_W);

  always @(posedge clk) begin
    coarse_re_reg  <= coarse_re[COARSE*WORD_W-1:0];
    coarse_im_reg  <= coarse_im[COARSE*WORD_W-1:0];
    fine_a_reg     <= a_reg[2:0];
    fine_phase_reg <= phase_reg;
  end

  assign fine_re = coarse_re_reg >> (({fine_a_reg, 2'b00} + {3'd0, fine_phase_reg}) * WORD_W);
  assign fine_im = coarse_im_reg >> (({fine_a_reg, 2'b00} + {3'd0, fine_phase_reg}) * WORD_W);

  always @(posedge clk) begin
    win_re_reg <= fine_re[WINDOW*WORD_W-1:0];
    win_im_reg <= fine_im[WINDOW*WORD_W-1:0];
  end

  // Angle of each window sample, then its rotation from the table
  generate
    for (lane = 0; lane < WINDOW; lane = lane + 1) begin : g_rotate
      wire [ 9:0] index;
      wire [13:0] cosine;
      wire [13:0] sine;
      wire [13:0] neg_cosine;
      wire [13:0] neg_sine;

      always @(posedge clk) begin
        angle_reg[lane*PHASE_W+:PHASE_W] <= phase_acc_reg + offset_reg[lane*PHASE_W+:PHASE_W];
      end

      assign index = angle_reg[lane*PHASE_W+15+:10];
      assign cosine = rk_upd_rot_quarter({1'b0, index[7:0]});
      assign sine = rk_upd_rot_quarter(9'd256 - {1'b0, index[7:0]});
      assign neg_cosine = ~cosine + 14'd1;
      assign neg_sine = ~sine + 14'd1;

      // Store the conjugate rotation for the derotation
      always @(posedge clk) begin
        case (index[9:8])
          2'd0: begin
            rot_re_reg[lane*WORD_W+:WORD_W] <= cosine;
            rot_im_reg[lane*WORD_W+:WORD_W] <= neg_sine;
          end
          2'd1: begin
            rot_re_reg[lane*WORD_W+:WORD_W] <= neg_sine;
            rot_im_reg[lane*WORD_W+:WORD_W] <= neg_cosine;
          end
          2'd2: begin
            rot_re_reg[lane*WORD_W+:WORD_W] <= neg_cosine;
            rot_im_reg[lane*WORD_W+:WORD_W] <= sine;
          end
          default: begin
            rot_re_reg[lane*WORD_W+:WORD_W] <= sine;
            rot_im_reg[lane*WORD_W+:WORD_W] <= cosine;
          end
        endcase
      end

      rk_cmul #(
          .A_W  (WORD_W),
          .B_W  (WORD_W),
          .OUT_W(WORD_W),
          .SHIFT(12)
      ) u_derotate (
          .clk (clk),
          .a_re(win_re_reg[lane*WORD_W+:WORD_W]),
          .a_im(win_im_reg[lane*WORD_W+:WORD_W]),
          .b_re(rot_re_reg[lane*WORD_W+:WORD_W]),
          .b_im(rot_im_reg[lane*WORD_W+:WORD_W]),
          .p_re(derot_re[lane*WORD_W+:WORD_W]),
          .p_im(derot_im[lane*WORD_W+:WORD_W])
      );
    end
  endgenerate

  // Control and training symbols follow the window to the products
  rk_delay_ctl #(
      .WIDTH(6),
      .DEPTH(PIPE)
  ) u_pipe_ctl (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({run_reg, chunk_reg == 4'd0, pass_end, pol_reg, phase_reg}),
      .out_data({pipe_valid, pipe_first, pipe_last, pipe_pol, pipe_phase})
  );

  rk_delay #(
      .WIDTH(2 * TERMS * 2),
      .DEPTH(SYMBOL_DELAY)
  ) u_symbol_delay (
      .clk     (clk),
      .in_data (symbols),
      .out_data(symbols_late)
  );

  // Correlate each lag with both trainings: products, three add levels, accumulate
  generate
    for (train = 0; train < 2; train = train + 1) begin : g_train
      for (lag = 0; lag < LAGS; lag = lag + 1) begin : g_lag
        reg signed [      15:0] prod_re_reg [0:TERMS-1];
        reg signed [      15:0] prod_im_reg [0:TERMS-1];
        reg signed [      16:0] sum4_re_reg [      0:3];
        reg signed [      16:0] sum4_im_reg [      0:3];
        reg signed [      17:0] sum2_re_reg [      0:1];
        reg signed [      17:0] sum2_im_reg [      0:1];
        reg signed [      18:0] sum1_re_reg;
        reg signed [      18:0] sum1_im_reg;
        reg signed [ ACC_W-1:0] acc_re_reg;
        reg signed [ ACC_W-1:0] acc_im_reg;
        wire       [WORD_W-1:0] tap_re;
        wire       [WORD_W-1:0] tap_im;

        for (term = 0; term < TERMS; term = term + 1) begin : g_term
          wire signed [WORD_W-1:0] d_re;
          wire signed [WORD_W-1:0] d_im;
          wire                     bit_i;
          wire                     bit_q;
          assign d_re  = derot_re[(4*term+lag)*WORD_W+:WORD_W];
          assign d_im  = derot_im[(4*term+lag)*WORD_W+:WORD_W];
          assign bit_i = symbols_late[(train*TERMS+term)*2];
          assign bit_q = symbols_late[(train*TERMS+term)*2+1];

          // Multiply by the conjugate training symbol
          always @(posedge clk) begin
            prod_re_reg[term] <= (bit_i ? -{{2{d_re[WORD_W-1]}}, d_re} : {{2{d_re[WORD_W-1]}}, d_re}) +
                (bit_q ? -{{2{d_im[WORD_W-1]}}, d_im} : {{2{d_im[WORD_W-1]}}, d_im});
            prod_im_reg[term] <= (bit_i ? -{{2{d_im[WORD_W-1]}}, d_im} : {{2{d_im[WORD_W-1]}}, d_im}) +
                (bit_q ? {{2{d_re[WORD_W-1]}}, d_re} : -{{2{d_re[WORD_W-1]}}, d_re});
          end
        end

        always @(posedge clk) begin
          sum4_re_reg[0] <= prod_re_reg[0] + prod_re_reg[1];
          sum4_re_reg[1] <= prod_re_reg[2] + prod_re_reg[3];
          sum4_re_reg[2] <= prod_re_reg[4] + prod_re_reg[5];
          sum4_re_reg[3] <= prod_re_reg[6] + prod_re_reg[7];
          sum4_im_reg[0] <= prod_im_reg[0] + prod_im_reg[1];
          sum4_im_reg[1] <= prod_im_reg[2] + prod_im_reg[3];
          sum4_im_reg[2] <= prod_im_reg[4] + prod_im_reg[5];
          sum4_im_reg[3] <= prod_im_reg[6] + prod_im_reg[7];
          sum2_re_reg[0] <= sum4_re_reg[0] + sum4_re_reg[1];
          sum2_re_reg[1] <= sum4_re_reg[2] + sum4_re_reg[3];
          sum2_im_reg[0] <= sum4_im_reg[0] + sum4_im_reg[1];
          sum2_im_reg[1] <= sum4_im_reg[2] + sum4_im_reg[3];
          sum1_re_reg    <= sum2_re_reg[0] + sum2_re_reg[1];
          sum1_im_reg    <= sum2_im_reg[0] + sum2_im_reg[1];
        end

        always @(posedge clk) begin
          if (pipe_valid) begin
            acc_re_reg <= (pipe_first ? {ACC_W{1'b0}} : acc_re_reg) + {{(ACC_W - 19) {sum1_re_reg[18]}}, sum1_re_reg};
            acc_im_reg <= (pipe_first ? {ACC_W{1'b0}} : acc_im_reg) + {{(ACC_W - 19) {sum1_im_reg[18]}}, sum1_im_reg};
          end
        end

        // Round the finished sum to a tap
        rk_rsat #(
            .IN_W (ACC_W),
            .OUT_W(WORD_W),
            .SHIFT(7)
        ) u_tap_re (
            .in_value (acc_re_reg),
            .out_value(tap_re),
            .overflow ()
        );

        rk_rsat #(
            .IN_W (ACC_W),
            .OUT_W(WORD_W),
            .SHIFT(7)
        ) u_tap_im (
            .in_value (acc_im_reg),
            .out_value(tap_im),
            .overflow ()
        );

        for (entry = 0; entry < 6; entry = entry + 1) begin : g_store
          localparam integer POL = entry / 3;
          localparam integer PHASE = entry % 3;
          localparam integer SLOT = ((POL * 2 + train) * 3 + PHASE) * LAGS + lag;
          always @(posedge clk) begin
            if (store_reg && (store_pol_reg == POL[0]) && (store_phase_reg == PHASE[1:0])) begin
              taps_re_reg[SLOT*WORD_W+:WORD_W] <= tap_re;
              taps_im_reg[SLOT*WORD_W+:WORD_W] <= tap_im;
            end
          end
        end
      end
    end
  endgenerate

  // Store the taps in the cycle after a pass ends
  always @(posedge clk) begin
    if (!rst_n) begin
      store_reg       <= 1'b0;
      store_pol_reg   <= 1'b0;
      store_phase_reg <= 2'd0;
      store_last_reg  <= 1'b0;
      done            <= 1'b0;
    end else begin
      store_reg       <= pipe_valid && pipe_last;
      store_pol_reg   <= pipe_pol;
      store_phase_reg <= pipe_phase;
      store_last_reg  <= pipe_valid && pipe_last && pipe_pol && (pipe_phase == 2'd2);
      done            <= store_last_reg;
    end
  end

  assign taps_re = taps_re_reg;
  assign taps_im = taps_im_reg;

endmodule
