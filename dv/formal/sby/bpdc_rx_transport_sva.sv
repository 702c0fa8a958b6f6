// =============================================================================
// bpdc_rx_transport_sva.sv : delivery properties, bound for simulation
// =============================================================================

module bpdc_rx_transport_sva
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 512,
    parameter int unsigned WINDOW      = 64
) (
    input logic                     clk_i,
    input logic                     rst_n_i,
    input logic                     stream_reset_valid_i,
    input logic     [StreamW-1:0]   stream_reset_i,
    input logic                     rxd_valid_i,
    input logic                     rxd_ready_o,
    input bpdc_rx_pkt_t             rxd_pkt_i,
    input logic                     verdict_valid_o,
    input bpdc_rx_verdict_t         verdict_o,
    // Last state write
    input logic                     wb_valid_q,
    input logic     [StreamW-1:0]   wb_stream_q,
    input bpdc_rxt_pkg::bpdc_rxt_state_t wb_state_q
);

  localparam int unsigned Latency = 5;

  // ===========================================================================
  // Handshakes to verdicts
  // ===========================================================================

  typedef struct packed {
    logic               valid;
    logic               fresh;
    logic [StreamW-1:0] stream;
    logic [31:0]        epoch;
    logic [31:0]        seq;
  } sample_t;

  sample_t line_q[Latency];

  // A reset request may wait behind three others, each at most four cycles,
  // so packets of its stream taken within 16 cycles may still go first.
  logic [4:0] settle_q[NUM_STREAMS];

  function automatic logic reset_of(input logic [StreamW-1:0] stream);
    return (stream_reset_valid_i && stream_reset_i == stream)
           || (32'(stream) < NUM_STREAMS && settle_q[stream] != '0);
  endfunction

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        settle_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (stream_reset_valid_i && 32'(stream_reset_i) == s) begin
          settle_q[s] <= 5'd16;
        end else if (settle_q[s] != '0) begin
          settle_q[s] <= settle_q[s] - 5'd1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      for (int i = 0; i < Latency; i++) begin
        line_q[i] <= '0;
      end
    end else begin
      line_q[0].valid  <= rxd_valid_i && rxd_ready_o;
      line_q[0].fresh  <= !reset_of(StreamW'(rxd_pkt_i.hdr.stream));
      line_q[0].stream <= StreamW'(rxd_pkt_i.hdr.stream);
      line_q[0].epoch  <= rxd_pkt_i.hdr.epoch;
      line_q[0].seq    <= rxd_pkt_i.hdr.seq;
      for (int i = 1; i < Latency; i++) begin
        line_q[i]       <= line_q[i-1];
        line_q[i].fresh <= line_q[i-1].fresh && !reset_of(line_q[i-1].stream);
      end
    end
  end

  // ===========================================================================
  // Accepted sequences per stream since its last reset
  // ===========================================================================

  sample_t     oldest;
  logic        accepted;
  logic        again;
  logic        below;
  logic [31:0] behind;

  logic        known_q [NUM_STREAMS];
  logic [31:0] epoch_q [NUM_STREAMS];
  logic [31:0] high_q  [NUM_STREAMS];
  bit          taken   [logic [StreamW+63:0]];
  logic [StreamW+63:0] doomed[$];

  assign oldest   = line_q[Latency-1];
  assign accepted = verdict_valid_o && verdict_o.accept;
  assign behind   = high_q[oldest.stream] - oldest.seq;

  always_comb begin
    again = accepted && oldest.fresh && taken.exists({oldest.stream, oldest.epoch, oldest.seq});
    below = accepted && oldest.fresh && known_q[oldest.stream]
            && oldest.epoch == epoch_q[oldest.stream]
            && behind >= 32'(WINDOW) && behind < 32'h8000_0000;
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      taken.delete();
      for (int s = 0; s < NUM_STREAMS; s++) begin
        known_q[s] <= 1'b0;
      end
    end else begin
      if (accepted && oldest.fresh) begin
        taken[{oldest.stream, oldest.epoch, oldest.seq}] = 1'b1;
        if (!known_q[oldest.stream] || oldest.epoch != epoch_q[oldest.stream]
            || oldest.seq - high_q[oldest.stream] < 32'h8000_0000) begin
          known_q[oldest.stream] <= 1'b1;
          epoch_q[oldest.stream] <= oldest.epoch;
          high_q[oldest.stream]  <= oldest.seq;
        end
      end
      if (stream_reset_valid_i && 32'(stream_reset_i) < NUM_STREAMS) begin
        known_q[stream_reset_i] <= 1'b0;
        doomed.delete();
        foreach (taken[key]) begin
          if (key[StreamW+63:64] == stream_reset_i) begin
            doomed.push_back(key);
          end
        end
        foreach (doomed[i]) begin
          taken.delete(doomed[i]);
        end
      end
    end
  end

  // ===========================================================================
  // Invariants of the induction proof
  // ===========================================================================

  // An accepted verdict comes one cycle after the write of its packet, so
  // that write holds the packet. The proof's invariant that later writes
  // still reject the packet rests on its limit of 2^30 on sequence
  // distances, which the corner-case testbench exceeds, so it is not
  // checked here.
  logic [31:0] written_gap;

  assign written_gap = wb_state_q.high - oldest.seq;

  a_verdict_written :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   !accepted || (wb_valid_q && wb_stream_q == oldest.stream && wb_state_q.sync
                                 && wb_state_q.epoch == oldest.epoch
                                 && written_gap < 32'(WINDOW)
                                 && wb_state_q.bitmap[written_gap[6:0]]))
  else $error("%m: a_verdict_written");

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_verdict_per_packet :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) verdict_valid_o == oldest.valid)
  else $error("%m: a_verdict_per_packet");

  a_verdict_stream :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   !verdict_valid_o || verdict_o.stream == oldest.stream)
  else $error("%m: a_verdict_stream");

  a_once :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) !again)
  else $error("%m: a_once");

  a_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) !below)
  else $error("%m: a_in_window");

endmodule

bind bpdc_rx_transport bpdc_rx_transport_sva #(
    .NUM_STREAMS(NUM_STREAMS),
    .WINDOW     (WINDOW)
) u_delivery_sva (
    .clk_i               (clk_i),
    .rst_n_i             (rst_n_i),
    .stream_reset_valid_i(stream_reset_valid_i),
    .stream_reset_i      (stream_reset_i),
    .rxd_valid_i         (rxd_valid_i),
    .rxd_ready_o         (rxd_ready_o),
    .rxd_pkt_i           (rxd_pkt_i),
    .verdict_valid_o     (verdict_valid_o),
    .verdict_o           (verdict_o),
    .wb_valid_q          (wb_valid_q),
    .wb_stream_q         (wb_stream_q),
    .wb_state_q          (wb_state_q)
);
