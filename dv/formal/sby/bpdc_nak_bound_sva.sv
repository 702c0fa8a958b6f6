// =============================================================================
// bpdc_nak_bound_sva.sv : NAK bounds to the control port and the wire
// =============================================================================

module bpdc_nak_bound_sva
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 512
) (
    input logic                  clk_i,
    input logic                  rst_n_i,
    input logic                  tmr_exp_valid_i,
    input logic                  tmr_exp_ready_o,
    input bpdc_tmr_exp_t         tmr_exp_i,
    input logic                  req_push_i,
    input logic [ StreamW-1:0]   req_stream_i,
    input logic                  build_pop_i,
    input logic                  req_pop_i,
    input logic [ StreamW-1:0]   req_head_i,
    input logic                  build_done_i,
    input logic                  build_nak_i,
    input logic                  build_send_i,
    input logic                  busy_i,
    input logic                  ctl_valid_o,
    input logic                  ctl_ready_i
);

  // Counted cycles from an expiry offered to its stage 4 (one for the take
  // and four in the pipeline), from one build issued to the next, and from a
  // build issued to its handshake. Only cycles in which the request at the
  // head of the queue can move count. NAKs are built before acks, so at most
  // one NAK of every other stream lies ahead.
  localparam longint TakeMax  = 5;
  localparam longint BuildMax = 10;
  localparam longint PopMax   = BuildMax + 2;
  localparam longint Bound    = TakeMax + NUM_STREAMS * PopMax + BuildMax;

  // ===========================================================================
  // Expiries and the NAK requests they queue
  // ===========================================================================

  typedef struct packed {
    logic               valid;
    logic [StreamW-1:0] stream;
    longint             start;
  } track_t;

  longint moved_q;
  logic   refused;
  logic   moved;
  track_t line_q     [4];
  track_t queue      [$];
  track_t building_q;
  logic   sending_q;
  logic   nak_due;
  longint worst;

  // Cycles in which the transmit path holds back a control packet, or in
  // which no build is in flight and none is issued, do not count
  assign nak_due = tmr_exp_i.kind == TMR_NAK || tmr_exp_i.kind == TMR_ARRIVAL;
  assign refused = ctl_valid_o && !ctl_ready_i;
  assign moved   = busy_i ? !refused : build_pop_i;

  always_comb begin
    worst = 0;
    if (queue.size() != 0) begin
      worst = TakeMax + moved_q - queue[0].start;
    end
    if (building_q.valid && TakeMax + moved_q - building_q.start > worst) begin
      worst = TakeMax + moved_q - building_q.start;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      moved_q    <= 0;
      building_q <= '0;
      sending_q  <= 1'b0;
      for (int i = 0; i < 4; i++) begin
        line_q[i] <= '0;
      end
      queue.delete();
    end else begin
      moved_q <= moved_q + (moved ? 1 : 0);

      line_q[0] <= '{valid: tmr_exp_valid_i && tmr_exp_ready_o && nak_due,
                     stream: StreamW'(tmr_exp_i.id), start: 0};
      for (int i = 1; i < 4; i++) begin
        line_q[i] <= line_q[i-1];
      end

      // Stage 4 of the expiry queues a NAK, or finds one queued already
      if (line_q[3].valid && req_push_i && req_stream_i == line_q[3].stream) begin
        queue.push_back('{valid: 1'b1, stream: line_q[3].stream, start: moved_q + (moved ? 1 : 0)});
      end

      if (req_pop_i) begin
        if (queue.size() != 0) begin
          building_q <= queue.pop_front();
        end
      end else if (build_done_i && build_nak_i && building_q.valid) begin
        if (!build_send_i) begin
          building_q <= '0;
        end else begin
          sending_q <= 1'b1;
        end
      end else if (sending_q && ctl_valid_o && ctl_ready_i) begin
        sending_q  <= 1'b0;
        building_q <= '0;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_nak_bound :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) worst <= Bound)
  else $error("%m: a_nak_bound, a NAK due %0d counted cycles ago", worst);

  // Requests leave the queue in order
  a_nak_order :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   !req_pop_i || queue.size() == 0 || req_head_i == queue[0].stream)
  else $error("%m: a_nak_order");

endmodule

bind bpdc_rx_transport bpdc_nak_bound_sva #(
    .NUM_STREAMS(NUM_STREAMS)
) u_nak_bound_sva (
    .clk_i          (clk_i),
    .rst_n_i        (rst_n_i),
    .tmr_exp_valid_i(tmr_exp_valid_i),
    .tmr_exp_ready_o(tmr_exp_ready_o),
    .tmr_exp_i      (tmr_exp_i),
    .req_push_i     (nak_req_push),
    .req_stream_i   (s4_op_q.stream),
    .build_pop_i    (sel_build),
    .req_pop_i      (nak_req_pop),
    .req_head_i     (nak_req_head),
    .build_done_i   (s4_valid_q && s4_op_q.kind == OP_BUILD),
    .build_nak_i    (s4_op_q.tmr == TMR_NAK),
    .build_send_i   (s4_send_q),
    .busy_i         (build_busy_q),
    .ctl_valid_o    (ctl_valid_o),
    .ctl_ready_i    (ctl_ready_i)
);

// =============================================================================
// NAK bound to the wire, from the expiry to the control frame's start
// =============================================================================

// Bound into the top level. A NAK is followed from the take of its expiry
// through the request queue and its build to the control port, and then
// through the transmit path's control queues to the scheduler's start of its
// frame, which puts its first word into the MAC FIFO. The crossing to the MAC
// port is added as a fixed term. Cycles in which the receive pipeline does
// other work ahead of a queued NAK, the MAC holds its port back or the MAC
// side is in reset do not count.
module bpdc_nak_wire_sva
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 512
) (
    input logic                 clk_i,
    input logic                 rx_rst_n_i,
    input logic                 tx_rst_n_i,
    input logic                 exp_take_i,
    input bpdc_tmr_exp_t        exp_i,
    input logic                 req_push_i,
    input logic [  StreamW-1:0] req_stream_i,
    input logic                 req_pop_i,
    input logic [  StreamW-1:0] req_head_i,
    input logic                 req_queued_i,
    input logic                 build_pop_i,
    input logic                 build_busy_i,
    input logic                 build_done_i,
    input logic                 build_send_i,
    input logic                 ctl_fire_i,
    input bpdc_ctl_pkt_t        ctl_pkt_i,
    input logic                 drop_i,
    input bpdc_thdr_t           drop_hdr_i,
    input logic                 start_i,
    input bpdc_ctl_pkt_t        start_pkt_i,
    input logic                 deadline_i,
    input logic [         23:0] slack_i,
    input logic                 mac_rst_i,
    input logic                 port_stall_i
);

  // ===========================================================================
  // Bound in core cycles
  // ===========================================================================

  // Wire bytes become core cycles at 1.25 bytes per ns and 2.0833 ns per
  // cycle, so one byte is 48/125 of a cycle
  function automatic longint cycles_of(input longint bytes);
    return (bytes * 48 + 124) / 125;
  endfunction

  localparam longint WireExtra = 24;
  localparam longint MaxFrame = 16383 + WireExtra;
  localparam longint MaxData = 9014 + WireExtra;
  localparam longint CtlFrame = 110 + WireExtra;
  localparam longint CtlQueue = 64;
  localparam longint Controls = NUM_STREAMS + CtlQueue + 1;
  localparam longint Shares = 2 + 2 * ((Controls - 1) / 14);
  localparam longint SealHold = 1130 + 112;
  localparam longint LeadHold = 1024;
  localparam longint Crossing = 65;

  // The aligner holds control headers off the sealer from a slack below
  // 3,500 ns, 1,680 cycles at 480 MHz, so each deadline's window opens
  // there. The wire guard of a control frame closes inside it. The hold
  // starts five cycles after the PHC that it reads and the lead hold four
  // after the close cycle, so the window up to the lead hold's end fits
  // 1,680 + 1,024 cycles for a PHC that advances at least 2.0821 ns a cycle.
  localparam longint HoldNs = 3500;
  localparam longint HoldCycles = HoldNs * 48 / 100;

  localparam longint Lead = HoldCycles + LeadHold + cycles_of(MaxData);
  localparam longint Base = cycles_of(MaxFrame) + SealHold + cycles_of(Controls * CtlFrame)
                          + Shares * cycles_of(MaxFrame);

  // ===========================================================================
  // Tracking
  // ===========================================================================

  typedef struct {
    logic [StreamW-1:0] stream;
    logic [31:0]        seq;
    longint             start;
    longint             windows;
  } nak_t;

  typedef struct {
    logic [15:0] stream;
    logic [31:0] seq;
    bpdc_ptype_e ptype;
  } ctl_t;

  longint now_q;
  longint windows_q;
  logic   window_open_q;
  logic   in_hold_q;
  logic   in_hold;
  logic   window_start;
  longint windows_due;
  logic   stalled;
  logic   due;
  logic   rst_n;
  nak_t   line_q    [4];
  logic   line_v_q  [4];
  nak_t   rx_queue  [$];
  nak_t   building_q;
  logic   building_v_q;
  logic   sending_q;
  nak_t   tx_queue  [$];
  ctl_t   ctl_queue [$];
  longint worst;
  longint worst_limit;
  longint max_wait;
  int     handed;
  int     started;

  assign rst_n   = rx_rst_n_i && tx_rst_n_i;
  assign due     = exp_take_i && (exp_i.kind == TMR_NAK || exp_i.kind == TMR_ARRIVAL);
  assign stalled = (req_queued_i && !build_busy_i && !build_pop_i) || mac_rst_i || port_stall_i;

  // A window opens where the slack falls into the hold's range, or at a
  // deadline whose range a PHC step passed over. A backward step that lifts
  // the slack out of the range and lets it fall back opens another one. A
  // NAK waits through every window open at its start or opened since.
  assign in_hold      = (slack_i != '0) && (slack_i < 24'(HoldNs));
  assign window_start = (in_hold && !in_hold_q) || (deadline_i && !window_open_q);
  assign windows_due  = windows_q - (window_open_q ? 1 : 0);

  function automatic longint limit_of(input nak_t nak);
    longint windows = windows_q - nak.windows;
    return Base + ((windows > 1) ? windows : 1) * Lead + Crossing;
  endfunction

  always_comb begin
    worst       = 0;
    worst_limit = Base + Lead + Crossing;
    if (rx_queue.size() != 0) begin
      worst       = now_q - rx_queue[0].start;
      worst_limit = limit_of(rx_queue[0]);
    end
    if (building_v_q && now_q - building_q.start > worst) begin
      worst       = now_q - building_q.start;
      worst_limit = limit_of(building_q);
    end
    if (tx_queue.size() != 0 && now_q - tx_queue[0].start > worst) begin
      worst       = now_q - tx_queue[0].start;
      worst_limit = limit_of(tx_queue[0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      now_q         <= 0;
      windows_q     <= 0;
      window_open_q <= 1'b0;
      in_hold_q     <= 1'b0;
      building_v_q  <= 1'b0;
      sending_q    <= 1'b0;
      for (int i = 0; i < 4; i++) begin
        line_v_q[i] <= 1'b0;
      end
      rx_queue.delete();
      tx_queue.delete();
      ctl_queue.delete();
    end else begin
      now_q         <= now_q + (stalled ? 0 : 1);
      windows_q     <= windows_q + (window_start ? 1 : 0);
      window_open_q <= !deadline_i && (window_open_q || window_start);
      in_hold_q     <= in_hold;

      // Expiry in the pipeline, then its request
      line_v_q[0] <= due;
      line_q[0]   <= '{stream: StreamW'(exp_i.id), seq: 0, start: now_q, windows: windows_due};
      for (int i = 1; i < 4; i++) begin
        line_v_q[i] <= line_v_q[i-1];
        line_q[i]   <= line_q[i-1];
      end
      if (line_v_q[3] && req_push_i && req_stream_i == line_q[3].stream) begin
        rx_queue.push_back(line_q[3]);
      end

      // Build, then the handshake on the control port
      if (req_pop_i && rx_queue.size() != 0) begin
        building_q   <= rx_queue.pop_front();
        building_v_q <= 1'b1;
      end else if (build_done_i && building_v_q && !sending_q) begin
        if (build_send_i) begin
          sending_q <= 1'b1;
        end else begin
          building_v_q <= 1'b0;
        end
      end else if (sending_q && ctl_fire_i && ctl_pkt_i.hdr.ptype == PTYPE_NAK) begin
        sending_q    <= 1'b0;
        building_v_q <= 1'b0;
        tx_queue.push_back('{stream: building_q.stream, seq: ctl_pkt_i.hdr.seq,
                             start: building_q.start, windows: building_q.windows});
        handed++;
      end

      // Every ack and NAK from its handshake to its frame's start
      if (ctl_fire_i) begin
        ctl_queue.push_back('{stream: ctl_pkt_i.hdr.stream, seq: ctl_pkt_i.hdr.seq,
                              ptype: ctl_pkt_i.hdr.ptype});
      end
      if (drop_i) begin
        foreach (ctl_queue[i]) begin
          if (ctl_queue[i].stream == drop_hdr_i.stream && ctl_queue[i].seq == drop_hdr_i.seq
              && ctl_queue[i].ptype == drop_hdr_i.ptype) begin
            ctl_queue.delete(i);
            break;
          end
        end
      end
      if (start_i && ctl_queue.size() != 0) begin
        void'(ctl_queue.pop_front());
      end

      // A NAK dropped at its tag, or its frame started
      if (drop_i && drop_hdr_i.ptype == PTYPE_NAK) begin
        foreach (tx_queue[i]) begin
          if (tx_queue[i].stream == StreamW'(drop_hdr_i.stream) && tx_queue[i].seq == drop_hdr_i.seq) begin
            tx_queue.delete(i);
            break;
          end
        end
      end
      if (start_i && start_pkt_i.hdr.ptype == PTYPE_NAK && tx_queue.size() != 0
          && tx_queue[0].stream == StreamW'(start_pkt_i.hdr.stream)
          && tx_queue[0].seq == start_pkt_i.hdr.seq) begin
        if (now_q - tx_queue[0].start > max_wait) begin
          max_wait <= now_q - tx_queue[0].start;
        end
        void'(tx_queue.pop_front());
        started++;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_nak_wire_bound :
  assert property (@(posedge clk_i) disable iff (!rst_n) worst + Crossing <= worst_limit)
  else $error("%m: a_nak_wire_bound, a NAK due %0d counted cycles ago, bound %0d", worst,
              worst_limit);

  // The NAK that was handed over first starts first
  a_nak_wire_order :
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   !(start_i && start_pkt_i.hdr.ptype == PTYPE_NAK) || tx_queue.size() == 0
                   || (tx_queue[0].stream == StreamW'(start_pkt_i.hdr.stream)
                       && tx_queue[0].seq == start_pkt_i.hdr.seq))
  else $error("%m: a_nak_wire_order");

  // Acks and NAKs start in the order of their handshakes, so each station
  // sees its control sequences rise
  a_ctl_wire_order :
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   !start_i || ctl_queue.size() == 0
                   || (ctl_queue[0].stream == start_pkt_i.hdr.stream
                       && ctl_queue[0].seq == start_pkt_i.hdr.seq
                       && ctl_queue[0].ptype == start_pkt_i.hdr.ptype))
  else $error("%m: a_ctl_wire_order, stream %0d sequence %0d started, stream %0d sequence %0d due",
              start_pkt_i.hdr.stream, start_pkt_i.hdr.seq, ctl_queue[0].stream, ctl_queue[0].seq);

  final begin
    $display("%m: %0d NAKs followed to the wire, %0d started, longest wait %0d counted cycles, bound %0d",
             handed, started, max_wait, Base + Lead + Crossing);
  end

endmodule

bind bpdc_top bpdc_nak_wire_sva #(
    .NUM_STREAMS(NUM_STREAMS)
) u_nak_wire_sva (
    .clk_i        (clk_core_i),
    .rx_rst_n_i   (u_rx_transport.rst_n_i),
    .tx_rst_n_i   (u_tx_path.rst_core_n_i),
    .exp_take_i   (rx_tmr_exp_valid && rx_tmr_exp_ready),
    .exp_i        (rx_tmr_exp),
    .req_push_i   (u_rx_transport.nak_req_push),
    .req_stream_i (u_rx_transport.s4_op_q.stream),
    .req_pop_i    (u_rx_transport.nak_req_pop),
    .req_head_i   (u_rx_transport.nak_req_head),
    .req_queued_i (u_rx_transport.nak_req_count != '0),
    .build_pop_i  (u_rx_transport.sel_build),
    .build_busy_i (u_rx_transport.build_busy_q),
    .build_done_i (u_rx_transport.s4_valid_q && u_rx_transport.s4_op_q.kind == bpdc_rxt_pkg::OP_BUILD
                   && u_rx_transport.s4_op_q.tmr == bpdc_pkg::TMR_NAK),
    .build_send_i (u_rx_transport.s4_send_q),
    .ctl_fire_i   (ctl_valid && ctl_ready),
    .ctl_pkt_i    (ctl_pkt),
    .drop_i       (u_tx_path.u_ctlbuf.tag_taken && u_tx_path.u_ctlbuf.tag_fail_i),
    .drop_hdr_i   (u_tx_path.u_ctlbuf.flight_head.hdr),
    .start_i      (u_tx_path.start_ctl),
    .start_pkt_i  (u_tx_path.ctl_pkt),
    .deadline_i   (u_tx_path.rt_deadline_i),
    .slack_i      (u_tx_path.rt_slack_ns_i),
    .mac_rst_i    (u_tx_path.mac_rst),
    .port_stall_i (tx_tvalid_o && !tx_tready_i)
);
