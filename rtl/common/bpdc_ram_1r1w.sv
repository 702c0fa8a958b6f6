// =============================================================================
// bpdc_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_ram_1r1w #(
    parameter  int unsigned DEPTH = 256,
    parameter  int unsigned WIDTH = 64,
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);

  // ===========================================================================
  // Behavioural array
  // ===========================================================================

  localparam int unsigned BitW = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  // Read before write on a shared address
  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_o <= mem_q[raddr_i];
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

  `BPDC_ASSERT_KNOWN(a_we_known, we_i, clk_i, 1'b1)
  `BPDC_ASSERT_KNOWN(a_re_known, re_i, clk_i, 1'b1)
  `BPDC_ASSERT(a_waddr_known, !we_i || !$isunknown(waddr_i), clk_i, 1'b1)
  `BPDC_ASSERT(a_raddr_known, !re_i || !$isunknown(raddr_i), clk_i, 1'b1)
  `BPDC_ASSERT(a_waddr_range, !we_i || (32'(waddr_i) < DEPTH), clk_i, 1'b1)
  `BPDC_ASSERT(a_raddr_range, !re_i || (32'(raddr_i) < DEPTH), clk_i, 1'b1)

endmodule
