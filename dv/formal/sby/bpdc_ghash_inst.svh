// =============================================================================
// bpdc_ghash_inst.svh : GHASH engine ports and instance for proofs
// =============================================================================

// BPDC_GHASH_PORTS is the port list of a wrapper with the parameter COUNT_W.
// BPDC_GHASH_INST(MODULE, NAME, PREFIX) places one engine on those ports and
// declares its outputs with PREFIX in front of their names.

`ifndef BPDC_GHASH_INST_SVH
`define BPDC_GHASH_INST_SVH

`define BPDC_GHASH_PORTS \
    input logic                      clk_i, \
    input logic                      rst_n_i, \
    input logic                      start_i, \
    input logic [COUNT_W-1:0]        blocks_i, \
    input logic [        3:0][127:0] powers_i, \
    input logic                      block_valid_i, \
    input logic [ BlockW-1:0]        block_i, \
    input logic                      flush_i, \
    input logic                      ext_valid_i, \
    input logic [ BlockW-1:0]        ext_a_i, \
    input logic [ BlockW-1:0]        ext_b_i

`define BPDC_GHASH_INST(MODULE, NAME, PREFIX) \
  logic              PREFIX``out_valid; \
  logic [BlockW-1:0] PREFIX``out; \
  logic              PREFIX``ext_ready; \
  logic              PREFIX``ext_valid; \
  logic [BlockW-1:0] PREFIX``ext_product; \
  MODULE #( \
      .COUNT_W(COUNT_W) \
  ) NAME ( \
      .clk_i        (clk_i), \
      .rst_n_i      (rst_n_i), \
      .start_i      (start_i), \
      .blocks_i     (blocks_i), \
      .powers_i     (powers_i), \
      .block_valid_i(block_valid_i), \
      .block_i      (block_i), \
      .flush_i      (flush_i), \
      .out_valid_o  (PREFIX``out_valid), \
      .out_o        (PREFIX``out), \
      .ext_valid_i  (ext_valid_i), \
      .ext_ready_o  (PREFIX``ext_ready), \
      .ext_a_i      (ext_a_i), \
      .ext_b_i      (ext_b_i), \
      .ext_valid_o  (PREFIX``ext_valid), \
      .ext_product_o(PREFIX``ext_product) \
  );

`endif
