// =============================================================================
// bpdc_crypto_drain.sv : in-order hand-off and hold buffer read
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_crypto_drain
  import bpdc_pkg::*;
#(
    parameter int unsigned HOLD_WORDS = 4096,
    localparam int unsigned PtrW = $clog2(HOLD_WORDS) + 1
) (
    input  logic                         clk_i,
    input  logic                         rst_n_i,
    input  logic                         desc_empty_i,
    input  bpdc_rx_pkt_t                 desc_i,
    output logic                         desc_pop_o,
    output logic                         hold_re_o,
    output logic             [ PtrW-2:0] hold_raddr_o,
    input  logic             [DataW-1:0] hold_rdata_i,
    output logic             [ PtrW-1:0] rd_ptr_o,
    output logic                         rxd_valid_o,
    input  logic                         rxd_ready_i,
    output bpdc_rx_pkt_t                 rxd_pkt_o,
    input  logic                         verdict_valid_i,
    input  bpdc_rx_verdict_t             verdict_i,
    output logic                         rec_wr_valid_o,
    input  logic                         rec_wr_ready_i,
    output bpdc_rec_wr_t                 rec_wr_o,
    output logic                         rxc_valid_o,
    input  logic                         rxc_ready_i,
    output bpdc_rx_pkt_t                 rxc_pkt_o
);

  localparam int unsigned PendDepth = 8;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned WordsW = 11;

  typedef struct packed {
    logic [6:0]         records;
    logic [StreamW-1:0] stream;
  } pend_t;

  logic                             head_data;
  logic                             pend_push;
  logic                             pend_pop;
  logic                             pend_full;
  logic                             pend_empty;
  pend_t                            pend_head;
  logic                             verdict_full;
  logic                             verdict_empty;
  bpdc_rx_verdict_t                 verdict_head;

  logic             [     PtrW-1:0] rd_ptr_q;
  logic             [   WordsW-1:0] read_q;
  logic             [   WordsW-1:0] words;
  logic                             ready_to_drain;
  logic                             skip;
  logic                             read;
  logic                             last_read;
  logic                             in_flight_q;
  bpdc_rec_wr_t                     in_flight_info_q;
  logic                             out_empty;
  logic                             out_full;
  logic             [OutCountW-1:0] out_count;
  bpdc_rec_wr_t                     out_word;

  // ===========================================================================
  // Hand-off in commit order
  // ===========================================================================

  // Data packets wait in the pending queue for their verdicts; its depth
  // bounds the verdicts that can arrive, so the verdict queue never fills.
  assign head_data   = desc_i.hdr.ptype == PTYPE_DATA;
  assign rxd_valid_o = !desc_empty_i && head_data && !pend_full;
  assign rxc_valid_o = !desc_empty_i && !head_data;
  assign rxd_pkt_o   = desc_i;
  assign rxc_pkt_o   = desc_i;
  assign pend_push   = rxd_valid_o && rxd_ready_i;
  assign desc_pop_o  = pend_push || (rxc_valid_o && rxc_ready_i);

  bpdc_fifo_sync #(
      .WIDTH($bits(pend_t)),
      .DEPTH(PendDepth)
  ) u_pend_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (pend_push),
      .wdata_i({desc_i.hdr.count[6:0], StreamW'(desc_i.hdr.stream)}),
      .full_o (pend_full),
      .pop_i  (pend_pop),
      .rdata_o(pend_head),
      .empty_o(pend_empty),
      // Occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  bpdc_fifo_sync #(
      .WIDTH($bits(bpdc_rx_verdict_t)),
      .DEPTH(PendDepth)
  ) u_verdict_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (verdict_valid_i),
      .wdata_i(verdict_i),
      .full_o (verdict_full),
      .pop_i  (pend_pop),
      .rdata_o(verdict_head),
      .empty_o(verdict_empty),
      // Occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ===========================================================================
  // Record words or skip
  // ===========================================================================

  assign words = {pend_head.records, 4'd0};
  assign ready_to_drain = !pend_empty && !verdict_empty;
  assign skip = ready_to_drain && !verdict_head.accept;

  // Read only while the output queue has room for every word in flight
  assign read = ready_to_drain && verdict_head.accept
      && (32'(out_count) + 32'(in_flight_q) < OutDepth);
  assign last_read = read && (read_q + WordsW'(1) == words);
  assign pend_pop = skip || last_read;

  assign hold_re_o = read;
  assign hold_raddr_o = rd_ptr_q[PtrW-2:0];
  assign rd_ptr_o = rd_ptr_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rd_ptr_q    <= '0;
      read_q      <= '0;
      in_flight_q <= 1'b0;
    end else begin
      in_flight_q <= read;
      if (skip) begin
        rd_ptr_q <= rd_ptr_q + PtrW'(words);
      end else if (read) begin
        rd_ptr_q <= rd_ptr_q + PtrW'(1);
        read_q   <= last_read ? '0 : read_q + WordsW'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    in_flight_info_q.word   <= read_q[WordIdxW-1:0];
    in_flight_info_q.stream <= pend_head.stream;
    in_flight_info_q.data   <= '0;
  end

  always_comb begin
    out_word      = in_flight_info_q;
    out_word.data = hold_rdata_i;
  end

  bpdc_fifo_sync #(
      .WIDTH($bits(bpdc_rec_wr_t)),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (in_flight_q),
      .wdata_i(out_word),
      .full_o (out_full),
      .pop_i  (rec_wr_valid_o && rec_wr_ready_i),
      .rdata_o(rec_wr_o),
      .empty_o(out_empty),
      .count_o(out_count)
  );

  assign rec_wr_valid_o = !out_empty;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_HANDSHAKE(a_rxd_hs, rxd_valid_o, rxd_ready_i, rxd_pkt_o, clk_i, rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_rxc_hs, rxc_valid_o, rxc_ready_i, rxc_pkt_o, clk_i, rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_rec_hs, rec_wr_valid_o, rec_wr_ready_i, rec_wr_o, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_verdict_room, verdict_valid_i, verdict_full, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_out_room, in_flight_q, out_full, clk_i, rst_n_i)
  `BPDC_ASSERT(a_verdict_order, ready_to_drain |-> verdict_head.stream == pend_head.stream, clk_i,
               rst_n_i)
  `BPDC_ASSERT_KNOWN(a_verdict_known, verdict_valid_i, clk_i, rst_n_i)

endmodule
