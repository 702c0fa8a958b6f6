// =============================================================================
// bpdc_crypto_keys.sv : key slots with two phases each
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_crypto_keys
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 514
) (
    input  logic                        clk_i,
    input  logic                        rst_n_i,
    input  logic                        key_wr_valid_i,
    input  bpdc_key_wr_t                key_wr_i,
    input  logic                        lookup_i,
    input  logic         [KeySlotW-1:0] lookup_slot_i,
    input  logic                        lookup_phase_i,
    output logic                        key_valid_o,
    output logic         [       255:0] key_o
);

  localparam int unsigned Entries = 2 * NUM_SLOTS;
  localparam int unsigned AddrW = $clog2(Entries);

  logic [Entries-1:0] valid_q;
  logic               write;
  logic [  AddrW-1:0] waddr;
  logic [  AddrW-1:0] raddr;

  // ===========================================================================
  // Key RAM and phase valid bits
  // ===========================================================================

  // A key arrives whole in one write, so a packet never sees half of it
  assign write = key_wr_valid_i && (32'(key_wr_i.slot) < NUM_SLOTS);
  assign waddr = {(AddrW - 1)'(key_wr_i.slot), key_wr_i.phase};
  assign raddr = {(AddrW - 1)'(lookup_slot_i), lookup_phase_i};

  bpdc_ram_1r1w #(
      .DEPTH(Entries),
      .WIDTH(256)
  ) u_key_ram (
      .clk_i  (clk_i),
      .we_i   (write),
      .waddr_i(waddr),
      .wdata_i(key_wr_i.key),
      .re_i   (lookup_i),
      .raddr_i(raddr),
      .rdata_o(key_o)
  );

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      valid_q <= '0;
    end else if (write) begin
      valid_q[waddr] <= 1'b1;
    end
  end

  // Sampled in the same cycle as the RAM read, so a key written in that
  // cycle is seen neither in the bit nor in the data
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      key_valid_o <= 1'b0;
    end else if (lookup_i) begin
      key_valid_o <= valid_q[raddr];
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT(a_slot_range, key_wr_valid_i |-> 32'(key_wr_i.slot) < NUM_SLOTS, clk_i, rst_n_i)
  `BPDC_ASSERT(a_lookup_range, lookup_i |-> 32'(lookup_slot_i) < NUM_SLOTS, clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_ctrl_known, {key_wr_valid_i, lookup_i}, clk_i, rst_n_i)

endmodule
