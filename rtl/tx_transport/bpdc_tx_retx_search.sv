// =============================================================================
// bpdc_tx_retx_search.sv : resend flags and oldest-first search
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_tx_retx_search #(
    parameter  int unsigned TX_ENTRIES = 1024,
    localparam int unsigned SlotW      = $clog2(TX_ENTRIES)
) (
    input logic clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n_i,
    /* verilator lint_on SYNCASYNCNET */

    // Flag updates, a clear wins over a mark
    input logic [TX_ENTRIES-1:0] mark_i,
    input logic [TX_ENTRIES-1:0] clear_i,

    input  logic [     SlotW-1:0] tail_slot_i,
    input  logic                  tail_move_i,
    output logic [TX_ENTRIES-1:0] resend_o,
    output logic                  found_o,
    output logic [     SlotW-1:0] slot_o
);

  localparam int unsigned GroupBits = 64;
  localparam int unsigned Groups = TX_ENTRIES / GroupBits;
  localparam int unsigned GroupW = $clog2(Groups);

  logic [TX_ENTRIES-1:0] resend_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      resend_q <= '0;
    end else begin
      resend_q <= (resend_q | mark_i) & ~clear_i;
    end
  end

  // ===========================================================================
  // Group search
  // ===========================================================================

  // The tail's own group is searched twice: from the tail up first and below
  // the tail last, so resends leave oldest first.
  logic [   GroupW-1:0] tail_group;
  logic [GroupBits-1:0] tail_high_mask;
  logic [GroupBits-1:0] tail_high_mask_q;
  logic [   Groups-1:0] group_any;
  logic [     Groups:0] group_hit;
  logic [     GroupW:0] pick;
  logic                 pick_found;
  logic                 search_found_q;
  logic [   GroupW-1:0] search_group_q;
  logic [GroupBits-1:0] search_mask_q;
  logic [GroupBits-1:0] search_bits;
  logic [          5:0] search_bit;
  logic                 search_bit_found;
  logic                 cand_slot_found_q;
  logic [    SlotW-1:0] cand_slot_q;

  assign tail_group = tail_slot_i[SlotW-1-:GroupW];

  // The mask of the tail's slot and those above it in its group follows the
  // tail in a register, so the search does not start with a shift. The
  // tail moves by one slot at a time.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      tail_high_mask_q <= '1;
    end else if (tail_move_i) begin
      tail_high_mask_q <= tail_high_mask_q[GroupBits-2] ? tail_high_mask_q << 1 : '1;
    end
  end

  assign tail_high_mask = tail_high_mask_q;

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      group_any[g] = |resend_q[g*GroupBits+:GroupBits];
    end
  end

  always_comb begin
    group_hit[0] = |(resend_q[tail_group*GroupBits+:GroupBits] & tail_high_mask);
    for (int k = 1; k < Groups; k++) begin
      group_hit[k] = group_any[GroupW'(tail_group+GroupW'(k))];
    end
    group_hit[Groups] = |(resend_q[tail_group*GroupBits+:GroupBits] & ~tail_high_mask);
    pick              = '0;
    pick_found        = 1'b0;
    for (int k = Groups; k >= 0; k--) begin
      if (group_hit[k]) begin
        pick       = (GroupW + 1)'(k);
        pick_found = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Bit search in the picked group
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      search_found_q    <= 1'b0;
      search_group_q    <= '0;
      search_mask_q     <= '0;
      cand_slot_found_q <= 1'b0;
      cand_slot_q       <= '0;
    end else begin
      search_found_q <= pick_found;
      search_group_q <= tail_group + GroupW'(pick);
      if (pick == '0) begin
        search_mask_q <= tail_high_mask;
      end else if (32'(pick) == Groups) begin
        search_mask_q <= ~tail_high_mask;
      end else begin
        search_mask_q <= '1;
      end
      cand_slot_found_q <= search_found_q && search_bit_found;
      cand_slot_q       <= {search_group_q, search_bit};
    end
  end

  assign search_bits = resend_q[search_group_q*GroupBits+:GroupBits] & search_mask_q;

  always_comb begin
    search_bit       = '0;
    search_bit_found = 1'b0;
    for (int b = GroupBits - 1; b >= 0; b--) begin
      if (search_bits[b]) begin
        search_bit       = 6'(b);
        search_bit_found = 1'b1;
      end
    end
  end

  assign resend_o = resend_q;
  assign found_o  = cand_slot_found_q;
  assign slot_o   = cand_slot_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_found_known, found_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_pick_hits, !pick_found || group_hit[pick], clk_i, rst_n_i)
  `BPDC_ASSERT(a_tail_mask,
               tail_high_mask_q == ~((GroupBits'(1) << tail_slot_i[5:0]) - GroupBits'(1)), clk_i,
               rst_n_i)

endmodule
