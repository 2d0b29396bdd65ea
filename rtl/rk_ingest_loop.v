// Correction loop states

module rk_ingest_loop (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  5:0] first,
    input  wire         cfg_dc_en,
    input  wire         cfg_iq_en,
    input  wire         cfg_gain_en,
    input  wire [  3:0] cfg_dc_shift,
    input  wire [  3:0] cfg_iq_shift,
    input  wire [  3:0] cfg_gain_shift,
    input  wire         dc_valid,
    input  wire [ 87:0] dc_sum,
    input  wire         meas_valid,
    input  wire [ 57:0] corr_sum,
    input  wire [115:0] power_sum,
    output wire [ 51:0] dc_applied,
    output wire [ 27:0] rho_applied,
    output wire [ 59:0] gain_applied
);

  parameter EP = 32;
  localparam INDEX_W = 5;
  localparam DC_SUM_W = 22;
  localparam M_W = 29;
  localparam DC_W = 21;
  localparam RHO_W = 22;
  localparam GAIN_W = 25;
  localparam ERR_W = 29;
  localparam [ERR_W-1:0] POWER_TARGET = 29'd3271840;
  localparam [GAIN_W-1:0] GAIN_RESET = 25'd2097152;
  localparam [INDEX_W-1:0] LAST_INDEX = 5'd31;

  genvar lane;
  genvar pol;

  // Round half up after a right shift of 0 to 15
  function automatic [M_W-1:0] round_shift;
    input [M_W-1:0] value;
    input [3:0] shift;
    reg [M_W:0] sum;
    // The top bit of the shifted sum is a sign copy
    /* verilator lint_off UNUSEDSIGNAL */
    reg [M_W:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      if (shift == 4'd0) begin
        round_shift = value;
      end else begin
        sum = {value[M_W-1], value} + ({{M_W{1'b0}}, 1'b1} << (shift - 1'b1));
        shifted = $signed(sum) >>> shift;
        round_shift = shifted[M_W-1:0];
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // Group counters and rings of measured sums

  reg  [INDEX_W-1:0] read_group_reg;
  reg                armed_reg;
  reg  [INDEX_W-1:0] dc_write_reg;
  reg  [INDEX_W-1:0] meas_write_reg;
  reg                err_valid_reg;
  reg  [INDEX_W-1:0] err_write_reg;

  wire [INDEX_W-1:0] read_index = first[0] ? read_group_reg + 1'b1 : read_group_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_group_reg <= {INDEX_W{1'b0}};
      armed_reg      <= 1'b0;
      dc_write_reg   <= {INDEX_W{1'b0}};
      meas_write_reg <= {INDEX_W{1'b0}};
      err_valid_reg  <= 1'b0;
      err_write_reg  <= {INDEX_W{1'b0}};
    end else begin
      if (first[0]) begin
        read_group_reg <= read_group_reg + 1'b1;
        if (read_group_reg == LAST_INDEX) begin
          armed_reg <= 1'b1;
        end
      end
      if (dc_valid) begin
        dc_write_reg <= dc_write_reg + 1'b1;
      end
      if (meas_valid) begin
        meas_write_reg <= meas_write_reg + 1'b1;
      end
      err_valid_reg <= meas_valid;
      err_write_reg <= meas_write_reg;
    end
  end

  // Enables of the group being updated
  reg dc_en_reg;
  reg iq_en_reg;
  reg gain_en_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dc_en_reg   <= 1'b0;
      iq_en_reg   <= 1'b0;
      gain_en_reg <= 1'b0;
    end else if (first[0]) begin
      dc_en_reg   <= cfg_dc_en;
      iq_en_reg   <= cfg_iq_en;
      gain_en_reg <= cfg_gain_en;
    end
  end

  // ---------------------------------------------------------------------
  // DC loop per lane

  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_dc
      reg [DC_SUM_W-1:0] ring_reg[0:EP-1];
      reg [DC_SUM_W-1:0] read_reg;
      reg [M_W-1:0] inc_reg;
      reg signed [DC_W-1:0] state_reg;
      reg [12:0] applied_reg;

      wire signed [M_W:0] state_sum = {{(M_W - DC_W + 1) {state_reg[DC_W-1]}}, state_reg} +
          {inc_reg[M_W-1], inc_reg};
      wire [M_W-1:0] read_wide = {{(M_W - DC_SUM_W) {read_reg[DC_SUM_W-1]}}, read_reg};
      wire [DC_W-9:0] rounded;

      always @(posedge clk) begin
        if (dc_valid) begin
          ring_reg[dc_write_reg] <= dc_sum[lane*DC_SUM_W+:DC_SUM_W];
        end
        read_reg <= ring_reg[read_index];
      end

      // Increment of the group 32 groups back
      always @(posedge clk) begin
        if (first[0]) begin
          inc_reg <= armed_reg ? round_shift(read_wide, cfg_dc_shift) : {M_W{1'b0}};
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg <= {DC_W{1'b0}};
        end else if (first[1]) begin
          if (!dc_en_reg) begin
            state_reg <= {DC_W{1'b0}};
          end else if (state_sum > $signed({{(M_W - DC_W + 2) {1'b0}}, {(DC_W - 1) {1'b1}}})) begin
            state_reg <= {1'b0, {(DC_W - 1) {1'b1}}};
          end else if (state_sum < -$signed(
                  {{(M_W - DC_W + 1) {1'b0}}, 1'b1, {(DC_W - 1) {1'b0}}}
              )) begin
            state_reg <= {1'b1, {(DC_W - 1) {1'b0}}};
          end else begin
            state_reg <= state_sum[DC_W-1:0];
          end
        end
      end

      rk_rsat #(
          .IN_W (DC_W),
          .OUT_W(DC_W - 8),
          .SHIFT(8)
      ) u_round (
          .in_value (state_reg),
          .out_value(rounded),
          .overflow ()
      );

      always @(posedge clk) begin
        if (first[2]) begin
          applied_reg <= rounded;
        end
      end

      assign dc_applied[lane*13+:13] = applied_reg;
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Orthogonalization loop per polarization

  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_rho
      reg [M_W-1:0] ring_reg[0:EP-1];
      reg [M_W-1:0] read_reg;
      reg [M_W-1:0] inc_reg;
      reg signed [RHO_W-1:0] state_reg;
      reg [13:0] applied_reg;
      reg [13:0] applied_d1_reg;

      wire signed [M_W:0] state_sum = {{(M_W - RHO_W + 1) {state_reg[RHO_W-1]}}, state_reg} +
          {inc_reg[M_W-1], inc_reg};
      wire [13:0] rounded;

      always @(posedge clk) begin
        if (meas_valid) begin
          ring_reg[meas_write_reg] <= corr_sum[pol*M_W+:M_W];
        end
        read_reg <= ring_reg[read_index];
      end

      always @(posedge clk) begin
        if (first[0]) begin
          inc_reg <= armed_reg ? round_shift(read_reg, cfg_iq_shift) : {M_W{1'b0}};
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg <= {RHO_W{1'b0}};
        end else if (first[1]) begin
          if (!iq_en_reg) begin
            state_reg <= {RHO_W{1'b0}};
          end else if (state_sum > $signed(
                  {{(M_W - RHO_W + 2) {1'b0}}, {(RHO_W - 1) {1'b1}}}
              )) begin
            state_reg <= {1'b0, {(RHO_W - 1) {1'b1}}};
          end else if (state_sum < -$signed(
                  {{(M_W - RHO_W + 1) {1'b0}}, 1'b1, {(RHO_W - 1) {1'b0}}}
              )) begin
            state_reg <= {1'b1, {(RHO_W - 1) {1'b0}}};
          end else begin
            state_reg <= state_sum[RHO_W-1:0];
          end
        end
      end

      rk_rsat #(
          .IN_W (RHO_W),
          .OUT_W(14),
          .SHIFT(8)
      ) u_round (
          .in_value (state_reg),
          .out_value(rounded),
          .overflow ()
      );

      always @(posedge clk) begin
        if (first[2]) begin
          applied_reg <= rounded;
        end
        if (first[3]) begin
          applied_d1_reg <= applied_reg;
        end
      end

      assign rho_applied[pol*14+:14] = applied_d1_reg;
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Gain loop per lane

  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_gain
      reg [ERR_W-1:0] err_reg;
      reg [ERR_W-1:0] ring_reg[0:EP-1];
      reg [ERR_W-1:0] read_reg;
      reg [M_W-1:0] inc_reg;
      reg [GAIN_W-1:0] state_reg;
      reg [14:0] applied_reg[3:6];

      wire signed [M_W:0] state_sum = {{(M_W - GAIN_W + 1) {1'b0}}, state_reg} +
          {inc_reg[M_W-1], inc_reg};
      wire [14:0] rounded;

      // Store the power error of the group
      always @(posedge clk) begin
        if (meas_valid) begin
          err_reg <= POWER_TARGET - power_sum[lane*M_W+:M_W];
        end
        if (err_valid_reg) begin
          ring_reg[err_write_reg] <= err_reg;
        end
        read_reg <= ring_reg[read_index];
      end

      always @(posedge clk) begin
        if (first[0]) begin
          inc_reg <= armed_reg ? round_shift(read_reg, cfg_gain_shift) : {M_W{1'b0}};
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg <= GAIN_RESET;
        end else if (first[1]) begin
          if (!gain_en_reg) begin
            state_reg <= GAIN_RESET;
          end else if (state_sum[M_W]) begin
            state_reg <= {GAIN_W{1'b0}};
          end else if (|state_sum[M_W-1:GAIN_W]) begin
            state_reg <= {GAIN_W{1'b1}};
          end else begin
            state_reg <= state_sum[GAIN_W-1:0];
          end
        end
      end

      rk_rsat #(
          .IN_W (GAIN_W + 1),
          .OUT_W(15),
          .SHIFT(11)
      ) u_round (
          .in_value ({1'b0, state_reg}),
          .out_value(rounded),
          .overflow ()
      );

      always @(posedge clk) begin
        if (first[2]) begin
          applied_reg[3] <= rounded;
        end
        if (first[3]) begin
          applied_reg[4] <= applied_reg[3];
        end
        if (first[4]) begin
          applied_reg[5] <= applied_reg[4];
        end
        if (first[5]) begin
          applied_reg[6] <= applied_reg[5];
        end
      end

      assign gain_applied[lane*15+:15] = applied_reg[6];
    end
  endgenerate

endmodule
