// =============================================================================
// bpdc_subst_interp.sv : magnitude and angle interpolation between anchors
// =============================================================================

module bpdc_subst_interp #(
    parameter int unsigned WIDTH  = 38,
    parameter int unsigned SIDE_W = 1
) (
    input logic clk_i,
    input logic rst_n_i,

    input logic                     valid_i,
    input logic                     bypass_i,
    input logic        [      63:0] data_i,
    input logic signed [ WIDTH-1:0] mag_a_i,
    input logic        [      31:0] angle_a_i,
    input logic signed [ WIDTH-1:0] mag_b_i,
    input logic        [      31:0] angle_b_i,
    input logic        [SIDE_W-1:0] side_i,

    // Job context: interpolate, or add the extrapolation angle with w = 0
    input logic        interp_i,
    input logic [31:0] weight_i,
    input logic [31:0] theta_i,
    input logic [31:0] rot_i,
    input logic [31:0] weighted_rot_i,

    output logic                     valid_o,
    output logic                     bypass_o,
    output logic        [      63:0] data_o,
    output logic signed [ WIDTH-1:0] mag_o,
    output logic        [      31:0] angle_o,
    output logic        [SIDE_W-1:0] side_o
);

  localparam int unsigned MulLatency = 5;
  localparam int unsigned DiffW = WIDTH + 1;

  typedef struct packed {
    logic              bypass;
    logic [63:0]       data;
    logic [WIDTH-1:0]  mag_a;
    logic [31:0]       base;
    logic [SIDE_W-1:0] side;
  } carry_t;

  // ===========================================================================
  // Differences
  // ===========================================================================

  // The angle step is wrap(aB - aA - R), which the 32-bit turn format wraps
  // into [-1/2, 1/2) turn by itself.
  logic                    valid_q;
  carry_t                  carry_q;
  logic signed [     31:0] step_q;
  logic signed [DiffW-1:0] gap_q;
  logic        [     31:0] weight_q;
  logic        [     31:0] step_bits;
  logic        [     30:0] step_carries;
  logic        [     31:0] step;

  // The step is summed as aB + ~aA + ~R + 2, a row of full adders and then
  // the carry-select adder, to shorten the path from the context read
  assign step_bits = angle_b_i ^ ~angle_a_i ^ ~rot_i;
  assign step_carries = (angle_b_i[30:0] & ~angle_a_i[30:0]) | (angle_b_i[30:0] & ~rot_i[30:0])
                      | (~angle_a_i[30:0] & ~rot_i[30:0]);

  bpdc_subst_add #(
      .WIDTH(32)
  ) u_step_add (
      .a_i    (step_bits),
      .b_i    ({step_carries, 1'b1}),
      .carry_i(1'b1),
      .sum_o  (step)
  );

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    carry_q.bypass <= bypass_i;
    carry_q.data   <= data_i;
    carry_q.mag_a  <= mag_a_i;
    carry_q.base   <= angle_a_i + (interp_i ? weighted_rot_i : theta_i);
    carry_q.side   <= side_i;
    step_q         <= step;
    gap_q          <= DiffW'(mag_b_i) - DiffW'(mag_a_i);
    weight_q       <= interp_i ? weight_i : '0;
  end

  // ===========================================================================
  // Weighted differences
  // ===========================================================================

  // Products keep their integer part, w being a fraction
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [   63:0] step_product;
  logic signed [DiffW+31:0] gap_product;
  /* verilator lint_on UNUSEDSIGNAL */

  bpdc_mul_pipe #(
      .A_W     (32),
      .B_W     (32),
      .SIGNED_A(1'b1),
      .DIGIT_W (8)
  ) u_step_mul (
      .clk_i(clk_i),
      .a_i  (step_q),
      .b_i  (weight_q),
      .p_o  (step_product)
  );

  bpdc_mul_pipe #(
      .A_W     (DiffW),
      .B_W     (32),
      .SIGNED_A(1'b1),
      .DIGIT_W (8)
  ) u_gap_mul (
      .clk_i(clk_i),
      .a_i  (gap_q),
      .b_i  (weight_q),
      .p_o  (gap_product)
  );

  // The step product is ready a cycle before the gap product
  logic   [31:0] step_late_q;
  logic          valid_d     [MulLatency+1];
  carry_t        carry_d     [MulLatency+1];

  assign valid_d[0] = valid_q;
  assign carry_d[0] = carry_q;

  for (genvar s = 0; s < MulLatency; s++) begin : g_delay
    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        valid_d[s+1] <= 1'b0;
      end else begin
        valid_d[s+1] <= valid_d[s];
      end
    end

    always_ff @(posedge clk_i) begin
      carry_d[s+1] <= carry_d[s];
    end
  end

  always_ff @(posedge clk_i) begin
    step_late_q <= step_product[63:32];
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  carry_t        last;
  logic   [31:0] angle;

  assign last = carry_d[MulLatency];

  // The sum is taken in carry-select halves to shorten the path into angle_o
  bpdc_subst_add #(
      .WIDTH(32)
  ) u_angle_add (
      .a_i    (last.base),
      .b_i    (step_late_q),
      .carry_i(1'b0),
      .sum_o  (angle)
  );

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= valid_d[MulLatency];
    end
  end

  always_ff @(posedge clk_i) begin
    bypass_o <= last.bypass;
    data_o   <= last.data;
    side_o   <= last.side;
    mag_o    <= signed'(last.mag_a) + gap_product[WIDTH+31:32];
    angle_o  <= angle;
  end

endmodule
