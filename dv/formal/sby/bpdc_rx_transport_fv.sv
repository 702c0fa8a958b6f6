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
    input logic             [TimerDelayW-1:0] slot_ticks_i,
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
  logic            [TimerDelayW-1:0] slot_ticks;
  bpdc_cfg_epoch_t                   cfg_epoch;
  logic            [NUM_STREAMS-1:0] stream_tx_phase;
  logic                              clear_en;

  assign cfg_tmr         = cfg_tmr_i;
  assign slot_ticks      = slot_ticks_i;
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

  // ===========================================================================
  // Invariants for the induction
  // ===========================================================================

  // Once the watched sequence is delivered, the watched stream's state in
  // the RAM rejects it, and once a sequence W or more above it is delivered,
  // the state lies past it. Neither changes without a stream reset, and no
  // reset of the watched stream waits while a watched packet or verdict is
  // counted. Pipeline copies of the state need no invariant of their own,
  // because the induction is deep enough to read them from the RAM.
  localparam int unsigned RamW = $bits(bpdc_rxt_pkg::bpdc_rxt_state_t) - MaxWindow + WINDOW;
  localparam int unsigned IdxW = $clog2(WINDOW);

  function automatic bpdc_rxt_pkg::bpdc_rxt_state_t unpack(input logic [RamW-1:0] word);
    bpdc_rxt_pkg::bpdc_rxt_state_t state;
    state        = {word[RamW-1:WINDOW], MaxWindow'(0)};
    state.bitmap = MaxWindow'(word[WINDOW-1:0]);
    return state;
  endfunction

  function automatic logic rejects(input bpdc_rxt_pkg::bpdc_rxt_state_t state,
                                   input logic [31:0] epoch, input logic [31:0] seq);
    logic [31:0] epoch_ahead;
    logic [31:0] behind;
    epoch_ahead = state.epoch - epoch;
    behind      = state.high - seq;
    return state.sync && ((epoch_ahead != '0 && epoch_ahead < Span)
                          || (epoch_ahead == '0 && behind < Span
                              && (behind >= 32'(WINDOW) || state.bitmap[behind[IdxW-1:0]])));
  endfunction

  function automatic logic beyond(input bpdc_rxt_pkg::bpdc_rxt_state_t state,
                                  input logic [31:0] epoch, input logic [31:0] seq);
    logic [31:0] epoch_ahead;
    logic [31:0] behind;
    epoch_ahead = state.epoch - epoch;
    behind      = state.high - seq;
    return state.sync && ((epoch_ahead != '0 && epoch_ahead < Span)
                          || (epoch_ahead == '0 && behind >= 32'(WINDOW) && behind < Span));
  endfunction

  bpdc_rxt_pkg::bpdc_rxt_state_t watched_state;
  logic [2:0] reset_count;
  logic [1:0] reset_read;
  logic       reset_queued;
  logic       reset_staged;
  logic       pipe_empty;
  logic       line_watched;

  assign watched_state = unpack(u_dut.u_state_ram.mem_q[watch_stream_i]);
  assign reset_count   = 3'(u_dut.u_reset_fifo.count_q);
  assign reset_read    = u_dut.u_reset_fifo.g_flops.rd_addr_q;

  always_comb begin
    reset_queued = 1'b0;
    for (int j = 0; j < 4; j++) begin
      if (32'(2'(j - 32'(reset_read))) < 32'(reset_count)
          && u_dut.u_reset_fifo.g_flops.mem_q[j] == watch_stream_i) begin
        reset_queued = 1'b1;
      end
    end
    reset_staged = (u_dut.s1_valid_q && u_dut.s1_op_q.kind == bpdc_rxt_pkg::OP_RESET
                    && u_dut.s1_op_q.stream == watch_stream_i)
                   || (u_dut.s2_valid_q && u_dut.s2_op_q.kind == bpdc_rxt_pkg::OP_RESET
                       && u_dut.s2_op_q.stream == watch_stream_i)
                   || (u_dut.s3_valid_q && u_dut.s3_op_q.kind == bpdc_rxt_pkg::OP_RESET
                       && u_dut.s3_op_q.stream == watch_stream_i)
                   || (u_dut.s4_valid_q && u_dut.s4_op_q.kind == bpdc_rxt_pkg::OP_RESET
                       && u_dut.s4_op_q.stream == watch_stream_i);
    pipe_empty = !u_dut.s1_valid_q && !u_dut.s2_valid_q && !u_dut.s3_valid_q
                 && !u_dut.s4_valid_q && !u_dut.wb_valid_q && reset_count == '0;
    line_watched = 1'b0;
    for (int i = 0; i < Latency; i++) begin
      if (line_q[i].valid && line_q[i].watch && line_q[i].stream == watch_stream_i) begin
        line_watched = 1'b1;
      end
      if (u_dut.init_q && line_q[i].valid) begin
        pipe_empty = 1'b0;
      end
    end
  end

  // Every queued or staged stream number is inside the build, so the RAM
  // address is the whole stream number, and each stage's packet is the one
  // its line entry holds
  bpdc_rxt_pkg::bpdc_rxt_op_t [3:0] stage_op;
  logic [3:0] stage_valid;
  logic       in_range;
  logic       lines_agree;
  logic       verdict_kept;
  logic [31:0] verdict_behind;

  localparam int unsigned ReqW = $clog2(NUM_STREAMS);

  logic [1:0][ReqW:0]   request_count;
  logic [1:0][ReqW-1:0] request_read;
  logic [1:0][ReqW-1:0] request_write;
  logic [1:0][NUM_STREAMS-1:0][StreamW-1:0] request_mem;

  always_comb begin
    for (int j = 0; j < NUM_STREAMS; j++) begin
      request_mem[1][j] = u_dut.u_nak_req_fifo.g_flops.mem_q[j];
      request_mem[0][j] = u_dut.u_ack_req_fifo.g_flops.mem_q[j];
    end
  end

  // Index 1 is the NAK queue, 0 the ack queue
  assign request_count = {(ReqW + 1)'(u_dut.u_nak_req_fifo.count_q),
                          (ReqW + 1)'(u_dut.u_ack_req_fifo.count_q)};
  assign request_read  = {u_dut.u_nak_req_fifo.g_flops.rd_addr_q,
                          u_dut.u_ack_req_fifo.g_flops.rd_addr_q};
  assign request_write = {u_dut.u_nak_req_fifo.wr_addr_q, u_dut.u_ack_req_fifo.wr_addr_q};

  assign stage_op    = {u_dut.s4_op_q, u_dut.s3_op_q, u_dut.s2_op_q, u_dut.s1_op_q};
  assign stage_valid = {u_dut.s4_valid_q, u_dut.s3_valid_q, u_dut.s2_valid_q, u_dut.s1_valid_q};

  always_comb begin
    in_range = !u_dut.wb_valid_q || 32'(u_dut.wb_stream_q) < NUM_STREAMS;
    for (int j = 0; j < 4; j++) begin
      if (32'(2'(j - 32'(reset_read))) < 32'(reset_count)
          && 32'(u_dut.u_reset_fifo.g_flops.mem_q[j]) >= NUM_STREAMS) begin
        in_range = 1'b0;
      end
    end
    for (int q = 0; q < 2; q++) begin
      if (32'(request_count[q]) > NUM_STREAMS
          || request_write[q] != ReqW'(32'(request_read[q]) + 32'(request_count[q]))) begin
        in_range = 1'b0;
      end
      for (int j = 0; j < NUM_STREAMS; j++) begin
        if (32'(ReqW'(j - 32'(request_read[q]))) < 32'(request_count[q])
            && 32'(request_mem[q][j]) >= NUM_STREAMS) begin
          in_range = 1'b0;
        end
      end
    end
    lines_agree = 1'b1;
    for (int k = 0; k < 4; k++) begin
      if (stage_valid[k] && 32'(stage_op[k].stream) >= NUM_STREAMS) begin
        in_range = 1'b0;
      end
      if (line_q[k].valid != (stage_valid[k] && stage_op[k].kind == bpdc_rxt_pkg::OP_PKT)) begin
        lines_agree = 1'b0;
      end
      if (line_q[k].valid && (line_q[k].stream != stage_op[k].stream
                              || line_q[k].epoch != stage_op[k].pkt.hdr.epoch
                              || line_q[k].seq != stage_op[k].pkt.hdr.seq)) begin
        lines_agree = 1'b0;
      end
    end
  end

  // An accepted verdict of the watched stream comes one cycle after the
  // packet's own write, so the RAM holds that packet then
  assign verdict_behind = watched_state.high - oldest.seq;
  assign verdict_kept   = !(accepted && oldest.stream == watch_stream_i)
                          || (watched_state.sync && watched_state.epoch == oldest.epoch
                              && verdict_behind < 32'(WINDOW)
                              && watched_state.bitmap[verdict_behind[IdxW-1:0]]);

  always_comb begin
    if (rst_n_i) begin
      h_in_range : assert (in_range);
      h_lines : assert (lines_agree);
      h_verdict : assert (verdict_kept);
      h_epoch_near : assert ((u_dut.init_q && 32'(watch_stream_i) >= 32'(u_dut.init_addr_q))
                             || !watched_state.sync || watched_state.epoch - watch_epoch_i < Span
                             || watched_state.epoch - watch_epoch_i > -Span);
      h_high_near : assert ((u_dut.init_q && 32'(watch_stream_i) >= 32'(u_dut.init_addr_q))
                            || !watched_state.sync || watched_state.epoch != watch_epoch_i
                            || watched_state.high - watch_seq_i < Span
                            || watched_state.high - watch_seq_i > -Span);
      h_reset_fifo : assert (reset_count <= 3'd4
                             && u_dut.u_reset_fifo.wr_addr_q == 2'(32'(reset_read) + 32'(reset_count)));
      h_init : assert (!u_dut.init_q || (pipe_empty && !seen_q && !passed_q));
      h_no_reset : assert (!(seen_q || passed_q || line_watched) || !(reset_queued || reset_staged));
      h_seen : assert (!seen_q || rejects(watched_state, watch_epoch_i, watch_seq_i));
      h_passed : assert (!passed_q || beyond(watched_state, watch_epoch_i, watch_seq_i));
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
