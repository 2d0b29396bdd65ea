// Tap readout index, swap generation and tracker capture

`include "rk_defs.vh"

module rk_ctl_tap (
    input wire clk,
    input wire rst_n,
    input wire dp_rst_n,

    // Register side
    input  wire        addr_write,
    input  wire [ 9:0] addr_index,
    input  wire [ 1:0] addr_space,
    input  wire [ 1:0] addr_strobe,
    input  wire        read_ok,
    output reg  [ 9:0] index,
    output reg  [ 1:0] space,
    output reg  [ 7:0] stat_gen,
    output reg  [ 7:0] stat_trk_tag,
    output reg         stat_met,
    output wire [13:0] trk_re,
    output wire [13:0] trk_im,

    // Datapath side
    input wire                    swap_done,
    input wire                    eq_valid,
    input wire [  `RK_BEAT_W-1:0] eq_beat,
    input wire [   `RK_TAG_W-1:0] eq_tag,
    input wire [4*`RK_COEF_W-1:0] eq_trk_re,
    input wire [4*`RK_COEF_W-1:0] eq_trk_im
);

  localparam W = `RK_COEF_W;
  localparam [1:0] SPACE_W = 2'd0;
  localparam [1:0] SPACE_TRK = 2'd3;

  reg [7:0] gen_reg;
  reg first_reg;
  reg [7:0] start_gen_reg;
  reg [4*W-1:0] last_re_reg;
  reg [4*W-1:0] last_im_reg;
  reg [`RK_TAG_W-1:0] last_tag_reg;
  reg [4*W-1:0] cap_re_reg;
  reg [4*W-1:0] cap_im_reg;
  reg [1:0] entry_reg;

  wire [7:0] gen_now = gen_reg + {7'd0, swap_done};
  wire weight_read = read_ok & (space == SPACE_W);
  wire trk_read = read_ok & (space == SPACE_TRK);
  wire [9:0] index_next = (space == SPACE_W) ? index + 1'b1 :
      ((space == SPACE_TRK) ? {8'd0, index[1:0] + 1'b1} : {2'd0, index[7:0] + 1'b1});

  // Count weight swaps since the datapath reset
  always @(posedge clk) begin
    if (!dp_rst_n) begin
      gen_reg <= 8'd0;
    end else if (swap_done) begin
      gen_reg <= gen_reg + 1'b1;
    end
  end

  // Step the index and track the generation of the readout
  always @(posedge clk) begin
    if (!rst_n) begin
      index         <= 10'd0;
      space         <= 2'd0;
      stat_gen      <= 8'd0;
      stat_met      <= 1'b0;
      first_reg     <= 1'b1;
      start_gen_reg <= 8'd0;
      stat_trk_tag  <= {`RK_TAG_W{1'b0}};
    end else begin
      if (addr_write) begin
        if (addr_strobe[0]) begin
          index[7:0] <= addr_index[7:0];
        end
        if (addr_strobe[1]) begin
          index[9:8] <= addr_index[9:8];
          space      <= addr_space;
        end
        stat_met  <= 1'b0;
        first_reg <= 1'b1;
      end else if (read_ok) begin
        index <= index_next;
      end

      if (weight_read && !addr_write) begin
        stat_gen <= gen_now;
        if (first_reg) begin
          first_reg     <= 1'b0;
          start_gen_reg <= gen_now;
        end else if (gen_now != start_gen_reg) begin
          stat_met <= 1'b1;
        end
      end

      if (trk_read && index[1:0] == 2'd0) begin
        stat_trk_tag <= last_tag_reg;
      end
    end
  end

  // Keep the matrix of the last block and capture it on a read of entry 0
  always @(posedge clk) begin
    if (eq_valid && eq_beat == {`RK_BEAT_W{1'b0}}) begin
      last_re_reg  <= eq_trk_re;
      last_im_reg  <= eq_trk_im;
      last_tag_reg <= eq_tag;
    end
    if (trk_read && index[1:0] == 2'd0) begin
      cap_re_reg <= last_re_reg;
      cap_im_reg <= last_im_reg;
    end
    if (trk_read) begin
      entry_reg <= index[1:0];
    end
  end

  assign trk_re = cap_re_reg[entry_reg*W+:W];
  assign trk_im = cap_im_reg[entry_reg*W+:W];

endmodule
