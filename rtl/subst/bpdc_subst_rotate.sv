// =============================================================================
// bpdc_subst_rotate.sv : rotation CORDIC with quarter-turn pre-rotation
// =============================================================================

module bpdc_subst_rotate #(
    parameter int unsigned ITERS  = 24,
    parameter int unsigned WIDTH  = 38,
    parameter int unsigned SIDE_W = 1
) (
    input logic clk_i,
    input logic rst_n_i,

    input logic                     valid_i,
    input logic                     bypass_i,
    input logic signed [ WIDTH-1:0] x_i,
    input logic signed [ WIDTH-1:0] y_i,
    input logic        [      31:0] angle_i,
    input logic        [SIDE_W-1:0] side_i,

    output logic                     valid_o,
    output logic                     bypass_o,
    output logic signed [ WIDTH-1:0] x_o,
    output logic signed [ WIDTH-1:0] y_o,
    output logic        [SIDE_W-1:0] side_o
);

  // ===========================================================================
  // Quarter-turn pre-rotation
  // ===========================================================================

  // The nearest quarter turn is taken out exactly, leaving at most an eighth
  // of a turn for the iterations.
  logic        [       1:0] quadrant;
  logic        [      31:0] residual;
  logic                     valid_q;
  logic                     bypass_q;
  logic signed [ WIDTH-1:0] x_q;
  logic signed [ WIDTH-1:0] y_q;
  logic        [      31:0] z_q;
  logic        [SIDE_W-1:0] side_q;

  assign quadrant = 2'((angle_i + 32'h2000_0000) >> 30);
  assign residual = angle_i - {quadrant, 30'd0};

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    bypass_q <= bypass_i;
    side_q   <= side_i;
    z_q      <= residual;
    if (bypass_i) begin
      x_q <= x_i;
      y_q <= y_i;
    end else begin
      unique case (quadrant)
        2'd0: begin
          x_q <= x_i;
          y_q <= y_i;
        end
        2'd1: begin
          x_q <= -y_i;
          y_q <= x_i;
        end
        2'd2: begin
          x_q <= -x_i;
          y_q <= -y_i;
        end
        default: begin
          x_q <= y_i;
          y_q <= -x_i;
        end
      endcase
    end
  end

  // ===========================================================================
  // Iterations
  // ===========================================================================

  logic                     stage_valid [ITERS+1];
  logic                     stage_bypass[ITERS+1];
  logic signed [ WIDTH-1:0] stage_x     [ITERS+1];
  logic signed [ WIDTH-1:0] stage_y     [ITERS+1];
  logic        [      31:0] stage_z     [ITERS+1];
  logic        [SIDE_W-1:0] stage_side  [ITERS+1];

  assign stage_valid[0]  = valid_q;
  assign stage_bypass[0] = bypass_q;
  assign stage_x[0]      = x_q;
  assign stage_y[0]      = y_q;
  assign stage_z[0]      = z_q;
  assign stage_side[0]   = side_q;

  for (genvar i = 0; i < ITERS; i++) begin : g_iter
    bpdc_subst_cordic_stage #(
        .ITER  (i),
        .VECTOR(1'b0),
        .WIDTH (WIDTH),
        .SIDE_W(SIDE_W)
    ) u_stage (
        .clk_i   (clk_i),
        .rst_n_i (rst_n_i),
        .valid_i (stage_valid[i]),
        .bypass_i(stage_bypass[i]),
        .x_i     (stage_x[i]),
        .y_i     (stage_y[i]),
        .z_i     (stage_z[i]),
        .side_i  (stage_side[i]),
        .valid_o (stage_valid[i+1]),
        .bypass_o(stage_bypass[i+1]),
        .x_o     (stage_x[i+1]),
        .y_o     (stage_y[i+1]),
        .z_o     (stage_z[i+1]),
        .side_o  (stage_side[i+1])
    );
  end

  assign valid_o  = stage_valid[ITERS];
  assign bypass_o = stage_bypass[ITERS];
  assign x_o      = stage_x[ITERS];
  assign y_o      = stage_y[ITERS];
  assign side_o   = stage_side[ITERS];

endmodule
