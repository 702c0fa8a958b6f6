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
    input logic [   StreamW:0]   req_data_i,
    input logic                  req_pop_i,
    input logic [   StreamW:0]   req_head_i,
    input logic                  build_done_i,
    input logic                  build_nak_i,
    input logic                  build_send_i,
    input logic                  ctl_valid_o,
    input logic                  ctl_ready_i
);

  // Cycles from an expiry offered to taken, from a free build slot to the
  // next build, and from a build to its packet offered. Cycles in which the
  // transmit path holds a control packet back do not count.
  localparam longint TakeMax  = 24;
  localparam longint IssueMax = 30;
  localparam longint BuildMax = 10;
  localparam longint PopMax   = BuildMax + 1 + IssueMax;
  localparam longint Bound    = TakeMax + 4 + 2 * NUM_STREAMS * PopMax + BuildMax;

  // ===========================================================================
  // Expiries and the NAK requests they queue
  // ===========================================================================

  typedef struct packed {
    logic               valid;
    logic [StreamW-1:0] stream;
    longint             start;
  } track_t;

  longint live_q;
  logic   offered_q;
  longint offer_start_q;
  logic   offer_start_new;
  longint offer_start;
  track_t line_q    [4];
  track_t queue     [$];
  track_t building_q;
  logic   sending_q;
  logic   nak_due;
  longint worst;

  assign nak_due         = tmr_exp_i.kind == TMR_NAK || tmr_exp_i.kind == TMR_ARRIVAL;
  assign offer_start_new = tmr_exp_valid_i && !offered_q;
  assign offer_start     = offer_start_new ? live_q : offer_start_q;

  always_comb begin
    worst = 0;
    if (tmr_exp_valid_i && nak_due) begin
      worst = live_q - offer_start;
    end
    for (int i = 0; i < 4; i++) begin
      if (line_q[i].valid && live_q - line_q[i].start > worst) begin
        worst = live_q - line_q[i].start;
      end
    end
    if (queue.size() != 0 && live_q - queue[0].start > worst) begin
      worst = live_q - queue[0].start;
    end
    if (building_q.valid && live_q - building_q.start > worst) begin
      worst = live_q - building_q.start;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      live_q     <= 0;
      offered_q  <= 1'b0;
      building_q <= '0;
      sending_q  <= 1'b0;
      for (int i = 0; i < 4; i++) begin
        line_q[i] <= '0;
      end
      queue.delete();
    end else begin
      live_q        <= live_q + ((ctl_valid_o && !ctl_ready_i) ? 0 : 1);
      offered_q     <= tmr_exp_valid_i && !tmr_exp_ready_o;
      offer_start_q <= offer_start;

      line_q[0] <= '{valid: tmr_exp_valid_i && tmr_exp_ready_o && nak_due,
                     stream: StreamW'(tmr_exp_i.id), start: offer_start};
      for (int i = 1; i < 4; i++) begin
        line_q[i] <= line_q[i-1];
      end

      // Stage 4 of the expiry queues a NAK, or finds one queued already
      if (line_q[3].valid && req_push_i && req_data_i == {line_q[3].stream, 1'b1}) begin
        queue.push_back(line_q[3]);
      end

      if (req_pop_i && req_head_i[0]) begin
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
  else $error("%m: a_nak_bound, a NAK due %0d cycles ago", worst);

  // Requests leave the queue in order
  a_nak_order :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   !(req_pop_i && req_head_i[0]) || queue.size() == 0
                   || req_head_i[StreamW:1] == queue[0].stream)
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
    .req_push_i     (ctl_req_push),
    .req_data_i     (ctl_req_data),
    .req_pop_i      (sel_build),
    .req_head_i     (ctl_req_head),
    .build_done_i   (s4_valid_q && s4_op_q.kind == OP_BUILD),
    .build_nak_i    (s4_op_q.tmr == TMR_NAK),
    .build_send_i   (s4_send_q),
    .ctl_valid_o    (ctl_valid_o),
    .ctl_ready_i    (ctl_ready_i)
);
