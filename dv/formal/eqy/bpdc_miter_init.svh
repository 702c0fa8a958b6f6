// =============================================================================
// bpdc_miter_init.svh : reset and power-up of a mutant miter
// =============================================================================

// The including miter has clk_i, rst_n_i and the relation same_state.

  // ===========================================================================
  // Reset and power-up
  // ===========================================================================

  // Both copies power up alike, and the first cycle is a reset. The reset
  // may come again at any time.
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) begin
      assume (!rst_n_i);
      assume (same_state);
    end
  end
