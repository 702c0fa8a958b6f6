// =============================================================================
// bpdc_crypto_ghash.sv : four-lane GHASH engine with a spare product port
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_crypto_ghash
  import bpdc_crypto_pkg::*;
#(
    parameter int unsigned COUNT_W = 11
) (
    input  logic                      clk_i,
    input  logic                      rst_n_i,
    // Packet start, at least one cycle before its first block
    input  logic                      start_i,
    input  logic [COUNT_W-1:0]        blocks_i,
    input  logic [        3:0][127:0] powers_i,
    input  logic                      block_valid_i,
    input  logic [ BlockW-1:0]        block_i,
    input  logic                      flush_i,
    output logic                      out_valid_o,
    output logic [ BlockW-1:0]        out_o,
    // Products for a key commit, in cycles without a block
    input  logic                      ext_valid_i,
    output logic                      ext_ready_o,
    input  logic [ BlockW-1:0]        ext_a_i,
    input  logic [ BlockW-1:0]        ext_b_i,
    output logic                      ext_valid_o,
    output logic [ BlockW-1:0]        ext_product_o
);

  localparam int unsigned Lanes = 4;

  typedef struct packed {
    logic       ext;
    logic       packet;
    logic [1:0] lane;
    logic       final_power;
    logic       last;
  } op_tag_t;

  logic    [        3:0][127:0] powers_q;
  logic    [COUNT_W-1:0]        remaining_q;
  logic    [        1:0]        lane_q;
  logic                         packet_q;
  logic                         flush_pending_q;
  logic    [ BlockW-1:0]        acc_q           [Lanes];
  logic    [ BlockW-1:0]        sum_q;

  logic                         take;
  logic                         flush_op;
  logic    [        1:0]        lane;
  logic    [        1:0]        power;
  logic    [ BlockW-1:0]        lane_value;
  logic                         forward;

  logic                         mul_valid;
  logic    [ BlockW-1:0]        mul_a;
  logic    [ BlockW-1:0]        mul_b;
  op_tag_t                      mul_tag;
  logic                         prod_valid;
  logic    [ BlockW-1:0]        product;
  op_tag_t                      prod_tag;
  logic                         lane_result;

  // ===========================================================================
  // Block issue
  // ===========================================================================

  // Blocks past the packet's count are ignored. A flush of a short packet
  // issues one empty product marked last, so every packet yields one result.
  // The blocks still to come are counted down, so the power select needs no
  // subtraction in front of the multiplier.
  assign take = block_valid_i && (remaining_q != '0);
  assign flush_op = (flush_i || flush_pending_q) && !take && (remaining_q != '0);
  assign lane = lane_q;
  assign power = (remaining_q > COUNT_W'(Lanes)) ? 2'd3 : 2'(remaining_q - COUNT_W'(1));

  assign lane_result = prod_valid && !prod_tag.ext && !prod_tag.final_power
      && (prod_tag.packet == packet_q);
  assign forward = lane_result && (prod_tag.lane == lane);
  assign lane_value = acc_q[lane];

  always_comb begin
    mul_valid = 1'b0;
    mul_a     = ext_a_i;
    mul_b     = ext_b_i;
    mul_tag   = '{ext: 1'b1, packet: packet_q, lane: lane, final_power: 1'b0, last: 1'b0};
    if (take) begin
      mul_valid           = 1'b1;
      mul_a               = block_i ^ lane_value;
      mul_b               = powers_q[power];
      mul_tag.ext         = 1'b0;
      mul_tag.final_power = remaining_q <= COUNT_W'(Lanes);
      mul_tag.last        = remaining_q == COUNT_W'(1);
    end else if (flush_op) begin
      mul_valid           = 1'b1;
      mul_a               = '0;
      mul_b               = '0;
      mul_tag.ext         = 1'b0;
      mul_tag.last        = 1'b1;
      mul_tag.final_power = 1'b1;
    end else if (ext_valid_i) begin
      mul_valid = 1'b1;
    end
  end

  assign ext_ready_o = !take && !flush_op;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      flush_pending_q <= 1'b0;
    end else begin
      flush_pending_q <= (flush_i || flush_pending_q) && !flush_op && !start_i
          && (remaining_q != COUNT_W'(take));
    end
  end

  // A start may meet the flush of the packet before it, which then issues in
  // the start cycle, because the start itself needs no product
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      remaining_q <= '0;
      lane_q      <= '0;
      packet_q    <= 1'b0;
    end else if (start_i) begin
      remaining_q <= blocks_i;
      lane_q      <= '0;
      packet_q    <= !packet_q;
    end else if (take) begin
      remaining_q <= remaining_q - COUNT_W'(1);
      lane_q      <= lane_q + 2'd1;
    end else if (flush_op) begin
      remaining_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      powers_q <= powers_i;
    end
    for (int l = 0; l < Lanes; l++) begin
      if (start_i) begin
        acc_q[l] <= '0;
      end else if (lane_result && prod_tag.lane == 2'(l)) begin
        acc_q[l] <= product;
      end
    end
  end

  // ===========================================================================
  // Multiplier
  // ===========================================================================

  bpdc_gf128_mul #(
      .TAG_W($bits(op_tag_t))
  ) u_mul (
      .clk_i      (clk_i),
      .rst_n_i    (rst_n_i),
      .in_valid_i (mul_valid),
      .a_i        (mul_a),
      .b_i        (mul_b),
      .in_tag_i   (mul_tag),
      .out_valid_o(prod_valid),
      .product_o  (product),
      .out_tag_o  (prod_tag)
  );

  // ===========================================================================
  // Final combine
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      sum_q       <= '0;
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= prod_valid && !prod_tag.ext && prod_tag.last;
      if (prod_valid && !prod_tag.ext && prod_tag.final_power) begin
        sum_q <= prod_tag.last ? '0 : sum_q ^ product;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    out_o <= sum_q ^ product;
  end

  assign ext_valid_o   = prod_valid && prod_tag.ext;
  assign ext_product_o = product;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_ctrl_known, {start_i, block_valid_i, flush_i, ext_valid_i}, clk_i, rst_n_i)
  `BPDC_ASSERT(a_start_idle, start_i |-> !block_valid_i, clk_i, rst_n_i)
  `BPDC_ASSERT(a_start_ended, start_i |-> (remaining_q == '0) || flush_op, clk_i, rst_n_i)
  `BPDC_ASSERT(a_start_blocks, start_i |-> blocks_i != '0, clk_i, rst_n_i)

  // The accumulator is read without a bypass, which holds because blocks
  // never come three in a row and starts are three cycles apart or more
  `BPDC_ASSERT(a_no_forward, !(take && forward), clk_i, rst_n_i)

  `BPDC_COVER(c_flush, flush_op, clk_i, rst_n_i)
  `BPDC_COVER(c_flush_at_start, flush_op && start_i, clk_i, rst_n_i)
  `BPDC_COVER(c_ext_held, ext_valid_i && !ext_ready_o, clk_i, rst_n_i)

endmodule
