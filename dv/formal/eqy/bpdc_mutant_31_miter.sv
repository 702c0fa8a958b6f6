// =============================================================================
// bpdc_mutant_31_miter.sv : GHASH engine against its mutated copy from reset
// =============================================================================

`include "bpdc_ghash_inst.svh"

module bpdc_mutant_31_miter
  import bpdc_crypto_pkg::*;
#(
    parameter int unsigned COUNT_W = 11
) (
    `BPDC_GHASH_PORTS
);

  // ===========================================================================
  // Both copies on the same inputs
  // ===========================================================================

  `BPDC_GHASH_INST(bpdc_crypto_ghash, u_gold, gold_)

  `BPDC_GHASH_INST(bpdc_crypto_ghash_mutant, u_gate, gate_)

  // ===========================================================================
  // State relation
  // ===========================================================================

  // Every register matches, but for the flush flag, which may differ only
  // while no packet is open. With no packet open the flag issues nothing and
  // is cleared at the next edge, which is the whole effect of its reset value.
  logic same_state;

  always_comb begin
    same_state = (u_gold.remaining_q == u_gate.remaining_q)
              && (u_gold.lane_q == u_gate.lane_q)
              && (u_gold.packet_q == u_gate.packet_q)
              && (u_gold.powers_q == u_gate.powers_q)
              && (u_gold.sum_q == u_gate.sum_q)
              && (u_gold.out_valid_o == u_gate.out_valid_o)
              && (u_gold.out_o == u_gate.out_o)
              && (u_gold.u_mul.valid_q == u_gate.u_mul.valid_q)
              && (u_gold.u_mul.op_a_q == u_gate.u_mul.op_a_q)
              && (u_gold.u_mul.op_b_q == u_gate.u_mul.op_b_q)
              && (u_gold.u_mul.part_q == u_gate.u_mul.part_q)
              && (u_gold.u_mul.wide_q == u_gate.u_mul.wide_q)
              && (u_gold.u_mul.product_o == u_gate.u_mul.product_o)
              && (u_gold.u_mul.out_tag_o == u_gate.u_mul.out_tag_o);
    for (int l = 0; l < 4; l++) begin
      same_state = same_state && (u_gold.acc_q[l] == u_gate.acc_q[l]);
    end
    for (int s = 0; s < 3; s++) begin
      same_state = same_state && (u_gold.u_mul.tag_q[s] == u_gate.u_mul.tag_q[s]);
    end
    same_state = same_state && ((u_gold.flush_pending_q == u_gate.flush_pending_q)
                                || (u_gold.remaining_q == '0));
  end

`include "bpdc_miter_init.svh"

  // ===========================================================================
  // Equivalence
  // ===========================================================================

  always_comb begin
    a_state : assert (same_state);
    a_out_valid : assert (gold_out_valid == gate_out_valid);
    a_out : assert (gold_out == gate_out);
    a_ext_ready : assert (gold_ext_ready == gate_ext_ready);
    a_ext_valid : assert (gold_ext_valid == gate_ext_valid);
    a_ext_product : assert (gold_ext_product == gate_ext_product);
  end

endmodule
