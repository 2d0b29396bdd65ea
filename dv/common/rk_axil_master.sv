// AXI4-Lite master

// Testbench state starts from its declared value at time 0, before any task call
// verilator lint_off PROCASSINIT

module rk_axil_master #(
    parameter int unsigned SEED = 32'h1F2E_3D4C
) (
    input  logic        clk,
    output logic        awvalid,
    input  logic        awready,
    output logic [11:0] awaddr,
    output logic [ 2:0] awprot,
    output logic        wvalid,
    input  logic        wready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    input  logic        bvalid,
    output logic        bready,
    input  logic [ 1:0] bresp,
    output logic        arvalid,
    input  logic        arready,
    output logic [11:0] araddr,
    output logic [ 2:0] arprot,
    input  logic        rvalid,
    output logic        rready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp
);

  localparam logic [1:0] OKAY = 2'b00;

  int unsigned random_state = SEED;
  int unsigned max_delay = 3;
  int unsigned writes_done = 0;
  int unsigned reads_done = 0;

  initial begin
    awvalid = 1'b0;
    awaddr  = '0;
    awprot  = '0;
    wvalid  = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    bready  = 1'b0;
    arvalid = 1'b0;
    araddr  = '0;
    arprot  = '0;
    rready  = 1'b0;
  end

  // Draw from a private xorshift so the run repeats whatever else uses $urandom
  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int unsigned draw_delay();
    if (max_delay == 0) return 0;
    return next_random() % (max_delay + 1);
  endfunction

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic send_address(logic [11:0] addr, int unsigned delay);
    idle(delay);
    awvalid <= 1'b1;
    awaddr  <= addr;
    awprot  <= 3'b000;
    do @(posedge clk); while (!awready);
    awvalid <= 1'b0;
  endtask

  task automatic send_data(logic [31:0] data, logic [3:0] strb, int unsigned delay);
    idle(delay);
    wvalid <= 1'b1;
    wdata  <= data;
    wstrb  <= strb;
    do @(posedge clk); while (!wready);
    wvalid <= 1'b0;
  endtask

  // Call right after a clock edge, so the first valid is driven in the cycle that follows
  task automatic write(input logic [11:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF, input logic [1:0] expected = OKAY);
    int unsigned address_delay;
    int unsigned data_delay;
    int unsigned hold;
    logic seen;

    address_delay = draw_delay();
    data_delay = draw_delay();
    fork
      send_address(addr, address_delay);
      send_data(data, strb, data_delay);
    join

    // Hold bready low for a random number of cycles once bvalid is seen
    hold = draw_delay();
    seen = 1'b0;
    forever begin
      if (bvalid) seen = 1'b1;
      if (seen && hold == 0) break;
      if (seen) hold--;
      @(posedge clk);
    end
    bready <= 1'b1;
    @(posedge clk);
    bready <= 1'b0;
    if (bresp !== expected)
      $fatal(
          1,
          "axi write 0x%03h data 0x%08h strb %h: response %0d, expected %0d",
          addr,
          data,
          strb,
          bresp,
          expected
      );
    writes_done++;
  endtask

  task automatic read_response(input logic [11:0] addr, output logic [31:0] data,
                               output logic [1:0] resp);
    int unsigned hold;
    logic seen;

    arvalid <= 1'b1;
    araddr  <= addr;
    arprot  <= 3'b000;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;

    hold = draw_delay();
    seen = 1'b0;
    forever begin
      if (rvalid) seen = 1'b1;
      if (seen && hold == 0) break;
      if (seen) hold--;
      @(posedge clk);
    end
    rready <= 1'b1;
    @(posedge clk);
    rready <= 1'b0;
    data = rdata;
    resp = rresp;
    reads_done++;
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data,
                      input logic [1:0] expected = OKAY);
    logic [1:0] resp;
    read_response(addr, data, resp);
    if (resp !== expected)
      $fatal(1, "axi read 0x%03h: response %0d, expected %0d", addr, resp, expected);
  endtask

  // Post two reads back to back with rready held high, offering the second address as soon as the first is taken
  task automatic read_pair(input logic [11:0] first_addr, input logic [11:0] second_addr,
                           output logic [31:0] data[2], output logic [1:0] resp[2],
                           output bit overlapped);
    int taken;
    int answered;

    taken = 0;
    answered = 0;
    overlapped = 1'b0;
    rready  <= 1'b1;
    arvalid <= 1'b1;
    araddr  <= first_addr;
    arprot  <= 3'b000;
    while (answered < 2) begin
      @(posedge clk);
      if (arvalid && arready) begin
        taken++;
        if (taken == 1) araddr <= second_addr;
        else begin
          arvalid <= 1'b0;
          overlapped = answered == 0;
        end
      end
      if (rvalid) begin
        data[answered] = rdata;
        resp[answered] = rresp;
        answered++;
      end
    end
    rready <= 1'b0;
    reads_done += 2;
  endtask

  // Hold the first write response and offer a second write while it waits, then take both responses
  task automatic write_pair(input logic [11:0] first_addr, input logic [31:0] first_data,
                            input logic [11:0] second_addr, input logic [31:0] second_data,
                            output logic [1:0] resp[2], output bit overlapped);
    int answered;

    bready <= 1'b0;
    fork
      send_address(first_addr, 0);
      send_data(first_data, 4'hF, 0);
    join
    do @(posedge clk); while (!bvalid);

    // Both halves of the second write must be taken while the first response still waits
    fork
      send_address(second_addr, 0);
      send_data(second_data, 4'hF, 0);
    join
    overlapped = bvalid;

    answered = 0;
    bready <= 1'b1;
    while (answered < 2) begin
      @(posedge clk);
      if (bvalid) begin
        resp[answered] = bresp;
        answered++;
      end
    end
    bready <= 1'b0;
    writes_done += 2;
  endtask

  task automatic check(input logic [11:0] addr, input logic [31:0] expected,
                       input logic [31:0] mask = '1);
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask))
      $fatal(
          1,
          "axi read 0x%03h: 0x%08h, expected 0x%08h under mask 0x%08h",
          addr,
          data,
          expected,
          mask
      );
  endtask

endmodule
