// =============================================================================
// bpdc_ghash_forward_fv.sv : GHASH lane forwarding proof wrapper
// =============================================================================

`include "bpdc_ghash_inst.svh"

module bpdc_ghash_forward_fv
  import bpdc_crypto_pkg::*;
#(
    parameter int unsigned COUNT_W = 4
) (
    `BPDC_GHASH_PORTS
);

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  `BPDC_GHASH_INST(bpdc_crypto_ghash, u_dut, )

  // ===========================================================================
  // Input contract
  // ===========================================================================

  logic       started_q = 1'b0;
  logic [1:0] block_run_q;
  logic [1:0] start_gap_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Blocks in the last two cycles, cycles since the last start
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      block_run_q <= '0;
      start_gap_q <= '1;
    end else begin
      block_run_q <= {block_run_q[0], block_valid_i};
      if (start_i) begin
        start_gap_q <= '0;
      end else if (start_gap_q != '1) begin
        start_gap_q <= start_gap_q + 2'd1;
      end
    end
  end

  always_comb begin
    assume (rst_n_i == started_q);

    // Never three blocks in a row, starts three cycles apart or more
    assume (!(block_valid_i && (block_run_q == 2'b11)));
    if (start_i) begin
      assume (start_gap_q >= 2'd2);
    end

    // The engine's own start rules
    if (start_i) begin
      assume (!block_valid_i);
      assume (blocks_i != '0);
      assume ((u_dut.remaining_q == '0) || u_dut.flush_op);
    end
  end

  // ===========================================================================
  // Property
  // ===========================================================================

  always_comb begin
    if (started_q) begin
      a_no_forward :
      assert (!(u_dut.take && u_dut.lane_result && (u_dut.prod_tag.lane == u_dut.lane)));
    end
  end

  // ===========================================================================
  // Covers
  // ===========================================================================

  always_comb begin
    if (started_q) begin
      c_result : cover (u_dut.take && u_dut.lane_result);
      c_burst : cover (block_valid_i && (block_run_q == 2'b01) && u_dut.lane_result);
    end
  end

endmodule
