// =============================================================================
// bpdc_tx_retx_epoch.sv : epoch boundary and sequence offsets
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_tx_retx_epoch (
    input logic clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n_i,
    /* verilator lint_on SYNCASYNCNET */

    input logic [31:0] epoch_i,
    input logic        epoch_wr_i,
    input logic [31:0] head_i,
    input logic [31:0] send_i,
    input logic [31:0] tail_i,

    output logic [31:0] epoch_old_o,
    output logic [31:0] boundary_o,
    output logic [31:0] offset_cur_o,
    output logic [31:0] offset_old_o,
    output logic [31:0] force_until_o,
    output logic        old_live_o,
    output logic        gate_o
);

  logic [31:0] epoch_seen_q;
  logic [31:0] epoch_old_q;
  logic [31:0] boundary_q;
  logic [31:0] offset_cur_q;
  logic [31:0] offset_old_q;
  logic [31:0] force_until_q;
  logic        old_pend_q;
  logic        old_live;

  // Entries before the boundary belong to the old epoch until the tail
  // reaches it. The entry of sequence s is s plus the epoch's offset, because
  // a skipped sequence takes an entry of its own that is never live. The old
  // epoch is tracked by a flag rather than by the distance from the tail,
  // because a distance cut to the table's width comes round again once the
  // tail is far past the boundary.
  assign old_live = old_pend_q && (tail_i != boundary_q);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      epoch_seen_q  <= '0;
      epoch_old_q   <= '0;
      boundary_q    <= '0;
      offset_cur_q  <= '0;
      offset_old_q  <= '0;
      force_until_q <= '0;
      old_pend_q    <= 1'b0;
    end else begin
      epoch_seen_q <= epoch_i;
      if (epoch_wr_i) begin
        old_pend_q <= 1'b1;
      end else if (tail_i == boundary_q) begin
        old_pend_q <= 1'b0;
      end
      if (epoch_wr_i) begin
        // Entries of the epoch before the old one are abandoned
        if (old_live) begin
          force_until_q <= boundary_q;
        end
        epoch_old_q  <= epoch_seen_q;
        offset_old_q <= offset_cur_q;
        offset_cur_q <= head_i;
        boundary_q   <= head_i;
      end
    end
  end

  assign epoch_old_o   = epoch_old_q;
  assign boundary_o    = boundary_q;
  assign offset_cur_o  = offset_cur_q;
  assign offset_old_o  = offset_old_q;
  assign force_until_o = force_until_q;
  assign old_live_o    = old_live;
  assign gate_o        = old_live && (send_i == boundary_q);

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_offset_known, offset_cur_q, clk_i, rst_n_i)

endmodule
