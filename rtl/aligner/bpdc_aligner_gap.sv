// =============================================================================
// bpdc_aligner_gap.sv : settled segment cuts and later gap ends
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_aligner_gap
  import bpdc_pkg::*;
#(
    localparam int unsigned SearchW = MaxGap - 1
) (
    input logic clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n_i,
    /* verilator lint_on SYNCASYNCNET */

    // Settled walk
    input  logic                       walk_start_i,
    input  logic [         15:0]       walk_number_i,
    input  logic [RingSlots-1:0][15:0] tags_i,
    input  logic [RecCountW-1:0]       segment_i,
    input  logic                       take_job_i,
    input  logic                       take_rt_job_i,
    input  logic                       record_built_i,
    output logic                       segment_cut_o,
    output logic                       segment_built_o,

    // Search of a step in the table's second stage
    input  logic [RingSlots-1:0] presence_i,
    input  logic [    RingW-1:0] pos_i,
    input  logic                 anchor_valid_i,
    input  logic [         15:0] anchor_slot_i,
    output logic [  SearchW-1:0] window_o,
    output logic [     GapW-1:0] gap_pos_o,

    // Earliest end of a window kept for the second pass
    input  logic [SearchW-1:0] pending_window_i,
    output logic [  RingW-1:0] offset_o
);

  // ===========================================================================
  // Segment cuts
  // ===========================================================================

  // The settled walk is cut where the builder will cut its frame
  logic [RecCountW-1:0] segment_size_q;
  logic [RecCountW-1:0] segment_count_q;

  assign segment_cut_o = (segment_count_q == '0);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      segment_size_q  <= RecCountW'(1);
      segment_count_q <= '0;
    end else if (walk_start_i) begin
      segment_size_q  <= (segment_i == '0) ? RecCountW'(1) : segment_i;
      segment_count_q <= '0;
    end else if (take_job_i) begin
      segment_count_q <= (segment_count_q + RecCountW'(1) == segment_size_q) ? '0
                       : segment_count_q + RecCountW'(1);
    end
  end

  // Jobs of both kinds issued and not yet built. The builder reports every
  // record whose last word it takes, sent or dropped, and each job becomes
  // exactly one record, so the count is zero once every issued job is built
  // whatever size the builder cut its segments to.
  localparam int unsigned UnbuiltW = StreamW + 1;

  logic [UnbuiltW-1:0] unbuilt_q;

  assign segment_built_o = (unbuilt_q == '0);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      unbuilt_q <= '0;
    end else begin
      unbuilt_q <= unbuilt_q + UnbuiltW'(take_job_i) + UnbuiltW'(take_rt_job_i)
                 - UnbuiltW'(record_built_i);
    end
  end

  // ===========================================================================
  // Positions that may hold a later end
  // ===========================================================================

  // Only positions that serve the slot their place in the ring gives them
  logic [RingSlots-1:0] usable_q;

  always_ff @(posedge clk_i) begin
    if (walk_start_i) begin
      for (int p = 0; p < RingSlots; p++) begin
        automatic logic [15:0] ahead = tags_i[p] - walk_number_i;
        usable_q[p] <= (ahead < 16'(RingSlots));
      end
    end
  end

  // ===========================================================================
  // Window of a step
  // ===========================================================================

  // Anchor at slot a, close at slot k, end at the earliest present slot b
  // with k < b <= a + 9
  logic [           15:0] anchor_age;
  logic                   search;
  logic [2*RingSlots-1:0] ahead_present;

  assign anchor_age    = walk_number_i - anchor_slot_i;
  assign search        = anchor_valid_i && (anchor_age != '0) && (anchor_age <= 16'(SearchW));
  assign ahead_present = {presence_i, presence_i} >> pos_i;
  assign gap_pos_o     = search ? GapW'(anchor_age) : '0;

  always_comb begin
    for (int j = 1; j <= SearchW; j++) begin
      window_o[j-1] = search && ahead_present[j] && usable_q[RingW'(32'(pos_i) + j)]
                    && (16'(j) + anchor_age <= 16'(MaxGap));
    end
  end

  // ===========================================================================
  // Earliest end
  // ===========================================================================

  always_comb begin
    offset_o = RingW'(1);
    for (int j = SearchW - 1; j >= 0; j--) begin
      if (pending_window_i[j]) offset_o = RingW'(j + 1);
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_cut_known, segment_cut_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_count_below_size, segment_count_q < segment_size_q, clk_i, rst_n_i)
  `BPDC_ASSERT(a_built_issued, !record_built_i || unbuilt_q != '0, clk_i, rst_n_i)
  `BPDC_ASSERT(a_unbuilt_wrap, !(take_job_i || take_rt_job_i) || unbuilt_q != '1, clk_i, rst_n_i)
  `BPDC_ASSERT(a_one_take, !(take_job_i && take_rt_job_i), clk_i, rst_n_i)

endmodule
