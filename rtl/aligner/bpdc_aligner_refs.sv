// =============================================================================
// bpdc_aligner_refs.sv : reference operation queue, one op per cycle
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_aligner_refs
  import bpdc_pkg::*;
#(
    parameter  int unsigned DEPTH  = 8,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n_i,
    /* verilator lint_on SYNCASYNCNET */

    // Bundle of up to four ops from one table op
    input  logic                      push_i,
    input  logic         [       3:0] valid_i,
    input  bpdc_ref_op_t [       3:0] ops_i,
    output logic         [CountW-1:0] count_o,

    output logic         ref_valid_o,
    input  logic         ref_ready_i,
    output bpdc_ref_op_t ref_o
);

  // ===========================================================================
  // Bundles
  // ===========================================================================

  typedef struct packed {
    logic [3:0]         valid;
    bpdc_ref_op_t [3:0] ops;
  } ref_bundle_t;

  ref_bundle_t       ref_head;
  logic              ref_empty;
  logic              ref_full;
  logic              ref_pop;
  logic        [3:0] ref_sent_q;
  logic        [3:0] ref_left;
  logic        [1:0] ref_pick;

  bpdc_fifo_sync #(
      .WIDTH ($bits(ref_bundle_t)),
      .DEPTH (DEPTH),
      .HEAD_Q(1'b1)
  ) u_ref_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (push_i),
      .wdata_i({valid_i, ops_i}),
      .full_o (ref_full),
      .pop_i  (ref_pop),
      .rdata_o(ref_head),
      .empty_o(ref_empty),
      .count_o(count_o)
  );

  // ===========================================================================
  // Issue
  // ===========================================================================

  assign ref_left = ref_head.valid & ~ref_sent_q;

  always_comb begin
    ref_pick = 2'd0;
    for (int i = 3; i >= 0; i--) begin
      if (ref_left[i]) ref_pick = 2'(i);
    end
  end

  assign ref_valid_o = !ref_empty;
  assign ref_o       = ref_head.ops[ref_pick];
  assign ref_pop     = ref_valid_o && ref_ready_i && ((ref_left & ~(4'd1 << ref_pick)) == '0);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      ref_sent_q <= '0;
    end else if (ref_pop) begin
      ref_sent_q <= '0;
    end else if (ref_valid_o && ref_ready_i) begin
      ref_sent_q <= ref_sent_q | (4'd1 << ref_pick);
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_ref_valid_known, ref_valid_o, clk_i, rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_ref, ref_valid_o, ref_ready_i, ref_o, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_ref_fifo, push_i, ref_full, clk_i, rst_n_i)
  `BPDC_ASSERT(a_ref_delta_range, !ref_valid_o || (ref_o.delta >= -3'sd1 && ref_o.delta <= 3'sd1),
               clk_i, rst_n_i)

endmodule
