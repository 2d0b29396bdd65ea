// Job queue

module rk_upd_queue #(
    parameter WIDTH      = 5,
    parameter DEPTH_LOG2 = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop,
    output wire [WIDTH-1:0] head,
    output wire             not_empty,
    output wire             full
);

  localparam DEPTH = 1 << DEPTH_LOG2;

  reg  [     WIDTH-1:0] entry_reg     [0:DEPTH-1];
  reg  [DEPTH_LOG2-1:0] read_ptr_reg;
  reg  [DEPTH_LOG2-1:0] write_ptr_reg;
  reg  [  DEPTH_LOG2:0] count_reg;
  wire                  do_pop;

  assign do_pop = pop && (count_reg != 0);
  assign head = entry_reg[read_ptr_reg];
  assign not_empty = count_reg != 0;
  assign full = count_reg == DEPTH;

  // Entries
  always @(posedge clk) begin
    if (push) begin
      entry_reg[write_ptr_reg] <= push_data;
    end
  end

  // Pointers and count
  always @(posedge clk) begin
    if (!rst_n) begin
      read_ptr_reg  <= {DEPTH_LOG2{1'b0}};
      write_ptr_reg <= {DEPTH_LOG2{1'b0}};
      count_reg     <= {(DEPTH_LOG2 + 1) {1'b0}};
    end else begin
      if (push) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (do_pop) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
      count_reg <= count_reg + {{DEPTH_LOG2{1'b0}}, push} - {{DEPTH_LOG2{1'b0}}, do_pop};
    end
  end

endmodule
