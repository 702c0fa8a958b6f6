// =============================================================================
// bpdc_rst_sync.sv : reset synchronizer
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_rst_sync (
    input  logic clk_i,
    input  logic rst_n_i,
    output logic rst_n_o
);

  logic [1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      stage_q <= 2'b00;
    end else begin
      stage_q <= {stage_q[0], 1'b1};
    end
  end

  assign rst_n_o = stage_q[1];

  // Checks
  `BPDC_ASSERT_KNOWN(a_rst_known, rst_n_o, clk_i, rst_n_i)

endmodule
