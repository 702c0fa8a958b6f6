// =============================================================================
// bpdc_subst_add.sv : carry-select adder with carry in
// =============================================================================

module bpdc_subst_add #(
    parameter int unsigned WIDTH = 38,
    parameter int unsigned LOW_W = WIDTH / 2
) (
    input  logic [WIDTH-1:0] a_i,
    input  logic [WIDTH-1:0] b_i,
    input  logic             carry_i,
    output logic [WIDTH-1:0] sum_o
);

  localparam int unsigned HighW = WIDTH - LOW_W;

  // Bit 0 of the widened sums only carries the carry in
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LOW_W+1:0] low;
  logic [  HighW:0] high_one;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HighW-1:0] high_zero;

  // The upper half is summed for both carries out of the lower half, so the
  // carry chain is about half the width. A carry in enters as a low bit of
  // both operands, which keeps each half a single adder.
  assign low = {1'b0, a_i[LOW_W-1:0], carry_i} + {1'b0, b_i[LOW_W-1:0], carry_i};
  assign high_zero = a_i[WIDTH-1:LOW_W] + b_i[WIDTH-1:LOW_W];
  assign high_one = {a_i[WIDTH-1:LOW_W], 1'b1} + {b_i[WIDTH-1:LOW_W], 1'b1};

  // The halves are selected by gates, not a mux, so that synthesis does not
  // fold the two upper sums back into one adder with a carry in.
  assign sum_o = {
    (high_one[HighW:1] & {HighW{low[LOW_W+1]}}) | (high_zero & {HighW{!low[LOW_W+1]}}), low[LOW_W:1]
  };

endmodule
