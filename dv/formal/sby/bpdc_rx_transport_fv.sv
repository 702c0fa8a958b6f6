// =============================================================================
// bpdc_rx_transport_fv.sv : delivery proof wrapper, receive transport
// =============================================================================

module bpdc_rx_transport_fv
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 4,
    parameter int unsigned WINDOW      = 8
) (
    input logic                               clk_i,
    input logic                               rst_n_i,
    input bpdc_cfg_tmr_t                      cfg_tmr_i,
    input bpdc_cfg_epoch_t                    cfg_epoch_i,
    input logic             [NUM_STREAMS-1:0] stream_en_i,
    input logic             [NUM_STREAMS-1:0] stream_tx_phase_i,
    input logic                               clear_en_i,
    input logic                               stream_reset_valid_i,
    input logic             [    StreamW-1:0] stream_reset_i,
    input logic                               rxd_valid_i,
    input bpdc_rx_pkt_t                       rxd_pkt_i,
    input logic                               resv_ok_i,
    input logic                               tmr_arm_ready_i,
    input logic                               tmr_exp_valid_i,
    input bpdc_tmr_exp_t                      tmr_exp_i,
    input logic                               ctl_ready_i,
    // The watched stream, epoch and sequence, held for the whole trace
    input logic             [    StreamW-1:0] watch_stream_i,
    input logic             [            31:0] watch_epoch_i,
    input logic             [            31:0] watch_seq_i
);

  localparam int unsigned Latency = 5;
  localparam logic [31:0] Span = 32'h4000_0000;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  // The flags of built control packets steer nothing that is proved here,
  // so they stay free inputs.
  bpdc_cfg_tmr_t                     cfg_tmr;
  bpdc_cfg_epoch_t                   cfg_epoch;
  logic            [NUM_STREAMS-1:0] stream_tx_phase;
  logic                              clear_en;

  assign cfg_tmr         = cfg_tmr_i;
  assign cfg_epoch       = cfg_epoch_i;
  assign stream_tx_phase = stream_tx_phase_i;
  assign clear_en        = clear_en_i;

`include "bpdc_rx_transport_inst.svh"

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic        started_q = 1'b0;
  logic [StreamW-1:0] watch_stream_q;
  logic [31:0] watch_epoch_q;
  logic [31:0] watch_seq_q;

  always_ff @(posedge clk_i) begin
    started_q      <= 1'b1;
    watch_stream_q <= watch_stream_i;
    watch_epoch_q  <= watch_epoch_i;
    watch_seq_q    <= watch_seq_i;
  end

  logic        watched;
  logic [31:0] epoch_offset;
  logic [31:0] seq_offset;

  assign watched      = rxd_valid_i && rxd_pkt_i.hdr.stream == 16'(watch_stream_i);
  assign epoch_offset = rxd_pkt_i.hdr.epoch - watch_epoch_i;
  assign seq_offset   = rxd_pkt_i.hdr.seq - watch_seq_i;

  // One reset at the start, and stream numbers inside the build. The watched
  // stream's epochs, and its sequences in the watched epoch, stay within 2^30
  // of the watched values, which the sender's limit per epoch implies.
  always_comb begin
    assume (rst_n_i == started_q);
    assume (watch_stream_i < StreamW'(NUM_STREAMS));
    if (started_q) begin
      assume (watch_stream_i == watch_stream_q);
      assume (watch_epoch_i == watch_epoch_q);
      assume (watch_seq_i == watch_seq_q);
    end
    if (rxd_valid_i) begin
      assume (rxd_pkt_i.hdr.stream < 16'(NUM_STREAMS));
    end
    if (stream_reset_valid_i) begin
      assume (stream_reset_i < StreamW'(NUM_STREAMS));
    end
    if (tmr_exp_valid_i) begin
      assume (tmr_exp_i.id < TimerIdW'(NUM_STREAMS));
    end
    if (watched) begin
      assume (epoch_offset < Span || epoch_offset > -Span);
      if (rxd_pkt_i.hdr.epoch == watch_epoch_i) begin
        assume (seq_offset < Span || seq_offset > -Span);
      end
    end
  end

  // ===========================================================================
  // Handshakes to verdicts
  // ===========================================================================

  typedef struct packed {
    logic               valid;
    logic               watch;
    logic [StreamW-1:0] stream;
    logic [31:0]        epoch;
    logic [31:0]        seq;
  } sample_t;

  sample_t line_q[Latency];
  logic    cleared;
  logic [4:0] settle_q;

  // A reset request may wait behind three others, each at most four cycles,
  // so packets of its stream taken within 16 cycles may still go first.
  assign cleared = (stream_reset_valid_i && stream_reset_i == watch_stream_i) || settle_q != '0;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      settle_q <= '0;
    end else if (stream_reset_valid_i && stream_reset_i == watch_stream_i) begin
      settle_q <= 5'd16;
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 5'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      for (int i = 0; i < Latency; i++) begin
        line_q[i] <= '0;
      end
    end else begin
      line_q[0].valid  <= rxd_valid_i && rxd_ready;
      line_q[0].watch  <= !cleared;
      line_q[0].stream <= StreamW'(rxd_pkt_i.hdr.stream);
      line_q[0].epoch  <= rxd_pkt_i.hdr.epoch;
      line_q[0].seq    <= rxd_pkt_i.hdr.seq;
      for (int i = 1; i < Latency; i++) begin
        line_q[i]       <= line_q[i-1];
        line_q[i].watch <= line_q[i-1].watch && !cleared;
      end
    end
  end

  sample_t oldest;
  logic    accepted;
  logic    hit;
  logic    ahead;
  logic [31:0] oldest_offset;

  assign oldest        = line_q[Latency-1];
  assign accepted      = verdict_valid && verdict.accept;
  assign oldest_offset = oldest.seq - watch_seq_i;
  assign hit           = accepted && oldest.watch && oldest.stream == watch_stream_i
                         && oldest.epoch == watch_epoch_i && oldest.seq == watch_seq_i;
  assign ahead         = accepted && oldest.watch && oldest.stream == watch_stream_i
                         && oldest.epoch == watch_epoch_i
                         && oldest_offset >= 32'(WINDOW) && oldest_offset < Span;

  // A stream reset ends the watch, because the unit may then accept the
  // watched packet again. Verdicts of packets taken before the reset request
  // or while it may still wait no longer count.
  logic seen_q;
  logic passed_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      seen_q   <= 1'b0;
      passed_q <= 1'b0;
    end else if (cleared) begin
      seen_q   <= 1'b0;
      passed_q <= 1'b0;
    end else begin
      seen_q   <= seen_q || hit;
      passed_q <= passed_q || ahead;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_n_i) begin
      a_verdict_per_packet : assert (verdict_valid == oldest.valid);
      a_verdict_stream : assert (!verdict_valid || verdict.stream == oldest.stream);
      a_once : assert (!(hit && seen_q));
      a_in_window : assert (!(hit && passed_q));
    end
  end

  // The bounded proof is not empty only if these fit in it.
  always_comb begin
    if (rst_n_i) begin
      c_hit_after_ahead : cover (passed_q && accepted && oldest.watch
                                 && oldest.stream == watch_stream_i);
      c_hit_twice : cover (seen_q && verdict_valid && oldest.watch
                           && oldest.stream == watch_stream_i
                           && oldest.epoch == watch_epoch_i && oldest.seq == watch_seq_i);
    end
  end

endmodule
