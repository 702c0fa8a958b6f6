// =============================================================================
// bpdc_tx_ctlbuf.sv : control packet queues, sealing and checksum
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
    input  logic                   pause_i,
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

  // A data packet holds the sealer for up to 1,130 cycles, in which the MAC
  // port takes 31 IPv4 control frames, so some 40 sealed packets keep them
  // back to back. 64 is the next power of two, which keeps a RAM queue's
  // addresses in range before its first reset. Every packet counts against
  // the 64 until it leaves, so no queue overflows.
  localparam int unsigned CtlDepth = 64;
  localparam int unsigned FlightDepth = 16;
  localparam int unsigned CountW = $clog2(CtlDepth + 1);
  localparam int unsigned FlightW = $clog2(FlightDepth + 1);

  typedef struct packed {
    bpdc_ctl_pkt_t pkt;
    logic [31:0]   sum;
    logic [127:0]  tag;
  } sealed_t;

  logic                        alive_q;
  logic                        take_in;
  logic          [ CountW-1:0] wait_count;
  logic                        wait_empty;
  bpdc_ctl_pkt_t               wait_head;
  logic                        stage_valid_q;
  bpdc_ctl_pkt_t               stage_q;
  logic                        stage_free;
  logic                        stage_bypass;
  logic                        stage_pop;
  logic                        stage_load;
  logic                        seal_taken;
  logic          [FlightW-1:0] flight_count;
  logic                        flight_full;
  logic                        flight_empty;
  bpdc_ctl_pkt_t               flight_head;
  logic                        tag_taken;
  logic                        feed_busy_q;
  logic                        fin_valid_q;
  logic          [ CountW-1:0] sealed_count;
  logic          [       31:0] held;

  // Packets held from intake until they leave, counted in a register of its
  // own rather than summed from the queues, so the ready does not wait for
  // the sum
  logic          [ CountW-1:0] held_q;

  assign held = 32'(wait_count) + 32'(stage_valid_q)
              + 32'(flight_count) + 32'(feed_busy_q) + 32'(fin_valid_q) + 32'(sealed_count);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + CountW'(take_in) - CountW'(take_i) - CountW'(tag_taken && tag_fail_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Packets waiting for the sealer, in the order handed over
  // ===========================================================================

  // The receive transport numbers each stream's acks and NAKs as it builds
  // them, so one queue keeps them in control sequence order to the wire.
  assign ctl_ready_o = alive_q && (held_q < CountW'(CtlDepth));
  assign take_in = ctl_valid_i && ctl_ready_o;

  bpdc_fifo_sync #(
      .WIDTH($bits(bpdc_ctl_pkt_t)),
      .DEPTH(CtlDepth)
  ) u_wait (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (take_in && !stage_bypass),
      .wdata_i(ctl_pkt_i),
      /* verilator lint_off PINCONNECTEMPTY */
      .full_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .pop_i  (stage_pop),
      .rdata_o(wait_head),
      .empty_o(wait_empty),
      .count_o(wait_count)
  );

  // A packet goes straight to a free stage while nothing waits, because a
  // RAM queue's head shows two cycles after the push. The count, not the
  // empty flag, decides, so no packet passes one still on its way to the
  // head.
  assign stage_free   = !stage_valid_q || seal_taken;
  assign stage_bypass = take_in && stage_free && (wait_count == '0);
  assign stage_pop    = stage_free && !wait_empty;
  assign stage_load   = stage_bypass || stage_pop;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      stage_valid_q <= 1'b0;
    end else if (stage_load) begin
      stage_valid_q <= 1'b1;
    end else if (seal_taken) begin
      stage_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_load) begin
      stage_q <= stage_bypass ? ctl_pkt_i : wait_head;
    end
  end

  // ===========================================================================
  // Sealing
  // ===========================================================================

  // Sealing pauses while the lead hold is set, so a lead segment never waits
  // behind control headers. No control frame may start then anyway. It also
  // pauses while the aligner holds control headers for its settled segments.
  logic offer_q;

  assign seal_valid_o = stage_valid_q && (offer_q || (!flight_full && !pause_i));
  assign seal_taken   = seal_valid_o && seal_ready_i;

  // An offer stands until the sealer takes it
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      offer_q <= 1'b0;
    end else begin
      offer_q <= seal_valid_o && !seal_ready_i;
    end
  end

  // Context from the header's own flags, so the two agree
  assign seal_hdr_o = stage_q.hdr;
  assign seal_ctx_o.key_slot = KeySlotW'(stage_q.hdr.stream);
  assign seal_ctx_o.phase = stage_q.hdr.flags.key_phase;
  assign seal_ctx_o.nonce = {stage_q.hdr.stream, 15'd0, 1'b1, stage_q.hdr.epoch, stage_q.hdr.seq};
  assign seal_ctx_o.clear = stage_q.hdr.flags.clear;

  // Tags return in the order the headers were taken. A tag can wait behind
  // the output of a data packet, and 16 at the sealer cover a latency of 112
  // cycles at the intake rate of one header in 7 cycles.
  bpdc_fifo_sync #(
      .WIDTH($bits(bpdc_ctl_pkt_t)),
      .DEPTH(FlightDepth)
  ) u_flight (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (seal_taken),
      .wdata_i(stage_q),
      .full_o (flight_full),
      .pop_i  (tag_taken),
      .rdata_o(flight_head),
      .empty_o(flight_empty),
      .count_o(flight_count)
  );

  // ===========================================================================
  // Checksum of address, header and tag
  // ===========================================================================

  // Two accumulators take the eight chunks in pairs, so a packet is summed in
  // four cycles, faster than the sealer takes control headers. A packet whose
  // key phase holds no key is dropped at its tag; the crypto unit counts it.
  // Each part holds four chunks below 2^18, so only its low 20 bits are
  // added, which keeps the carry chain of the total short.
  localparam int unsigned PartW = 20;
  localparam int unsigned TotalW = PartW + 1;

  bpdc_ctl_pkt_t                    feed_pkt_q;
  logic          [     127:0]       feed_tag_q;
  logic          [       1:0]       pair_q;
  logic                             feed_last;
  logic          [       1:0][63:0] pair;
  logic          [       1:0]       part_valid;
  logic          [       1:0][31:0] part;
  bpdc_ctl_pkt_t                    fin_pkt_q;
  logic          [     127:0]       fin_tag_q;
  logic                             total_valid_q;
  logic          [TotalW-1:0]       total_q;

  function automatic logic [63:0] chunk_of(input bpdc_ctl_pkt_t pkt, input logic [127:0] tag,
                                           input logic [2:0] index);
    case (index)
      3'd0:    return pkt.peer.ipv6 ? pkt.peer.ip[127:64] : 64'd0;
      3'd1:    return pkt.peer.ipv6 ? pkt.peer.ip[63:0] : {32'd0, pkt.peer.ip[31:0]};
      3'd2:    return pkt.hdr[255:192];
      3'd3:    return pkt.hdr[191:128];
      3'd4:    return pkt.hdr[127:64];
      3'd5:    return pkt.hdr[63:0];
      3'd6:    return tag[127:64];
      default: return tag[63:0];
    endcase
  endfunction

  assign tag_ready_o = !flight_empty && (!feed_busy_q || feed_last);
  assign tag_taken   = tag_valid_i && tag_ready_o;
  assign feed_last   = feed_busy_q && (pair_q == 2'd3);
  assign pair[0]     = chunk_of(feed_pkt_q, feed_tag_q, {pair_q, 1'b0});
  assign pair[1]     = chunk_of(feed_pkt_q, feed_tag_q, {pair_q, 1'b1});

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      feed_busy_q   <= 1'b0;
      pair_q        <= '0;
      fin_valid_q   <= 1'b0;
      total_valid_q <= 1'b0;
    end else begin
      if (tag_taken && !tag_fail_i) begin
        feed_busy_q <= 1'b1;
        pair_q      <= '0;
      end else if (feed_last) begin
        feed_busy_q <= 1'b0;
      end else if (feed_busy_q) begin
        pair_q <= pair_q + 2'd1;
      end
      if (feed_last) begin
        fin_valid_q <= 1'b1;
      end else if (total_valid_q) begin
        fin_valid_q <= 1'b0;
      end
      total_valid_q <= part_valid[0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_taken) begin
      feed_pkt_q <= flight_head;
      feed_tag_q <= tag_i;
    end
    if (feed_last) begin
      fin_pkt_q <= feed_pkt_q;
      fin_tag_q <= feed_tag_q;
    end
    total_q <= {1'b0, part[0][PartW-1:0]} + {1'b0, part[1][PartW-1:0]};
  end

  for (genvar k = 0; k < 2; k++) begin : g_csum
    bpdc_tx_csum_acc u_csum (
        .clk_i      (clk_i),
        .rst_n_i    (rst_n_i),
        .valid_i    (feed_busy_q),
        .first_i    (pair_q == 2'd0),
        .last_i     (pair_q == 2'd3),
        .data_i     (pair[k]),
        .sum_valid_o(part_valid[k]),
        .sum_o      (part[k])
    );
  end

  // ===========================================================================
  // Sealed packets in sealing order
  // ===========================================================================

  sealed_t sealed_in;
  sealed_t sealed_head;
  logic    sealed_push;
  logic    sealed_full;
  logic    sealed_empty;

  assign sealed_in   = '{pkt: fin_pkt_q, sum: 32'(total_q), tag: fin_tag_q};
  assign sealed_push = total_valid_q;

  bpdc_fifo_sync #(
      .WIDTH($bits(sealed_t)),
      .DEPTH(CtlDepth)
  ) u_sealed (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (sealed_push),
      .wdata_i(sealed_in),
      .full_o (sealed_full),
      .pop_i  (take_i),
      .rdata_o(sealed_head),
      .empty_o(sealed_empty),
      .count_o(sealed_count)
  );

  assign ready_o = !sealed_empty;
  assign pkt_o   = sealed_head.pkt;
  assign sum_o   = sealed_head.sum;
  assign tag_o   = sealed_head.tag;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_ready_known, ctl_ready_o, clk_i, rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_ctl_in, ctl_valid_i, ctl_ready_o, ctl_pkt_i, clk_i, rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_seal_out, seal_valid_o, seal_ready_i, seal_hdr_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_take_ready, !take_i || ready_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_held, held == 32'(held_q) && held <= CtlDepth, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_sealed, sealed_push, sealed_full, clk_i, rst_n_i)
  `BPDC_ASSERT(a_tag_expected, !tag_valid_i || !flight_empty, clk_i, rst_n_i)
  `BPDC_ASSERT(a_one_load, !(stage_bypass && stage_pop), clk_i, rst_n_i)
  `BPDC_COVER(c_stage_bypass, stage_bypass && seal_taken, clk_i, rst_n_i)
  `BPDC_COVER(
      c_nak_behind_ack,
      seal_taken && stage_pop && stage_q.hdr.ptype == PTYPE_ACK && wait_head.hdr.ptype == PTYPE_NAK,
      clk_i, rst_n_i)
  `BPDC_ASSERT(a_parts_together, part_valid[0] == part_valid[1], clk_i, rst_n_i)
  `BPDC_ASSERT(a_parts_narrow,
               part_valid[0] |-> (part[0][31:PartW] == '0) && (part[1][31:PartW] == '0), clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_fin_ready, !part_valid[0] || fin_valid_q, clk_i, rst_n_i)

endmodule
