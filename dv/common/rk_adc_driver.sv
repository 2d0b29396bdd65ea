// ADC lane driver

// Testbench state starts from its declared value at time 0, before any task call
// verilator lint_off PROCASSINIT

module rk_adc_driver #(
    parameter int LANE_SAMPLES = 16,
    parameter int unsigned SEED = 32'h5EED_ADC0
) (
    input  logic                      clk,
    input  logic                      trigger,
    output logic [LANE_SAMPLES*8-1:0] xi,
    output logic [LANE_SAMPLES*8-1:0] xq,
    output logic [LANE_SAMPLES*8-1:0] yi,
    output logic [LANE_SAMPLES*8-1:0] yq
);

  localparam int LANE_W = LANE_SAMPLES * 8;
  localparam int WORD_W = 4 * LANE_W;

  int file = 0;
  string path = "";
  bit armed = 1'b0;
  bit waiting = 1'b0;
  bit running = 1'b0;
  int unsigned delay = 0;
  int unsigned countdown = 0;
  int unsigned random_state = SEED;
  longint unsigned groups = 0;
  logic [WORD_W-1:0] word;

  initial begin
    xi = '0;
    xq = '0;
    yi = '0;
    yq = '0;
  end

  function automatic logic [LANE_W-1:0] filler();
    logic [LANE_W-1:0] value;
    for (int i = 0; i < LANE_W; i += 32) begin
      random_state ^= random_state << 13;
      random_state ^= random_state >> 17;
      random_state ^= random_state << 5;
      value[i+:32] = random_state;
    end
    return value;
  endfunction

  // Start the file cycles_after cycles after the cycle in which trigger is first seen high
  task automatic arm(string file_path, int unsigned cycles_after);
    if (file != 0) $fclose(file);
    file = $fopen(file_path, "r");
    if (file == 0) $fatal(1, "adc driver: cannot open %s", file_path);
    path = file_path;
    delay = cycles_after;
    waiting = 1'b0;
    running = 1'b0;
    armed = 1'b1;
  endtask

  // Drop the file and drive filler, as after a reset
  task automatic stop();
    armed   = 1'b0;
    waiting = 1'b0;
    running = 1'b0;
  endtask

  // Change the lanes at the falling edge so the order against the sampling edge is fixed
  initial
    forever begin
      @(negedge clk);
      if (armed && trigger) begin
        armed = 1'b0;
        waiting = 1'b1;
        countdown = delay;
      end
      if (waiting) begin
        if (countdown == 0) begin
          waiting = 1'b0;
          running = 1'b1;
          groups  = 0;
        end else begin
          countdown--;
        end
      end

      if (running && $fscanf(file, "%h\n", word) == 1) begin
        xi = word[0*LANE_W+:LANE_W];
        xq = word[1*LANE_W+:LANE_W];
        yi = word[2*LANE_W+:LANE_W];
        yq = word[3*LANE_W+:LANE_W];
        groups++;
      end else begin
        if (running) begin
          $display("adc driver: %s ended after %0d cycles", path, groups);
          running = 1'b0;
        end
        xi = filler();
        xq = filler();
        yi = filler();
        yq = filler();
      end
    end

endmodule
