// =============================================================================
// bpdc_subst_cordic_stage.sv : one CORDIC iteration with side payload
// =============================================================================

module bpdc_subst_cordic_stage #(
    parameter int unsigned ITER   = 0,
    parameter bit          VECTOR = 1'b0,
    parameter int unsigned WIDTH  = 38,
    parameter int unsigned SIDE_W = 1
) (
    input logic clk_i,
    input logic rst_n_i,

    input logic                     valid_i,
    input logic                     bypass_i,
    input logic signed [ WIDTH-1:0] x_i,
    input logic signed [ WIDTH-1:0] y_i,
    input logic        [      31:0] z_i,
    input logic        [SIDE_W-1:0] side_i,

    output logic                     valid_o,
    output logic                     bypass_o,
    output logic signed [ WIDTH-1:0] x_o,
    output logic signed [ WIDTH-1:0] y_o,
    output logic        [      31:0] z_o,
    output logic        [SIDE_W-1:0] side_o
);

  // atan(2^-i) in units of 2^-32 turn
  // Coverage is off over the table, because it is evaluated only during
  // elaboration for Step and its lines never run in simulation
  // verilator coverage_off
  function automatic logic [31:0] atan_turns(input int unsigned i);
    unique case (i)
      0:       return 32'h20000000;
      1:       return 32'h12e4051e;
      2:       return 32'h09fb385b;
      3:       return 32'h051111d4;
      4:       return 32'h028b0d43;
      5:       return 32'h0145d7e1;
      6:       return 32'h00a2f61e;
      7:       return 32'h00517c55;
      8:       return 32'h0028be53;
      9:       return 32'h00145f2f;
      10:      return 32'h000a2f98;
      11:      return 32'h000517cc;
      12:      return 32'h00028be6;
      13:      return 32'h000145f3;
      14:      return 32'h0000a2fa;
      15:      return 32'h0000517d;
      16:      return 32'h000028be;
      17:      return 32'h0000145f;
      18:      return 32'h00000a30;
      19:      return 32'h00000518;
      20:      return 32'h0000028c;
      21:      return 32'h00000146;
      22:      return 32'h000000a3;
      23:      return 32'h00000051;
      default: return 32'h0;
    endcase
  endfunction
  // verilator coverage_on

  localparam logic [31:0] Step = atan_turns(ITER);

  // A bypassed word adds zeros, which keeps the bypass off the adder outputs
  logic                    turn_up;
  logic signed [WIDTH-1:0] x_shift;
  logic signed [WIDTH-1:0] y_shift;
  logic signed [WIDTH-1:0] x_term;
  logic signed [WIDTH-1:0] y_term;
  logic        [     31:0] step;
  logic        [WIDTH-1:0] x_addend;
  logic        [WIDTH-1:0] y_addend;
  logic        [     31:0] z_addend;
  logic        [WIDTH-1:0] x_next;
  logic        [WIDTH-1:0] y_next;
  logic        [     31:0] z_next;

  // Vectoring drives y to zero, rotation drives z to zero. Coverage is off
  // over the select, because VECTOR fixes one arm in every instance.
  // verilator coverage_off
  assign turn_up = VECTOR ? y_i[WIDTH-1] : !z_i[31];
  // verilator coverage_on
  assign x_shift = x_i >>> ITER;
  assign y_shift = y_i >>> ITER;
  assign x_term  = bypass_i ? '0 : x_shift;
  assign y_term  = bypass_i ? '0 : y_shift;
  assign step    = bypass_i ? '0 : Step;

  // Subtract as the inverse plus a carry in
  assign x_addend = turn_up ? ~y_term : y_term;
  assign y_addend = turn_up ? x_term : ~x_term;
  assign z_addend = turn_up ? ~step : step;

  bpdc_subst_add #(
      .WIDTH(WIDTH)
  ) u_add_x (
      .a_i    (x_i),
      .b_i    (x_addend),
      .carry_i(turn_up),
      .sum_o  (x_next)
  );

  bpdc_subst_add #(
      .WIDTH(WIDTH)
  ) u_add_y (
      .a_i    (y_i),
      .b_i    (y_addend),
      .carry_i(!turn_up),
      .sum_o  (y_next)
  );

  bpdc_subst_add #(
      .WIDTH(32)
  ) u_add_z (
      .a_i    (z_i),
      .b_i    (z_addend),
      .carry_i(turn_up),
      .sum_o  (z_next)
  );

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    bypass_o <= bypass_i;
    side_o   <= side_i;
    x_o      <= x_next;
    y_o      <= y_next;
    z_o      <= z_next;
  end

endmodule
