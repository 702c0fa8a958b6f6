// =============================================================================
// bpdc_crypto_hold.sv : hold buffer on one-port 256-bit words
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_crypto_hold
  import bpdc_pkg::*;
#(
    parameter  int unsigned HOLD_WORDS = 4096,
    localparam int unsigned AddrW      = $clog2(HOLD_WORDS)
) (
    input  logic             clk_i,
    input  logic             rst_n_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [DataW-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [DataW-1:0] rdata_o
);

  localparam int unsigned Lanes = 4;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned RowW = AddrW - LaneW;
  localparam int unsigned Rows = HOLD_WORDS / Lanes;
  localparam int unsigned WideW = Lanes * DataW;

  logic [Lanes-1:0][DataW-1:0] gather_q;
  logic [LaneW-1:0]            wlane;
  logic [ RowW-1:0]            wrow;
  logic                        row_done;
  logic                        pend_q;
  logic [ RowW-1:0]            pend_row_q;
  logic                        ram_read;
  logic                        ram_write;
  logic [ RowW-1:0]            ram_addr;
  logic [Lanes-1:0][DataW-1:0] ram_wdata;
  logic [Lanes-1:0][DataW-1:0] ram_rdata;

  // ===========================================================================
  // Write gather
  // ===========================================================================

  // Every packet's records start on a row, so the words of a row arrive in
  // lane order. A row is written when its last lane arrives, or one cycle
  // later when a read holds the port.
  assign wlane    = waddr_i[LaneW-1:0];
  assign wrow     = waddr_i[AddrW-1:LaneW];
  assign row_done = we_i && (wlane == LaneW'(Lanes - 1));

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      gather_q[wlane] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      pend_q <= 1'b0;
    end else begin
      pend_q <= row_done && ram_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_done) begin
      pend_row_q <= wrow;
    end
  end

  // Last write address, for the lane order check only
  logic [AddrW-1:0] last_waddr_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      last_waddr_q <= waddr_i;
    end
  end

  always_comb begin
    ram_wdata = gather_q;
    if (!pend_q) begin
      ram_wdata[Lanes-1] = wdata_i;
    end
  end

  // ===========================================================================
  // Row RAM
  // ===========================================================================

  // A read of lane 0 fetches the row, and lanes 1 to 3 come from the row
  // register, so the port is read at most once in four cycles
  assign ram_read  = re_i && (raddr_i[LaneW-1:0] == '0);
  assign ram_write = pend_q || (row_done && !ram_read);
  assign ram_addr  = ram_read ? raddr_i[AddrW-1:LaneW] : pend_q ? pend_row_q : wrow;

  bpdc_ram_sp #(
      .DEPTH(Rows),
      .WIDTH(WideW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .en_i   (ram_read || ram_write),
      .we_i   (ram_write),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // ===========================================================================
  // Read lanes
  // ===========================================================================

  logic                        fetched_q;
  logic [LaneW-1:0]            rlane_q;
  logic [Lanes-1:0][DataW-1:0] row_q;
  logic [ RowW-1:0]            row_addr_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      fetched_q <= 1'b0;
    end else begin
      fetched_q <= ram_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rlane_q <= raddr_i[LaneW-1:0];
    end
    if (ram_read) begin
      row_addr_q <= raddr_i[AddrW-1:LaneW];
    end
    if (fetched_q) begin
      row_q <= ram_rdata;
    end
  end

  assign rdata_o = fetched_q ? ram_rdata[0] : row_q[rlane_q];

  // ===========================================================================
  // Checks
  // ===========================================================================

  if (HOLD_WORDS % Lanes != 0) begin : g_bad_words
    $error("HOLD_WORDS must be a multiple of four");
  end

  `BPDC_ASSERT(a_lane_order, we_i && wlane != '0 |-> waddr_i == last_waddr_q + AddrW'(1), clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_pend_alone, pend_q |-> !ram_read, clk_i, rst_n_i)
  `BPDC_ASSERT(a_no_lost_row, pend_q |-> !row_done, clk_i, rst_n_i)
  `BPDC_ASSERT(a_lane_of_row,
               re_i && raddr_i[LaneW-1:0] != '0 |-> raddr_i[AddrW-1:LaneW] == row_addr_q, clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_read_committed, row_done && ram_read |-> raddr_i[AddrW-1:LaneW] != wrow, clk_i,
               rst_n_i)

  `BPDC_COVER(c_write_waits, row_done && ram_read, clk_i, rst_n_i)

endmodule
