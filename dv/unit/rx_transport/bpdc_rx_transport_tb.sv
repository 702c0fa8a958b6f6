// =============================================================================
// bpdc_rx_transport_tb.sv : receive transport testbench with reference model
// =============================================================================

`timescale 1ns / 1ps

module bpdc_rx_transport_tb
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 16,
    parameter int unsigned WINDOW      = 64,
    parameter int unsigned PACKETS     = 1500
);

  localparam int unsigned LiveStreams = 4;
  localparam int unsigned Disabled = 3;
  localparam int unsigned MaxCycles = 400000;
  localparam int unsigned AckDelay = 40;
  localparam int unsigned NakDelay = 25;
  localparam int unsigned BackoffMax = 120;
  localparam int unsigned Giveup = 3;
  localparam int unsigned ArrivalWait = 300;
  localparam int unsigned SlotTicks = 500;
  localparam int unsigned LongestDelay = 2 ** TimerDelayW - 1;

  `include "bpdc_rx_transport_harness.svh"

  // ===========================================================================
  // Reference model of the receive rules
  // ===========================================================================

  typedef struct {
    bit          sync;
    bit [31:0]   epoch;
    bit [31:0]   high;
    bit [31:0]   floor;
    int unsigned nak_count;
    int unsigned nak_wait;
    bit          ack_armed;
    bit          nak_armed;
    bit          ack_pend;
    bit          nak_pend;
    bit          tail;
    bit          ctl_valid;
    bit [31:0]   ctl_epoch;
    bit [31:0]   ctl_seq;
    bpdc_peer_t  peer;
  } model_t;

  model_t                       model          [NUM_STREAMS];
  bit                           received       [NUM_STREAMS] [bit [31:0]];

  // Expected outputs
  bpdc_rx_verdict_t             exp_verdict    [          $];
  int unsigned                  exp_resv       [          $];
  bpdc_tmr_arm_t                exp_arm        [          3] [$];
  bpdc_ctl_pkt_t                exp_ctl        [          $];
  int unsigned                  exp_cnt        [     NumCnt];
  int unsigned                  got_cnt        [     NumCnt];
  // Requests of each kind (0 ack, 1 NAK) in queue order, each with the cycle
  // from which stage 4 has pushed it and a build can see it
  typedef struct {
    int unsigned stream;
    int unsigned seen;
  } model_req_t;

  model_req_t                   model_req      [2][$];
  int unsigned                  nak_seen       [NUM_STREAMS];
  bit                           model_accepts  [          $];

  // Reservation answers in request order, filled by the model from the
  // grant that the stimulus attached to each packet
  bit                           resv_plan      [          $];
  int unsigned                  resv_dut_index;
  bit                           rxd_grant;

  function automatic bit newer(input bit [31:0] a, input bit [31:0] b);
    bit [31:0] diff = a - b;
    return diff != 0 && diff < 32'h8000_0000;
  endfunction

  // One slot period plus the allowance, saturated at the longest delay
  function automatic int unsigned watch_delay();
    longint unsigned sum = longint'(slot_ticks) + longint'(cfg_tmr.arrival_allow);
    return (sum > LongestDelay) ? LongestDelay : int'(sum);
  endfunction

  function automatic bit is_received(int unsigned s, bit [31:0] seq);
    return received[s].exists(seq);
  endfunction

  // A sequence is missing if it is in the window, not received, and newer
  // than the point where NAKs start (sync, new epoch or give-up)
  function automatic bit is_missing(int unsigned s, int unsigned back);
    bit [31:0] seq = model[s].high - back;
    return back < WINDOW && !is_received(s, seq) && newer(seq, model[s].floor);
  endfunction

  function automatic bit any_missing(int unsigned s);
    for (int unsigned back = 0; back < WINDOW; back++) begin
      if (is_missing(s, back)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int unsigned arm_slot(bpdc_tmr_kind_e kind);
    return (kind == TMR_ACK) ? 0 : (kind == TMR_NAK) ? 1 : 2;
  endfunction

  function automatic void expect_arm(int unsigned s, bpdc_tmr_kind_e kind, int unsigned delay);
    bpdc_tmr_arm_t arm;
    arm.kind   = kind;
    arm.id     = TimerIdW'(s);
    arm.cancel = 1'b0;
    arm.delay  = TimerDelayW'(delay);
    exp_arm[arm_slot(kind)].push_back(arm);
  endfunction

  // The request is pushed in stage 4, four cycles after the issue, and the
  // queue shows it one cycle later
  function automatic void request(int unsigned s, bit nak);
    model_req[nak].push_back('{stream: s, seen: cycle + 5});
  endfunction

  function automatic void model_packet(bpdc_rx_pkt_t pkt);
    int unsigned        s = pkt.hdr.stream;
    bit          [31:0] seq = pkt.hdr.seq;
    bpdc_cnt_e          outcome;
    bit                 accept = 1'b0;
    bit                 fresh = 1'b0;
    bit                 gap = 1'b0;

    if (!stream_en[s]) begin
      outcome = CNT_RXT_DISABLED;
    end else if (!model[s].sync || newer(pkt.hdr.epoch, model[s].epoch)) begin
      accept = 1'b1;
      fresh  = 1'b1;
    end else if (pkt.hdr.epoch != model[s].epoch) begin
      outcome = CNT_RXT_STALE;
    end else if (newer(seq, model[s].high)) begin
      accept = 1'b1;
      gap    = (seq - model[s].high) > 1;
    end else if (model[s].high - seq < WINDOW) begin
      if (is_received(s, seq)) outcome = CNT_RXT_DUPLICATE;
      else accept = 1'b1;
    end else begin
      outcome = CNT_RXT_TOO_OLD;
    end

    if (accept) begin
      exp_resv.push_back(pkt.hdr.count);
      resv_plan.push_back(rxd_grant);
      if (!rxd_grant) begin
        accept  = 1'b0;
        outcome = CNT_RXT_NO_RECORDS;
      end else begin
        outcome = CNT_RXT_ACCEPT;
      end
    end

    if (accept) begin
      if (fresh) begin
        model[s].sync      = 1'b1;
        model[s].epoch     = pkt.hdr.epoch;
        model[s].high      = seq;
        model[s].floor     = seq;
        model[s].nak_count = 0;
        model[s].tail      = 1'b0;
        received[s].delete();
      end else if (newer(seq, model[s].high)) begin
        model[s].high = seq;
        if (gap) begin
          model[s].nak_count = 0;
          model[s].nak_wait  = NakDelay;
          if (!model[s].nak_armed) begin
            model[s].nak_armed = 1'b1;
            expect_arm(s, TMR_NAK, NakDelay);
          end
        end
      end else begin
        model[s].nak_count = 0;
      end
      received[s][seq] = 1'b1;
      model[s].peer    = pkt.peer;
    end

    if (outcome inside {CNT_RXT_ACCEPT, CNT_RXT_DUPLICATE, CNT_RXT_TOO_OLD}
        && !model[s].ack_armed) begin
      model[s].ack_armed = 1'b1;
      expect_arm(s, TMR_ACK, AckDelay);
    end
    if (accept) begin
      expect_arm(s, TMR_ARRIVAL, watch_delay());
    end

    exp_verdict.push_back('{accept: accept, stream: StreamW'(s)});
    model_accepts.push_back(accept);
    exp_cnt[outcome]++;
  endfunction

  function automatic void model_expiry(bpdc_tmr_exp_t expiry);
    int unsigned s = expiry.id;
    bit          live = model[s].sync && stream_en[s];
    case (expiry.kind)
      TMR_ACK: begin
        model[s].ack_armed = 1'b0;
        if (live && !model[s].ack_pend) begin
          model[s].ack_pend = 1'b1;
          request(s, 1'b0);
        end
      end
      TMR_NAK: begin
        model[s].nak_armed = 1'b0;
        if (live && any_missing(s)) begin
          if (model[s].nak_count >= Giveup) begin
            model[s].floor     = model[s].high;
            model[s].nak_count = 0;
          end else begin
            model[s].nak_count++;
            model[s].nak_wait  = (2 * model[s].nak_wait > BackoffMax) ? BackoffMax :
                2 * model[s].nak_wait;
            model[s].nak_armed = 1'b1;
            expect_arm(s, TMR_NAK, model[s].nak_wait);
            if (!model[s].nak_pend) begin
              model[s].nak_pend = 1'b1;
              request(s, 1'b1);
            end
          end
        end
      end
      default: begin
        if (live) begin
          model[s].tail = 1'b1;
          if (!model[s].nak_pend) begin
            model[s].nak_pend = 1'b1;
            request(s, 1'b1);
          end
        end
      end
    endcase
  endfunction

  function automatic void model_build(int unsigned s, bit nak);
    bpdc_ctl_pkt_t pkt;
    bit            live = model[s].sync && stream_en[s];
    bit            tail = model[s].tail;
    bit            send;
    int unsigned   found = 0;
    bit            in_run = 1'b0;
    int unsigned   run_start = 0;
    bit            member;

    if (nak) begin
      model[s].nak_pend = 1'b0;
      model[s].tail     = 1'b0;
      send              = live && cfg_epoch.epoch_valid && (any_missing(s) || tail);
    end else begin
      model[s].ack_pend = 1'b0;
      send              = live && cfg_epoch.epoch_valid;
    end
    if (!send) return;

    pkt = '0;
    pkt.hdr.version = ThdrVersion;
    pkt.hdr.ptype = nak ? PTYPE_NAK : PTYPE_ACK;
    pkt.hdr.stream = 16'(s);
    pkt.hdr.flags.dir_out = 1'b1;
    pkt.hdr.flags.clear = 1'b1;
    pkt.hdr.flags.tail = nak && tail;
    pkt.hdr.epoch = cfg_epoch.epoch;
    pkt.hdr.seq           = (model[s].ctl_valid && model[s].ctl_epoch == cfg_epoch.epoch) ?
        model[s].ctl_seq : 0;
    pkt.hdr.ack_epoch = model[s].epoch;
    pkt.hdr.ack_high = model[s].high;
    pkt.peer = model[s].peer;

    // Ranges walk down from the highest sequence
    for (int unsigned back = 0; back <= WINDOW; back++) begin
      member = (back < WINDOW) &&
          (nak ? is_missing(s, back) : is_received(s, model[s].high - back));
      if (member && !in_run) begin
        in_run    = 1'b1;
        run_start = back;
      end else if (!member && in_run) begin
        in_run = 1'b0;
        if (found < NumRanges) begin
          pkt.hdr.ranges[NumRanges-1-found].offset = 8'(run_start);
          pkt.hdr.ranges[NumRanges-1-found].length = 8'(back - run_start);
          found++;
        end
      end
    end
    pkt.hdr.count = 8'(found);

    model[s].ctl_valid = 1'b1;
    model[s].ctl_epoch = cfg_epoch.epoch;
    model[s].ctl_seq = pkt.hdr.seq + 1;
    exp_ctl.push_back(pkt);
  endfunction

  // ===========================================================================
  // Stimulus queues
  // ===========================================================================

  bpdc_rx_pkt_t  pkt_queue    [$];
  int unsigned   gap_queue    [$];
  bit            grant_queue  [$];
  bpdc_tmr_exp_t exp_queue    [$];
  int unsigned   reset_pending[$];
  int unsigned   pkt_wait;
  bit            auto_timers;
  bit            busy_ready;
  bit            ctl_hold;
  int unsigned   ctl_count    [2];

  // Timer model: the latest arm of a kind and stream replaces the earlier one
  int unsigned   deadline     [3] [NUM_STREAMS];

  // The answer is set up ahead, because the model has planned it when the
  // packet was issued, four cycles before the request
  bit            resv_ok_q;
  assign resv_ok = resv_ok_q;

  always @(posedge clk) begin
    if (rst_n) begin

      // Observe issue order and feed the model
      if (dut.issue) begin
        unique case (dut.issue_op.kind)
          bpdc_rxt_pkg::OP_PKT: begin
            check(rxd_valid && rxd_ready, "packet issue without handshake");
            model_packet(rxd_pkt);
          end
          bpdc_rxt_pkg::OP_EXP: begin
            check(tmr_exp_valid && tmr_exp_ready, "expiry issue without handshake");
            model_expiry(tmr_exp);
          end
          bpdc_rxt_pkg::OP_BUILD: begin
            automatic bit nak = (model_req[1].size() > 0 && model_req[1][0].seen <= cycle);
            check(dut.issue_op.tmr == (nak ? TMR_NAK : TMR_ACK), "NAKs built before acks");
            check(model_req[nak].size() > 0 && model_req[nak][0].stream == dut.issue_op.stream,
                  "control build order");
            if (model_req[nak].size() > 0) begin
              model_build(model_req[nak][0].stream, nak);
              void'(model_req[nak].pop_front());
            end
          end
          default: begin
            check(reset_pending.size() > 0 && reset_pending[0] == dut.issue_op.stream,
                  "stream reset order");
            if (reset_pending.size() > 0) begin
              model[reset_pending[0]].sync = 1'b0;
              model[reset_pending[0]].tail = 1'b0;
              void'(reset_pending.pop_front());
            end
          end
        endcase
      end

      // Reservations
      if (resv_valid) begin
        check(exp_resv.size() > 0 && exp_resv[0] == resv_count, "reservation request");
        if (exp_resv.size() > 0) void'(exp_resv.pop_front());
        resv_dut_index++;
      end

      // Verdicts
      if (verdict_valid) begin
        check(exp_verdict.size() > 0 && exp_verdict[0] == verdict, $sformatf(
              "verdict %0d/%0d", verdict.accept, verdict.stream));
        if (exp_verdict.size() > 0) void'(exp_verdict.pop_front());
      end

      // Timer arms
      if (tmr_arm_valid && tmr_arm_ready) begin
        automatic int unsigned k = arm_slot(tmr_arm.kind);
        check(exp_arm[k].size() > 0 && exp_arm[k][0] == tmr_arm, $sformatf(
              "timer arm kind %0d stream %0d delay %0d", tmr_arm.kind, tmr_arm.id, tmr_arm.delay));
        if (exp_arm[k].size() > 0) void'(exp_arm[k].pop_front());
        deadline[k][tmr_arm.id] = cycle + tmr_arm.delay;
      end

      // Control packets
      if (ctl_valid && ctl_ready) begin
        check(exp_ctl.size() > 0 && exp_ctl[0] == ctl_pkt, $sformatf(
              "control packet\n  seen     %p\n  expected %p",
              ctl_pkt.hdr,
              exp_ctl.size() > 0 ? exp_ctl[0].hdr : ctl_pkt.hdr
              ));
        if (exp_ctl.size() > 0) void'(exp_ctl.pop_front());
        ctl_count[ctl_pkt.hdr.ptype==PTYPE_NAK]++;
        if (ctl_pkt.hdr.ptype == PTYPE_NAK && ctl_pkt.hdr.stream < NUM_STREAMS) begin
          nak_seen[ctl_pkt.hdr.stream]++;
        end
      end

      for (int i = 0; i < NumCnt; i++) begin
        if (cnt_evt[i]) got_cnt[i]++;
      end
      resv_ok_q <= (resv_dut_index < resv_plan.size()) ? resv_plan[resv_dut_index] : 1'b1;

      // Expiries
      if (auto_timers) begin
        for (int k = 0; k < 3; k++) begin
          for (int s = 0; s < NUM_STREAMS; s++) begin
            if (deadline[k][s] != 0 && deadline[k][s] <= cycle) begin
              deadline[k][s] = 0;
              exp_queue.push_back('{kind: (k == 0) ? TMR_ACK : (k == 1) ? TMR_NAK : TMR_ARRIVAL,
                                  id: TimerIdW'(s)});
            end
          end
        end
      end
    end
  end

  // Drivers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxd_valid     <= 1'b0;
      tmr_exp_valid <= 1'b0;
      pkt_wait      <= 0;
    end else begin
      if (rxd_valid && rxd_ready) begin
        rxd_valid <= 1'b0;
      end
      if (!rxd_valid || rxd_ready) begin
        if (pkt_wait > 0) begin
          pkt_wait  <= pkt_wait - 1;
          rxd_valid <= 1'b0;
        end else if (pkt_queue.size() > 0) begin
          rxd_valid <= 1'b1;
          rxd_pkt   <= pkt_queue.pop_front();
          rxd_grant <= grant_queue.pop_front();
          pkt_wait  <= gap_queue.pop_front();
        end
      end
      if (tmr_exp_valid && tmr_exp_ready) begin
        tmr_exp_valid <= 1'b0;
      end
      if ((!tmr_exp_valid || tmr_exp_ready) && exp_queue.size() > 0) begin
        tmr_exp_valid <= 1'b1;
        tmr_exp       <= exp_queue.pop_front();
      end
      ctl_ready     <= ctl_hold ? 1'b0 : busy_ready ? ($urandom_range(3) != 0) : 1'b1;
      tmr_arm_ready <= busy_ready ? ($urandom_range(4) != 0) : 1'b1;
    end
  end

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  function automatic bpdc_rx_pkt_t make_packet(int unsigned s, bit [31:0] epoch, bit [31:0] seq);
    bpdc_rx_pkt_t pkt;
    pkt             = '0;
    pkt.hdr.version = ThdrVersion;
    pkt.hdr.ptype   = PTYPE_DATA;
    pkt.hdr.stream  = 16'(s);
    pkt.hdr.count   = 8'($urandom_range(69, 1));
    pkt.hdr.length  = 16'(pkt.hdr.count) * 16'd128;
    pkt.hdr.epoch   = epoch;
    pkt.hdr.seq     = seq;
    pkt.peer.mac    = {$urandom, 16'(s)};
    pkt.peer.ip     = {4{$urandom}};
    pkt.peer.port   = 16'($urandom);
    return pkt;
  endfunction

  task automatic send(int unsigned s, bit [31:0] epoch, bit [31:0] seq, int unsigned gap = 0,
                      bit grant = 1'b1);
    pkt_queue.push_back(make_packet(s, epoch, seq));
    gap_queue.push_back(gap);
    grant_queue.push_back(grant);
  endtask

  task automatic quiesce();
    int unsigned idle = 0;
    while (idle < 20) begin
      @(posedge clk);
      if (pkt_queue.size() == 0 && !rxd_valid && exp_queue.size() == 0 && !tmr_exp_valid
          && !ctl_valid && !tmr_arm_valid && exp_verdict.size() == 0 && !dut.build_busy_q
          && !dut.s1_valid_q && !dut.s2_valid_q && !dut.s3_valid_q && !dut.s4_valid_q
          && dut.nak_req_empty && dut.ack_req_empty && model_req[0].size() == 0
          && model_req[1].size() == 0) begin
        idle++;
      end else begin
        idle = 0;
      end
    end
  endtask

  // Fire every armed timer and wait for what follows
  task automatic drain_timers();
    for (int round = 0; round < 12; round++) begin
      for (int k = 0; k < 3; k++) begin
        for (int s = 0; s < NUM_STREAMS; s++) begin
          if (deadline[k][s] != 0) begin
            deadline[k][s] = 0;
            exp_queue.push_back('{kind: (k == 0) ? TMR_ACK : (k == 1) ? TMR_NAK : TMR_ARRIVAL,
                                id: TimerIdW'(s)});
          end
        end
      end
      quiesce();
    end
  endtask

  task automatic pulse_reset(int unsigned s);
    @(negedge clk);
    stream_reset_valid = 1'b1;
    stream_reset       = StreamW'(s);
    reset_pending.push_back(s);
    @(negedge clk);
    stream_reset_valid = 1'b0;
  endtask

  task automatic expect_pattern(string what, bit pattern[$]);
    quiesce();
    check(model_accepts == pattern, $sformatf("%s: model verdicts %p", what, model_accepts));
    model_accepts.delete();
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================

  task automatic case_wrap();
    bit [31:0] base = 32'hFFFF_FFF8;
    send(0, 7, base);
    for (int i = 1; i < 14; i++) begin
      if (i != 9 && i != 11) send(0, 7, base + i);
    end
    send(0, 7, base + 11);
    send(0, 7, base + 9);
    send(0, 7, base + 9);
    send(0, 7, base + 13 - WINDOW);
    expect_pattern("wrap", '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 0, 0});
  endtask

  task automatic case_epoch_change();
    for (int i = 0; i < 6; i++) send(1, 20, 1000 + 2 * i);
    send(1, 21, 3);
    send(1, 20, 1011);
    send(1, 21, 2);
    send(1, 21, 4);
    expect_pattern("epoch change", '{1, 1, 1, 1, 1, 1, 1, 0, 1, 1});
  endtask

  task automatic case_replay();
    send(2, 5, 500);
    send(2, 5, 501);
    send(2, 5, 500);
    send(2, 5, 501);
    send(2, 5, 501 + WINDOW);
    send(2, 5, 501);
    expect_pattern("replay", '{1, 1, 0, 0, 1, 0});
  endtask

  // Epochs exactly 2^31 away and one short of it, from either side
  task automatic case_epoch_half();
    send(12, 32'h0000_0030, 800);
    send(12, 32'h0000_0030, 801);
    send(12, 32'h8000_0030, 1801);
    send(12, 32'h0000_0030, 801);
    send(12, 32'h0000_0030, 802);
    send(12, 32'h8000_002F, 900);
    send(12, 32'h0000_0030, 803);
    send(12, 32'h0000_002F, 950);
    send(12, 32'h8000_002F, 901);
    expect_pattern("epoch 2^31 away", '{1, 1, 0, 0, 1, 1, 0, 0, 1});
  endtask

  task automatic case_high_start();
    send(4, 32'h9000_0000, 32'h8000_0100);
    send(4, 32'h9000_0000, 32'h8000_0101);
    send(4, 32'h9000_0000, 32'h8000_00FF);
    send(4, 32'h8FFF_FFFF, 32'h8000_0102);
    expect_pattern("first seen at or above 2^31", '{1, 1, 1, 0});
  endtask

  task automatic case_distance();
    for (int d = 0; d < 8; d++) begin
      send(5, 9, 100 * d + 1, d);
      send(5, 9, 100 * d + 2, d);
      send(5, 9, 100 * d + 2, d);
      send(5, 9, 100 * d + 4, d);
      send(5, 9, 100 * d + 3, d);
      send(5, 9, 100 * d + 3, 0);
    end
    expect_pattern("back to back",
                   '{
                       1,
                       1,
                       0,
                       1,
                       1,
                       0,
                       1,
                       1,
                       0,
                       1,
                       1,
                       0,
                       1,
                       1,
                       0,
                       1,
                       1,
                       0,
                       1,
                       1,
                       0,
                       1,
                       1,
                       0,
                       1,
                       1,
                       0,
                       1,
                       1,
                       0,
                       1,
                       1,
                       0,
                       1,
                       1,
                       0,
                       1,
                       1,
                       0,
                       1,
                       1,
                       0,
                       1,
                       1,
                       0,
                       1,
                       1,
                       0
                   });
  endtask

  task automatic case_no_records();
    send(6, 1, 50);
    send(6, 1, 51, 0, 1'b0);
    send(6, 1, 51);
    send(6, 1, 53, 0, 1'b0);
    send(6, 1, 52);
    send(6, 1, 53);
    expect_pattern("store exhausted", '{1, 0, 1, 0, 1, 1});
  endtask

  task automatic case_disabled();
    stream_en[7] = 1'b0;
    send(7, 1, 10);
    send(7, 1, 11);
    expect_pattern("disabled", '{0, 0});
    stream_en[7] = 1'b1;
    send(7, 1, 12);
    expect_pattern("enabled", '{1});
  endtask

  // An expiry and a packet of one stream in the same or adjacent cycles
  task automatic case_expiry_meets_packet();
    send(8, 3, 10);
    send(8, 3, 14);
    quiesce();
    for (int order = 0; order < 3; order++) begin
      @(negedge clk);
      if (order == 1) begin
        exp_queue.push_back('{kind: TMR_NAK, id: TimerIdW'(8)});
        deadline[1][8] = 0;
      end
      send(8, 3, 20 + 6 * order);
      if (order != 1) begin
        if (order == 2) @(negedge clk);
        exp_queue.push_back('{kind: TMR_NAK, id: TimerIdW'(8)});
        deadline[1][8] = 0;
      end
      quiesce();
    end
    drain_timers();
    check(ctl_count[1] > 0, "NAK sent after expiry met a packet");
    model_accepts.delete();
  endtask

  // The ack of a packet is lost, the resend is a duplicate and brings an ack
  task automatic case_lost_ack();
    int unsigned acks;
    send(9, 2, 70);
    send(9, 2, 71);
    quiesce();
    drain_timers();
    acks = ctl_count[0];
    send(9, 2, 71);
    quiesce();
    drain_timers();
    check(ctl_count[0] == acks + 1, "duplicate after a lost ack brings a new ack");
    model_accepts.delete();
  endtask

  // Sequences never resent are abandoned after the give-up count
  task automatic case_giveup();
    int unsigned naks;
    send(10, 4, 300);
    send(10, 4, 305);
    quiesce();
    drain_timers();
    naks = ctl_count[1];
    check(naks >= Giveup, "NAKs up to the give-up count");
    drain_timers();
    check(ctl_count[1] == naks, "no NAK after give-up");
    model_accepts.delete();
  endtask

  task automatic case_stream_reset();
    send(11, 6, 900);
    send(11, 6, 901);
    quiesce();
    pulse_reset(11);
    send(11, 2, 5);
    send(11, 2, 5);
    expect_pattern("stream reset", '{1, 1, 1, 0});
  endtask

  // Arrival watchdog at a changed period, at the longest delay and past it
  task automatic case_watch_delay();
    int unsigned periods[4] = '{0, 1234, LongestDelay - ArrivalWait, LongestDelay - 1};
    current = "watchdog delay";
    foreach (periods[i]) begin
      quiesce();
      @(negedge clk);
      slot_ticks = TimerDelayW'(periods[i]);
      send(13, 32'h0000_0003, 32'(40 + i));
      quiesce();
    end
    drain_timers();
    @(negedge clk);
    slot_ticks = TimerDelayW'(SlotTicks);
    model_accepts.delete();
    current = "";
  endtask

  // Core reset in mid-traffic, then a packet in the first cycle after it
  task automatic case_reset_mid_traffic();
    for (int i = 0; i < 40; i++) send(i % 4, 12, 600 + i, i % 3);
    repeat (25) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    pkt_queue.delete();
    gap_queue.delete();
    grant_queue.delete();
    exp_queue.delete();
    exp_verdict.delete();
    exp_resv.delete();
    exp_ctl.delete();
    model_req[0].delete();
    model_req[1].delete();
    model_accepts.delete();
    resv_plan.delete();
    resv_dut_index = 0;
    for (int k = 0; k < 3; k++) exp_arm[k].delete();
    for (int s = 0; s < NUM_STREAMS; s++) begin
      model[s] = '{default: '0};
      received[s].delete();
      for (int k = 0; k < 3; k++) deadline[k][s] = 0;
    end
    repeat (3) @(negedge clk);
    exp_cnt = got_cnt;
    rst_n   = 1'b1;
    send(1, 13, 32'hFFFF_FFFF);
    send(1, 13, 0);
    expect_pattern("after core reset", '{1, 1});
    check(got_cnt[CNT_RXT_ACCEPT] == exp_cnt[CNT_RXT_ACCEPT], "accepts after core reset");
  endtask

  // Wait until the pipeline is empty while the control port is held
  task automatic settle_held();
    int unsigned idle = 0;
    while (idle < 20) begin
      @(posedge clk);
      if (pkt_queue.size() == 0 && !rxd_valid && exp_queue.size() == 0 && !tmr_exp_valid
          && exp_verdict.size() == 0 && !dut.s1_valid_q && !dut.s2_valid_q && !dut.s3_valid_q
          && !dut.s4_valid_q) begin
        idle++;
      end else begin
        idle = 0;
      end
    end
  endtask

  function automatic void fire_nak(int unsigned s);
    deadline[1][s] = 0;
    exp_queue.push_back('{kind: TMR_NAK, id: TimerIdW'(s)});
  endfunction

  // A NAK of every stream waits behind the held control port. Then one
  // stream moves to a newer epoch and another is enabled again, both with
  // new gaps and NAK expiries while their old requests are still queued.
  // Their pending bits stay set, so nothing is pushed twice, the stale
  // requests send nothing, and later gaps of both streams are NAKed.
  task automatic case_pending_kept();
    int unsigned moved = NUM_STREAMS - 2;
    int unsigned renewed = NUM_STREAMS - 1;
    int unsigned naks_before[2];
    current = "pending kept";
    drain_timers();
    for (int s = 0; s < NUM_STREAMS; s++) begin
      send(s, 40, 100);
      send(s, 40, 102);
    end
    quiesce();
    ctl_hold = 1'b1;
    for (int s = 0; s < NUM_STREAMS; s++) fire_nak(s);
    settle_held();
    check(32'(dut.nak_req_count) == NUM_STREAMS - 1, $sformatf(
          "NAK queue holds %0d of %0d", dut.nak_req_count, NUM_STREAMS - 1));

    send(moved, 41, 500);
    send(moved, 41, 503);
    pulse_reset(renewed);
    send(renewed, 41, 700);
    send(renewed, 41, 705);
    settle_held();
    fire_nak(moved);
    fire_nak(renewed);
    settle_held();
    check(32'(dut.nak_req_count) == NUM_STREAMS - 1, "no second entry of a queued stream");

    ctl_hold = 1'b0;
    quiesce();
    drain_timers();
    naks_before = '{nak_seen[moved], nak_seen[renewed]};
    send(moved, 41, 520);
    send(renewed, 41, 720);
    quiesce();
    drain_timers();
    check(nak_seen[moved] > naks_before[0], "later gap of the stream at a newer epoch is NAKed");
    check(nak_seen[renewed] > naks_before[1], "later gap of the stream enabled again is NAKed");
    model_accepts.delete();
    current = "";
  endtask

  // ===========================================================================
  // Random traffic
  // ===========================================================================

  task automatic random_traffic(int unsigned packets);
    bit [31:0] epoch[LiveStreams];
    bit [31:0] next [LiveStreams];
    for (int s = 0; s < LiveStreams; s++) begin
      epoch[s] = $urandom;
      next[s]  = $urandom;
      pulse_reset(s);
    end
    for (int n = 0; n < packets; n++) begin
      int unsigned s;
      int unsigned pick;
      bit [31:0] seq;
      bit [31:0] ep;
      s    = $urandom_range(LiveStreams - 1);
      pick = $urandom_range(99);
      ep   = epoch[s];
      if (pick < 60) begin
        seq = next[s];
        next[s] += 1 + (($urandom_range(9) == 0) ? $urandom_range(3) : 0);
      end else if (pick < 85) begin
        seq = next[s] - $urandom_range(WINDOW + 2, 1);
      end else if (pick < 92) begin
        seq = next[s] + $urandom_range(WINDOW + 4);
        next[s] = seq + 1;
      end else if (pick < 96) begin
        ep  = epoch[s] - $urandom_range(3, 1);
        seq = $urandom;
      end else begin
        epoch[s] += $urandom_range(2, 1);
        ep = epoch[s];
        next[s] = $urandom;
        seq = next[s];
        next[s] += 1;
      end
      send(s, ep, seq, ($urandom_range(3) == 0) ? $urandom_range(12) : 0, $urandom_range(9) != 0);
    end
    quiesce();
    drain_timers();
    model_accepts.delete();
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    rst_n                   = 1'b0;
    cycle                   = 0;
    stream_en               = '1;
    stream_en[Disabled]     = 1'b0;
    stream_reset_valid      = 1'b0;
    stream_reset            = '0;
    auto_timers             = 1'b0;
    busy_ready              = 1'b0;
    ctl_hold                = 1'b0;
    cfg_tmr                 = '0;
    cfg_tmr.ack_delay       = AckDelay;
    cfg_tmr.nak_delay       = NakDelay;
    cfg_tmr.nak_backoff_max = BackoffMax;
    cfg_tmr.giveup          = Giveup;
    cfg_tmr.arrival_allow   = ArrivalWait;
    slot_ticks              = TimerDelayW'(SlotTicks);
    cfg_epoch.epoch_valid   = 1'b1;
    cfg_epoch.epoch         = 32'h0000_0042;
    for (int s = 0; s < NUM_STREAMS; s++) model[s] = '{default: '0};
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (NUM_STREAMS + 4) @(posedge clk);

    stream_en[Disabled] = 1'b1;
    case_wrap();
    case_epoch_change();
    case_replay();
    case_epoch_half();
    case_high_start();
    case_distance();
    case_no_records();
    case_disabled();
    case_expiry_meets_packet();
    case_lost_ack();
    case_giveup();
    case_stream_reset();
    case_watch_delay();
    case_reset_mid_traffic();

    // New block epoch restarts the own control sequence
    @(negedge clk);
    cfg_epoch.epoch = 32'h0000_0043;
    case_lost_ack();
    case_pending_kept();

    stream_en[Disabled] = 1'b0;
    auto_timers = 1'b1;
    busy_ready = 1'b1;
    random_traffic(PACKETS);
    auto_timers = 1'b0;
    busy_ready  = 1'b0;
    drain_timers();

    // Every expected output was seen
    check(exp_verdict.size() == 0, "verdicts left over");
    check(exp_resv.size() == 0, "reservations left over");
    for (int k = 0; k < 3; k++) begin
      check(exp_arm[k].size() == 0, $sformatf("timer arms of kind %0d left over", k));
    end
    check(exp_ctl.size() == 0, "control packets left over");
    for (int i = 0; i < NumCnt; i++) begin
      check(exp_cnt[i] == got_cnt[i], $sformatf(
            "counter %0d: %0d expected, %0d seen", i, exp_cnt[i], got_cnt[i]));
    end
    $display(
        "window %0d: %0d accepted, %0d duplicate, %0d too old, %0d stale, %0d no records, %0d disabled, %0d acks, %0d naks",
        WINDOW, got_cnt[CNT_RXT_ACCEPT], got_cnt[CNT_RXT_DUPLICATE], got_cnt[CNT_RXT_TOO_OLD],
        got_cnt[CNT_RXT_STALE], got_cnt[CNT_RXT_NO_RECORDS], got_cnt[CNT_RXT_DISABLED],
        ctl_count[0], ctl_count[1]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "failures");
    $finish;
  end

endmodule
