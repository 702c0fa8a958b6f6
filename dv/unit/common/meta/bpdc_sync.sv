// =============================================================================
// bpdc_sync.sv : synchronizer model with random metastable resolution
// =============================================================================

`timescale 1ps / 1ps

`include "bpdc_assert.svh"

// Testbench stand-in for rtl/common/bpdc_sync.sv, with the same ports. A bit
// whose input changed less than Window ps before an edge enters the first
// stage as its old or its new value at random, as a flop that goes
// metastable resolves either way. Bits of one word resolve independently.
module bpdc_sync #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned STAGES = 2
) (
    input  logic             clk_i,
    input  logic             rst_n_i,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  localparam time Window = 120;

  logic [STAGES-1:0][WIDTH-1:0] stage_q;
  logic [ WIDTH-1:0]            d_last;
  logic [ WIDTH-1:0]            d_before;
  time                          changed_at[WIDTH];

  initial begin
    d_last = 'x;
    for (int b = 0; b < WIDTH; b++) changed_at[b] = 0;
  end

  // Input history
  always @(d_i) begin
    for (int b = 0; b < WIDTH; b++) begin
      if (d_i[b] !== d_last[b]) begin
        d_before[b]   = d_last[b];
        changed_at[b] = $time;
        d_last[b]     = d_i[b];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      stage_q <= '0;
    end else begin
      for (int b = 0; b < WIDTH; b++) begin
        if ($time - changed_at[b] < Window && $urandom_range(0, 1) == 0) begin
          stage_q[0][b] <= d_before[b];
        end else begin
          stage_q[0][b] <= d_i[b];
        end
      end
      for (int s = 1; s < STAGES; s++) begin
        stage_q[s] <= stage_q[s-1];
      end
    end
  end

  assign q_o = stage_q[STAGES-1];

  `BPDC_ASSERT_KNOWN(a_q_known, q_o, clk_i, rst_n_i)

endmodule
