// =============================================================================
// bpdc_sync.sv : multi-flop level synchronizer
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_sync #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned STAGES = 2
) (
    input  logic             clk_i,
    input  logic             rst_n_i,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  logic [STAGES-1:0][WIDTH-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      stage_q <= '0;
    end else begin
      stage_q[0] <= d_i;
      for (int s = 1; s < STAGES; s++) begin
        stage_q[s] <= stage_q[s-1];
      end
    end
  end

  assign q_o = stage_q[STAGES-1];

  // Checks
  if (STAGES < 2) begin : g_bad_stages
    $error("bpdc_sync needs at least two stages");
  end

  `BPDC_ASSERT_KNOWN(a_q_known, q_o, clk_i, rst_n_i)

endmodule
