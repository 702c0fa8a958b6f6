// =============================================================================
// bpdc_rx_transport.sv : receive window, replay and ack state per stream
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_rx_transport
  import bpdc_pkg::*;
  import bpdc_rxt_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 512,
    parameter int unsigned WINDOW      = 64
) (
    input  logic                               clk_i,
    input  logic                               rst_n_i,
    input  bpdc_cfg_tmr_t                      cfg_tmr_i,
    input  logic             [TimerDelayW-1:0] slot_ticks_i,
    input  bpdc_cfg_epoch_t                    cfg_epoch_i,
    input  logic             [NUM_STREAMS-1:0] stream_en_i,
    input  logic             [NUM_STREAMS-1:0] stream_tx_phase_i,
    input  logic                               clear_en_i,
    input  logic                               stream_reset_valid_i,
    input  logic             [    StreamW-1:0] stream_reset_i,
    input  logic                               rxd_valid_i,
    output logic                               rxd_ready_o,
    input  bpdc_rx_pkt_t                       rxd_pkt_i,
    output logic                               verdict_valid_o,
    output bpdc_rx_verdict_t                   verdict_o,
    output logic                               resv_valid_o,
    output logic             [  RecCountW-1:0] resv_count_o,
    input  logic                               resv_ok_i,
    output logic                               tmr_arm_valid_o,
    input  logic                               tmr_arm_ready_i,
    output bpdc_tmr_arm_t                      tmr_arm_o,
    input  logic                               tmr_exp_valid_i,
    output logic                               tmr_exp_ready_o,
    input  bpdc_tmr_exp_t                      tmr_exp_i,
    output logic                               ctl_valid_o,
    input  logic                               ctl_ready_i,
    output bpdc_ctl_pkt_t                      ctl_pkt_o,
    output logic             [     NumCnt-1:0] cnt_evt_o
);

  // ===========================================================================
  // Types
  // ===========================================================================

  localparam int unsigned AddrW = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam int unsigned ReqDepth = NUM_STREAMS;
  localparam int unsigned ReqCountW = $clog2(ReqDepth + 1);
  localparam int unsigned ArmDepth = 16;
  localparam int unsigned ArmCountW = $clog2(ArmDepth + 1);
  localparam int unsigned StateW = $bits(bpdc_rxt_state_t);
  localparam int unsigned RamW = StateW - MaxWindow + WINDOW;

  typedef bpdc_rxt_state_t state_t;
  typedef bpdc_rxt_op_t op_t;
  typedef bpdc_rxt_class_e class_e;
  typedef bpdc_rxt_arms_t arms_t;

  function automatic logic [RamW-1:0] ram_pack(input state_t state);
    return {state[StateW-1:MaxWindow], state.bitmap[WINDOW-1:0]};
  endfunction

  function automatic state_t ram_unpack(input logic [RamW-1:0] word);
    state_t state;
    state        = {word[RamW-1:WINDOW], MaxWindow'(0)};
    state.bitmap = MaxWindow'(word[WINDOW-1:0]);
    return state;
  endfunction

  // ===========================================================================
  // Signals
  // ===========================================================================

  logic                                           init_q;
  logic          [      AddrW-1:0]                init_addr_q;

  logic                                           reset_empty;
  logic          [    StreamW-1:0]                reset_head;
  logic                                           reset_full;

  logic                                           nak_req_empty;
  logic          [    StreamW-1:0]                nak_req_head;
  logic                                           nak_req_full;
  logic                                           nak_req_push;
  logic                                           nak_req_pop;
  logic                                           ack_req_empty;
  logic          [    StreamW-1:0]                ack_req_head;
  logic                                           ack_req_full;
  logic                                           ack_req_push;
  logic                                           ack_req_pop;
  logic          [  ReqCountW-1:0]                nak_req_count;
  logic          [  ReqCountW-1:0]                ack_req_count;
  logic                                           build_nak;
  logic          [    StreamW-1:0]                build_stream;
  logic                                           build_busy_q;
  logic                                           builder_busy;

  logic          [     NumArm-1:0]                arm_push;
  logic          [     NumArm-1:0]                arm_empty;
  logic          [     NumArm-1:0]                arm_full;
  logic          [     NumArm-1:0]                arm_pop;
  bpdc_tmr_arm_t [     NumArm-1:0]                arm_head;
  bpdc_tmr_arm_t [     NumArm-1:0]                arm_data;
  logic          [     NumArm-1:0][ArmCountW-1:0] arm_count;
  logic                                           arm_room;
  logic                                           arm_out_valid_q;
  bpdc_tmr_arm_t                                  arm_out_q;

  logic                                           issue;
  op_t                                            issue_op;
  logic                                           sel_reset;
  logic                                           sel_exp;
  logic                                           sel_pkt;
  logic                                           sel_build;
  logic          [            2:0]                in_flight;

  logic                                           s1_valid_q;
  op_t                                            s1_op_q;
  logic          [NUM_STREAMS-1:0]                stream_en_q;
  logic          [       RamW-1:0]                ram_rdata;
  state_t                                         s1_state;

  logic                                           s2_valid_q;
  op_t                                            s2_op_q;
  state_t                                         s2_state_q;
  logic                                           s2_en_q;

  logic                                           s3_valid_q;
  op_t                                            s3_op_q;
  state_t                                         s3_state_q;
  logic                                           s3_en_q;
  // Only the sign of the epoch difference is kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [           31:0]                epoch_diff;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                           s3_ep_sign_q;
  logic                                           s3_ep_same_q;
  logic                                           s3_ep_newer;
  logic                                           s3_ep_older;
  logic          [           31:0]                s3_ahead_q;
  logic          [           31:0]                s3_behind_q;
  logic          [           31:0]                s3_span_q;
  logic          [           31:0]                s3_ctl_seq_q;
  logic          [           31:0]                s3_epoch_now_q;
  logic                                           s3_epoch_ok_q;
  logic          [  TimerDelayW:0]                watch_sum;
  logic          [TimerDelayW-1:0]                watch_delay_q;

  state_t                                         s3_next;
  class_e                                         s3_class;
  arms_t                                          s3_arms;
  logic                                           s3_we;
  logic                                           s3_req;
  logic                                           s3_req_nak;
  logic                                           s3_send;
  logic          [     WINDOW-1:0]                s3_vec;
  bpdc_thdr_t                                     s3_hdr;

  logic                                           s4_valid_q;
  logic                                           s4_resv_q;
  op_t                                            s4_op_q;
  state_t                                         s4_old_q;
  state_t                                         s4_new_q;
  class_e                                         s4_class_q;
  arms_t                                          s4_arms_q;
  logic                                           s4_we_q;
  logic                                           s4_req_q;
  logic                                           s4_req_nak_q;
  logic                                           s4_send_q;
  logic          [     WINDOW-1:0]                s4_vec_q;
  bpdc_thdr_t                                     s4_hdr_q;
  logic                                           s4_resv;
  logic                                           s4_granted;
  logic                                           s4_write;

  logic                                           wb_valid_q;
  logic          [    StreamW-1:0]                wb_stream_q;
  state_t                                         wb_state_q;

  logic                                           ram_we;
  logic          [      AddrW-1:0]                ram_waddr;
  logic          [       RamW-1:0]                ram_wdata;

  function automatic logic hazard(input logic [StreamW-1:0] stream);
    return (s1_valid_q && s1_op_q.stream == stream) || (s2_valid_q && s2_op_q.stream == stream)
        || (s3_valid_q && s3_op_q.stream == stream);
  endfunction

  // ===========================================================================
  // State sweep after reset
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      init_q      <= 1'b1;
      init_addr_q <= '0;
    end else if (init_q) begin
      init_addr_q <= init_addr_q + AddrW'(1);
      if (32'(init_addr_q) == NUM_STREAMS - 1) begin
        init_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Request queues
  // ===========================================================================

  // Enable pulses have no ready, so they wait here for a free issue slot.
  // Pulses during the sweep are not queued, since the sweep clears every
  // stream and the queue would overflow before it ends.
  bpdc_fifo_sync #(
      .WIDTH(StreamW),
      .DEPTH(4)
  ) u_reset_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (stream_reset_valid_i && !init_q),
      .wdata_i(stream_reset_i),
      .full_o (reset_full),
      .pop_i  (sel_reset),
      .rdata_o(reset_head),
      .empty_o(reset_empty),
      // Occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // One pending bit per stream and kind keeps each queue from overflowing
  bpdc_fifo_sync #(
      .WIDTH(StreamW),
      .DEPTH(ReqDepth)
  ) u_nak_req_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (nak_req_push),
      .wdata_i(s4_op_q.stream),
      .full_o (nak_req_full),
      .pop_i  (nak_req_pop),
      .rdata_o(nak_req_head),
      .empty_o(nak_req_empty),
      .count_o(nak_req_count)
  );

  bpdc_fifo_sync #(
      .WIDTH(StreamW),
      .DEPTH(ReqDepth)
  ) u_ack_req_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (ack_req_push),
      .wdata_i(s4_op_q.stream),
      .full_o (ack_req_full),
      .pop_i  (ack_req_pop),
      .rdata_o(ack_req_head),
      .empty_o(ack_req_empty),
      .count_o(ack_req_count)
  );

  // Every waiting NAK is built before any ack. The choice follows the count,
  // which the RAM queue raises before its head can be read, so an ack never
  // passes a NAK pushed one cycle earlier.
  assign build_nak    = (nak_req_count != '0);
  assign build_stream = build_nak ? nak_req_head : ack_req_head;
  assign nak_req_pop  = sel_build && build_nak;
  assign ack_req_pop  = sel_build && !build_nak;

  // ===========================================================================
  // Issue
  // ===========================================================================

  assign in_flight = 3'(s1_valid_q) + 3'(s2_valid_q) + 3'(s3_valid_q) + 3'(s4_valid_q);

  always_comb begin
    arm_room = 1'b1;
    for (int k = 0; k < NumArm; k++) begin
      if (32'(arm_count[k]) + 32'(in_flight) + 1 > ArmDepth) begin
        arm_room = 1'b0;
      end
    end
  end

  // Reset requests first, then expiries, packets and control builds. A request
  // whose stream is still in stages 1 to 3 waits, and a later one may pass it.
  // A reset arms no timer, so it does not wait for arm room. Otherwise a
  // stalled timer wheel would let enable pulses overflow their queue.
  always_comb begin
    sel_reset = 1'b0;
    sel_exp   = 1'b0;
    sel_pkt   = 1'b0;
    sel_build = 1'b0;
    if (!init_q) begin
      if (!reset_empty && !hazard(reset_head)) begin
        sel_reset = 1'b1;
      end else if (arm_room) begin
        if (tmr_exp_valid_i && !hazard(StreamW'(tmr_exp_i.id))) begin
          sel_exp = 1'b1;
        end else if (rxd_valid_i && reset_empty && !stream_reset_valid_i && !hazard(
                StreamW'(rxd_pkt_i.hdr.stream)
            )) begin
          sel_pkt = 1'b1;
        end else if ((build_nak ? !nak_req_empty : !ack_req_empty) && !build_busy_q
                     && cfg_epoch_i.epoch_valid && !hazard(
                build_stream
            )) begin
          sel_build = 1'b1;
        end
      end
    end
  end

  always_comb begin
    issue_op     = '0;
    issue_op.pkt = rxd_pkt_i;
    if (sel_reset) begin
      issue_op.kind   = OP_RESET;
      issue_op.stream = reset_head;
    end else if (sel_exp) begin
      issue_op.kind   = OP_EXP;
      issue_op.tmr    = tmr_exp_i.kind;
      issue_op.stream = StreamW'(tmr_exp_i.id);
    end else if (sel_pkt) begin
      issue_op.kind   = OP_PKT;
      issue_op.stream = StreamW'(rxd_pkt_i.hdr.stream);
    end else begin
      issue_op.kind   = OP_BUILD;
      issue_op.tmr    = build_nak ? TMR_NAK : TMR_ACK;
      issue_op.stream = build_stream;
    end
  end

  assign issue           = sel_reset || sel_exp || sel_pkt || sel_build;
  assign rxd_ready_o     = sel_pkt;
  assign tmr_exp_ready_o = sel_exp;

  // ===========================================================================
  // Stage 1: state read and forwarding
  // ===========================================================================

  bpdc_ram_1r1w #(
      .DEPTH(NUM_STREAMS),
      .WIDTH(RamW)
  ) u_state_ram (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (issue),
      .raddr_i(AddrW'(issue_op.stream)),
      .rdata_o(ram_rdata)
  );

  // The write of the previous cycle is not yet visible in the read data
  assign s1_state = (wb_valid_q && wb_stream_q == s1_op_q.stream) ? wb_state_q : ram_unpack(
      ram_rdata
  );

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      stream_en_q <= '0;
    end else begin
      stream_en_q <= stream_en_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s4_resv_q  <= 1'b0;
    end else begin
      s1_valid_q <= issue;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      s4_resv_q  <= s3_valid_q && s3_op_q.kind == OP_PKT && s3_class == CLS_ACCEPT;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_op_q    <= issue_op;
    s2_op_q    <= s1_op_q;
    s2_state_q <= s1_state;
    s2_en_q    <= stream_en_q[AddrW'(s1_op_q.stream)];
  end

  // ===========================================================================
  // Stage 2: serial distances
  // ===========================================================================

  // The epoch compare keeps the sign of the difference and a separate
  // equality, so no zero test follows the carry chain. An epoch 2^31 away
  // has the sign set and counts as older, as every epoch that is neither
  // the same nor newer does.
  assign epoch_diff  = serial_diff(s2_op_q.pkt.hdr.epoch, s2_state_q.epoch);
  assign s3_ep_newer = !s3_ep_same_q && !s3_ep_sign_q;
  assign s3_ep_older = !s3_ep_same_q && s3_ep_sign_q;

  always_ff @(posedge clk_i) begin
    s3_op_q <= s2_op_q;
    s3_state_q <= s2_state_q;
    s3_en_q <= s2_en_q;
    s3_ep_sign_q <= epoch_diff[31];
    s3_ep_same_q <= s2_op_q.pkt.hdr.epoch == s2_state_q.epoch;
    s3_ahead_q <= serial_diff(s2_op_q.pkt.hdr.seq, s2_state_q.high);
    s3_behind_q <= serial_diff(s2_state_q.high, s2_op_q.pkt.hdr.seq);
    s3_span_q <= serial_diff(s2_state_q.high, s2_state_q.nak_floor);
    s3_epoch_now_q <= cfg_epoch_i.epoch;
    s3_epoch_ok_q <= cfg_epoch_i.epoch_valid;
    s3_ctl_seq_q   <= (s2_state_q.ctl_valid && s2_state_q.ctl_epoch == cfg_epoch_i.epoch) ?
        s2_state_q.ctl_seq : 32'd0;
  end

  // ===========================================================================
  // Stage 3: receive rules
  // ===========================================================================

  // Arrival watchdog of one slot period plus the allowance
  assign watch_sum = {1'b0, slot_ticks_i} + {1'b0, cfg_tmr_i.arrival_allow};

  always_ff @(posedge clk_i) begin
    watch_delay_q <= watch_sum[TimerDelayW] ? '1 : watch_sum[TimerDelayW-1:0];
  end

  bpdc_rxt_rules #(
      .WINDOW(WINDOW)
  ) u_rules (
      .cfg_tmr_i    (cfg_tmr_i),
      .watch_delay_i(watch_delay_q),
      .op_kind_i    (s3_op_q.kind),
      .op_tmr_i     (s3_op_q.tmr),
      .stream_i     (s3_op_q.stream),
      .pkt_i        (s3_op_q.pkt),
      .state_i      (s3_state_q),
      .en_i         (s3_en_q),
      .ep_newer_i   (s3_ep_newer),
      .ep_older_i   (s3_ep_older),
      .ahead_i      (s3_ahead_q),
      .behind_i     (s3_behind_q),
      .span_i       (s3_span_q),
      .ctl_seq_i    (s3_ctl_seq_q),
      .epoch_now_i  (s3_epoch_now_q),
      .epoch_ok_i   (s3_epoch_ok_q),
      .state_o      (s3_next),
      .class_o      (s3_class),
      .arm_valid_o  (s3_arms.valid),
      .arm_delay_o  (s3_arms.delay),
      .we_o         (s3_we),
      .req_o        (s3_req),
      .req_nak_o    (s3_req_nak),
      .send_o       (s3_send),
      .vec_o        (s3_vec),
      .hdr_o        (s3_hdr)
  );

  always_ff @(posedge clk_i) begin
    s4_op_q      <= s3_op_q;
    s4_old_q     <= s3_state_q;
    s4_new_q     <= s3_next;
    s4_class_q   <= s3_class;
    s4_arms_q    <= s3_arms;
    s4_we_q      <= s3_we;
    s4_req_q     <= s3_req;
    s4_req_nak_q <= s3_req_nak;
    s4_send_q    <= s3_send;
    s4_vec_q     <= s3_vec;
    s4_hdr_q     <= s3_hdr;
  end

  // ===========================================================================
  // Stage 4: reservation and write
  // ===========================================================================

  // The request leaves from its own register, because the record store
  // answers it within the same cycle. The grant is decoded from the stage
  // registers again, so that only the port depends on the copy.
  assign resv_valid_o = s4_resv_q;
  assign resv_count_o = RecCountW'(s4_op_q.pkt.hdr.count);
  assign s4_resv      = s4_valid_q && (s4_op_q.kind == OP_PKT) && (s4_class_q == CLS_ACCEPT);
  assign s4_granted   = !s4_resv || resv_ok_i;
  assign s4_write     = s4_valid_q && s4_we_q && s4_granted;

  assign ram_we       = init_q || s4_write;
  assign ram_waddr    = init_q ? init_addr_q : AddrW'(s4_op_q.stream);
  assign ram_wdata    = init_q ? '0 : ram_pack(s4_new_q);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      wb_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= s4_write;
    end
  end

  always_ff @(posedge clk_i) begin
    wb_stream_q <= s4_op_q.stream;
    wb_state_q  <= s4_new_q;
  end

  // ===========================================================================
  // Verdicts and counters
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      verdict_valid_o <= 1'b0;
      verdict_o       <= '0;
      cnt_evt_o       <= '0;
    end else begin
      verdict_valid_o  <= s4_valid_q && (s4_op_q.kind == OP_PKT);
      verdict_o.accept <= (s4_class_q == CLS_ACCEPT) && s4_granted;
      verdict_o.stream <= s4_op_q.stream;
      cnt_evt_o        <= '0;
      if (s4_valid_q && s4_op_q.kind == OP_PKT) begin
        unique case (s4_class_q)
          CLS_ACCEPT: begin
            cnt_evt_o[CNT_RXT_ACCEPT]     <= s4_granted;
            cnt_evt_o[CNT_RXT_NO_RECORDS] <= !s4_granted;
          end
          CLS_STALE:    cnt_evt_o[CNT_RXT_STALE] <= 1'b1;
          CLS_DUP:      cnt_evt_o[CNT_RXT_DUPLICATE] <= 1'b1;
          CLS_TOO_OLD:  cnt_evt_o[CNT_RXT_TOO_OLD] <= 1'b1;
          CLS_DISABLED: cnt_evt_o[CNT_RXT_DISABLED] <= 1'b1;
          default:      ;
        endcase
      end
    end
  end

  // ===========================================================================
  // Timer arms
  // ===========================================================================

  for (genvar k = 0; k < NumArm; k++) begin : g_arm
    assign arm_push[k]        = s4_valid_q && s4_granted && s4_arms_q.valid[k];
    assign arm_data[k].kind   = (k == ArmAck) ? TMR_ACK : (k == ArmNak) ? TMR_NAK : TMR_ARRIVAL;
    assign arm_data[k].id     = TimerIdW'(s4_op_q.stream);
    assign arm_data[k].cancel = 1'b0;
    assign arm_data[k].delay  = s4_arms_q.delay[k];

    bpdc_fifo_sync #(
        .WIDTH($bits(bpdc_tmr_arm_t)),
        .DEPTH(ArmDepth)
    ) u_arm_fifo (
        .clk_i  (clk_i),
        .rst_n_i(rst_n_i),
        .push_i (arm_push[k]),
        .wdata_i(arm_data[k]),
        .full_o (arm_full[k]),
        .pop_i  (arm_pop[k]),
        .rdata_o(arm_head[k]),
        .empty_o(arm_empty[k]),
        .count_o(arm_count[k])
    );
  end

  always_comb begin
    arm_pop = '0;
    if (!arm_out_valid_q || tmr_arm_ready_i) begin
      if (!arm_empty[ArmNak]) begin
        arm_pop[ArmNak] = 1'b1;
      end else if (!arm_empty[ArmAck]) begin
        arm_pop[ArmAck] = 1'b1;
      end else if (!arm_empty[ArmWatch]) begin
        arm_pop[ArmWatch] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      arm_out_valid_q <= 1'b0;
    end else if (!arm_out_valid_q || tmr_arm_ready_i) begin
      arm_out_valid_q <= |arm_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (arm_pop[ArmNak]) begin
      arm_out_q <= arm_head[ArmNak];
    end else if (arm_pop[ArmAck]) begin
      arm_out_q <= arm_head[ArmAck];
    end else if (arm_pop[ArmWatch]) begin
      arm_out_q <= arm_head[ArmWatch];
    end
  end

  assign tmr_arm_valid_o = arm_out_valid_q;
  assign tmr_arm_o       = arm_out_q;

  // ===========================================================================
  // Control requests and packets
  // ===========================================================================

  assign nak_req_push    = s4_valid_q && s4_req_q && s4_req_nak_q;
  assign ack_req_push    = s4_valid_q && s4_req_q && !s4_req_nak_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      build_busy_q <= 1'b0;
    end else if (sel_build) begin
      build_busy_q <= 1'b1;
    end else if (s4_valid_q && s4_op_q.kind == OP_BUILD && !s4_send_q) begin
      build_busy_q <= 1'b0;
    end else if (ctl_valid_o && ctl_ready_i) begin
      build_busy_q <= 1'b0;
    end
  end

  // Clear and key phase flags of the ack or NAK, read when it is built
  localparam int unsigned PhaseIdxW = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;

  bpdc_thdr_t build_hdr;

  always_comb begin
    build_hdr                 = s4_hdr_q;
    build_hdr.flags.clear     = clear_en_i;
    build_hdr.flags.key_phase = stream_tx_phase_i[s4_hdr_q.stream[PhaseIdxW-1:0]];
  end

  bpdc_rxt_ctl_build #(
      .WINDOW(WINDOW)
  ) u_ctl_build (
      .clk_i      (clk_i),
      .rst_n_i    (rst_n_i),
      .load_i     (s4_valid_q && s4_send_q),
      .hdr_i      (build_hdr),
      .peer_i     (s4_old_q.peer),
      .vec_i      (s4_vec_q),
      .busy_o     (builder_busy),
      .ctl_valid_o(ctl_valid_o),
      .ctl_ready_i(ctl_ready_i),
      .ctl_pkt_o  (ctl_pkt_o)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_HANDSHAKE(a_arm_hs, tmr_arm_valid_o, tmr_arm_ready_i, tmr_arm_o, clk_i, rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_ctl_hs, ctl_valid_o, ctl_ready_i, ctl_pkt_o, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_reset_fifo, stream_reset_valid_i, reset_full, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_nak_req_fifo, nak_req_push, nak_req_full, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_ack_req_fifo, ack_req_push, ack_req_full, clk_i, rst_n_i)
  `BPDC_ASSERT(a_arm_fifo, (arm_push & arm_full) == '0, clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_inputs_known, {rxd_valid_i, tmr_exp_valid_i, stream_reset_valid_i}, clk_i,
                     rst_n_i)
  `BPDC_ASSERT_KNOWN(a_outputs_known, {rxd_ready_o, tmr_exp_ready_o, verdict_valid_o, resv_valid_o,
                                       tmr_arm_valid_o, ctl_valid_o, cnt_evt_o}, clk_i, rst_n_i)
  `BPDC_ASSERT(a_resv_known, resv_valid_o |-> !$isunknown(resv_ok_i), clk_i, rst_n_i)
  `BPDC_ASSERT(a_stream_range, rxd_valid_i |-> 32'(rxd_pkt_i.hdr.stream) < NUM_STREAMS, clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_data_only, rxd_valid_i |-> rxd_pkt_i.hdr.ptype == PTYPE_DATA, clk_i, rst_n_i)
  `BPDC_ASSERT(a_timer_range,
               tmr_exp_valid_i |-> 32'(tmr_exp_i.id) < NUM_STREAMS && tmr_exp_i.kind != TMR_RETX,
               clk_i, rst_n_i)
  `BPDC_ASSERT(a_reset_range, stream_reset_valid_i |-> 32'(stream_reset_i) < NUM_STREAMS, clk_i,
               rst_n_i)
  `BPDC_ASSERT(
      a_build_kind,
      s4_valid_q && s4_send_q |-> s4_op_q.kind == OP_BUILD && (s4_hdr_q.ptype == PTYPE_NAK) == (s4_op_q.tmr == TMR_NAK),
      clk_i, rst_n_i)
  `BPDC_ASSERT(a_builder_idle, s4_valid_q && s4_send_q |-> !builder_busy, clk_i, rst_n_i)

  // Same-stream updates are at least four cycles apart, so forwarding from
  // the last write covers every distance.
  `BPDC_ASSERT(
      a_spacing,
      s1_valid_q |-> !(s2_valid_q && s2_op_q.stream == s1_op_q.stream) && !(s3_valid_q && s3_op_q.stream == s1_op_q.stream) && !(s4_valid_q && s4_op_q.stream == s1_op_q.stream),
      clk_i, rst_n_i)

  // Verdicts leave in packet order, five cycles after the packet
  `BPDC_ASSERT(a_verdict_order, verdict_valid_o |-> $past(rxd_valid_i && rxd_ready_o, 5)
                                && verdict_o.stream == $past(StreamW'(rxd_pkt_i.hdr.stream), 5),
               clk_i, rst_n_i)
  `BPDC_ASSERT(a_verdict_every, rxd_valid_i && rxd_ready_o |-> ##5 verdict_valid_o, clk_i, rst_n_i)

  // A rejected packet changes nothing but the ack timer bit
`ifndef BPDC_NO_SVA
  state_t old_masked;
  state_t new_masked;

  always_comb begin
    old_masked           = s4_old_q;
    new_masked           = s4_new_q;
    old_masked.ack_armed = 1'b0;
    new_masked.ack_armed = 1'b0;
  end

  `BPDC_ASSERT(
      a_reject_no_write,
      s4_valid_q && s4_op_q.kind == OP_PKT && !(s4_class_q == CLS_ACCEPT && s4_granted) && s4_write |-> new_masked == old_masked && (s4_class_q == CLS_DUP || s4_class_q == CLS_TOO_OLD),
      clk_i, rst_n_i)
`endif

  // Own control sequence never goes back within one block epoch
  `BPDC_ASSERT(
      a_ctl_seq_monotonic,
      s4_write && s4_old_q.ctl_valid && s4_new_q.ctl_epoch == s4_old_q.ctl_epoch |-> !bpdc_seq_newer(
      s4_old_q.ctl_seq, s4_new_q.ctl_seq), clk_i, rst_n_i)

  // A stream is queued at most once per kind, and its pending bit stays set
  // until its build reads it. The queued sets are kept for the checks only.
`ifndef BPDC_NO_SVA
  logic [NUM_STREAMS-1:0] nak_queued_q;
  logic [NUM_STREAMS-1:0] ack_queued_q;
  logic [AddrW-1:0] push_stream;

  assign push_stream = AddrW'(s4_op_q.stream);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      nak_queued_q <= '0;
      ack_queued_q <= '0;
    end else begin
      if (nak_req_pop) begin
        nak_queued_q[AddrW'(nak_req_head)] <= 1'b0;
      end
      if (ack_req_pop) begin
        ack_queued_q[AddrW'(ack_req_head)] <= 1'b0;
      end
      if (nak_req_push) begin
        nak_queued_q[push_stream] <= 1'b1;
      end
      if (ack_req_push) begin
        ack_queued_q[push_stream] <= 1'b1;
      end
    end
  end

  `BPDC_ASSERT(a_nak_req_once, nak_req_push |-> !nak_queued_q[push_stream], clk_i, rst_n_i)
  `BPDC_ASSERT(a_ack_req_once, ack_req_push |-> !ack_queued_q[push_stream], clk_i, rst_n_i)
  `BPDC_ASSERT(a_nak_req_count, $countones(nak_queued_q) == 32'(nak_req_count), clk_i, rst_n_i)
  `BPDC_ASSERT(a_ack_req_count, $countones(ack_queued_q) == 32'(ack_req_count), clk_i, rst_n_i)
  `BPDC_ASSERT(
      a_nak_pending,
      s4_valid_q && s4_op_q.kind == OP_BUILD && s4_op_q.tmr == TMR_NAK |-> s4_old_q.nak_pend,
      clk_i, rst_n_i)
  `BPDC_ASSERT(
      a_ack_pending,
      s4_valid_q && s4_op_q.kind == OP_BUILD && s4_op_q.tmr != TMR_NAK |-> s4_old_q.ack_pend,
      clk_i, rst_n_i)
  `BPDC_ASSERT(a_nak_first, ack_req_pop |-> nak_req_count == '0, clk_i, rst_n_i)
`endif

  `BPDC_COVER(c_forward, s1_valid_q && wb_valid_q && wb_stream_q == s1_op_q.stream, clk_i, rst_n_i)
  `BPDC_ASSERT(a_resv_request, s4_resv_q == s4_resv, clk_i, rst_n_i)
  `BPDC_COVER(c_no_records, resv_valid_o && !resv_ok_i, clk_i, rst_n_i)

endmodule
