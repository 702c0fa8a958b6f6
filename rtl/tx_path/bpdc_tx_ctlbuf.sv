// =============================================================================
// bpdc_tx_ctlbuf.sv : control packet staging, tag and checksum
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

  localparam int unsigned NumChunks = 2 + ThdrWords + 2;

  typedef enum logic [2:0] {
    CTL_EMPTY,
    CTL_SEAL,
    CTL_TAG,
    CTL_SUM,
    CTL_READY
  } ctl_state_e;

  logic                  alive_q;
  ctl_state_e            state_q;
  bpdc_ctl_pkt_t         pkt_q;
  logic          [  3:0] chunk_q;
  logic          [127:0] tag_q;
  logic                  feed;
  logic          [ 63:0] chunk;
  logic                  sum_valid;
  logic          [ 31:0] sum;
  logic          [ 31:0] sum_q;

  assign ctl_ready_o = alive_q && (state_q == CTL_EMPTY);
  assign feed        = (state_q == CTL_SUM) && (chunk_q != 4'(NumChunks));

  // Destination address, header and tag chunks, summed as one run
  always_comb begin
    case (chunk_q)
      4'd0:    chunk = pkt_q.peer.ipv6 ? pkt_q.peer.ip[127:64] : 64'd0;
      4'd1:    chunk = pkt_q.peer.ipv6 ? pkt_q.peer.ip[63:0] : {32'd0, pkt_q.peer.ip[31:0]};
      4'd2:    chunk = pkt_q.hdr[255:192];
      4'd3:    chunk = pkt_q.hdr[191:128];
      4'd4:    chunk = pkt_q.hdr[127:64];
      4'd5:    chunk = pkt_q.hdr[63:0];
      4'd6:    chunk = tag_q[127:64];
      default: chunk = tag_q[63:0];
    endcase
  end

  // Sealing context, taken from the header's own flags so the two agree
  assign seal_valid_o        = (state_q == CTL_SEAL);
  assign seal_hdr_o          = pkt_q.hdr;
  assign seal_ctx_o.key_slot = KeySlotW'(pkt_q.hdr.stream);
  assign seal_ctx_o.phase    = pkt_q.hdr.flags.key_phase;
  assign seal_ctx_o.nonce    = {pkt_q.hdr.stream, 15'd0, 1'b1, pkt_q.hdr.epoch, pkt_q.hdr.seq};
  assign seal_ctx_o.clear    = pkt_q.hdr.flags.clear;
  assign tag_ready_o         = (state_q == CTL_TAG);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      alive_q <= 1'b0;
      state_q <= CTL_EMPTY;
      chunk_q <= '0;
    end else begin
      alive_q <= 1'b1;
      case (state_q)
        CTL_EMPTY: begin
          if (ctl_valid_i && ctl_ready_o) begin
            state_q <= CTL_SEAL;
            chunk_q <= '0;
          end
        end
        CTL_SEAL: begin
          if (seal_ready_i) begin
            state_q <= CTL_TAG;
          end
        end
        // A packet whose key phase holds no key is dropped here; the crypto
        // unit counts it
        CTL_TAG: begin
          if (tag_valid_i) begin
            state_q <= tag_fail_i ? CTL_EMPTY : CTL_SUM;
          end
        end
        CTL_SUM: begin
          if (feed) begin
            chunk_q <= chunk_q + 4'd1;
          end
          if (sum_valid) begin
            state_q <= CTL_READY;
          end
        end
        default: begin
          if (take_i) begin
            state_q <= CTL_EMPTY;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctl_valid_i && ctl_ready_o) begin
      pkt_q <= ctl_pkt_i;
    end
    if (sum_valid) begin
      sum_q <= sum;
    end
    if (tag_valid_i && tag_ready_o) begin
      tag_q <= tag_i;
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

  assign ready_o = (state_q == CTL_READY);
  assign pkt_o   = pkt_q;
  assign sum_o   = sum_q;
  assign tag_o   = tag_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_ready_known, ctl_ready_o, clk_i, rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_ctl_in, ctl_valid_i, ctl_ready_o, ctl_pkt_i, clk_i, rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_seal_out, seal_valid_o, seal_ready_i, seal_hdr_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_take_ready, !take_i || ready_o, clk_i, rst_n_i)

endmodule
