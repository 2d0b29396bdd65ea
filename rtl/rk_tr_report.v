// Timing phase report
module rk_tr_report #(
    parameter GN_W  = 14,
    parameter TAG_W = 8
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    in_valid,
    input  wire                    in_hold,
    input  wire [       TAG_W-1:0] in_tag,
    input  wire signed [GN_W-1:0]  gn_re,
    input  wire signed [GN_W-1:0]  gn_im,
    output reg                     phase_valid,
    output reg  [       TAG_W-1:0] phase_tag,
    output reg  [            19:0] phase
);
  localparam F_W = 20;
  localparam X_W = 16;
  localparam Z_W = 13;
  localparam ITER = 10;
  localparam STAGES = ITER + 4;

  integer stage;

  // Valid and tag down the pipeline
  reg             valid_reg[0:STAGES-1];
  reg [TAG_W-1:0] tag_reg  [0:STAGES-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < STAGES; stage = stage + 1) begin
        valid_reg[stage] <= 1'b0;
      end
    end else begin
      valid_reg[0] <= in_valid;
      for (stage = 1; stage < STAGES; stage = stage + 1) begin
        valid_reg[stage] <= valid_reg[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    tag_reg[0] <= in_tag;
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      tag_reg[stage] <= tag_reg[stage-1];
    end
  end

  // Filter the normalized Godard sum, a held block leaves it
  reg  signed [F_W-1:0] f_re_reg;
  reg  signed [F_W-1:0] f_im_reg;
  wire signed [F_W-1:0] gn_re_ext = {{(F_W - GN_W) {gn_re[GN_W-1]}}, gn_re};
  wire signed [F_W-1:0] gn_im_ext = {{(F_W - GN_W) {gn_im[GN_W-1]}}, gn_im};

  always @(posedge clk) begin
    if (!rst_n) begin
      f_re_reg <= {F_W{1'b0}};
      f_im_reg <= {F_W{1'b0}};
    end else if (in_valid && !in_hold) begin
      f_re_reg <= f_re_reg + gn_re_ext - (f_re_reg >>> 5);
      f_im_reg <= f_im_reg + gn_im_ext - (f_im_reg >>> 5);
    end
  end

  // Normalize to 14 bits
  wire [GN_W-1:0] fn_re;
  wire [GN_W-1:0] fn_im;
  reg signed [GN_W-1:0] fn_re_reg;
  reg signed [GN_W-1:0] fn_im_reg;

  rk_tr_norm #(
      .IN_W (F_W),
      .OUT_W(GN_W)
  ) u_norm (
      .in_re (f_re_reg),
      .in_im (f_im_reg),
      .out_re(fn_re),
      .out_im(fn_im)
  );

  always @(posedge clk) begin
    fn_re_reg <= fn_re;
    fn_im_reg <= fn_im;
  end

  // Turn the left half plane by half a cycle
  reg signed [X_W-1:0] x_reg[0:ITER];
  reg signed [X_W-1:0] y_reg[0:ITER];
  reg signed [Z_W-1:0] z_reg[0:ITER];
  wire signed [X_W-1:0] fx = {{(X_W - GN_W) {fn_re_reg[GN_W-1]}}, fn_re_reg};
  wire signed [X_W-1:0] fy = {{(X_W - GN_W) {fn_im_reg[GN_W-1]}}, fn_im_reg};

  always @(posedge clk) begin
    if (fn_re_reg[GN_W-1]) begin
      x_reg[0] <= -fx;
      y_reg[0] <= -fy;
      z_reg[0] <= 13'sd2048;
    end else begin
      x_reg[0] <= fx;
      y_reg[0] <= fy;
      z_reg[0] <= {Z_W{1'b0}};
    end
  end

  // CORDIC vectoring, one iteration per stage
  function signed [Z_W-1:0] angle_step;
    input integer index;
    begin
      case (index)
        0: angle_step = 13'sd512;
        1: angle_step = 13'sd302;
        2: angle_step = 13'sd160;
        3: angle_step = 13'sd81;
        4: angle_step = 13'sd41;
        5: angle_step = 13'sd20;
        6: angle_step = 13'sd10;
        7: angle_step = 13'sd5;
        8: angle_step = 13'sd3;
        default: angle_step = 13'sd1;
      endcase
    end
  endfunction

  genvar step;
  generate
    for (step = 0; step < ITER; step = step + 1) begin : g_cordic
      always @(posedge clk) begin
        if (!y_reg[step][X_W-1]) begin
          x_reg[step+1] <= x_reg[step] + (y_reg[step] >>> step);
          y_reg[step+1] <= y_reg[step] - (x_reg[step] >>> step);
          z_reg[step+1] <= z_reg[step] + angle_step(step);
        end else begin
          x_reg[step+1] <= x_reg[step] - (y_reg[step] >>> step);
          y_reg[step+1] <= y_reg[step] + (x_reg[step] >>> step);
          z_reg[step+1] <= z_reg[step] - angle_step(step);
        end
      end
    end
  endgenerate

  // Difference to the angle of the block before
  reg [11:0] angle_last_reg;
  reg [11:0] diff_reg;
  wire [11:0] angle = z_reg[ITER][11:0];
  wire angle_valid = valid_reg[ITER+2];

  always @(posedge clk) begin
    if (!rst_n) begin
      angle_last_reg <= 12'd0;
    end else if (angle_valid) begin
      angle_last_reg <= angle;
    end
  end

  always @(posedge clk) begin
    diff_reg <= angle - angle_last_reg;
  end

  // Unwrap and report
  wire [19:0] diff_ext = {{8{diff_reg[11]}}, diff_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_valid <= 1'b0;
      phase       <= 20'd0;
      phase_tag   <= {TAG_W{1'b0}};
    end else begin
      phase_valid <= valid_reg[ITER+3];
      phase_tag   <= tag_reg[ITER+3];
      if (valid_reg[ITER+3]) begin
        phase <= phase + diff_ext;
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [X_W-1:0] x_last = x_reg[ITER];
  wire [X_W-1:0] y_last = y_reg[ITER];
  wire           z_top = z_reg[ITER][Z_W-1];
  /* verilator lint_on UNUSEDSIGNAL */
endmodule
