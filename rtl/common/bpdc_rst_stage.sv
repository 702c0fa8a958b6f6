// =============================================================================
// bpdc_rst_stage.sv : reset release register near its loads
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_rst_stage (
    input  logic clk_i,
    input  logic rst_n_i,
    output logic rst_n_o
);

  logic stage_q;

  // Every copy of this register releases in the same cycle, so synthesis
  // would merge them into one driver across the die. The keep attribute
  // holds each copy apart, so it can be placed beside the logic it resets.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      stage_q <= 1'b0;
    end else begin
      stage_q <= 1'b1;
    end
  end

  assign rst_n_o = stage_q;

  // Checks
  `BPDC_ASSERT_KNOWN(a_rst_known, rst_n_o, clk_i, rst_n_i)

endmodule
