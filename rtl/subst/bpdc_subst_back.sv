// =============================================================================
// bpdc_subst_back.sv : gain correction, rotation and rounding of phasors
// =============================================================================

module bpdc_subst_back #(
    parameter int unsigned ITERS  = 24,
    parameter int unsigned WIDTH  = 38,
    parameter int unsigned FRAC   = 4,
    parameter int unsigned SIDE_W = 1
) (
    input logic clk_i,
    input logic rst_n_i,

    input logic                     valid_i,
    input logic                     bypass_i,
    input logic        [      63:0] data_i,
    input logic signed [ WIDTH-1:0] x_i,
    input logic signed [ WIDTH-1:0] y_i,
    input logic        [      31:0] angle_i,
    // Settled words carry the gain of two CORDICs
    input logic                     double_gain_i,
    input logic        [SIDE_W-1:0] side_i,

    output logic              valid_o,
    output logic [      63:0] data_o,
    output logic [SIDE_W-1:0] side_o
);

  // 1 / K and 1 / K^2 for 24 iterations, K = 1.6467602581, as 2^-32 units
  localparam logic [31:0] GainSingle = 32'h9b74_eda8;
  localparam logic [31:0] GainDouble = 32'h5e66_cd32;
  localparam int unsigned MulLatency = 5;
  localparam int unsigned ProductW = WIDTH + 32;

  typedef struct packed {
    logic              bypass;
    logic [63:0]       data;
    logic [31:0]       angle;
    logic [SIDE_W-1:0] side;
  } carry_t;

  // ===========================================================================
  // Gain correction
  // ===========================================================================

  logic [31:0] gain;
  // Products keep their integer part, the gain being a fraction
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [ProductW-1:0] x_product;
  logic signed [ProductW-1:0] y_product;
  /* verilator lint_on UNUSEDSIGNAL */

  assign gain = double_gain_i ? GainDouble : GainSingle;

  bpdc_mul_pipe #(
      .A_W     (WIDTH),
      .B_W     (32),
      .SIGNED_A(1'b1),
      .DIGIT_W (8)
  ) u_x_mul (
      .clk_i(clk_i),
      .a_i  (x_i),
      .b_i  (gain),
      .p_o  (x_product)
  );

  bpdc_mul_pipe #(
      .A_W     (WIDTH),
      .B_W     (32),
      .SIGNED_A(1'b1),
      .DIGIT_W (8)
  ) u_y_mul (
      .clk_i(clk_i),
      .a_i  (y_i),
      .b_i  (gain),
      .p_o  (y_product)
  );

  logic   valid_d[MulLatency+1];
  carry_t carry_d[MulLatency+1];

  assign valid_d[0] = valid_i;
  assign carry_d[0] = '{bypass: bypass_i, data: data_i, angle: angle_i, side: side_i};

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

  // ===========================================================================
  // Rotation
  // ===========================================================================

  // Bypassed words ride through the iterations in x and y unchanged
  carry_t                   scaled;
  logic signed [ WIDTH-1:0] rotate_x;
  logic signed [ WIDTH-1:0] rotate_y;
  logic                     rotated_valid;
  logic                     rotated_bypass;
  logic signed [ WIDTH-1:0] rotated_x;
  logic signed [ WIDTH-1:0] rotated_y;
  logic        [SIDE_W-1:0] rotated_side;

  assign scaled   = carry_d[MulLatency];
  assign rotate_x = scaled.bypass ? WIDTH'(scaled.data[63:32]) : x_product[WIDTH+31:32];
  assign rotate_y = scaled.bypass ? WIDTH'(scaled.data[31:0]) : y_product[WIDTH+31:32];

  bpdc_subst_rotate #(
      .ITERS (ITERS),
      .WIDTH (WIDTH),
      .SIDE_W(SIDE_W)
  ) u_rotate (
      .clk_i   (clk_i),
      .rst_n_i (rst_n_i),
      .valid_i (valid_d[MulLatency]),
      .bypass_i(scaled.bypass),
      .x_i     (rotate_x),
      .y_i     (rotate_y),
      .angle_i (scaled.angle),
      .side_i  (scaled.side),
      .valid_o (rotated_valid),
      .bypass_o(rotated_bypass),
      .x_o     (rotated_x),
      .y_o     (rotated_y),
      .side_o  (rotated_side)
  );

  // ===========================================================================
  // Round and saturate
  // ===========================================================================

  function automatic logic [31:0] round_part(input logic signed [WIDTH-1:0] value);
    logic signed [WIDTH-1:0] rounded;
    rounded = (value + WIDTH'(1 << (FRAC - 1))) >>> FRAC;
    if (rounded[WIDTH-1:31] != '0 && rounded[WIDTH-1:31] != '1) begin
      return rounded[WIDTH-1] ? 32'h8000_0000 : 32'h7fff_ffff;
    end
    return rounded[31:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= rotated_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    side_o <= rotated_side;
    if (rotated_bypass) begin
      data_o <= {rotated_x[31:0], rotated_y[31:0]};
    end else begin
      data_o <= {round_part(rotated_x), round_part(rotated_y)};
    end
  end

endmodule
