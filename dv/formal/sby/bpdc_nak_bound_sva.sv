// =============================================================================
// bpdc_nak_bound_sva.sv : NAK bound of the receive transport, for simulation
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
