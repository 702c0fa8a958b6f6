// =============================================================================
// bpdc_crypto_tb.sv : crypto unit testbench for commit, hand-off and sealing
// =============================================================================

`timescale 1ns / 1ps

module bpdc_crypto_tb
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 16,
    parameter int unsigned PACKETS     = 600
);

  localparam int unsigned HoldWords = 4096;
  localparam int unsigned DescDepth = 32;
  localparam int unsigned PendDepth = 8;
  localparam int unsigned MaxCycles = 600000;
  localparam logic [15:0] RtStream = 16'h0200;
  localparam logic [15:0] SettledStream = 16'h0201;
  localparam logic [15:0] BackupRt = 16'h0300;
  localparam logic [15:0] BackupSettled = 16'h0301;

  // ===========================================================================
  // Harness
  // ===========================================================================

  `include "bpdc_crypto_harness.svh"

  // ===========================================================================
  // Packets and the expected outcome
  // ===========================================================================

  typedef enum int unsigned {
    MAKE_DATA,
    MAKE_CONTROL,
    MAKE_BAD_VERSION,
    MAKE_BAD_TYPE,
    MAKE_DIR_OUT,
    MAKE_BAD_COUNT,
    MAKE_BAD_LENGTH,
    MAKE_SHORT,
    MAKE_LONG,
    MAKE_BAD_GOOD,
    MAKE_UNKNOWN_STREAM,
    MAKE_SEALED,
    MAKE_ABORT
  } make_e;

  typedef struct {
    bpdc_thdr_t  hdr;
    bpdc_peer_t  peer;
    logic [63:0] words[$];
    bit          good;
    bit          no_eop;
  } packet_t;

  bit                  key_valid   [NUM_STREAMS + NumDest] [2];
  int unsigned         exp_cnt     [               NumCnt];
  int unsigned         got_cnt     [               NumCnt];
  bpdc_rx_pkt_t        exp_rxd     [                    $];
  bpdc_rx_pkt_t        exp_rxc     [                    $];
  logic         [63:0] exp_records [                    $] [$];
  bpdc_rec_wr_t        exp_rec     [                    $];
  packet_t             tp_queue    [                    $];
  int unsigned         gap_queue   [                    $];
  bit                  tight_queue [                    $];
  bit                  verdict_plan[                    $];
  bit                  may_drop    [                    $];

  function automatic logic [63:0] hdr_word(bpdc_thdr_t hdr, int unsigned k);
    return hdr[255-64*k-:64];
  endfunction

  function automatic packet_t make_packet(make_e how, int unsigned records = 0);
    packet_t pkt;
    int unsigned ctl_index;
    pkt.hdr             = '0;
    pkt.hdr.version     = ThdrVersion;
    pkt.hdr.flags.clear = 1'b1;
    pkt.hdr.epoch       = $urandom;
    pkt.hdr.seq         = $urandom;
    pkt.hdr.ack_epoch   = $urandom;
    pkt.hdr.ack_high    = $urandom;
    pkt.peer.ipv6       = 1'($urandom);
    pkt.peer.mac        = {$urandom, 16'($urandom)};
    pkt.peer.ip         = {$urandom, $urandom, $urandom, $urandom};
    pkt.peer.port       = 16'($urandom);
    pkt.good            = 1'b1;
    pkt.no_eop          = 1'b0;

    if (how == MAKE_CONTROL) begin
      ctl_index = $urandom_range(3);
      pkt.hdr.ptype = $urandom_range(1) ? PTYPE_ACK : PTYPE_NAK;
      pkt.hdr.stream     = (ctl_index == 0) ? RtStream : (ctl_index == 1) ? SettledStream :
          (ctl_index == 2) ? BackupRt : BackupSettled;
      pkt.hdr.count = 8'($urandom_range(NumRanges));
      pkt.hdr.ranges = {$urandom, $urandom};
    end else begin
      if (records == 0) records = $urandom_range(MaxSegRecords, 1);
      pkt.hdr.ptype  = PTYPE_DATA;
      pkt.hdr.stream = 16'($urandom_range(NUM_STREAMS - 1));
      pkt.hdr.count  = 8'(records);
      pkt.hdr.length = 16'(records * RecordBytes);
    end

    unique case (how)
      MAKE_BAD_VERSION:    pkt.hdr.version = ThdrVersion + 8'($urandom_range(254, 1));
      MAKE_BAD_TYPE:       pkt.hdr.ptype = bpdc_ptype_e'($urandom_range(1) ? 8'h00 : 8'h04);
      MAKE_DIR_OUT:        pkt.hdr.flags.dir_out = 1'b1;
      MAKE_BAD_COUNT: begin
        pkt.hdr.count  = $urandom_range(1) ? 8'd0 : 8'(MaxSegRecords + 1);
        pkt.hdr.length = 16'(pkt.hdr.count) * 16'(RecordBytes);
      end
      MAKE_BAD_LENGTH:     pkt.hdr.length = pkt.hdr.length + 16'd8;
      MAKE_UNKNOWN_STREAM: pkt.hdr.stream = 16'(NUM_STREAMS + $urandom_range(100));
      MAKE_SEALED: begin
        pkt.hdr.flags.clear     = 1'b0;
        pkt.hdr.flags.key_phase = 1'($urandom);
      end
      default:             ;
    endcase

    for (int k = 0; k < ThdrWords; k++) pkt.words.push_back(hdr_word(pkt.hdr, k));
    for (
        int k = 0; k < RecordWords * ((pkt.hdr.ptype == PTYPE_DATA) ? pkt.hdr.count : 0); k++
    ) begin
      pkt.words.push_back({$urandom, $urandom});
    end
    pkt.words.push_back({$urandom, $urandom});
    pkt.words.push_back({$urandom, $urandom});

    if (how == MAKE_SHORT) begin
      repeat ($urandom_range(pkt.words.size() - 1, 1)) void'(pkt.words.pop_back());
    end
    if (how == MAKE_LONG) begin
      repeat ($urandom_range(3, 1)) pkt.words.push_back({$urandom, $urandom});
    end
    if (how == MAKE_BAD_GOOD) pkt.good = 1'b0;
    if (how == MAKE_ABORT) begin
      pkt.no_eop = 1'b1;
      repeat ($urandom_range(pkt.words.size() - 1, 0)) void'(pkt.words.pop_back());
    end
    return pkt;
  endfunction

  // Key slot of a packet, or -1 when there is none
  function automatic int slot_of(bpdc_thdr_t hdr);
    if (hdr.ptype == PTYPE_DATA) return (hdr.stream < NUM_STREAMS) ? int'(hdr.stream) : -1;
    for (int d = 0; d < NumDest; d++) begin
      if (hdr.stream == cfg_dest[d].rt_stream || hdr.stream == cfg_dest[d].settled_stream) begin
        return NUM_STREAMS + d;
      end
    end
    return -1;
  endfunction

  // Outcome of a whole packet from the header rules; fits tells whether
  // the hold buffer has room, which the caller knows in directed cases.
  function automatic bpdc_cnt_e outcome(packet_t pkt, bit fits);
    bpdc_thdr_t hdr = pkt.hdr;
    bit shape;
    int slot = slot_of(hdr);
    shape = hdr.version == ThdrVersion && !hdr.flags.dir_out && slot >= 0;
    if (hdr.ptype == PTYPE_DATA) begin
      shape &= hdr.count >= 1 && hdr.count <= MaxSegRecords && hdr.length == 128 * hdr.count;
    end else if (hdr.ptype == PTYPE_ACK || hdr.ptype == PTYPE_NAK) begin
      shape &= hdr.length == 0 && hdr.count <= NumRanges;
    end else begin
      shape = 1'b0;
    end
    shape &= pkt.words.size() * 8 == ThdrBytes + hdr.length + TagBytes;
    if (!shape) return CNT_CR_BAD_FRAME;
    if (hdr.flags.clear && !cfg_glb.clear_en) return CNT_CR_CLEAR_REFUSED;
    if (!hdr.flags.clear)
      return key_valid[slot][hdr.flags.key_phase] ? CNT_CR_AUTH_FAIL : CNT_CR_NO_KEY;
    if (!fits) return CNT_CR_HOLD_FULL;
    return (hdr.ptype == PTYPE_DATA) ? CNT_CR_DATA : CNT_CR_CONTROL;
  endfunction

  // With drop_ok a data packet may also be dropped as hold-full, which the
  // hand-off check then accepts in place of its commit. A tight packet
  // starts in the cycle after the last word of the one before it, where
  // others leave at least one idle cycle.
  task automatic queue_packet(packet_t pkt, int unsigned gap = 0, bit fits = 1'b1,
                              bit accept = 1'b1, bit drop_ok = 1'b0, bit tight = 1'b0);
    bpdc_cnt_e    result;
    bpdc_rx_pkt_t handed;
    logic [63:0]  records[$];
    tp_queue.push_back(pkt);
    gap_queue.push_back(gap);
    tight_queue.push_back(tight);
    if (pkt.no_eop) begin
      exp_cnt[CNT_CR_BAD_FRAME]++;
      return;
    end
    if (!pkt.good) return;
    result = outcome(pkt, fits);
    exp_cnt[result]++;
    handed.hdr  = pkt.hdr;
    handed.peer = pkt.peer;
    if (result == CNT_CR_DATA) begin
      exp_rxd.push_back(handed);
      may_drop.push_back(drop_ok);
      verdict_plan.push_back(accept);
      for (int k = 0; k < RecordWords * pkt.hdr.count; k++)
      records.push_back(pkt.words[ThdrWords+k]);
      exp_records.push_back(records);
    end else if (result == CNT_CR_CONTROL) begin
      exp_rxc.push_back(handed);
    end
  endtask

  // ===========================================================================
  // Drivers
  // ===========================================================================

  bit          busy_ready;
  bit          hold_verdicts;
  bit          hold_control;
  bit          slow_drain;
  int unsigned handed_data;
  int unsigned commit_cycles;
  int unsigned commit_max;
  int unsigned commit_traffic_max;
  bit          commit_in_traffic;
  int unsigned dropped_whole;
  int unsigned verdict_delay;
  bit          gaps_inside;

  // Receive words, one per cycle with optional bubbles
  initial begin
    tp_valid = 1'b0;
    tp_beat  = '0;
    tp_peer  = '0;
    wait (rst_n);
    forever begin
      @(negedge clk);
      tp_valid = 1'b0;
      while (tp_queue.size() > 0) begin
        packet_t pkt;
        int unsigned gap;
        pkt = tp_queue.pop_front();
        gap = gap_queue.pop_front();
        void'(tight_queue.pop_front());
        repeat (gap) @(negedge clk);
        for (int k = 0; k < pkt.words.size() && rst_n; k++) begin
          while (gaps_inside && $urandom_range(
              7
          ) == 0) begin
            tp_valid = 1'b0;
            @(negedge clk);
          end
          tp_valid     = 1'b1;
          tp_beat.data = pkt.words[k];
          tp_beat.sop  = (k == 0);
          tp_beat.eop  = (k == pkt.words.size() - 1) && !pkt.no_eop;
          tp_beat.good = tp_beat.eop && pkt.good;
          tp_peer      = (k == 0) ? pkt.peer : bpdc_peer_t'({$urandom, $urandom});
          @(negedge clk);
        end
        tp_valid = 1'b0;
        if (tight_queue.size() == 0 || !tight_queue[0]) break;
      end
    end
  end

  // Transport stand-in: a verdict for every handed packet, in order
  bpdc_rx_verdict_t verdict_queue[$];
  int unsigned      verdict_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxd_ready     <= 1'b0;
      rxc_ready     <= 1'b0;
      rec_wr_ready  <= 1'b0;
      verdict_valid <= 1'b0;
      verdict_wait  <= 0;
    end else begin
      rxd_ready <= busy_ready ? ($urandom_range(2) != 0) : 1'b1;
      rxc_ready <= hold_control ? 1'b0 : busy_ready ? ($urandom_range(2) != 0) : 1'b1;
      rec_wr_ready <= slow_drain ? 1'($urandom_range(
          1
      )) : busy_ready ? ($urandom_range(
          3
      ) != 0) : 1'b1;
      seal_out_ready <= busy_ready ? ($urandom_range(2) != 0) : 1'b1;
      verdict_valid <= 1'b0;
      if (verdict_wait > 0) begin
        verdict_wait <= verdict_wait - 1;
      end else if (!hold_verdicts && verdict_queue.size() > 0) begin
        verdict_valid <= 1'b1;
        verdict       <= verdict_queue.pop_front();
        verdict_wait  <= $urandom_range(verdict_delay);
      end
    end
  end

  // ===========================================================================
  // Output checks
  // ===========================================================================

  // The oldest expected data packet was dropped whole as hold-full
  function automatic void forget_head();
    void'(exp_rxd.pop_front());
    void'(may_drop.pop_front());
    void'(verdict_plan.pop_front());
    // Records of packets already handed over come first in the queue
    exp_records.delete(owed.size());
    exp_cnt[CNT_CR_DATA]--;
    exp_cnt[CNT_CR_HOLD_FULL]++;
    dropped_whole++;
  endfunction

  // Start-of-packet cycles, so a case can check the spacing it drove
  bit                 sop_log;
  int unsigned        sop_cycles     [$];

  logic        [63:0] current        [$];
  bit                 current_accept;
  int unsigned        current_stream;
  int unsigned        current_word;
  bit                 record_open;
  bit                 owed           [$];
  int unsigned        owed_stream    [$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (rxd_valid && rxd_ready) begin
        while (exp_rxd.size() > 0 && may_drop[0] && exp_rxd[0] != rxd_pkt) forget_head();
        check(exp_rxd.size() > 0 && exp_rxd[0] == rxd_pkt, "data packet hand-off");
        handed_data++;
        if (exp_rxd.size() > 0) begin
          void'(exp_rxd.pop_front());
          void'(may_drop.pop_front());
        end
        if (verdict_plan.size() > 0) begin
          verdict_queue.push_back('{accept: verdict_plan[0], stream: StreamW'(rxd_pkt.hdr.stream)
                                  });
          owed.push_back(verdict_plan.pop_front());
          owed_stream.push_back(rxd_pkt.hdr.stream);
        end
      end

      // Records of accepted packets, in order, with their word index
      while (!record_open && owed.size() > 0 && exp_records.size() > 0) begin
        current        = exp_records.pop_front();
        current_accept = owed.pop_front();
        current_stream = owed_stream.pop_front();
        current_word   = 0;
        record_open    = 1'b1;
        if (!current_accept) begin
          record_open = 1'b0;
        end
      end
      if (rec_wr_valid && rec_wr_ready) begin
        check(
            record_open && current.size() > 0 && rec_wr.data == current[0]
              && rec_wr.word == WordIdxW'(current_word) && rec_wr.stream == current_stream,
            $sformatf(
            "record word %0d of stream %0d (open %0d, left %0d, %h vs %h)",
            rec_wr.word,
            rec_wr.stream,
            record_open,
            current.size(),
            rec_wr.data,
            current.size() > 0 ? current[0] : 64'd0
            ));
        if (current.size() > 0) void'(current.pop_front());
        current_word++;
        if (current.size() == 0) record_open = 1'b0;
      end

      if (rxc_valid && rxc_ready) begin
        check(exp_rxc.size() > 0 && exp_rxc[0] == rxc_pkt, "control packet hand-off");
        if (exp_rxc.size() > 0) void'(exp_rxc.pop_front());
      end

      for (int i = 0; i < NumCnt; i++) begin
        if (cnt_evt[i]) got_cnt[i]++;
      end
      if (sop_log && tp_valid && tp_beat.sop) sop_cycles.push_back(cycle);
    end
  end

  // ===========================================================================
  // Seal service
  // ===========================================================================

  bpdc_seal_beat_t seal_exp     [$];
  bpdc_seal_beat_t seal_queue   [$];
  int unsigned     seal_packets;

  initial begin
    ctl_seal_valid = 1'b0;
    ctl_seal_hdr = '0;
    ctl_seal_ctx = '0;
    ctl_tag_ready = 1'b1;
    seal_in_valid = 1'b0;
    seal_in_beat = '0;
    seal_in_ctx = '0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (seal_in_valid && seal_in_ready) begin
        seal_in_valid <= 1'b0;
      end
      if ((!seal_in_valid || seal_in_ready) && seal_queue.size() > 0
          && (!busy_ready || $urandom_range(
              3
          ) != 0)) begin
        seal_in_valid        <= 1'b1;
        seal_in_beat         <= seal_queue.pop_front();
        seal_in_ctx.clear    <= 1'b1;
        seal_in_ctx.key_slot <= KeySlotW'($urandom);
        seal_in_ctx.nonce    <= {$urandom, $urandom, $urandom};
      end
      if (seal_out_valid && seal_out_ready) begin
        check(seal_exp.size() > 0 && seal_exp[0] == seal_out_beat, "sealed word");
        if (seal_exp.size() > 0) void'(seal_exp.pop_front());
      end
    end
  end

  task automatic queue_seal(int unsigned words);
    bpdc_seal_beat_t beat;
    for (int k = 0; k < words; k++) begin
      beat.data = {$urandom, $urandom};
      beat.sop  = (k == 0);
      beat.eop  = (k == words - 1);
      beat.aad  = (k < ThdrWords);
      seal_queue.push_back(beat);
      beat.eop = 1'b0;
      seal_exp.push_back(beat);
    end
    beat = '0;
    seal_exp.push_back(beat);
    beat.eop = 1'b1;
    seal_exp.push_back(beat);
    seal_packets++;
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================

  task automatic quiesce();
    int unsigned idle = 0;
    while (idle < 80) begin
      @(posedge clk);
      if (tp_queue.size() == 0 && !tp_valid && !rxd_valid && !rxc_valid && !rec_wr_valid
          && verdict_queue.size() == 0 && !verdict_valid && seal_queue.size() == 0
          && !seal_out_valid && !seal_in_valid) begin
        idle++;
      end else begin
        idle = 0;
      end
    end
  endtask

  task automatic write_key(int unsigned slot, bit phase);
    commit_key(slot, phase, {8{$urandom}});
  endtask

  task automatic commit_key(int unsigned slot, bit phase, logic [255:0] key);
    @(negedge clk);
    while (key_busy) @(negedge clk);
    key_wr_valid = 1'b1;
    key_wr.slot  = KeySlotW'(slot);
    key_wr.phase = phase;
    key_wr.key   = key;
    @(negedge clk);
    key_wr_valid  = 1'b0;
    commit_cycles = 1;
    while (key_busy) begin
      @(negedge clk);
      commit_cycles++;
    end
    if (commit_in_traffic) begin
      if (commit_cycles > commit_traffic_max) commit_traffic_max = commit_cycles;
    end else if (commit_cycles > commit_max) begin
      commit_max = commit_cycles;
    end
    key_valid[slot][phase] = 1'b1;
  endtask

  task automatic check_counts(string what);
    while (exp_rxd.size() > 0 && may_drop[0]) forget_head();
    for (int i = CNT_CR_DATA; i <= CNT_CR_BAD_FRAME; i++) begin
      check(exp_cnt[i] == got_cnt[i], $sformatf(
            "%s: counter %0d: %0d expected, %0d seen", what, i, exp_cnt[i], got_cnt[i]));
    end
    check(
        exp_rxd.size() == 0 && exp_rxc.size() == 0 && exp_records.size() == 0
          && owed.size() == 0 && !record_open,
        {what, ": hand-offs left over"});
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================

  // Every rejection path, each followed by a good packet of the same shape
  task automatic case_commit_rewind();
    make_e kinds[$] = '{
        MAKE_BAD_VERSION,
        MAKE_BAD_TYPE,
        MAKE_DIR_OUT,
        MAKE_BAD_COUNT,
        MAKE_BAD_LENGTH,
        MAKE_SHORT,
        MAKE_LONG,
        MAKE_BAD_GOOD,
        MAKE_UNKNOWN_STREAM,
        MAKE_SEALED,
        MAKE_ABORT
    };
    foreach (kinds[i]) begin
      queue_packet(make_packet(kinds[i]), 2);
      queue_packet(make_packet(MAKE_DATA), 0, 1'b1, 1'b1);
      queue_packet(make_packet(MAKE_CONTROL), 0);
      queue_packet(make_packet(kinds[i], 1), 0);
      queue_packet(make_packet(MAKE_DATA, 1), 0, 1'b1, 1'b0);
    end
    quiesce();
    check_counts("commit and rewind");
  endtask

  task automatic case_sealed();
    packet_t pkt;
    write_key(2, 1'b0);
    write_key(NUM_STREAMS + 1, 1'b1);
    for (int i = 0; i < 24; i++) begin
      pkt = make_packet(MAKE_SEALED);
      if (i % 3 == 0) begin
        pkt = make_packet(MAKE_DATA, 2);
        pkt.hdr.stream = 16'd2;
        pkt.hdr.flags.clear = 1'b0;
        pkt.hdr.flags.key_phase = 1'(i % 2);
        for (int k = 0; k < ThdrWords; k++) pkt.words[k] = hdr_word(pkt.hdr, k);
      end
      queue_packet(pkt, 1);
    end
    quiesce();
    check(got_cnt[CNT_CR_AUTH_FAIL] > 0 && got_cnt[CNT_CR_NO_KEY] > 0, "sealed packets counted");
    check_counts("sealed");
  endtask

  task automatic case_clear_refused();
    cfg_glb.clear_en = 1'b0;
    for (int i = 0; i < 6; i++) queue_packet(make_packet(i % 2 ? MAKE_CONTROL : MAKE_DATA), 1);
    quiesce();
    cfg_glb.clear_en = 1'b1;
    queue_packet(make_packet(MAKE_DATA), 1);
    quiesce();
    check(got_cnt[CNT_CR_CLEAR_REFUSED] == 6, "clear refused while off");
    check_counts("clear refused");
  endtask

  // With no verdicts nothing leaves the buffer, so its occupancy is known
  task automatic case_hold_full();
    int unsigned used = 0;
    int unsigned sizes[$] = '{69, 69, 69, 69, 49, 1, 20};
    hold_verdicts = 1'b1;
    foreach (sizes[i]) begin
      bit fits = used + 16 * sizes[i] <= HoldWords;
      if (fits) used += 16 * sizes[i];
      queue_packet(make_packet(MAKE_DATA, sizes[i]), 1, fits, i % 2);
    end
    queue_packet(make_packet(MAKE_CONTROL), 1);
    wait (tp_queue.size() == 0);
    repeat (200) @(posedge clk);
    check(got_cnt[CNT_CR_HOLD_FULL] == 3, $sformatf(
          "packets that do not fit are dropped whole (%0d dropped, %0d committed)",
          got_cnt[CNT_CR_HOLD_FULL],
          got_cnt[CNT_CR_DATA]
          ));
    hold_verdicts = 1'b0;
    quiesce();
    queue_packet(make_packet(MAKE_DATA, 69), 1);
    quiesce();
    check_counts("hold buffer full");
  endtask

  task automatic case_seal();
    for (int i = 0; i < 20; i++) queue_seal($urandom_range(40, 1));
    quiesce();
    check(seal_exp.size() == 0, "sealed words left over");
  endtask

  // Back-to-back packets in and one record word per cycle out
  task automatic case_rates();
    int unsigned first_word;
    int unsigned words = 0;
    for (int i = 0; i < 3; i++) queue_packet(make_packet(MAKE_DATA, 69), 0);
    wait (rec_wr_valid);
    first_word = cycle;
    while (words < 3 * 69 * RecordWords) begin
      @(posedge clk);
      if (rec_wr_valid && rec_wr_ready) words++;
    end
    check(cycle - first_word <= 3 * 69 * RecordWords + 2 * 12, $sformatf(
          "%0d record words took %0d cycles", words, cycle - first_word));
    quiesce();
    check_counts("rates");
  endtask

  // With the control output stalled, the descriptor queue takes 32 packets,
  // the next is dropped as hold-full, and a packet after the drain commits
  task automatic case_descriptor_queue_full();
    int unsigned control_before = got_cnt[CNT_CR_CONTROL];
    int unsigned full_before = got_cnt[CNT_CR_HOLD_FULL];
    hold_control = 1'b1;
    for (int i = 0; i <= DescDepth; i++) begin
      queue_packet(make_packet(MAKE_CONTROL), 0, i < DescDepth);
    end
    wait (tp_queue.size() == 0);
    repeat (100) @(posedge clk);
    check(
        got_cnt[CNT_CR_CONTROL] - control_before == DescDepth
            && got_cnt[CNT_CR_HOLD_FULL] - full_before == 1,
        $sformatf(
        "32 control packets held, the 33rd dropped (%0d %0d)",
        got_cnt[CNT_CR_CONTROL] - control_before,
        got_cnt[CNT_CR_HOLD_FULL] - full_before
        ));
    hold_control = 1'b0;
    quiesce();
    queue_packet(make_packet(MAKE_CONTROL), 0);
    quiesce();
    check_counts("descriptor queue full");
  endtask

  // With verdicts held, eight data packets are handed over and the ninth
  // waits until a verdict returns
  task automatic case_pending_verdicts();
    int unsigned handed_before = handed_data;
    hold_verdicts = 1'b1;
    for (int i = 0; i < PendDepth + 2; i++) queue_packet(make_packet(MAKE_DATA, 1), 0);
    wait (tp_queue.size() == 0);
    repeat (120) @(posedge clk);
    check(handed_data - handed_before == PendDepth, $sformatf(
          "eight packets wait for verdicts (%0d handed)", handed_data - handed_before));
    hold_verdicts = 1'b0;
    quiesce();
    check(handed_data - handed_before == PendDepth + 2, "all ten handed after the verdicts");
    check_counts("pending verdicts");
  endtask

  // A packet cut by a new start of packet leaves no word, and the next one
  // commits
  task automatic case_cut_packet();
    packet_t cut = make_packet(MAKE_DATA, 3);
    cut.no_eop = 1'b1;
    while (cut.words.size() > 30) void'(cut.words.pop_back());
    queue_packet(cut, 1);
    queue_packet(make_packet(MAKE_DATA, 2), 0);
    quiesce();
    check_counts("cut packet");
  endtask

  function automatic packet_t sealed_packet(int unsigned stream, bit phase);
    packet_t pkt = make_packet(MAKE_DATA, 1);
    pkt.hdr.stream          = 16'(stream);
    pkt.hdr.flags.clear     = 1'b0;
    pkt.hdr.flags.key_phase = phase;
    for (int k = 0; k < ThdrWords; k++) pkt.words[k] = hdr_word(pkt.hdr, k);
    return pkt;
  endfunction

  // Sealed packets with a key, cut by the next start of packet at every
  // length from two words to the whole packet, each followed by a sealed one
  task automatic case_cut_sealed();
    packet_t cut;
    write_key(6, 1'b0);
    for (int len = 2; len <= ThdrWords + 2 * RecordWords + 2; len++) begin
      cut        = sealed_packet(6, 1'b0);
      cut.no_eop = 1'b1;
      while (cut.words.size() > len) void'(cut.words.pop_back());
      queue_packet(cut, 0);
      queue_packet(sealed_packet(6, 1'b0), 0);
    end
    // Then the shortest cuts back to back, more than the tag queues hold
    for (int n = 0; n < 40; n++) begin
      cut        = sealed_packet(6, 1'b0);
      cut.no_eop = 1'b1;
      while (cut.words.size() > 2) void'(cut.words.pop_back());
      queue_packet(cut, 0);
    end
    queue_packet(sealed_packet(6, 1'b0), 0);
    quiesce();
    check_counts("cut sealed packets");
  endtask

  // A packet finds a key only if the commit has finished before its lookup.
  // A commit begun after a packet's second word is not seen by it, and the
  // next packet sees it.
  task automatic case_key_timing();
    write_key(3, 1'b1);
    queue_packet(sealed_packet(3, 1'b1), 1);
    quiesce();
    queue_packet(sealed_packet(4, 1'b0), 1);
    repeat (6) @(negedge clk);
    write_key(4, 1'b0);
    queue_packet(sealed_packet(4, 1'b0), 1);
    queue_packet(sealed_packet(4, 1'b1), 1);
    quiesce();
    check_counts("key timing");
  endtask

  // Maximum packets back to back through a slowly drained buffer, every
  // third rejected by the transport, so the pointers wrap several times
  task automatic case_wrap();
    int unsigned data_before = got_cnt[CNT_CR_DATA];
    int unsigned full_before = got_cnt[CNT_CR_HOLD_FULL];
    int unsigned total = 16;
    int unsigned data;
    int unsigned full;
    slow_drain = 1'b1;
    for (int i = 0; i < total; i++) begin
      queue_packet(make_packet(MAKE_DATA, MaxSegRecords), 0, 1'b1, i % 3 != 2, 1'b1);
    end
    quiesce();
    slow_drain = 1'b0;
    data = got_cnt[CNT_CR_DATA] - data_before;
    full = got_cnt[CNT_CR_HOLD_FULL] - full_before;
    check(data + full == total, $sformatf(
          "every maximum packet committed or dropped whole (%0d + %0d)", data, full));
    check(full > 0 && data * MaxSegRecords * RecordWords > HoldWords, $sformatf(
          "buffer filled and wrapped (%0d committed, %0d dropped)", data, full));
    check_counts("wrap");
  endtask

  // Packets of one to three words through the seal service with the output
  // stalled now and then, each back with two zero tag words
  task automatic case_seal_short();
    busy_ready = 1'b1;
    for (int p = 0; p < 6; p++) queue_seal(p % 3 + 1);
    quiesce();
    busy_ready = 1'b0;
    check(seal_exp.size() == 0, "short sealed packets left over");
  endtask

  // Core reset in mid-traffic, then a packet in the first cycle after it
  task automatic case_reset_mid_traffic();
    write_key(5, 1'b1);
    for (int i = 0; i < 12; i++) queue_packet(make_packet(i % 3 ? MAKE_DATA : MAKE_CONTROL), 0);
    repeat (120) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    tp_queue.delete();
    gap_queue.delete();
    tight_queue.delete();
    verdict_plan.delete();
    verdict_queue.delete();
    exp_rxd.delete();
    may_drop.delete();
    exp_rxc.delete();
    exp_records.delete();
    owed.delete();
    owed_stream.delete();
    record_open = 1'b0;
    for (int s = 0; s < NUM_STREAMS + NumDest; s++) key_valid[s] = '{0, 0};
    repeat (3) @(negedge clk);
    exp_cnt = got_cnt;
    rst_n   = 1'b1;
    queue_packet(make_packet(MAKE_DATA, 3), 0);
    queue_packet(make_packet(MAKE_SEALED), 0);
    quiesce();
    check_counts("core reset");
  endtask

  // A sealed packet whose lookup falls inside a commit of its own slot and
  // phase finds no key, although the slot held one before the commit
  task automatic case_lookup_in_commit();
    write_key(9, 1'b1);
    @(negedge clk);
    key_wr_valid    = 1'b1;
    key_wr.slot     = KeySlotW'(9);
    key_wr.phase    = 1'b1;
    key_wr.key      = {8{$urandom}};
    key_valid[9][1] = 1'b0;
    queue_packet(sealed_packet(9, 1'b1), 2);
    @(negedge clk);
    key_wr_valid = 1'b0;
    while (key_busy) @(negedge clk);
    key_valid[9][1] = 1'b1;
    queue_packet(sealed_packet(9, 1'b1), 1);
    quiesce();
    check(got_cnt[CNT_CR_NO_KEY] > 0, "lookup inside the commit finds no key");
    check_counts("lookup during a commit");
  endtask

  // The first sealed data packet of the cipher cases, whose tag and plain
  // records come from the reference cipher, with the key its case commits
  typedef struct {
    packet_t      pkt;
    logic [63:0]  records[$];
    int           slot;
    int           phase;
    logic [255:0] key;
  } vector_t;

  task automatic load_vector(output vector_t vec, output bit found);
    string        path = "gcm_unit.txt";
    string        token;
    string        rest;
    int           fd;
    int           slot;
    int           phase;
    int           id;
    int           good;
    int           accept;
    int           result;
    int           gaps;
    int           count;
    logic [255:0] key;
    logic [255:0] keys      [int];
    bit           background[int];
    logic [ 63:0] value;
    packet_t      pkt;

    found = 1'b0;
    void'($value$plusargs("cases=%s", path));
    fd = $fopen(path, "r");
    check(fd != 0, $sformatf("cipher cases %s opened", path));
    if (fd == 0) return;
    while (!found && $fscanf(fd, "%s", token) == 1) begin
      if (token == "key" || token == "bgkey") begin
        void'($fscanf(fd, "%d %d", slot, phase));
        if (token == "bgkey") void'($fscanf(fd, "%d", gaps));
        void'($fscanf(fd, "%h", key));
        if (token == "key") keys[2*slot+phase] = key;
        else background[2*slot+phase] = 1'b1;
      end else if (token == "rx") begin
        void'($fscanf(fd, "%d %d %d %d %d %d", id, good, accept, result, gaps, count));
        pkt.words.delete();
        for (int k = 0; k < count; k++) begin
          void'($fscanf(fd, "%h", value));
          pkt.words.push_back(value);
        end
        for (int k = 0; k < ThdrWords; k++) pkt.hdr[255-64*k-:64] = pkt.words[k];
        slot = int'(pkt.hdr.stream);
        phase = int'(pkt.hdr.flags.key_phase);
        found = good == 1 && result == 0 && pkt.hdr.ptype == PTYPE_DATA && !pkt.hdr.flags.clear
            && slot < NUM_STREAMS && keys.exists(2*slot+phase) && !background.exists(2*slot+phase);
      end else if (token == "plain" || token == "group" || token == "end" || token == "tx"
                   || token == "txout" || token == "ctl" || token == "ctltag"
                   || token.substr(0, 0) == "#") begin
        void'($fgets(rest, fd));
      end else begin
        check(1'b0, $sformatf("cipher cases: unknown item %s", token));
        break;
      end
    end
    vec.records.delete();
    if (found) begin
      void'($fscanf(fd, "%s %d %d", token, id, count));
      for (int k = 0; k < count; k++) begin
        void'($fscanf(fd, "%h", value));
        vec.records.push_back(value);
      end
      found = token == "plain" && count == RecordWords * pkt.hdr.count;
    end
    $fclose(fd);
    check(found, "sealed data case with its key and plain records found");
    if (!found) return;
    vec.pkt   = pkt;
    vec.slot  = slot;
    vec.phase = phase;
    vec.key   = keys[2*slot+phase];
  endtask

  // The vector must commit with its plain records
  task automatic queue_vector(vector_t vec, int unsigned gap = 1, bit tight = 1'b0);
    packet_t      pkt = vec.pkt;
    bpdc_rx_pkt_t handed;
    pkt.peer   = bpdc_peer_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                               $urandom});
    pkt.good   = 1'b1;
    pkt.no_eop = 1'b0;
    tp_queue.push_back(pkt);
    gap_queue.push_back(gap);
    tight_queue.push_back(tight);
    handed.hdr  = pkt.hdr;
    handed.peer = pkt.peer;
    exp_cnt[CNT_CR_DATA]++;
    exp_rxd.push_back(handed);
    may_drop.push_back(1'b0);
    verdict_plan.push_back(1'b1);
    exp_records.push_back(vec.records);
  endtask

  task automatic case_sealed_vector();
    vector_t vec;
    bit      found;
    load_vector(vec, found);
    if (!found) return;
    commit_key(vec.slot, vec.phase[0], vec.key);
    queue_vector(vec);
    quiesce();
    check_counts("sealed cipher case");
  endtask

  // Sealed packets under the vector's key cut after two and after three
  // words, each starting in the cycle after the last word of the one before,
  // more than the tag queues hold. A packet cut after its second word is
  // never opened. The vector then cuts the last of them and must commit.
  task automatic case_tight_cuts();
    vector_t     vec;
    bit          found;
    packet_t     cut;
    int unsigned bad_before;
    load_vector(vec, found);
    if (!found) return;
    busy_ready  = 1'b0;
    gaps_inside = 1'b0;
    commit_key(vec.slot, vec.phase[0], vec.key);
    for (int len = 2; len <= 3; len++) begin
      int unsigned spacing_errors = 0;
      bad_before = got_cnt[CNT_CR_BAD_FRAME];
      sop_cycles.delete();
      sop_log = 1'b1;
      for (int n = 0; n < 40; n++) begin
        cut        = sealed_packet(vec.slot, vec.phase[0]);
        cut.no_eop = 1'b1;
        while (cut.words.size() > len) void'(cut.words.pop_back());
        queue_packet(cut, 0, 1'b1, 1'b1, 1'b0, n != 0);
      end
      queue_vector(vec, 0, 1'b1);
      queue_packet(sealed_packet(vec.slot, vec.phase[0]), 0);
      quiesce();
      sop_log = 1'b0;
      for (int i = 1; i <= 40 && i < sop_cycles.size(); i++) begin
        if (sop_cycles[i] - sop_cycles[i-1] != len) spacing_errors++;
      end
      check(sop_cycles.size() == 42 && spacing_errors == 0, $sformatf(
            "packets started every %0d cycles (%0d starts, %0d spacings off)", len,
            sop_cycles.size(), spacing_errors));
      check(got_cnt[CNT_CR_BAD_FRAME] - bad_before == 40, $sformatf(
            "40 cuts after word %0d counted as bad frames (%0d)", len,
            got_cnt[CNT_CR_BAD_FRAME] - bad_before));
      check_counts($sformatf("tight cuts after word %0d", len));
    end
  endtask

  // Tight runs that mix cuts after two, three and four words, so packets
  // that are opened and packets that are not share the 36-cycle delay, with
  // the vector after every eighth cut. Each cut counts as a bad frame and
  // each vector commits its plain records.
  task automatic case_cut_mix();
    vector_t     vec;
    bit          found;
    packet_t     cut;
    int unsigned bad_before;
    int unsigned data_before;
    load_vector(vec, found);
    if (!found) return;
    busy_ready  = 1'b0;
    gaps_inside = 1'b0;
    commit_key(vec.slot, vec.phase[0], vec.key);
    bad_before  = got_cnt[CNT_CR_BAD_FRAME];
    data_before = got_cnt[CNT_CR_DATA];
    for (int n = 0; n < 48; n++) begin
      cut        = sealed_packet(vec.slot, vec.phase[0]);
      cut.no_eop = 1'b1;
      while (cut.words.size() > 2 + n % 3) void'(cut.words.pop_back());
      queue_packet(cut, 0, 1'b1, 1'b1, 1'b0, n != 0);
      if (n % 8 == 7) queue_vector(vec, 0, 1'b1);
    end
    queue_vector(vec, 0, 1'b1);
    queue_packet(sealed_packet(vec.slot, vec.phase[0]), 0);
    quiesce();
    check(got_cnt[CNT_CR_BAD_FRAME] - bad_before == 48, $sformatf(
          "48 mixed cuts counted as bad frames (%0d)", got_cnt[CNT_CR_BAD_FRAME] - bad_before));
    check(got_cnt[CNT_CR_DATA] - data_before == 7, $sformatf(
          "7 vectors committed between the cuts (%0d)", got_cnt[CNT_CR_DATA] - data_before));
    check_counts("mixed tight cuts");
  endtask

  // Commits to the vector's own slot and phase while the receive side uses
  // the AES pipeline and the key RAM. Within each long vector, after its
  // lookup, other keys are committed and the vector's key last, so the
  // vector decrypts with the key it read and the next one finds the key
  // again. Then commits meet lookups every other cycle from two-word cuts,
  // and the vector after them must still commit.
  task automatic case_commit_in_traffic();
    vector_t     vec;
    bit          found;
    packet_t     cut;
    int unsigned data_before;
    int unsigned bad_before;
    int unsigned commits;
    load_vector(vec, found);
    if (!found) return;
    busy_ready  = 1'b0;
    gaps_inside = 1'b0;
    commit_key(vec.slot, vec.phase[0], vec.key);
    data_before       = got_cnt[CNT_CR_DATA];
    bad_before        = got_cnt[CNT_CR_BAD_FRAME];
    commits           = 0;
    commit_in_traffic = 1'b1;

    // Long packets
    for (int n = 0; n < 4; n++) begin
      queue_vector(vec, n % 2);
      wait (tp_queue.size() == 0);
      repeat (8) @(negedge clk);
      for (int k = 0; k < 6; k++) begin
        repeat ((n + k) % 4) @(negedge clk);
        commit_key(vec.slot, vec.phase[0], (k == 5) ? vec.key : {8{$urandom}});
        commits++;
      end
    end

    // Lookups every other cycle
    for (int n = 0; n < 120; n++) begin
      cut        = sealed_packet(vec.slot, vec.phase[0]);
      cut.no_eop = 1'b1;
      while (cut.words.size() > 2) void'(cut.words.pop_back());
      queue_packet(cut, 0, 1'b1, 1'b1, 1'b0, n != 0);
    end
    wait (tp_queue.size() < 110);
    for (int k = 0; k < 4; k++) begin
      repeat (k % 2) @(negedge clk);
      commit_key(vec.slot, vec.phase[0], (k == 3) ? vec.key : {8{$urandom}});
      commits++;
    end
    wait (tp_queue.size() == 0);
    queue_vector(vec, 1);
    queue_packet(sealed_packet(vec.slot, vec.phase[0]), 0);
    quiesce();
    commit_in_traffic = 1'b0;

    check(
        got_cnt[CNT_CR_DATA] - data_before == 5, $sformatf(
        "5 vectors committed around %0d commits (%0d)", commits, got_cnt[CNT_CR_DATA] - data_before
        ));
    check(got_cnt[CNT_CR_BAD_FRAME] - bad_before == 120, $sformatf(
          "120 cuts counted as bad frames (%0d)", got_cnt[CNT_CR_BAD_FRAME] - bad_before));
    check_counts("commits in traffic");
  endtask

  // ===========================================================================
  // Random traffic
  // ===========================================================================

  task automatic random_traffic(int unsigned packets);
    for (int n = 0; n < packets; n++) begin
      int unsigned pick;
      make_e how;
      pick = $urandom_range(99);
      how = (pick < 55) ? MAKE_DATA : (pick < 75) ? MAKE_CONTROL :
          make_e'($urandom_range(MAKE_ABORT, MAKE_BAD_VERSION));
      queue_packet(make_packet(how, (pick < 40) ? $urandom_range(4, 1) : 0), $urandom_range(40),
                   1'b1, $urandom_range(3) != 0);
      if (n % 20 == 0) queue_seal($urandom_range(60, 1));
      // Keep the offered load under the drain rate so the buffer never fills
      while (tp_queue.size() > 3) @(posedge clk);
    end
    // An unfinished packet is counted only when the next one starts
    queue_packet(make_packet(MAKE_CONTROL), 0);
    quiesce();
    check_counts("random");
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    rst_n                      = 1'b0;
    cycle                      = 0;
    busy_ready                 = 1'b0;
    hold_verdicts              = 1'b0;
    hold_control               = 1'b0;
    slow_drain                 = 1'b0;
    sop_log                    = 1'b0;
    handed_data                = 0;
    commit_max                 = 0;
    commit_traffic_max         = 0;
    commit_in_traffic          = 1'b0;
    dropped_whole              = 0;
    gaps_inside                = 1'b0;
    verdict_delay              = 3;
    key_wr_valid               = 1'b0;
    key_wr                     = '0;
    cfg_glb                    = '0;
    cfg_glb.clear_en           = 1'b1;
    cfg_dest                   = '0;
    cfg_dest[0].rt_stream      = RtStream;
    cfg_dest[0].settled_stream = SettledStream;
    cfg_dest[1].rt_stream      = BackupRt;
    cfg_dest[1].settled_stream = BackupSettled;
    seal_packets               = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    case_commit_rewind();
    case_sealed();
    case_clear_refused();
    case_hold_full();
    case_seal();
    case_rates();
    case_descriptor_queue_full();
    case_pending_verdicts();
    case_cut_packet();
    case_cut_sealed();
    case_key_timing();
    case_lookup_in_commit();
    case_sealed_vector();
    case_wrap();
    case_seal_short();
    case_reset_mid_traffic();

    busy_ready    = 1'b1;
    gaps_inside   = 1'b1;
    verdict_delay = 12;
    random_traffic(PACKETS);
    case_tight_cuts();
    case_cut_mix();
    case_commit_in_traffic();

    $display(
        "%0d data, %0d control, %0d bad, %0d refused, %0d no key, %0d auth, %0d full, %0d sealed",
        got_cnt[CNT_CR_DATA], got_cnt[CNT_CR_CONTROL], got_cnt[CNT_CR_BAD_FRAME],
        got_cnt[CNT_CR_CLEAR_REFUSED], got_cnt[CNT_CR_NO_KEY], got_cnt[CNT_CR_AUTH_FAIL],
        got_cnt[CNT_CR_HOLD_FULL], seal_packets);
    $display("longest key commit %0d cycles from the write to usable", commit_max);
    $display("longest key commit in traffic %0d cycles", commit_traffic_max);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "failures");
    $finish;
  end

endmodule
