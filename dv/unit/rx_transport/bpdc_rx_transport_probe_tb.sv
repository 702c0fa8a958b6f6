// =============================================================================
// bpdc_rx_transport_probe_tb.sv : receive transport corner cases
// =============================================================================

`timescale 1ns / 1ps

module bpdc_rx_transport_probe_tb
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 16,
    parameter int unsigned WINDOW      = 64
);

  localparam int unsigned MaxCycles = 40000;
  localparam int unsigned VerdictWait = 64;
  localparam int unsigned EnableSpacing = 4;

  `include "bpdc_rx_transport_harness.svh"

  // ===========================================================================
  // Monitors
  // ===========================================================================

  typedef struct {
    bpdc_rx_verdict_t verdict;
    bpdc_cnt_e        outcome;
    int               resv;
  } seen_t;

  seen_t seen     [$];
  int    resv_seen[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (resv_valid) resv_seen.push_back(int'(resv_count));
      if (verdict_valid) begin
        seen_t entry;
        entry.verdict = verdict;
        entry.outcome = CNT_RX_FRAMES;
        foreach (cnt_evt[i]) begin
          if (cnt_evt[i] && i >= CNT_RXT_ACCEPT && i <= CNT_RXT_DISABLED) begin
            entry.outcome = bpdc_cnt_e'(i);
          end
        end
        entry.resv = (resv_seen.size() != 0) ? resv_seen.pop_back() : -1;
        resv_seen.delete();
        seen.push_back(entry);
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic bpdc_rx_pkt_t data_pkt(int unsigned stream, logic [31:0] epoch,
                                            logic [31:0] seq, int unsigned count = 1);
    bpdc_rx_pkt_t pkt;
    pkt                 = '0;
    pkt.hdr.version     = ThdrVersion;
    pkt.hdr.ptype       = PTYPE_DATA;
    pkt.hdr.stream      = 16'(stream);
    pkt.hdr.flags.clear = 1'b1;
    pkt.hdr.count       = 8'(count);
    pkt.hdr.length      = 16'(128 * count);
    pkt.hdr.epoch       = epoch;
    pkt.hdr.seq         = seq;
    pkt.peer.mac        = 48'h02_00_00_00_00_00 | 48'(stream);
    pkt.peer.port       = 16'd40000;
    return pkt;
  endfunction

  task automatic offer(input bpdc_rx_pkt_t pkt);
    @(negedge clk);
    rxd_valid = 1'b1;
    rxd_pkt   = pkt;
    @(posedge clk);
    while (!rxd_ready) @(posedge clk);
    @(negedge clk);
    rxd_valid = 1'b0;
  endtask

  task automatic next_verdict(output seen_t entry, output bit got);
    got = 1'b0;
    for (int i = 0; i < VerdictWait && seen.size() == 0; i++) @(posedge clk);
    @(negedge clk);
    if (seen.size() != 0) begin
      entry = seen.pop_front();
      got   = 1'b1;
    end
  endtask

  // One packet, its verdict and its counter against the receive rules
  task automatic send(input int unsigned stream, input logic [31:0] epoch, input logic [31:0] seq,
                      input bpdc_cnt_e outcome, input string what, input int unsigned count = 1);
    seen_t entry;
    bit    got;
    offer(data_pkt(stream, epoch, seq, count));
    next_verdict(entry, got);
    check(
        got && entry.verdict.stream == StreamW'(stream)
          && entry.verdict.accept == (outcome == CNT_RXT_ACCEPT) && entry.outcome == outcome,
        $sformatf(
        "%s: stream %0d epoch %08x seq %08x, want %s, got %0d %s",
        what,
        stream,
        epoch,
        seq,
        outcome.name(),
        got ? int'(entry.verdict.accept) : -1,
        got ? entry.outcome.name() : "no verdict"
        ));
  endtask

  // The control unit pulses one reset per enable write, and an enable takes
  // two APB writes (select, then control), so pulses are four cycles apart.
  task automatic enable(input int unsigned stream);
    @(negedge clk);
    stream_en[stream]  = 1'b1;
    stream_reset_valid = 1'b1;
    stream_reset       = StreamW'(stream);
    @(negedge clk);
    stream_reset_valid = 1'b0;
    repeat (EnableSpacing - 2) @(negedge clk);
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n     = 1'b0;
    stream_en = '0;
    seen.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_sweep();
    repeat (NUM_STREAMS + 4) @(negedge clk);
  endtask

  // ===========================================================================
  // Cases
  // ===========================================================================

  // A stream enabled while the state sweep after reset still runs must
  // start unsynchronized, and its reset request must not be lost. Six enables
  // fit in the sweep once it is longer than the four-entry reset queue.
  task automatic case_enable_during_sweep();
    int unsigned enables;
    bit          refused;
    enables = (NUM_STREAMS < 6) ? NUM_STREAMS : 6;
    refused = 1'b0;
    apply_reset();
    for (int unsigned s = 0; s < enables; s++) begin
      // A reset request met by a full queue is lost, and the queue is the
      // only place where that shows during the sweep
      if (dut.u_reset_fifo.full_o) refused = 1'b1;
      enable(s);
    end
    check(!refused, "stream reset refused during the state sweep");
    wait_sweep();
    for (int unsigned s = 0; s < enables; s++) begin
      send(s, 32'h0000_0005, 32'h0000_0100, CNT_RXT_ACCEPT, "first packet after sweep");
    end
  endtask

  // A packet offered in the first cycle after reset waits for the sweep
  task automatic case_first_cycle();
    bit early;
    seen_t entry;
    bit got;
    apply_reset();
    stream_en[0] = 1'b1;
    rxd_valid    = 1'b1;
    rxd_pkt      = data_pkt(0, 32'h0000_0001, 32'h0000_0010);
    early        = 1'b0;
    for (int unsigned i = 0; i < NUM_STREAMS; i++) begin
      @(posedge clk);
      if (rxd_ready) early = 1'b1;
    end
    while (!rxd_ready) @(posedge clk);
    @(negedge clk);
    rxd_valid = 1'b0;
    check(!early, "packet taken before the state sweep ended");
    next_verdict(entry, got);
    check(got && entry.verdict.accept && entry.outcome == CNT_RXT_ACCEPT,
          "packet from the first cycle after reset accepted");
  endtask

  // A re-enable while the timer wheel takes no arms: the enable must still
  // clear the stream, so a sender restarted at an older epoch is heard.
  task automatic case_enable_while_arms_stall();
    int unsigned filler;
    int unsigned target;
    int unsigned others [4];
    int unsigned total;
    seen_t       entry;
    bit          got;
    bit          all_ok;

    filler = 1;
    target = 2;
    for (int i = 0; i < 4; i++) others[i] = (NUM_STREAMS > 6) ? 3 + i : ((i % 2) != 0 ? 0 : 3);
    apply_reset();
    wait_sweep();
    stream_en[filler] = 1'b1;
    stream_en[target] = 1'b1;
    send(target, 32'h9000_0000, 32'h0000_1000, CNT_RXT_ACCEPT, "target synchronized");

    // Arrival arms pile up until the pipeline stops issuing
    tmr_arm_ready = 1'b0;
    total = 24;
    fork
      begin
        for (int unsigned i = 0; i < total; i++) begin
          offer(data_pkt(filler, 32'h0000_0001, 32'(i + 1)));
        end
      end
      begin
        repeat (80) @(negedge clk);
        for (int i = 0; i < 4; i++) enable(others[i]);
        stream_en[target] = 1'b0;
        @(negedge clk);
        enable(target);
        repeat (20) @(negedge clk);
        tmr_arm_ready = 1'b1;
      end
    join
    repeat (VerdictWait) @(negedge clk);

    all_ok = (seen.size() == total);
    while (seen.size() != 0) begin
      entry = seen.pop_front();
      if (!(entry.verdict.accept && entry.outcome == CNT_RXT_ACCEPT)) all_ok = 1'b0;
    end
    check(all_ok, "filler packets accepted in order while arms stalled");

    // The re-enabled stream must take a packet from an older epoch
    send(target, 32'h2000_0000, 32'h0000_0005, CNT_RXT_ACCEPT,
         "older-epoch sender after re-enable under arm stall");
    send(target, 32'h2000_0000, 32'h0000_0006, CNT_RXT_ACCEPT, "its next packet");
  endtask

  // A packet that meets an enable is judged either as disabled or against
  // the cleared stream, never against the state from before the disable.
  // The sender restarted at an older epoch while the stream was off.
  task automatic case_packet_meets_enable();
    int unsigned s;
    seen_t       entry;
    bit          got;
    s = 2;
    apply_reset();
    wait_sweep();
    stream_en[s] = 1'b1;
    send(s, 32'h9000_0000, 32'h0000_1000, CNT_RXT_ACCEPT, "stream synchronized");

    for (int lead = 1; lead >= 0; lead--) begin
      @(negedge clk);
      stream_en[s] = 1'b0;
      repeat (4) @(negedge clk);

      // Taken in the cycle before the enable, or offered from its cycle on
      rxd_valid = 1'b1;
      rxd_pkt   = data_pkt(s, 32'h2000_0000, 32'(16 + lead));
      if (lead == 1) begin
        @(posedge clk);
        check(rxd_ready, "packet taken the cycle before the enable");
        @(negedge clk);
        rxd_valid = 1'b0;
      end
      stream_en[s]       = 1'b1;
      stream_reset_valid = 1'b1;
      stream_reset       = StreamW'(s);
      if (lead == 0) begin
        @(posedge clk);
        while (!rxd_ready) begin
          @(negedge clk);
          stream_reset_valid = 1'b0;
          @(posedge clk);
        end
      end
      @(negedge clk);
      rxd_valid          = 1'b0;
      stream_reset_valid = 1'b0;
      next_verdict(entry, got);
      check(
          got && (entry.outcome == CNT_RXT_ACCEPT || (lead == 1 && entry.outcome == CNT_RXT_DISABLED)),
          $sformatf(
          "packet %0d cycle(s) before the enable is disabled or sees the cleared stream (got %s)",
          lead,
          got ? entry.outcome.name() : "no verdict"
          ));
      repeat (8) @(negedge clk);
      send(s, 32'h2000_0000, 32'(32 + lead), CNT_RXT_ACCEPT, "next packet after the enable");
      send(s, 32'h9000_0000, 32'h0000_2000, CNT_RXT_ACCEPT, "newer epoch after the enable");
    end
  endtask

  // Sequences across 2^32 inside an open window, and epochs across 2^32
  task automatic case_wrap();
    int unsigned s;
    s = 3 % NUM_STREAMS;
    apply_reset();
    wait_sweep();
    stream_en[s] = 1'b1;
    send(s, 32'h0000_0007, 32'hFFFF_FFFE, CNT_RXT_ACCEPT, "first below the wrap");
    send(s, 32'h0000_0007, 32'h0000_0001, CNT_RXT_ACCEPT, "across the wrap with a gap");
    send(s, 32'h0000_0007, 32'hFFFF_FFFF, CNT_RXT_ACCEPT, "gap filled before the wrap");
    send(s, 32'h0000_0007, 32'h0000_0000, CNT_RXT_ACCEPT, "gap filled at zero");
    send(s, 32'h0000_0007, 32'hFFFF_FFFE, CNT_RXT_DUPLICATE, "duplicate across the wrap");
    send(s, 32'h0000_0007, 32'h8000_0001, CNT_RXT_TOO_OLD, "exactly 2^31 away");
    send(s, 32'h0000_0007, 32'h0000_0001 - 32'(WINDOW), CNT_RXT_TOO_OLD, "just below the window");
    send(s, 32'h0000_0007, 32'h0000_0002 - 32'(WINDOW), CNT_RXT_ACCEPT, "oldest in the window");
    send(s, 32'h0000_0007, 32'h7FFF_FFFF, CNT_RXT_ACCEPT, "largest forward jump");
    send(s, 32'h8000_0005, 32'h0000_0009, CNT_RXT_ACCEPT, "newer epoch");
    send(s, 32'hFFFF_FFFF, 32'h0000_0008, CNT_RXT_ACCEPT, "newer epoch below 2^32");
    send(s, 32'h0000_0000, 32'h0000_0003, CNT_RXT_ACCEPT, "epoch across 2^32");
    send(s, 32'hFFFF_FFFF, 32'h0000_000A, CNT_RXT_STALE, "epoch before the wrap is stale");
    send(s, 32'h0000_0000, 32'h0000_0003, CNT_RXT_DUPLICATE, "duplicate in the new epoch");
  endtask

  // A replay of an epoch 2^31 away, after the sender restarted twice
  task automatic case_epoch_replay();
    int unsigned s;
    logic [31:0] epoch;
    logic [31:0] high;
    s     = 0;
    epoch = 32'h1234_5678;
    high  = 32'h0000_0203;
    apply_reset();
    wait_sweep();
    stream_en[s] = 1'b1;
    for (int i = 3; i >= 0; i--) begin
      send(s, epoch, high - 32'(i), CNT_RXT_ACCEPT, "packet of the current epoch");
    end
    send(s, epoch + 32'h8000_0000, high + 32'd1000, CNT_RXT_STALE, "epoch 2^31 ahead is stale");
    send(s, epoch, high, CNT_RXT_DUPLICATE, "highest sequence unchanged");
    send(s, epoch, high + 32'd1, CNT_RXT_ACCEPT, "next packet of the current epoch");
    send(s, epoch + 32'h7FFF_FFFF, 32'h0000_0010, CNT_RXT_ACCEPT, "epoch 2^31 - 1 ahead is newer");
    send(s, epoch - 32'h1, 32'h0000_0011, CNT_RXT_STALE, "epoch 2^31 behind is stale");
    send(s, epoch + 32'h7FFF_FFFF, 32'h0000_0011, CNT_RXT_ACCEPT, "next packet of the newer epoch");
  endtask

  // Largest packet, a refused reservation and the same packet again
  task automatic case_max_records();
    int unsigned s;
    seen_t       entry;
    bit          got;
    s = 1;
    apply_reset();
    wait_sweep();
    stream_en[s] = 1'b1;
    send(s, 32'h0000_0002, 32'h0000_0040, CNT_RXT_ACCEPT, "first", MaxSegRecords);

    resv_ok = 1'b0;
    offer(data_pkt(s, 32'h0000_0002, 32'h0000_0041, MaxSegRecords));
    next_verdict(entry, got);
    check(
        got && !entry.verdict.accept && entry.outcome == CNT_RXT_NO_RECORDS
          && entry.resv == int'(MaxSegRecords),
        "refused reservation of 69 records");
    resv_ok = 1'b1;

    offer(data_pkt(s, 32'h0000_0002, 32'h0000_0041, MaxSegRecords));
    next_verdict(entry, got);
    check(
        got && entry.verdict.accept && entry.outcome == CNT_RXT_ACCEPT
          && entry.resv == int'(MaxSegRecords),
        "same packet accepted after the refusal");
    send(s, 32'h0000_0002, 32'h0000_0040, CNT_RXT_DUPLICATE, "earlier one still a duplicate",
         MaxSegRecords);
    send(s, 32'h0000_0002, 32'h0000_0041, CNT_RXT_DUPLICATE, "accepted one now a duplicate",
         MaxSegRecords);
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    cycle                   = 0;
    passed                  = 0;
    failed                  = 0;
    rst_n                   = 1'b0;
    stream_en               = '0;
    stream_reset_valid      = 1'b0;
    stream_reset            = '0;
    rxd_valid               = 1'b0;
    rxd_pkt                 = '0;
    resv_ok                 = 1'b1;
    tmr_arm_ready           = 1'b1;
    tmr_exp_valid           = 1'b0;
    tmr_exp                 = '0;
    ctl_ready               = 1'b1;
    cfg_tmr                 = '0;
    cfg_tmr.ack_delay       = 40;
    cfg_tmr.nak_delay       = 25;
    cfg_tmr.nak_backoff_max = 120;
    cfg_tmr.giveup          = 3;
    cfg_tmr.arrival_allow   = 300;
    slot_ticks              = TimerDelayW'(200);
    cfg_epoch.epoch_valid   = 1'b1;
    cfg_epoch.epoch         = 32'h0000_0042;

    case_enable_during_sweep();
    case_first_cycle();
    case_enable_while_arms_stall();
    case_packet_meets_enable();
    case_wrap();
    case_epoch_replay();
    case_max_records();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "probe failed");
    $finish;
  end

endmodule
