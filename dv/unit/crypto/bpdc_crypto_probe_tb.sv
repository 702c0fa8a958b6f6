// =============================================================================
// bpdc_crypto_probe_tb.sv : crypto unit queue limits and wrap cases
// =============================================================================

`timescale 1ns / 1ps

module bpdc_crypto_probe_tb
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 16
);

  localparam int unsigned MaxCycles = 200000;
  localparam int unsigned DescDepth = 32;
  localparam int unsigned PendDepth = 8;
  localparam int unsigned VerdictDelay = 5;
  localparam logic [15:0] RtStream = 16'h0200;

  // ===========================================================================
  // Harness
  // ===========================================================================

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b1;
  bpdc_cfg_glb_t                  cfg_glb;
  bpdc_cfg_dest_t   [NumDest-1:0] cfg_dest;
  logic                           key_wr_valid = 1'b0;
  bpdc_key_wr_t                   key_wr = '0;
  logic                           tp_valid = 1'b0;
  bpdc_tp_beat_t                  tp_beat = '0;
  bpdc_peer_t                     tp_peer = '0;
  logic                           rxd_valid;
  logic                           rxd_ready = 1'b1;
  bpdc_rx_pkt_t                   rxd_pkt;
  logic                           verdict_valid = 1'b0;
  bpdc_rx_verdict_t               verdict = '0;
  logic                           rec_wr_valid;
  logic                           rec_wr_ready = 1'b1;
  bpdc_rec_wr_t                   rec_wr;
  logic                           rxc_valid;
  logic                           rxc_ready = 1'b1;
  bpdc_rx_pkt_t                   rxc_pkt;
  logic                           seal_in_valid = 1'b0;
  logic                           seal_in_ready;
  bpdc_seal_beat_t                seal_in_beat = '0;
  bpdc_seal_ctx_t                 seal_in_ctx = '0;
  logic                           seal_out_valid;
  logic                           seal_out_ready = 1'b1;
  bpdc_seal_beat_t                seal_out_beat;
  logic             [ NumCnt-1:0] cnt_evt;
  logic                           key_busy;
  logic                           seal_out_fail;
  logic                           ctl_seal_valid = 1'b0;
  logic                           ctl_seal_ready;
  bpdc_thdr_t                     ctl_seal_hdr = '0;
  bpdc_seal_ctx_t                 ctl_seal_ctx = '0;
  logic                           ctl_tag_valid;
  logic                           ctl_tag_ready = 1'b1;
  logic             [      127:0] ctl_tag;
  logic                           ctl_tag_fail;

  bpdc_crypto #(
      .NUM_STREAMS(NUM_STREAMS)
  ) dut (
      .clk_i           (clk),
      .rst_n_i         (rst_n),
      .cfg_glb_i       (cfg_glb),
      .cfg_dest_i      (cfg_dest),
      .key_wr_valid_i  (key_wr_valid),
      .key_wr_i        (key_wr),
      .key_busy_o      (key_busy),
      .tp_valid_i      (tp_valid),
      .tp_beat_i       (tp_beat),
      .tp_peer_i       (tp_peer),
      .rxd_valid_o     (rxd_valid),
      .rxd_ready_i     (rxd_ready),
      .rxd_pkt_o       (rxd_pkt),
      .verdict_valid_i (verdict_valid),
      .verdict_i       (verdict),
      .rec_wr_valid_o  (rec_wr_valid),
      .rec_wr_ready_i  (rec_wr_ready),
      .rec_wr_o        (rec_wr),
      .rxc_valid_o     (rxc_valid),
      .rxc_ready_i     (rxc_ready),
      .rxc_pkt_o       (rxc_pkt),
      .seal_in_valid_i (seal_in_valid),
      .seal_in_ready_o (seal_in_ready),
      .seal_in_beat_i  (seal_in_beat),
      .seal_in_ctx_i   (seal_in_ctx),
      .seal_out_valid_o(seal_out_valid),
      .seal_out_ready_i(seal_out_ready),
      .seal_out_beat_o (seal_out_beat),
      .seal_out_fail_o (seal_out_fail),
      .ctl_seal_valid_i(ctl_seal_valid),
      .ctl_seal_ready_o(ctl_seal_ready),
      .ctl_seal_hdr_i  (ctl_seal_hdr),
      .ctl_seal_ctx_i  (ctl_seal_ctx),
      .ctl_tag_valid_o (ctl_tag_valid),
      .ctl_tag_ready_i (ctl_tag_ready),
      .ctl_tag_o       (ctl_tag),
      .ctl_tag_fail_o  (ctl_tag_fail),
      .cnt_evt_o       (cnt_evt)
  );

  always #1 clk = !clk;

  int cycle = 0;
  int passed = 0;
  int failed = 0;

  always @(posedge clk) begin
    cycle++;
    if (cycle > MaxCycles) begin
      $display("watchdog expired at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // ===========================================================================
  // Packets
  // ===========================================================================

  typedef logic [63:0] words_t[$];

  function automatic bpdc_thdr_t data_hdr(int unsigned stream, int unsigned seq,
                                          int unsigned records, bit clear = 1'b1, bit phase = 1'b0);
    bpdc_thdr_t hdr;
    hdr                 = '0;
    hdr.version         = ThdrVersion;
    hdr.ptype           = PTYPE_DATA;
    hdr.stream          = 16'(stream);
    hdr.flags.clear     = clear;
    hdr.flags.key_phase = phase;
    hdr.count           = 8'(records);
    hdr.length          = 16'(records * RecordBytes);
    hdr.epoch           = 32'h0000_0011;
    hdr.seq             = 32'(seq);
    return hdr;
  endfunction

  function automatic bpdc_thdr_t ack_hdr(int unsigned seq);
    bpdc_thdr_t hdr;
    hdr             = '0;
    hdr.version     = ThdrVersion;
    hdr.ptype       = PTYPE_ACK;
    hdr.stream      = RtStream;
    hdr.flags.clear = 1'b1;
    hdr.epoch       = 32'h0000_0022;
    hdr.seq         = 32'(seq);
    return hdr;
  endfunction

  function automatic logic [63:0] record_word(int unsigned seq, int unsigned k);
    return {16'hDA7A, 16'(seq), 32'(k)};
  endfunction

  function automatic words_t packet_words(bpdc_thdr_t hdr);
    words_t words;
    words = {};
    for (int k = 0; k < ThdrWords; k++) words.push_back(hdr[255-64*k-:64]);
    if (hdr.ptype == PTYPE_DATA) begin
      for (int k = 0; k < RecordWords * hdr.count; k++) words.push_back(record_word(hdr.seq, k));
    end
    words.push_back('0);
    words.push_back('0);
    return words;
  endfunction

  // One word per cycle; cut_after ends the packet without eop after that
  // many words
  task automatic send(input bpdc_thdr_t hdr, input int cut_after = -1);
    words_t words;
    words = packet_words(hdr);
    for (int k = 0; k < words.size() && (cut_after < 0 || k < cut_after); k++) begin
      @(negedge clk);
      tp_valid = 1'b1;
      tp_beat.data = words[k];
      tp_beat.sop = (k == 0);
      tp_beat.eop = (k == words.size() - 1);
      tp_beat.good = tp_beat.eop;
      tp_peer = (k == 0) ? bpdc_peer_t'({1'b0, 48'h02_00_00_00_00_07, 128'd0, 16'(hdr.seq)}) : 'x;
    end
    @(negedge clk);
    tp_valid = 1'b0;
  endtask

  // ===========================================================================
  // Transport stand-in and monitors
  // ===========================================================================

  // Verdicts follow the hand-off after a fixed delay unless held
  bit               hold_verdicts = 1'b0;
  bit               reject_every_third = 1'b0;
  bpdc_rx_verdict_t verdict_queue             [     $];
  int               verdict_due               [     $];
  int               handed;

  // Expected record words of accepted packets, in order
  bpdc_rec_wr_t     exp_rec                   [     $];
  int               rec_errors;
  int               rec_words;
  bpdc_rx_pkt_t     ctl_seen                  [     $];
  int               cnt_seen                  [NumCnt];

  always @(posedge clk) begin
    if (rst_n) begin
      foreach (cnt_evt[i]) if (cnt_evt[i]) cnt_seen[i]++;
      if (rxd_valid && rxd_ready) begin
        bpdc_rx_verdict_t v;
        v.stream = StreamW'(rxd_pkt.hdr.stream);
        v.accept = !(reject_every_third && (rxd_pkt.hdr.seq % 3 == 2));
        verdict_queue.push_back(v);
        verdict_due.push_back(cycle + VerdictDelay);
        if (v.accept) begin
          for (int k = 0; k < RecordWords * rxd_pkt.hdr.count; k++) begin
            bpdc_rec_wr_t w;
            w.data   = record_word(rxd_pkt.hdr.seq, k);
            w.word   = WordIdxW'(k % RecordWords);
            w.stream = StreamW'(rxd_pkt.hdr.stream);
            exp_rec.push_back(w);
          end
        end
        handed++;
      end
      if (rxc_valid && rxc_ready) ctl_seen.push_back(rxc_pkt);
      if (rec_wr_valid && rec_wr_ready) begin
        rec_words++;
        if (exp_rec.size() == 0 || rec_wr !== exp_rec[0]) rec_errors++;
        if (exp_rec.size() != 0) void'(exp_rec.pop_front());
      end
    end
  end

  always @(negedge clk) begin
    verdict_valid = 1'b0;
    if (!hold_verdicts && verdict_queue.size() != 0 && verdict_due[0] <= cycle) begin
      verdict_valid = 1'b1;
      verdict       = verdict_queue.pop_front();
      void'(verdict_due.pop_front());
    end
  end

  task automatic start();
    @(negedge clk);
    rst_n = 1'b0;
    verdict_queue.delete();
    verdict_due.delete();
    exp_rec.delete();
    ctl_seen.delete();
    foreach (cnt_seen[i]) cnt_seen[i] = 0;
    handed     = 0;
    rec_errors = 0;
    rec_words  = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  // Idle for 80 cycles in a row, since a committed packet shows at the
  // outputs only a few cycles after its last word
  task automatic quiesce();
    int idle;
    idle = 0;
    for (int i = 0; i < 8000 && idle < 80; i++) begin
      @(negedge clk);
      if (exp_rec.size() == 0 && verdict_queue.size() == 0 && !rec_wr_valid && !rxd_valid
          && !rxc_valid) begin
        idle++;
      end else begin
        idle = 0;
      end
    end
  endtask

  task automatic write_key(input int unsigned slot, input bit phase);
    @(negedge clk);
    key_wr_valid = 1'b1;
    key_wr.slot  = KeySlotW'(slot);
    key_wr.phase = phase;
    key_wr.key   = {8{32'h1234_5678}};
    @(negedge clk);
    key_wr_valid = 1'b0;
    while (key_busy) @(negedge clk);
  endtask

  // ===========================================================================
  // Cases
  // ===========================================================================

  // With the control output stalled, the descriptor queue takes 32 packets,
  // the next one is dropped as hold-full, and a packet after the drain commits
  task automatic case_descriptor_queue_full();
    bit in_order;
    start();
    rxc_ready = 1'b0;
    for (int i = 0; i < DescDepth + 1; i++) send(ack_hdr(i));
    repeat (60) @(negedge clk);
    check(cnt_seen[CNT_CR_CONTROL] == DescDepth && cnt_seen[CNT_CR_HOLD_FULL] == 1, $sformatf(
          "32 control packets held, the 33rd dropped (%0d %0d)",
          cnt_seen[CNT_CR_CONTROL],
          cnt_seen[CNT_CR_HOLD_FULL]
          ));
    rxc_ready = 1'b1;
    repeat (DescDepth + 10) @(negedge clk);
    send(ack_hdr(100));
    repeat (60) @(negedge clk);
    in_order = (ctl_seen.size() == DescDepth + 1);
    for (int i = 0; i < ctl_seen.size() && in_order; i++) begin
      if (ctl_seen[i].hdr.seq != 32'((i < DescDepth) ? i : 100)) in_order = 1'b0;
      if (ctl_seen[i].peer.port != 16'((i < DescDepth) ? i : 100)) in_order = 1'b0;
    end
    check(in_order, "held control packets and the later one leave in order with their peers");
  endtask

  // With verdicts held, eight data packets are handed over and the ninth
  // waits until a verdict returns
  task automatic case_pending_verdicts();
    start();
    hold_verdicts = 1'b1;
    for (int i = 0; i < PendDepth + 2; i++) send(data_hdr(1, i, 1));
    repeat (90) @(negedge clk);
    check(handed == PendDepth, $sformatf("eight packets wait for verdicts (%0d handed)", handed));
    hold_verdicts = 1'b0;
    quiesce();
    check(
        handed == PendDepth + 2 && rec_words == 16 * (PendDepth + 2) && rec_errors == 0
          && exp_rec.size() == 0,
        "all ten packets delivered after the verdicts");
  endtask

  // A packet cut by a new start of packet leaves no word, and the new one
  // commits
  task automatic case_abort();
    start();
    send(data_hdr(2, 7, 3), 30);
    send(data_hdr(2, 8, 2));
    quiesce();
    check(cnt_seen[CNT_CR_BAD_FRAME] == 1 && cnt_seen[CNT_CR_DATA] == 1,
          "cut packet counted bad, the next committed");
    check(rec_words == 32 && rec_errors == 0, $sformatf(
          "only the second packet's records delivered (%0d words, %0d errors, bad %0d data %0d)",
          rec_words,
          rec_errors,
          cnt_seen[CNT_CR_BAD_FRAME],
          cnt_seen[CNT_CR_DATA]
          ));
  endtask

  // A key reaches a packet only if written before its read. A write well
  // before the second word is seen, one well after it is not, and the next
  // packet sees it.
  task automatic case_key_timing();
    start();
    write_key(3, 1'b1);
    repeat (4) @(negedge clk);
    send(data_hdr(3, 1, 1, 1'b0, 1'b1));
    fork
      send(data_hdr(4, 2, 1, 1'b0, 1'b0));
      begin
        repeat (5) @(negedge clk);
        write_key(4, 1'b0);
      end
    join
    send(data_hdr(4, 3, 1, 1'b0, 1'b0));
    send(data_hdr(4, 4, 1, 1'b0, 1'b1));
    repeat (60) @(negedge clk);
    check(cnt_seen[CNT_CR_AUTH_FAIL] == 2 && cnt_seen[CNT_CR_NO_KEY] == 2, $sformatf(
          "key seen only when written before the read (auth %0d, no key %0d)",
          cnt_seen[CNT_CR_AUTH_FAIL],
          cnt_seen[CNT_CR_NO_KEY]
          ));
  endtask

  // Maximum-size packets back to back through a slowly drained buffer, some
  // rejected by the transport, so the pointers wrap several times
  task automatic case_wrap();
    int total;
    start();
    reject_every_third = 1'b1;
    total = 16;
    fork
      for (int i = 0; i < total; i++) send(data_hdr(5, i, MaxSegRecords));
      while (handed < total && cycle < MaxCycles - 1000) begin
        @(negedge clk);
        rec_wr_ready = ($urandom_range(1) != 0);
      end
    join_any
    disable fork;
    rec_wr_ready = 1'b1;
    quiesce();
    check(cnt_seen[CNT_CR_DATA] + cnt_seen[CNT_CR_HOLD_FULL] == total, $sformatf(
          "every maximum packet committed or dropped whole (%0d + %0d)",
          cnt_seen[CNT_CR_DATA],
          cnt_seen[CNT_CR_HOLD_FULL]
          ));
    check(cnt_seen[CNT_CR_HOLD_FULL] > 0 && handed * MaxSegRecords * RecordWords > 4096, $sformatf(
          "buffer filled and wrapped (%0d dropped, %0d handed, %0d left)",
          cnt_seen[CNT_CR_HOLD_FULL],
          handed,
          exp_rec.size()
          ));
    check(rec_errors == 0 && exp_rec.size() == 0, $sformatf(
          "accepted records delivered in order across the wrap (%0d words, %0d errors)",
          rec_words,
          rec_errors
          ));
    reject_every_third = 1'b0;
  endtask

  // Packets of one to three words back to back through the seal service,
  // with the output stalled now and then: each comes back with two zero tag
  // words and its end mark on the last of them
  task automatic case_seal_short();
    bpdc_seal_beat_t sent  [$];
    bpdc_seal_beat_t want  [$];
    bpdc_seal_beat_t got   [$];
    bit              match;
    start();
    for (int p = 0; p < 6; p++) begin
      for (int k = 0; k <= p % 3; k++) begin
        bpdc_seal_beat_t b;
        b.data = {32'hA0A0_0000 | 32'(p), 32'(k)};
        b.sop  = (k == 0);
        b.eop  = (k == p % 3);
        b.aad  = (k == 0) && (p % 2 == 0);
        sent.push_back(b);
        want.push_back(b);
        if (b.eop) begin
          want[$].eop = 1'b0;
          want.push_back('{data: '0, sop: 1'b0, eop: 1'b0, aad: 1'b0});
          want.push_back('{data: '0, sop: 1'b0, eop: 1'b1, aad: 1'b0});
        end
      end
    end
    fork
      begin
        foreach (sent[i]) begin
          @(negedge clk);
          seal_in_valid     = 1'b1;
          seal_in_beat      = sent[i];
          seal_in_ctx       = '0;
          seal_in_ctx.clear = 1'b1;
          @(posedge clk);
          while (!seal_in_ready) @(posedge clk);
        end
        @(negedge clk);
        seal_in_valid = 1'b0;
      end
      begin
        while (got.size() < want.size() && cycle < MaxCycles - 10) begin
          @(negedge clk);
          seal_out_ready = ($urandom_range(2) != 0);
          @(posedge clk);
          if (seal_out_valid && seal_out_ready) got.push_back(seal_out_beat);
        end
      end
    join
    @(negedge clk);
    seal_out_ready = 1'b1;
    match = (got.size() == want.size());
    foreach (want[i]) if (match && got[i] !== want[i]) match = 1'b0;
    check(match, $sformatf(
          "sealed short packets with their tags (%0d of %0d words)", got.size(), want.size()));
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    cfg_glb                    = '0;
    cfg_glb.clear_en           = 1'b1;
    cfg_dest                   = '0;
    cfg_dest[0].rt_stream      = RtStream;
    cfg_dest[0].settled_stream = RtStream + 16'd1;
    cfg_dest[1].rt_stream      = RtStream + 16'h100;
    cfg_dest[1].settled_stream = RtStream + 16'h101;
    #0.5 rst_n = 1'b0;
    case_descriptor_queue_full();
    case_pending_verdicts();
    case_abort();
    case_key_timing();
    case_wrap();
    case_seal_short();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "probe failed");
    $finish;
  end

endmodule
