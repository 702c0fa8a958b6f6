// =============================================================================
// bpdc_tx_reader.sv : streams a run of RAM words with backpressure
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_tx_reader
  import bpdc_pkg::*;
#(
    parameter int unsigned DEPTH = 2304,
    parameter int unsigned AddrW = $clog2(DEPTH)
) (
    input  logic             clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             start_i,
    input  logic [AddrW-1:0] base_i,
    input  logic [     11:0] words_i,
    input  logic [     11:0] avail_i,
    output logic             idle_o,
    output logic             re_o,
    output logic [AddrW-1:0] raddr_o,
    input  logic [DataW-1:0] rdata_i,
    output logic             valid_o,
    input  logic             ready_i,
    output logic [DataW-1:0] data_o,
    output logic             last_o
);

  localparam int unsigned BufDepth = 4;
  localparam int unsigned CountW = $clog2(BufDepth + 1);

  logic [      11:0] remaining_q;
  logic [      11:0] issued_q;
  logic [ AddrW-1:0] addr_q;
  logic              landing_q;
  logic              landing_last_q;
  logic [CountW-1:0] count;
  logic              empty;
  logic              full;
  logic              issue;

  // Issue a read only while the buffer will have room when it lands, and
  // only for words the writer has already put down
  assign issue   = (remaining_q != 12'd0) && (issued_q < avail_i)
                 && (count + CountW'(landing_q) < CountW'(BufDepth));
  assign re_o = issue;
  assign raddr_o = addr_q;
  assign idle_o = (remaining_q == 12'd0) && !landing_q && empty;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      remaining_q    <= '0;
      issued_q       <= '0;
      addr_q         <= '0;
      landing_q      <= 1'b0;
      landing_last_q <= 1'b0;
    end else begin
      landing_q      <= issue;
      landing_last_q <= issue && (remaining_q == 12'd1);
      if (start_i) begin
        remaining_q <= words_i;
        issued_q    <= '0;
        addr_q      <= base_i;
      end else if (issue) begin
        remaining_q <= remaining_q - 12'd1;
        issued_q    <= issued_q + 12'd1;
        addr_q      <= addr_q + AddrW'(1);
      end
    end
  end

  // ===========================================================================
  // Landing buffer
  // ===========================================================================

  logic [DataW:0] head;

  bpdc_fifo_sync #(
      .WIDTH(DataW + 1),
      .DEPTH(BufDepth)
  ) u_buf (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (landing_q),
      .wdata_i({landing_last_q, rdata_i}),
      .full_o (full),
      .pop_i  (valid_o && ready_i),
      .rdata_o(head),
      .empty_o(empty),
      .count_o(count)
  );

  assign valid_o = !empty;
  assign data_o  = head[DataW-1:0];
  assign last_o  = head[DataW];

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_NO_OVERFLOW(a_buf_overflow, landing_q, full, clk_i, rst_n_i)
  `BPDC_ASSERT(a_start_idle, !start_i || idle_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_start_words, !start_i || (words_i != 12'd0), clk_i, rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_out, valid_o, ready_i, {data_o, last_o}, clk_i, rst_n_i)

endmodule
