// =============================================================================
// bpdc_tx_ctlbuf.sv : control packet sealing, checksum and queues
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_tx_ctlbuf
  import bpdc_pkg::*;
(
    input  logic                   clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input  logic                   rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                   ctl_valid_i,
    output logic                   ctl_ready_o,
    input  bpdc_ctl_pkt_t          ctl_pkt_i,
    output logic                   seal_valid_o,
    input  logic                   seal_ready_i,
    output bpdc_thdr_t             seal_hdr_o,
    output bpdc_seal_ctx_t         seal_ctx_o,
    input  logic                   tag_valid_i,
    output logic                   tag_ready_o,
    input  logic           [127:0] tag_i,
    input  logic                   tag_fail_i,
    output logic                   ready_o,
    output bpdc_ctl_pkt_t          pkt_o,
    output logic           [ 31:0] sum_o,
    output logic           [127:0] tag_o,
    input  logic                   take_i
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // Four packets cover the seal latency at the wire rate of control frames
  // (about 44 cycles each), so the queue stays full through a burst and the
  // frames leave back to back. Every packet taken in counts against the same
  // four, from intake to the wire, so neither sealed queue can overflow.
  localparam int unsigned CtlDepth = 4;
  localparam int unsigned IdxW = $clog2(CtlDepth);
  localparam int unsigned CountW = $clog2(CtlDepth + 1);
  localparam int unsigned NumChunks = 2 + ThdrWords + 2;

  typedef struct packed {
    bpdc_ctl_pkt_t pkt;
    logic [31:0]   sum;
    logic [127:0]  tag;
  } sealed_t;

  // ===========================================================================
  // Packets waiting for their seal and tag
  // ===========================================================================

  bpdc_ctl_pkt_t              wait_q      [CtlDepth];
  logic          [  IdxW-1:0] wait_wr_q;
  logic          [  IdxW-1:0] wait_seal_q;
  logic          [  IdxW-1:0] wait_tag_q;
  logic          [CountW-1:0] unsealed_q;
  logic          [CountW-1:0] untagged_q;
  logic          [CountW-1:0] held;
  logic          [CountW-1:0] nak_count;
  logic          [CountW-1:0] ack_count;
  logic                       alive_q;
  logic                       take_in;
  logic                       seal_taken;
  logic                       tag_taken;
  logic                       sum_busy_q;

  // Packets held from intake until they leave: waiting, at the sealer, in
  // the checksum or queued
  assign held = untagged_q + CountW'(sum_busy_q) + nak_count + ack_count;

  assign ctl_ready_o = alive_q && (held < CountW'(CtlDepth));
  assign take_in = ctl_valid_i && ctl_ready_o;

  // Sealing context, taken from the header's own flags so the two agree
  bpdc_thdr_t seal_hdr;

  assign seal_hdr = wait_q[wait_seal_q].hdr;
  assign seal_valid_o = (unsealed_q != '0);
  assign seal_hdr_o = seal_hdr;
  assign seal_ctx_o.key_slot = KeySlotW'(seal_hdr.stream);
  assign seal_ctx_o.phase = seal_hdr.flags.key_phase;
  assign seal_ctx_o.nonce = {seal_hdr.stream, 15'd0, 1'b1, seal_hdr.epoch, seal_hdr.seq};
  assign seal_ctx_o.clear = seal_hdr.flags.clear;
  assign seal_taken = seal_valid_o && seal_ready_i;

  // Tags return in the order the headers were taken
  assign tag_ready_o = (untagged_q != unsealed_q) && !sum_busy_q;
  assign tag_taken = tag_valid_i && tag_ready_o;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      alive_q     <= 1'b0;
      wait_wr_q   <= '0;
      wait_seal_q <= '0;
      wait_tag_q  <= '0;
      unsealed_q  <= '0;
      untagged_q  <= '0;
    end else begin
      alive_q    <= 1'b1;
      unsealed_q <= unsealed_q + CountW'(take_in) - CountW'(seal_taken);
      untagged_q <= untagged_q + CountW'(take_in) - CountW'(tag_taken);
      if (take_in) begin
        wait_wr_q <= wait_wr_q + IdxW'(1);
      end
      if (seal_taken) begin
        wait_seal_q <= wait_seal_q + IdxW'(1);
      end
      if (tag_taken) begin
        wait_tag_q <= wait_tag_q + IdxW'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_in) begin
      wait_q[wait_wr_q] <= ctl_pkt_i;
    end
  end

  // ===========================================================================
  // Checksum of address, header and tag
  // ===========================================================================

  // A packet whose key phase holds no key is dropped at its tag; the crypto
  // unit counts it
  bpdc_ctl_pkt_t         sum_pkt_q;
  logic          [127:0] sum_tag_q;
  logic          [  3:0] chunk_q;
  logic                  feed;
  logic          [ 63:0] chunk;
  logic                  sum_valid;
  logic          [ 31:0] sum;

  assign feed = sum_busy_q && (chunk_q != 4'(NumChunks));

  always_comb begin
    case (chunk_q)
      4'd0: chunk = sum_pkt_q.peer.ipv6 ? sum_pkt_q.peer.ip[127:64] : 64'd0;
      4'd1:
      chunk = sum_pkt_q.peer.ipv6 ? sum_pkt_q.peer.ip[63:0] : {32'd0, sum_pkt_q.peer.ip[31:0]};
      4'd2: chunk = sum_pkt_q.hdr[255:192];
      4'd3: chunk = sum_pkt_q.hdr[191:128];
      4'd4: chunk = sum_pkt_q.hdr[127:64];
      4'd5: chunk = sum_pkt_q.hdr[63:0];
      4'd6: chunk = sum_tag_q[127:64];
      default: chunk = sum_tag_q[63:0];
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      sum_busy_q <= 1'b0;
      chunk_q    <= '0;
    end else if (tag_taken && !tag_fail_i) begin
      sum_busy_q <= 1'b1;
      chunk_q    <= '0;
    end else begin
      if (feed) begin
        chunk_q <= chunk_q + 4'd1;
      end
      if (sum_valid) begin
        sum_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_taken) begin
      sum_pkt_q <= wait_q[wait_tag_q];
      sum_tag_q <= tag_i;
    end
  end

  bpdc_tx_csum_acc u_csum (
      .clk_i      (clk_i),
      .rst_n_i    (rst_n_i),
      .valid_i    (feed),
      .first_i    (chunk_q == 4'd0),
      .last_i     (chunk_q == 4'(NumChunks - 1)),
      .data_i     (chunk),
      .sum_valid_o(sum_valid),
      .sum_o      (sum)
  );

  // ===========================================================================
  // Sealed queues, NAKs ahead of acks
  // ===========================================================================

  sealed_t sealed_in;
  sealed_t nak_head;
  sealed_t ack_head;
  logic    sum_nak;
  logic    nak_push;
  logic    ack_push;
  logic    nak_empty;
  logic    ack_empty;
  logic    nak_full;
  logic    ack_full;
  logic    nak_pop;
  logic    ack_pop;

  assign sealed_in = '{pkt: sum_pkt_q, sum: sum, tag: sum_tag_q};
  assign sum_nak   = (sum_pkt_q.hdr.ptype == PTYPE_NAK);
  assign nak_push  = sum_busy_q && sum_valid && sum_nak;
  assign ack_push  = sum_busy_q && sum_valid && !sum_nak;

  bpdc_fifo_sync #(
      .WIDTH($bits(sealed_t)),
      .DEPTH(CtlDepth)
  ) u_nak_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (nak_push),
      .wdata_i(sealed_in),
      .full_o (nak_full),
      .pop_i  (nak_pop),
      .rdata_o(nak_head),
      .empty_o(nak_empty),
      .count_o(nak_count)
  );

  bpdc_fifo_sync #(
      .WIDTH($bits(sealed_t)),
      .DEPTH(CtlDepth)
  ) u_ack_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (ack_push),
      .wdata_i(sealed_in),
      .full_o (ack_full),
      .pop_i  (ack_pop),
      .rdata_o(ack_head),
      .empty_o(ack_empty),
      .count_o(ack_count)
  );

  assign nak_pop = take_i && !nak_empty;
  assign ack_pop = take_i && nak_empty;
  assign ready_o = !nak_empty || !ack_empty;
  assign pkt_o   = nak_empty ? ack_head.pkt : nak_head.pkt;
  assign sum_o   = nak_empty ? ack_head.sum : nak_head.sum;
  assign tag_o   = nak_empty ? ack_head.tag : nak_head.tag;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_ready_known, ctl_ready_o, clk_i, rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_ctl_in, ctl_valid_i, ctl_ready_o, ctl_pkt_i, clk_i, rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_seal_out, seal_valid_o, seal_ready_i, seal_hdr_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_take_ready, !take_i || ready_o, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_nak_fifo, nak_push, nak_full, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_ack_fifo, ack_push, ack_full, clk_i, rst_n_i)
  `BPDC_ASSERT(a_held, held <= CountW'(CtlDepth) && unsealed_q <= untagged_q, clk_i, rst_n_i)
  `BPDC_ASSERT(a_tag_expected, !tag_valid_i || untagged_q != unsealed_q, clk_i, rst_n_i)
  `BPDC_COVER(c_queue_full, held == CountW'(CtlDepth) && seal_valid_o, clk_i, rst_n_i)
  `BPDC_COVER(c_nak_passes_ack, take_i && !nak_empty && !ack_empty, clk_i, rst_n_i)

endmodule
