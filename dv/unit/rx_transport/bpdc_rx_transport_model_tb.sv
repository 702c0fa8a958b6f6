// =============================================================================
// bpdc_rx_transport_model_tb.sv : protocol model counterexamples as directed cases
// =============================================================================

`timescale 1ns / 1ps

module bpdc_rx_transport_model_tb
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 16,
    parameter int unsigned WINDOW      = 64
);

  localparam int unsigned MaxCycles = 20000;
  localparam int unsigned Settle = 40;
  localparam int unsigned AckDelay = 40;
  localparam int unsigned NakDelay = 25;
  localparam int unsigned BackoffMax = 120;
  localparam int unsigned Giveup = 2;
  localparam int unsigned ArrivalWait = 300;

  typedef bit [7:0] run_t[2];

  `include "bpdc_rx_transport_harness.svh"

  // The model cases never stall the outputs
  assign resv_ok       = 1'b1;
  assign tmr_arm_ready = 1'b1;
  assign ctl_ready     = 1'b1;

  // ===========================================================================
  // Monitors
  // ===========================================================================

  bit            accepts   [     $];
  bpdc_ctl_pkt_t sent      [     $];
  int unsigned   events    [NumCnt];
  int unsigned   pkt_cycle;
  int unsigned   pkt_taken;
  int unsigned   exp_cycle;
  int unsigned   exp_taken;

  always @(posedge clk) begin
    if (rst_n) begin
      if (verdict_valid) accepts.push_back(verdict.accept);
      if (ctl_valid) sent.push_back(ctl_pkt);
      for (int i = 0; i < NumCnt; i++) begin
        if (cnt_evt[i]) events[i]++;
      end
      if (rxd_valid && rxd_ready) begin
        pkt_cycle = cycle;
        pkt_taken++;
      end
      if (tmr_exp_valid && tmr_exp_ready) begin
        exp_cycle = cycle;
        exp_taken++;
      end
    end
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  function automatic bpdc_rx_pkt_t make_packet(int unsigned s, bit [31:0] epoch, bit [31:0] seq);
    bpdc_rx_pkt_t pkt;
    pkt             = '0;
    pkt.hdr.version = ThdrVersion;
    pkt.hdr.ptype   = PTYPE_DATA;
    pkt.hdr.stream  = 16'(s);
    pkt.hdr.count   = 8'd2;
    pkt.hdr.length  = 16'd256;
    pkt.hdr.epoch   = epoch;
    pkt.hdr.seq     = seq;
    pkt.peer.mac    = {32'hA0B0_C0D0, 16'(s)};
    pkt.peer.port   = 16'd4713;
    return pkt;
  endfunction

  // Raise valid at a falling edge and hold it until the handshake
  task automatic present_packet(int unsigned s, bit [31:0] epoch, bit [31:0] seq);
    int unsigned taken = pkt_taken;
    @(negedge clk);
    rxd_pkt   = make_packet(s, epoch, seq);
    rxd_valid = 1'b1;
    while (pkt_taken == taken) @(negedge clk);
    rxd_valid = 1'b0;
  endtask

  // Without the wait for a falling edge, valid is seen at the next rising edge
  task automatic present_expiry(int unsigned s, bpdc_tmr_kind_e kind, bit wait_edge = 1'b1);
    int unsigned taken = exp_taken;
    if (wait_edge) @(negedge clk);
    tmr_exp       = '{kind: kind, id: TimerIdW'(s)};
    tmr_exp_valid = 1'b1;
    while (exp_taken == taken) @(negedge clk);
    tmr_exp_valid = 1'b0;
  endtask

  task automatic settle();
    repeat (Settle) @(posedge clk);
  endtask

  task automatic send(int unsigned s, bit [31:0] epoch, bit [31:0] seq);
    present_packet(s, epoch, seq);
    settle();
  endtask

  task automatic expire(int unsigned s, bpdc_tmr_kind_e kind);
    present_expiry(s, kind);
    settle();
  endtask

  task automatic start(input string name);
    settle();
    current = name;
    accepts.delete();
    sent.delete();
  endtask

  // ===========================================================================
  // Checks of the outputs
  // ===========================================================================

  task automatic expect_verdicts(bit pattern[$]);
    check(accepts == pattern, $sformatf("verdicts %p, expected %p", accepts, pattern));
    accepts.delete();
  endtask

  // Ranges run from the highest sequence down, the first one in the top slot
  task automatic expect_control(input bpdc_ptype_e ptype, input int unsigned s,
                                input bit [31:0] epoch, input bit [31:0] high, input bit tail,
                                input run_t runs[$]);
    bpdc_ctl_pkt_t pkt;
    bpdc_range_t   want[NumRanges];
    check(sent.size() > 0, $sformatf("%s expected, none sent", ptype.name()));
    if (sent.size() == 0) return;
    pkt = sent.pop_front();
    for (int i = 0; i < NumRanges; i++) begin
      want[i] = (i < runs.size()) ? '{offset: runs[i][0], length: runs[i][1]} : '0;
    end
    check(pkt.hdr.ptype == ptype, $sformatf(
          "type %s, expected %s", pkt.hdr.ptype.name(), ptype.name()));
    check(pkt.hdr.stream == 16'(s), "stream of the control packet");
    check(pkt.hdr.flags.tail == tail, $sformatf(
          "tail flag %0d, expected %0d", pkt.hdr.flags.tail, tail));
    check(pkt.hdr.ack_epoch == epoch, "ack epoch");
    check(pkt.hdr.ack_high == high, $sformatf("ack high %0h, expected %0h", pkt.hdr.ack_high, high
          ));
    check(pkt.hdr.count == 8'(runs.size()), $sformatf(
          "%0d ranges, expected %0d", pkt.hdr.count, runs.size()));
    for (int i = 0; i < NumRanges; i++) begin
      check(pkt.hdr.ranges[NumRanges-1-i] == want[i], $sformatf(
            "range %0d is %0d+%0d, expected %0d+%0d",
            i,
            pkt.hdr.ranges[NumRanges-1-i].offset,
            pkt.hdr.ranges[NumRanges-1-i].length,
            want[i].offset,
            want[i].length
            ));
    end
  endtask

  task automatic expect_nothing_sent(input string what);
    check(sent.size() == 0, $sformatf("%s: %0d control packets sent", what, sent.size()));
    sent.delete();
  endtask

  // ===========================================================================
  // Model counterexamples
  // ===========================================================================

  // M1 window load by the NAK floor
  task automatic case_m1_load_marks_nothing();
    int unsigned s = 1;
    int unsigned duplicates;
    start("M1 load marks nothing received");
    send(s, 32'd4, 32'd100);
    send(s, 32'd5, 32'd0);
    expire(s, TMR_ACK);
    expect_verdicts('{1, 1});
    expect_control(PTYPE_ACK, s, 32'd5, 32'd0, 1'b0, '{'{8'd0, 8'd1}});
    expect_nothing_sent("after the ack");

    duplicates = events[CNT_RXT_DUPLICATE];
    send(s, 32'd5, 32'hFFFF_FFFF);
    send(s, 32'd5, 32'hFFFF_FFFF);
    expect_verdicts('{1, 0});
    check(events[CNT_RXT_DUPLICATE] == duplicates + 1, "late sequence counted once as duplicate");
    expire(s, TMR_ACK);
    expect_control(PTYPE_ACK, s, 32'd5, 32'd0, 1'b0, '{'{8'd0, 8'd2}});
  endtask

  // M2 give-up by the NAK floor
  task automatic case_m2_giveup_keeps_bitmap();
    int unsigned s = 2;
    int unsigned duplicates;
    run_t        none       [$];
    start("M2 give-up keeps the bitmap");
    send(s, 32'd9, 32'd50);
    send(s, 32'd9, 32'd52);
    expect_verdicts('{1, 1});
    for (int n = 0; n < Giveup; n++) begin
      expire(s, TMR_NAK);
      expect_control(PTYPE_NAK, s, 32'd9, 32'd52, 1'b0, '{'{8'd1, 8'd1}});
    end
    expire(s, TMR_NAK);
    expect_nothing_sent("expiry at the give-up count");

    expire(s, TMR_ACK);
    expect_control(PTYPE_ACK, s, 32'd9, 32'd52, 1'b0, '{'{8'd0, 8'd1}, '{8'd2, 8'd1}});
    expire(s, TMR_NAK);
    expect_nothing_sent("NAK expiry after the give-up");
    expire(s, TMR_ARRIVAL);
    expect_control(PTYPE_NAK, s, 32'd9, 32'd52, 1'b1, none);
    expect_nothing_sent("after the tail NAK");

    duplicates = events[CNT_RXT_DUPLICATE];
    send(s, 32'd9, 32'd51);
    send(s, 32'd9, 32'd51);
    expect_verdicts('{1, 0});
    check(events[CNT_RXT_DUPLICATE] == duplicates + 1, "late resend counted once as duplicate");
    expire(s, TMR_ACK);
    expect_control(PTYPE_ACK, s, 32'd9, 32'd52, 1'b0, '{'{8'd0, 8'd3}});
  endtask

  // M4 packets per epoch limit
  task automatic case_m4_epoch_limit();
    int unsigned s = 4;
    int unsigned too_old;
    bit [31:0] last = 32'h8000_0000 - WINDOW;
    start("M4 per-epoch limit");
    send(s, 32'd3, 32'd0);
    send(s, 32'd3, last);
    too_old = events[CNT_RXT_TOO_OLD];
    send(s, 32'd3, 32'd0);
    expect_verdicts('{1, 1, 0});
    check(events[CNT_RXT_TOO_OLD] == too_old + 1, "replay of sequence 0 counted as too old");
    expire(s, TMR_ACK);
    expect_control(PTYPE_ACK, s, 32'd3, last, 1'b0, '{'{8'd0, 8'd1}});
  endtask

  // P1 forwarding register
  task automatic case_p1_forward_distance_four();
    int unsigned s = 5;
    start("P1 forwarding at distance four");
    send(s, 32'd7, 32'd10);
    expect_verdicts('{1});

    present_packet(s, 32'd7, 32'd14);
    repeat (3) @(negedge clk);
    present_expiry(s, TMR_NAK, 1'b0);
    check(exp_cycle - pkt_cycle == 4, $sformatf(
          "expiry issued %0d cycles after the packet", exp_cycle - pkt_cycle));
    settle();
    expect_verdicts('{1});
    expect_control(PTYPE_NAK, s, 32'd7, 32'd14, 1'b0, '{'{8'd1, 8'd3}});
    expect_nothing_sent("after the NAK");
  endtask

  // P2 hazard on stage 3
  task automatic case_p2_adjacent_packet_expiry();
    int unsigned s = 6;
    start("P2 adjacent packet and expiry");
    send(s, 32'd8, 32'd10);
    send(s, 32'd8, 32'd12);
    send(s, 32'd8, 32'd15);
    expect_verdicts('{1, 1, 1});
    for (int n = 0; n < Giveup; n++) begin
      expire(s, TMR_NAK);
      expect_control(PTYPE_NAK, s, 32'd8, 32'd15, 1'b0, '{'{8'd1, 8'd2}, '{8'd4, 8'd1}});
    end

    present_packet(s, 32'd8, 32'd17);
    present_expiry(s, TMR_NAK, 1'b0);
    check(exp_cycle - pkt_cycle == 4, $sformatf(
          "expiry issued %0d cycles after the packet", exp_cycle - pkt_cycle));
    settle();
    expect_verdicts('{1});
    expect_control(PTYPE_NAK, s, 32'd8, 32'd17, 1'b0,
                   '{'{8'd1, 8'd1}, '{8'd3, 8'd2}, '{8'd6, 8'd1}});
    expect_nothing_sent("after the NAK");
  endtask

  // P3 tail with a NAK pending
  task automatic case_p3_tail_after_queued_nak();
    int unsigned s = 7;
    start("P3 tail after a queued NAK");
    send(s, 32'd6, 32'd20);
    send(s, 32'd6, 32'd22);
    expect_verdicts('{1, 1});

    @(negedge clk);
    cfg_epoch.epoch_valid = 1'b0;
    expire(s, TMR_NAK);
    expire(s, TMR_ARRIVAL);
    expect_nothing_sent("build held off");
    @(negedge clk);
    cfg_epoch.epoch_valid = 1'b1;
    settle();
    expect_control(PTYPE_NAK, s, 32'd6, 32'd22, 1'b1, '{'{8'd1, 8'd1}});
    expect_nothing_sent("after the NAK");
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    rst_n                   = 1'b0;
    cycle                   = 0;
    current                 = "reset";
    stream_en               = '1;
    stream_reset_valid      = 1'b0;
    stream_reset            = '0;
    rxd_valid               = 1'b0;
    rxd_pkt                 = '0;
    tmr_exp_valid           = 1'b0;
    tmr_exp                 = '0;
    cfg_tmr                 = '0;
    cfg_tmr.ack_delay       = TimerDelayW'(AckDelay);
    cfg_tmr.nak_delay       = TimerDelayW'(NakDelay);
    cfg_tmr.nak_backoff_max = TimerDelayW'(BackoffMax);
    cfg_tmr.giveup          = 8'(Giveup);
    cfg_tmr.arrival_allow   = TimerDelayW'(ArrivalWait);
    slot_ticks              = '0;
    cfg_epoch.epoch_valid   = 1'b1;
    cfg_epoch.epoch         = 32'h0000_0042;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (NUM_STREAMS + 4) @(posedge clk);

    case_m1_load_marks_nothing();
    case_m2_giveup_keeps_bitmap();
    case_m4_epoch_limit();
    case_p1_forward_distance_four();
    case_p2_adjacent_packet_expiry();
    case_p3_tail_after_queued_nak();

    settle();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "failures");
    $finish;
  end

endmodule
