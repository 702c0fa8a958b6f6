// =============================================================================
// bpdc_ram_sp.sv : single-port RAM wrapper
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_ram_sp #(
    parameter  int unsigned DEPTH        = 256,
    parameter  int unsigned WIDTH        = 64,
    // 1 to 4 cycles from en_i to rdata_o
    parameter  int unsigned READ_LATENCY = 1,
    localparam int unsigned AddrW        = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    // Needed for READ_LATENCY 2 and above, where the enable is registered
    input  logic             rst_n_i = 1'b1,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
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
    bpdc_ram_macro_sp #(
        .DEPTH       (DEPTH),
        .WIDTH       (WIDTH),
        .READ_LATENCY(READ_LATENCY)
    ) u_macro (
        .clk_i  (clk_i),
        .rst_n_i(rst_n_i),
        .en_i   (en_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o)
    );
`endif
  end else begin : g_array
    // Input stage
    logic             array_en;
    logic             array_we;
    logic [AddrW-1:0] array_addr;
    logic [WIDTH-1:0] array_wdata;

    if (READ_LATENCY >= 2) begin : g_in_stage
      logic             en_q;
      logic             we_q;
      logic [AddrW-1:0] addr_q;
      logic [WIDTH-1:0] wdata_q;

      always_ff @(posedge clk_i or negedge rst_n_i) begin
        if (!rst_n_i) begin
          en_q <= 1'b0;
        end else begin
          en_q <= en_i;
        end
      end

      always_ff @(posedge clk_i) begin
        if (en_i) begin
          we_q    <= we_i;
          addr_q  <= addr_i;
          wdata_q <= wdata_i;
        end
      end

      assign array_en    = en_q;
      assign array_we    = we_q;
      assign array_addr  = addr_q;
      assign array_wdata = wdata_q;
    end else begin : g_in_direct
      assign array_en    = en_i;
      assign array_we    = we_i;
      assign array_addr  = addr_i;
      assign array_wdata = wdata_i;
    end

    logic [WIDTH-1:0] array_rdata;

    always_ff @(posedge clk_i) begin
      if (array_en) begin
        if (array_we) begin
          mem_q[array_addr] <= array_wdata;
        end else begin
          array_rdata <= mem_q[array_addr];
        end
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
          .read_i (array_en && !array_we),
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

  `BPDC_ASSERT_KNOWN(a_en_known, en_i, clk_i, 1'b1)
  `BPDC_ASSERT(a_ctl_known, !en_i || !$isunknown({we_i, addr_i}), clk_i, 1'b1)
  `BPDC_ASSERT(a_addr_range, !en_i || (32'(addr_i) < DEPTH), clk_i, 1'b1)

  // The constraints give the reset of the registered enable two cycles of
  // recovery. That holds only while en_i is low in the cycle in which
  // rst_n_i rises, so the enable loads its reset value on the first edge
  // whether or not the release has arrived. This is checked without the
  // usual disable on reset, which would hide that cycle, and at every read
  // latency, so that a change of latency cannot break the constraint.
`ifndef BPDC_NO_SVA
  a_en_low_at_release :
  assert property (@(posedge clk_i) (rst_n_i && ($past(rst_n_i) === 1'b0)) |-> !en_i)
  else $error("%m: %s", "a_en_low_at_release");
`endif

endmodule
