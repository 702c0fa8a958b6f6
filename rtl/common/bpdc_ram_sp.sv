// =============================================================================
// bpdc_ram_sp.sv : single-port RAM wrapper
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_ram_sp #(
    parameter  int unsigned DEPTH = 256,
    parameter  int unsigned WIDTH = 64,
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  // ===========================================================================
  // Behavioural array
  // ===========================================================================

  localparam int unsigned BitW = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end

`ifndef SYNTHESIS
  // Error injection for testbenches
  task automatic flip_bit(input logic [AddrW-1:0] addr, input logic [BitW-1:0] bit_index);
    mem_q[addr][bit_index] = ~mem_q[addr][bit_index];
  endtask
`endif

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_en_known, en_i, clk_i, 1'b1)
  `BPDC_ASSERT(a_ctl_known, !en_i || !$isunknown({we_i, addr_i}), clk_i, 1'b1)
  `BPDC_ASSERT(a_addr_range, !en_i || (32'(addr_i) < DEPTH), clk_i, 1'b1)

endmodule
