// =============================================================================
// bpdc_mutant_31_miter.sv : GHASH engine against its mutated copy from reset
// =============================================================================

module bpdc_mutant_31_miter
  import bpdc_crypto_pkg::*;
#(
    parameter int unsigned COUNT_W = 11
) (
    input logic                      clk_i,
    input logic                      rst_n_i,
    input logic                      start_i,
    input logic [COUNT_W-1:0]        blocks_i,
    input logic [        3:0][127:0] powers_i,
    input logic                      block_valid_i,
    input logic [ BlockW-1:0]        block_i,
    input logic                      flush_i,
    input logic                      ext_valid_i,
    input logic [ BlockW-1:0]        ext_a_i,
    input logic [ BlockW-1:0]        ext_b_i
);

  // ===========================================================================
  // Both copies on the same inputs
  // ===========================================================================

  logic              gold_out_valid;
  logic [BlockW-1:0] gold_out;
  logic              gold_ext_ready;
  logic              gold_ext_valid;
  logic [BlockW-1:0] gold_ext_product;
  logic              gate_out_valid;
  logic [BlockW-1:0] gate_out;
  logic              gate_ext_ready;
  logic              gate_ext_valid;
  logic [BlockW-1:0] gate_ext_product;

  bpdc_crypto_ghash #(
      .COUNT_W(COUNT_W)
  ) u_gold (
      .clk_i        (clk_i),
      .rst_n_i      (rst_n_i),
      .start_i      (start_i),
      .blocks_i     (blocks_i),
      .powers_i     (powers_i),
      .block_valid_i(block_valid_i),
      .block_i      (block_i),
      .flush_i      (flush_i),
      .out_valid_o  (gold_out_valid),
      .out_o        (gold_out),
      .ext_valid_i  (ext_valid_i),
      .ext_ready_o  (gold_ext_ready),
      .ext_a_i      (ext_a_i),
      .ext_b_i      (ext_b_i),
      .ext_valid_o  (gold_ext_valid),
      .ext_product_o(gold_ext_product)
  );

  bpdc_crypto_ghash_mutant #(
      .COUNT_W(COUNT_W)
  ) u_gate (
      .clk_i        (clk_i),
      .rst_n_i      (rst_n_i),
      .start_i      (start_i),
      .blocks_i     (blocks_i),
      .powers_i     (powers_i),
      .block_valid_i(block_valid_i),
      .block_i      (block_i),
      .flush_i      (flush_i),
      .out_valid_o  (gate_out_valid),
      .out_o        (gate_out),
      .ext_valid_i  (ext_valid_i),
      .ext_ready_o  (gate_ext_ready),
      .ext_a_i      (ext_a_i),
      .ext_b_i      (ext_b_i),
      .ext_valid_o  (gate_ext_valid),
      .ext_product_o(gate_ext_product)
  );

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
