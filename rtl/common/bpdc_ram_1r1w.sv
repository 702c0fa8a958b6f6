// =============================================================================
// bpdc_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_ram_1r1w #(
    parameter  int unsigned DEPTH        = 256,
    parameter  int unsigned WIDTH        = 64,
    // 1 to 4 cycles from re_i to rdata_o
    parameter  int unsigned READ_LATENCY = 1,
    localparam int unsigned AddrW        = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    // Needed for READ_LATENCY 2 and above, where the enables are registered
    input  logic             rst_n_i = 1'b1,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);

  localparam int unsigned BitW = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  if (READ_LATENCY < 1 || READ_LATENCY > 4) begin : g_bad_latency
    $error("READ_LATENCY out of range");
  end

`ifdef BPDC_MACROS
  localparam bit UseMacro = (DEPTH * WIDTH > bpdc_ram_macro_pkg::MacroMinBits);
`else
  localparam bit UseMacro = 1'b0;
`endif

  // ===========================================================================
  // Array
  // ===========================================================================

  // The behavioural array stays at module level for flip_bit, even when the
  // macro branch is built.
  logic [WIDTH-1:0] mem_q[DEPTH];

  if (UseMacro) begin : g_macro
`ifdef BPDC_MACROS
    bpdc_ram_macro_1r1w #(
        .DEPTH       (DEPTH),
        .WIDTH       (WIDTH),
        .READ_LATENCY(READ_LATENCY)
    ) u_macro (
        .clk_i  (clk_i),
        .rst_n_i(rst_n_i),
        .we_i   (we_i),
        .waddr_i(waddr_i),
        .wdata_i(wdata_i),
        .re_i   (re_i),
        .raddr_i(raddr_i),
        .rdata_o(rdata_o)
    );
`endif
  end else begin : g_array
    // Input stage
    logic             array_we;
    logic [AddrW-1:0] array_waddr;
    logic [WIDTH-1:0] array_wdata;
    logic             array_re;
    logic [AddrW-1:0] array_raddr;

    // Both ports take the same delay, so a read still sees the array as it was
    // before a write issued in the same cycle.
    if (READ_LATENCY >= 2) begin : g_in_stage
      logic             we_q;
      logic [AddrW-1:0] waddr_q;
      logic [WIDTH-1:0] wdata_q;
      logic             re_q;
      logic [AddrW-1:0] raddr_q;

      always_ff @(posedge clk_i or negedge rst_n_i) begin
        if (!rst_n_i) begin
          we_q <= 1'b0;
          re_q <= 1'b0;
        end else begin
          we_q <= we_i;
          re_q <= re_i;
        end
      end

      always_ff @(posedge clk_i) begin
        if (we_i) begin
          waddr_q <= waddr_i;
          wdata_q <= wdata_i;
        end
        if (re_i) begin
          raddr_q <= raddr_i;
        end
      end

      assign array_we    = we_q;
      assign array_waddr = waddr_q;
      assign array_wdata = wdata_q;
      assign array_re    = re_q;
      assign array_raddr = raddr_q;
    end else begin : g_in_direct
      assign array_we    = we_i;
      assign array_waddr = waddr_i;
      assign array_wdata = wdata_i;
      assign array_re    = re_i;
      assign array_raddr = raddr_i;
    end

    logic [WIDTH-1:0] array_rdata;

    always_ff @(posedge clk_i) begin
      if (array_we) begin
        mem_q[array_waddr] <= array_wdata;
      end
    end

    // Read before write on a shared address
    always_ff @(posedge clk_i) begin
      if (array_re) begin
        array_rdata <= mem_q[array_raddr];
      end
    end

    // Output stages
    if (READ_LATENCY >= 3) begin : g_out_stage
      bpdc_ram_read_stage #(
          .WIDTH (WIDTH),
          .STAGES(READ_LATENCY - 2)
      ) u_read_stage (
          .clk_i  (clk_i),
          .rst_n_i(rst_n_i),
          .read_i (array_re),
          .rdata_i(array_rdata),
          .rdata_o(rdata_o)
      );
    end else begin : g_out_direct
      assign rdata_o = array_rdata;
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
