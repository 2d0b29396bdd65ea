// Timing turn of the training weights

`include "rk_defs.vh"
`include "rk_cpr_tab.vh"

module rk_upd_hest_advance #(
    parameter BLOCK_BEATS = 4,
    parameter TURN_BINS   = 32 / BLOCK_BEATS,
    parameter GROUP_W     = (BLOCK_BEATS == 1) ? 3 : ((BLOCK_BEATS == 2) ? 4 : 5)
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      start,
    input  wire [               7:0] start_tag,
    input  wire                      abort,
    input  wire [               9:0] distance,
    input  wire                      ready,
    input  wire                      phase_valid,
    input  wire [               7:0] phase_tag,
    input  wire [              19:0] phase,
    output reg                       done,
    output wire [       GROUP_W-1:0] rd_group,
    input  wire [4*TURN_BINS*14-1:0] rd_re,
    input  wire [4*TURN_BINS*14-1:0] rd_im,
    output wire                      wr_valid,
    output wire [       GROUP_W-1:0] wr_group,
    output wire [4*TURN_BINS*14-1:0] wr_re,
    output wire [4*TURN_BINS*14-1:0] wr_im
);

  localparam WORD_W = 14;
  localparam PHASE_W = 20;
  localparam STORE_W = 8 + PHASE_W;
  localparam D_W = 13;
  localparam STEP_W = 18;
  localparam NU_W = 8;
  localparam [GROUP_W-1:0] LAST_GROUP = {GROUP_W{1'b1}};
  localparam [9:0] EFFECT = `RK_EP_HEST;
  localparam [9:0] SWAP_BACK = 10'd64;
  localparam [9:0] LAST_REPORT = EFFECT - SWAP_BACK;
  localparam [7:0] FIRST_OFFSET = 8'd32;
  localparam [7:0] LAST_OFFSET = LAST_REPORT[7:0];
  localparam [9:0] LAST_FROM = EFFECT - 10'd128;
  localparam [21:0] TURN_STEP = 22'd1398101;
  localparam [PHASE_W-1:0] LIMIT_HIGH = 20'd4095;
  localparam [PHASE_W-1:0] LIMIT_LOW = 20'hFF001;
  localparam [2:0] SETUP_CYCLES = 3'd3;
  localparam ISSUE_TO_WRITE = 8;
  localparam [14*256-1:0] ROT_COS = `RK_CPR_ROT_C;
  localparam [14*256-1:0] ROT_SIN = `RK_CPR_ROT_S;

  genvar lane;
  genvar entry;

  // Report store by tag bits 5 to 0, with the tag beside each entry
  reg  [       63:0] filled_reg;
  reg                filled_hit_reg;
  wire [STORE_W-1:0] stored;
  wire [        5:0] lookup_slot;

  assign lookup_slot = start_tag[5:0] + FIRST_OFFSET[5:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      filled_reg <= 64'd0;
    end else if (phase_valid) begin
      filled_reg[phase_tag[5:0]] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      filled_hit_reg <= filled_reg[lookup_slot];
    end
  end

  rk_ram #(
      .WIDTH (STORE_W),
      .ADDR_W(6)
  ) u_store (
      .clk    (clk),
      .wr_en  (phase_valid),
      .wr_addr(phase_tag[5:0]),
      .wr_data({phase_tag, phase}),
      .rd_en  (start),
      .rd_addr(lookup_slot),
      .rd_data(stored)
  );

  // Take U_r from the store or when it arrives, and U_s when it arrives
  reg                active_reg;
  reg                lookup_reg;
  reg  [        7:0] ref_tag_reg;
  reg                first_valid_reg;
  reg                last_valid_reg;
  reg  [PHASE_W-1:0] first_reg;
  reg  [PHASE_W-1:0] last_reg;
  wire [        7:0] first_tag;
  wire               first_arrive;
  wire               first_found;
  wire               last_arrive;

  assign first_tag = (start ? start_tag : ref_tag_reg) + FIRST_OFFSET;
  assign first_arrive = phase_valid && (phase_tag == first_tag) && (start || (active_reg && !first_valid_reg));
  assign first_found = lookup_reg && filled_hit_reg && (stored[STORE_W-1:PHASE_W] == ref_tag_reg + FIRST_OFFSET);

  // The report of block r + P_H - 64 carries the tag of block r, so the distance keeps out the
  // report of block r + 256
  assign last_arrive = phase_valid && active_reg && !start && !last_valid_reg &&
      (phase_tag == ref_tag_reg + LAST_OFFSET) && (distance >= LAST_FROM);

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg      <= 1'b0;
      lookup_reg      <= 1'b0;
      first_valid_reg <= 1'b0;
      last_valid_reg  <= 1'b0;
    end else begin
      lookup_reg <= start;
      if (start) begin
        active_reg      <= 1'b1;
        first_valid_reg <= first_arrive;
        last_valid_reg  <= 1'b0;
      end else if (abort) begin
        active_reg <= 1'b0;
      end else begin
        if (!first_valid_reg && (first_found || first_arrive)) begin
          first_valid_reg <= 1'b1;
        end
        if (last_arrive) begin
          last_valid_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      ref_tag_reg <= start_tag;
    end
    if (start) begin
      first_reg <= phase;
    end else if (!first_valid_reg && first_found) begin
      first_reg <= stored[PHASE_W-1:0];
    end else if (!first_valid_reg && first_arrive) begin
      first_reg <= phase;
    end
    if (last_arrive) begin
      last_reg <= phase;
    end
  end

  // Difference of the reports, limited to one cycle of the Godard phase
  reg  [PHASE_W-1:0] diff_reg;
  reg  [    D_W-1:0] d_reg;
  // The top product bits are sign copies and the low ones only round
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   D_W+21:0] step_prod;
  wire [   D_W+21:0] step_round;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [ STEP_W-1:0] step_reg;

  always @(posedge clk) begin
    diff_reg <= last_reg - first_reg;
  end

  always @(posedge clk) begin
    if (!diff_reg[PHASE_W-1] && (diff_reg > LIMIT_HIGH)) begin
      d_reg <= LIMIT_HIGH[D_W-1:0];
    end else if (diff_reg[PHASE_W-1] && (diff_reg < LIMIT_LOW)) begin
      d_reg <= LIMIT_LOW[D_W-1:0];
    end else begin
      d_reg <= diff_reg[D_W-1:0];
    end
  end

  // Step of the table index per bin, s = rnd_16(D * 1398101)
  rk_mul #(
      .A_W(D_W),
      .B_W(22)
  ) u_step (
      .clk(clk),
      .a  (d_reg),
      .b  (TURN_STEP),
      .p  (step_prod)
  );

  assign step_round = step_prod + {{(D_W + 6) {1'b0}}, 1'b1, 15'd0};

  always @(posedge clk) begin
    step_reg <= step_round[16+:STEP_W];
  end

  // Sequence the pass once both reports are in and the weights are formed
  reg                setup_reg;
  reg  [        2:0] setup_count_reg;
  reg                run_reg;
  reg                started_reg;
  reg  [GROUP_W-1:0] group_reg;
  wire               issue_valid;
  wire [GROUP_W-1:0] issue_group;
  wire               both;

  assign both = first_valid_reg && last_valid_reg && active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      setup_reg       <= 1'b0;
      setup_count_reg <= 3'd0;
      run_reg         <= 1'b0;
      started_reg     <= 1'b0;
      group_reg       <= {GROUP_W{1'b0}};
    end else if (start || abort) begin
      setup_reg       <= 1'b0;
      setup_count_reg <= 3'd0;
      run_reg         <= 1'b0;
      started_reg     <= 1'b0;
    end else begin
      if (both && !setup_reg) begin
        setup_count_reg <= setup_count_reg + 3'd1;
        if (setup_count_reg == SETUP_CYCLES) begin
          setup_reg <= 1'b1;
        end
      end
      if (setup_reg && ready && !started_reg) begin
        started_reg <= 1'b1;
        run_reg     <= 1'b1;
        group_reg   <= {GROUP_W{1'b0}};
      end else if (run_reg) begin
        group_reg <= group_reg + {{(GROUP_W - 1) {1'b0}}, 1'b1};
        if (group_reg == LAST_GROUP) begin
          run_reg <= 1'b0;
        end
      end
    end
  end

  assign issue_valid = run_reg && !abort;
  assign issue_group = group_reg;
  assign rd_group = group_reg;

  // Write back only for the estimate that issued the group
  wire written;

  rk_delay_ctl #(
      .WIDTH(1 + GROUP_W),
      .DEPTH(ISSUE_TO_WRITE)
  ) u_issue (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({issue_valid, issue_group}),
      .out_data({written, wr_group})
  );

  assign wr_valid = written && active_reg;

  always @(posedge clk) begin
    if (!rst_n || start || abort) begin
      done <= 1'b0;
    end else if (wr_valid && (wr_group == LAST_GROUP)) begin
      done <= 1'b1;
    end
  end

  // Turn every bin of the group, all four entries with the index of the bin
  generate
    for (lane = 0; lane < TURN_BINS; lane = lane + 1) begin : g_bin
      localparam [NU_W-1:0] LANE = lane;
      wire [       NU_W-1:0] nu;
      // Only bits 23 to 14 of nu s reach the index
      /* verilator lint_off UNUSEDSIGNAL */
      wire [NU_W+STEP_W-1:0] index_prod;
      wire [           23:0] index_round;
      /* verilator lint_on UNUSEDSIGNAL */
      reg  [            9:0] index_reg;
      reg  [     WORD_W-1:0] cos_reg;
      reg  [     WORD_W-1:0] sin_reg;
      reg  [            1:0] quarter_reg;
      reg  [     WORD_W-1:0] cos_late_reg;
      reg  [     WORD_W-1:0] sin_late_reg;

      // Bins 128 to 255 count as negative frequencies, which their eight bits already read as
      assign nu = {issue_group, LANE[NU_W-GROUP_W-1:0]};

      rk_mul #(
          .A_W(NU_W),
          .B_W(STEP_W)
      ) u_index (
          .clk(clk),
          .a  (nu),
          .b  (step_reg),
          .p  (index_prod)
      );

      assign index_round = index_prod[23:0] + 24'h002000;

      always @(posedge clk) begin
        index_reg <= index_round[14+:10];
      end

      always @(posedge clk) begin
        cos_reg      <= ROT_COS[index_reg[7:0]*14+:14];
        sin_reg      <= ROT_SIN[index_reg[7:0]*14+:14];
        quarter_reg  <= index_reg[9:8];
        cos_late_reg <= cos_reg;
        sin_late_reg <= sin_reg;
      end

      for (entry = 0; entry < 4; entry = entry + 1) begin : g_entry
        localparam integer AT = (entry * TURN_BINS + lane) * WORD_W;
        wire        [WORD_W-1:0] u_re;
        wire        [WORD_W-1:0] u_im;
        wire signed [WORD_W-1:0] neg_re;
        wire signed [WORD_W-1:0] neg_im;
        reg         [WORD_W-1:0] v_re_reg;
        reg         [WORD_W-1:0] v_im_reg;

        // Bring the weight level with its table entry
        rk_delay #(
            .WIDTH(2 * WORD_W),
            .DEPTH(3)
        ) u_align (
            .clk     (clk),
            .in_data ({rd_re[AT+:WORD_W], rd_im[AT+:WORD_W]}),
            .out_data({u_re, u_im})
        );

        // Turn by whole quarters first
        // Three quarter turns negate the real part twice, so -8192 comes back as -8191
        assign neg_re = (u_re == 14'h2000) ? 14'sd8191 : -$signed(u_re);
        assign neg_im = (u_im == 14'h2000) ? 14'sd8191 : -$signed(u_im);

        always @(posedge clk) begin
          case (quarter_reg)
            2'd0: begin
              v_re_reg <= u_re;
              v_im_reg <= u_im;
            end
            2'd1: begin
              v_re_reg <= neg_im;
              v_im_reg <= u_re;
            end
            2'd2: begin
              v_re_reg <= neg_re;
              v_im_reg <= neg_im;
            end
            default: begin
              v_re_reg <= (u_im == 14'h2000) ? 14'h2001 : u_im;
              v_im_reg <= neg_re;
            end
          endcase
        end

        rk_cmul #(
            .A_W  (WORD_W),
            .B_W  (WORD_W),
            .OUT_W(WORD_W),
            .SHIFT(12)
        ) u_turn (
            .clk (clk),
            .a_re(v_re_reg),
            .a_im(v_im_reg),
            .b_re(cos_late_reg),
            .b_im(sin_late_reg),
            .p_re(wr_re[AT+:WORD_W]),
            .p_im(wr_im[AT+:WORD_W])
        );
      end
    end
  endgenerate

endmodule
