// =============================================================================
// bpdc_gf128_mul.sv : four-stage Karatsuba GF(2^128) multiplier
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_gf128_mul
  import bpdc_crypto_pkg::*;
#(
    parameter int unsigned TAG_W = 4
) (
    input  logic              clk_i,
    input  logic              rst_n_i,
    input  logic              in_valid_i,
    input  logic [BlockW-1:0] a_i,
    input  logic [BlockW-1:0] b_i,
    input  logic [ TAG_W-1:0] in_tag_i,
    output logic              out_valid_o,
    output logic [BlockW-1:0] product_o,
    output logic [ TAG_W-1:0] out_tag_o
);

  // Nine 32-bit partial products: three per 64-bit product, in the order
  // high, middle, low of (a1 b1), (a0+a1)(b0+b1), (a0 b0)
  localparam int unsigned Parts = 9;

  logic [      3:0]        valid_q;
  logic [Parts-1:0][ 31:0] op_a_q;
  logic [Parts-1:0][ 31:0] op_b_q;
  logic [Parts-1:0][ 62:0] part_q;
  logic [    254:0]        wide_q;
  logic [TAG_W-1:0]        tag_q     [3];

  logic [    127:0]        poly_a;
  logic [    127:0]        poly_b;
  logic [      2:0][ 63:0] half_a;
  logic [      2:0][ 63:0] half_b;
  logic [      2:0][126:0] product64;

  // ===========================================================================
  // Stage 1: Karatsuba operands
  // ===========================================================================

  assign poly_a = reflect128(a_i);
  assign poly_b = reflect128(b_i);

  assign half_a = {poly_a[127:64], poly_a[127:64] ^ poly_a[63:0], poly_a[63:0]};
  assign half_b = {poly_b[127:64], poly_b[127:64] ^ poly_b[63:0], poly_b[63:0]};

  always_ff @(posedge clk_i) begin
    for (int h = 0; h < 3; h++) begin
      op_a_q[3*h+2] <= half_a[h][63:32];
      op_a_q[3*h+1] <= half_a[h][63:32] ^ half_a[h][31:0];
      op_a_q[3*h]   <= half_a[h][31:0];
      op_b_q[3*h+2] <= half_b[h][63:32];
      op_b_q[3*h+1] <= half_b[h][63:32] ^ half_b[h][31:0];
      op_b_q[3*h]   <= half_b[h][31:0];
    end
    tag_q[0] <= in_tag_i;
  end

  // ===========================================================================
  // Stage 2: partial products
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < Parts; p++) begin
      part_q[p] <= clmul32(op_a_q[p], op_b_q[p]);
    end
    tag_q[1] <= tag_q[0];
  end

  // ===========================================================================
  // Stage 3: recombination
  // ===========================================================================

  always_comb begin
    for (int h = 0; h < 3; h++) begin
      product64[h] = karatsuba64(part_q[3*h+2], part_q[3*h+1], part_q[3*h]);
    end
  end

  always_ff @(posedge clk_i) begin
    wide_q   <= karatsuba128(product64[2], product64[1], product64[0]);
    tag_q[2] <= tag_q[1];
  end

  // ===========================================================================
  // Stage 4: reduction
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    product_o <= reflect128(gf_reduce(wide_q));
    out_tag_o <= tag_q[2];
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:0], in_valid_i};
    end
  end

  assign out_valid_o = valid_q[3];

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_valid_known, in_valid_i, clk_i, rst_n_i)

endmodule
