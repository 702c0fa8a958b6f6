// =============================================================================
// bpdc_tx_transport_tb.sv : unit testbench of the transmit transport
// =============================================================================

`timescale 1ns / 1ps

module bpdc_tx_transport_tb
  import bpdc_pkg::*;
#(
    parameter int unsigned WINDOW       = 64,
    parameter int unsigned READ_LATENCY = 1
);

  localparam logic [31:0] Limit = 32'h8000_0000 - WINDOW;
  localparam logic [31:0] Warn = 32'h4000_0000;
  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned Entries = 128;
  localparam int unsigned RingBytes = 65536;
  localparam int unsigned RingWords = RingBytes / 32;
  localparam int unsigned MaxFrameSlots = 282;
  localparam int unsigned HeldWords = 8;
  localparam int unsigned Timeout = 100;

  // ===========================================================================
  // Clock, reset and the unit
  // ===========================================================================

  logic                                  clk = 1'b0;
  logic                                  rst_n;
  bpdc_cfg_glb_t                         cfg_glb;
  bpdc_cfg_dest_t  [NumDest-1:0]         cfg_dest;
  bpdc_cfg_epoch_t                       cfg_epoch;
  bpdc_cfg_tmr_t                         cfg_tmr;
  logic                                  epoch_wr;
  logic                                  seq_req_valid;
  bpdc_seq_req_t                         seq_req;
  logic                                  seq_gnt;
  bpdc_seq_rsp_t                         seq_rsp;
  logic                                  seq_skip;
  logic            [NumDest-1:0]            app_valid;
  logic            [NumDest-1:0][     10:0] app_word;
  logic            [NumDest-1:0][DataW-1:0] app_data;
  logic            [NumDest-1:0]            done_valid;
  logic            [NumDest-1:0][     13:0] done_bytes;
  logic            [NumDest-1:0]            done_cancel;
  logic            [NumDest-1:0][1:0]      offer_valid;
  logic            [NumDest-1:0][1:0][13:0] offer_bytes;
  logic                                  take_valid;
  logic            [DestW-1:0]           take_dest;
  logic                                  take_class;
  logic                                  rd_valid;
  logic            [DataW-1:0]           rd_data;
  logic            [KeepW-1:0]           rd_keep;
  logic                                  rd_last;
  logic                                  rd_cut;
  logic                                  rd_ready;
  logic                                  rxc_valid;
  logic                                  rxc_ready;
  bpdc_rx_pkt_t                          rxc_pkt;
  logic                                  tmr_arm_valid;
  logic                                  tmr_arm_ready;
  bpdc_tmr_arm_t                         tmr_arm;
  logic                                  tmr_exp_valid;
  logic                                  tmr_exp_ready;
  bpdc_tmr_exp_t                         tmr_exp;
  logic            [ NumCnt-1:0]         cnt_evt;
  logic            [ NumIrq-1:0]         irq_evt;

  always #1.0417 clk = ~clk;

  bpdc_tx_transport #(
      .WINDOW      (WINDOW),
      .RETX_BYTES  (RingBytes),
      .TX_ENTRIES  (Entries),
      .READ_LATENCY(READ_LATENCY)
  ) dut (
      .clk_i            (clk),
      .rst_n_i          (rst_n),
      .cfg_glb_i        (cfg_glb),
      .cfg_dest_i       (cfg_dest),
      .cfg_epoch_i      (cfg_epoch),
      .cfg_tmr_i        (cfg_tmr),
      .epoch_wr_i       (epoch_wr),
      .seq_req_valid_i  (seq_req_valid),
      .seq_req_i        (seq_req),
      .seq_gnt_o        (seq_gnt),
      .seq_rsp_o        (seq_rsp),
      .seq_skip_o       (seq_skip),
      .app_valid_i      (app_valid),
      .app_word_i       (app_word),
      .app_data_i       (app_data),
      .app_done_valid_i (done_valid),
      .app_done_bytes_i (done_bytes),
      .app_done_cancel_i(done_cancel),
      .offer_valid_o    (offer_valid),
      .offer_bytes_o    (offer_bytes),
      .take_valid_i     (take_valid),
      .take_dest_i      (take_dest),
      .take_class_i     (take_class),
      .rd_valid_o       (rd_valid),
      .rd_data_o        (rd_data),
      .rd_keep_o        (rd_keep),
      .rd_last_o        (rd_last),
      .rd_cut_o         (rd_cut),
      .rd_ready_i       (rd_ready),
      .rxc_valid_i      (rxc_valid),
      .rxc_ready_o      (rxc_ready),
      .rxc_pkt_i        (rxc_pkt),
      .tmr_arm_valid_o  (tmr_arm_valid),
      .tmr_arm_ready_i  (tmr_arm_ready),
      .tmr_arm_o        (tmr_arm),
      .tmr_exp_valid_i  (tmr_exp_valid),
      .tmr_exp_ready_o  (tmr_exp_ready),
      .tmr_exp_i        (tmr_exp),
      .cnt_evt_o        (cnt_evt),
      .irq_evt_o        (irq_evt)
  );

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  int    passed = 0;
  int    failed = 0;
  int    cycles = 0;
  string current = "start";
  int    events[NumCnt];
  int    epoch_irqs = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("FAIL %s: %s", current, what);
    end
  endtask

  always @(posedge clk) begin
    cycles++;
    if (rst_n) begin
      for (int c = 0; c < NumCnt; c++) begin
        events[c] += int'(cnt_evt[c]);
      end
      epoch_irqs += int'(irq_evt[IRQ_EPOCH_LIMIT]);
    end
    if (cycles > WatchdogCycles) begin
      $error("FAIL watchdog in %s", current);
      $fatal(1, "%0d passed, %0d failed", passed, failed + 1);
    end
  end

  // ===========================================================================
  // Reference model of the sender rules
  // ===========================================================================

  // One record per granted settled sequence, in grant order
  typedef struct {
    int unsigned d;
    logic [31:0] epoch;
    logic [31:0] seq;
    int          bytes;
    bit          stored;
    bit          live;
    bit          sent;
    int unsigned base;
    int          abandon_at;
    int          csum;
  } entry_t;

  entry_t      ent      [NumDest][$];
  int unsigned tail_m   [NumDest];
  int unsigned drop_m   [NumDest];
  int unsigned ring_head[NumDest];
  int          abandons_m;
  logic [31:0] ref_seq  [NumDest][2];

  function automatic logic [63:0] frame_word(input int unsigned d, input logic [31:0] epoch,
                                             input logic [31:0] seq, input int k);
    if (k == 0) return {epoch[15:0], 8'(d), 8'hA5, seq};
    return {seq ^ 32'(k * 32'h9E37_79B9), 16'(k), 8'(d), epoch[7:0]};
  endfunction

  // Kept bytes of word k of a frame, byte 0 in bits 7:0
  function automatic logic [63:0] kept(input logic [63:0] word, input int bytes, input int k);
    int n;
    n = bytes - 8 * k;
    if (n >= 8) return word;
    return word & ((64'd1 << (8 * n)) - 64'd1);
  endfunction

  // Sum of the 16-bit lanes of every kept byte but the field itself, in the
  // top lane of word 1, which the frame carries like a UDP checksum
  function automatic logic [15:0] csum_of(input int unsigned d, input logic [31:0] epoch,
                                          input logic [31:0] seq, input int bytes);
    logic [31:0] sum;
    logic [63:0] word;
    sum = 0;
    for (int k = 0; k < (bytes + 7) / 8; k++) begin
      word = kept(frame_word(d, epoch, seq, k), bytes, k);
      if (k == 1) word[63:48] = 16'd0;
      for (int lane = 0; lane < 4; lane++) sum += 32'(word[16*lane+:16]);
    end
    while (sum[31:16] != 0) sum = 32'(sum[15:0]) + 32'(sum[31:16]);
    return ~sum[15:0];
  endfunction

  // Word k as stored, with the checksum field where the entry has one
  function automatic logic [63:0] stored_word(input entry_t e, input int k);
    logic [63:0] word;
    word = frame_word(e.d, e.epoch, e.seq, k);
    if (k == 1 && e.csum >= 0) word[63:48] = 16'(e.csum);
    return word;
  endfunction

  function automatic int words_of(input int bytes);
    return (bytes + 7) / 8;
  endfunction

  // Ring words of 32 bytes, each frame starting on one
  function automatic int slots_of(input int bytes);
    return (bytes + 31) / 32;
  endfunction

  // Oldest entry that still holds its place, as the tail sees it when idle
  function automatic void model_tail(input int unsigned d);
    while (tail_m[d] < ent[d].size() && !ent[d][tail_m[d]].live) tail_m[d]++;
  endfunction

  function automatic int unsigned model_room_free(input int unsigned d, input int unsigned from);
    if (from >= ent[d].size()) return RingWords;
    return (ent[d][from].base + RingWords - ring_head[d]) % RingWords;
  endfunction

  // Abandon rule after a commit
  function automatic void model_commit(input int unsigned d);
    model_tail(d);
    if (drop_m[d] < tail_m[d]) drop_m[d] = tail_m[d];
    while (drop_m[d] < ent[d].size()
           && ((ent[d].size() - drop_m[d]) >= Entries
               || model_room_free(d, drop_m[d]) < 2 * MaxFrameSlots)) begin
      if (ent[d][drop_m[d]].live) begin
        ent[d][drop_m[d]].live       = 0;
        ent[d][drop_m[d]].abandon_at = cycles;
        abandons_m++;
      end
      drop_m[d]++;
    end
    model_tail(d);
  endfunction

  // A second epoch write abandons every live entry of the oldest epoch
  function automatic void model_renew(input int unsigned d, input logic [31:0] epoch);
    foreach (ent[d][i]) begin
      if (ent[d][i].epoch == epoch && ent[d][i].live) begin
        ent[d][i].live       = 0;
        ent[d][i].abandon_at = cycles;
        abandons_m++;
      end
    end
  endfunction

  function automatic int model_find(input int unsigned d, input logic [31:0] epoch,
                                    input logic [31:0] seq);
    for (int i = ent[d].size() - 1; i >= 0; i--) begin
      if (ent[d][i].epoch == epoch && ent[d][i].seq == seq) return i;
    end
    return -1;
  endfunction

  // ===========================================================================
  // Drivers
  // ===========================================================================

  task automatic idle_inputs();
    seq_req_valid = 1'b0;
    seq_req       = '0;
    rxc_valid     = 1'b0;
    rxc_pkt       = '0;
    epoch_wr      = 1'b0;
    app_valid     = '0;
    app_word      = '0;
    app_data      = '0;
    done_valid    = '0;
    done_bytes    = '0;
    done_cancel   = '0;
    take_valid    = 1'b0;
    take_dest     = '0;
    take_class    = 1'b0;
    tmr_exp_valid = 1'b0;
    tmr_exp       = '0;
  endtask

  task automatic request(input int d, input bit settled, output bit granted, output bit skipped,
                         output bpdc_seq_rsp_t rsp);
    @(negedge clk);
    seq_req_valid   = 1'b1;
    seq_req.dest    = DestW'(d);
    seq_req.settled = settled;
    #0.5;
    granted = seq_gnt;
    skipped = seq_skip;
    rsp     = seq_rsp;
    @(posedge clk);
    #0.1;
    seq_req_valid = 1'b0;
  endtask

  task automatic commit(input int d, input int bytes, input bit cancel);
    @(negedge clk);
    done_valid[d]  = 1'b1;
    done_bytes[d]  = 14'(bytes);
    done_cancel[d] = cancel;
    @(posedge clk);
    #0.1;
    done_valid = '0;
  endtask

  // Settled grant, frame words and commit, as the transmit path does
  task automatic append(input int d, input int bytes, output bit stored);
    append_frame(d, bytes, 1'b0, stored);
  endtask

  task automatic append_frame(input int d, input int bytes, input bit with_csum,
                              output bit stored);
    bit            granted;
    bit            skipped;
    bpdc_seq_rsp_t rsp;
    entry_t        e;
    request(d, 1'b1, granted, skipped, rsp);
    for (int wait_cycles = 0; !granted && wait_cycles < 4000; wait_cycles++) begin
      request(d, 1'b1, granted, skipped, rsp);
    end
    check(granted, "settled grant after the buffer settles");
    check(rsp.seq == ref_seq[d][1], $sformatf("settled seq %0d want %0d", rsp.seq, ref_seq[d][1]));
    ref_seq[d][1]++;
    e.d      = d;
    e.epoch  = rsp.epoch;
    e.seq    = rsp.seq;
    e.bytes  = bytes;
    e.stored = !skipped;
    e.live   = !skipped;
    e.sent   = 0;
    e.base   = ring_head[d];
    e.abandon_at = -1;
    e.csum   = with_csum ? int'(csum_of(d, rsp.epoch, rsp.seq, bytes)) : -1;
    stored   = !skipped;
    ent[d].push_back(e);
    if (skipped) begin
      model_commit(d);
      return;
    end
    write_words(e, bytes);
    commit(d, bytes, 1'b0);
    ring_head[d] = (ring_head[d] + slots_of(bytes)) % RingWords;
    model_commit(d);
  endtask

  // Frame words in the transmit path's order: the words past the held
  // header words in order, then the header words last, from the end
  task automatic write_words(input entry_t e, input int bytes);
    for (int k = HeldWords; k < words_of(bytes); k++) begin
      @(negedge clk);
      app_valid      = '0;
      app_valid[e.d] = 1'b1;
      app_word[e.d]  = 11'(k);
      app_data[e.d]  = stored_word(e, k);
    end
    for (int k = HeldWords - 1; k >= 0; k--) begin
      if (k < words_of(bytes)) begin
        @(negedge clk);
        app_valid      = '0;
        app_valid[e.d] = 1'b1;
        app_word[e.d]  = 11'(k);
        app_data[e.d]  = stored_word(e, k);
      end
    end
    @(negedge clk);
    app_valid = '0;
  endtask

  task automatic send_ctl(input int d, input bpdc_ptype_e ptype, input logic [15:0] stream,
                          input logic [31:0] epoch, input logic [31:0] seq,
                          input logic [31:0] ack_epoch, input logic [31:0] ack_high,
                          input bpdc_range_t [NumRanges-1:0] ranges, input bit tail);
    @(negedge clk);
    rxc_valid                = 1'b1;
    rxc_pkt                  = '0;
    rxc_pkt.hdr.version      = ThdrVersion;
    rxc_pkt.hdr.ptype        = ptype;
    rxc_pkt.hdr.stream       = stream;
    rxc_pkt.hdr.epoch        = epoch;
    rxc_pkt.hdr.seq          = seq;
    rxc_pkt.hdr.ack_epoch    = ack_epoch;
    rxc_pkt.hdr.ack_high     = ack_high;
    rxc_pkt.hdr.ranges       = ranges;
    rxc_pkt.hdr.flags.tail   = tail;
    rxc_pkt.hdr.flags.dir_out = 1'b1;
    rxc_pkt.peer             = cfg_dest[d].peer;
    @(posedge clk);
    #0.1;
    check(rxc_ready, "control packet accepted");
    rxc_valid = 1'b0;
  endtask

  // Each control center's control sequence, so that replay never hides a case
  logic [31:0] ctl_seq_next[NumDest];
  logic [31:0] ctl_epoch   [NumDest];

  // Applies an ack or NAK to the model and sends it
  task automatic ack_nak(input int d, input bit nak, input logic [31:0] ack_epoch,
                         input logic [31:0] high, input bpdc_range_t [NumRanges-1:0] ranges,
                         input bit tail);
    int lo;
    int hi;
    int idx;
    model_tail(d);
    for (int s = 0; s <= NumRanges; s++) begin
      if (s == 0) begin
        if (nak && !tail) continue;
        lo = nak ? int'(high) + 1 : int'(high);
        hi = nak ? int'(high) + 4096 : int'(high);
      end else begin
        if (ranges[s-1].length == 0) continue;
        hi = int'(high) - int'(ranges[s-1].offset);
        lo = hi - int'(ranges[s-1].length) + 1;
      end
      for (int q = lo; q <= hi; q++) begin
        idx = model_find(d, ack_epoch, 32'(q));
        if (idx < 0 || idx < int'(tail_m[d])) continue;
        if (!ent[d][idx].sent) continue;
        if (!nak) ent[d][idx].live = 0;
      end
    end
    send_ctl(d, nak ? PTYPE_NAK : PTYPE_ACK, cfg_dest[d].settled_stream, ctl_epoch[d],
             ctl_seq_next[d], ack_epoch, high, ranges, tail);
    ctl_seq_next[d]++;
    repeat (40) @(posedge clk);
    model_tail(d);
  endtask

  function automatic bpdc_range_t [NumRanges-1:0] no_ranges();
    return '0;
  endfunction

  function automatic bpdc_range_t [NumRanges-1:0] one_range(input int offset, input int length);
    bpdc_range_t [NumRanges-1:0] r;
    r           = '0;
    r[0].offset = 8'(offset);
    r[0].length = 8'(length);
    return r;
  endfunction

  task automatic expire(input int d);
    @(negedge clk);
    tmr_exp_valid = 1'b1;
    tmr_exp.kind  = TMR_RETX;
    tmr_exp.id    = TimerIdW'(d);
    @(posedge clk);
    #0.1;
    check(tmr_exp_ready, "expiry taken");
    tmr_exp_valid = 1'b0;
    repeat (8) @(posedge clk);
  endtask

  // ===========================================================================
  // Scheduler model: takes offers and checks each frame read
  // ===========================================================================

  typedef struct {
    int unsigned d;
    bit          resend;
    logic [31:0] epoch;
    logic [31:0] seq;
  } sent_t;

  sent_t sent_log[$];
  int    cuts_seen = 0;
  bit    sched_on = 0;
  bit    sched_class_mask[2] = '{1, 1};
  int    rd_stall_pct = 0;
  bit    dest_pick = 0;
  int    read_gaps = 0;
  int    csum_checked = 0;

  // Reads one whole frame and checks it against the stored entry
  // The abandon rule acts a few cycles after the commit, so an entry that the
  // model abandons at a commit may still be taken in those cycles, and one
  // being read may be abandoned
  localparam int unsigned AbandonLag = 16;

  task automatic read_frame(input int d, input bit resend, input int offered_bytes,
                            input int taken_at);
    logic [63:0] w0;
    int          k;
    int          idx;
    int          nwords;
    logic [31:0] epoch;
    logic [31:0] seq;
    bit          ok;
    logic [31:0] sum;
    logic [15:0] field;
    logic [63:0] word;
    bit          was_cut;
    k       = 0;
    ok      = 1;
    sum     = 0;
    was_cut = 0;
    forever begin
      @(negedge clk);
      rd_ready = ($urandom_range(99) >= rd_stall_pct);
      @(posedge clk);
      // A word missing inside a frame that the reader is ready for
      if (k > 0 && rd_ready && !rd_valid) read_gaps++;
      if (rd_ready && rd_valid && rd_cut) begin
        // A cut read ends with one beat and is not a send
        check(rd_last && rd_keep == '0, "cut beat is the last and keeps no byte");
        if (k > 0) void'(sent_log.pop_back());
        cuts_seen++;
        was_cut = 1;
        break;
      end
      if (rd_ready && rd_valid) begin
        if (k == 0) begin
          w0    = rd_data;
          epoch = {16'h0, rd_data[63:48]};
          seq   = rd_data[31:0];
          idx   = -1;
          for (int i = ent[d].size() - 1; i >= 0; i--) begin
            if (ent[d][i].seq == seq && ent[d][i].epoch[15:0] == epoch[15:0]) begin
              idx = i;
              break;
            end
          end
          check(idx >= 0, $sformatf("frame of d%0d seq %0d is a stored entry", d, seq));
          if (idx < 0) begin
            idx = 0;
          end
          epoch  = ent[d][idx].epoch;
          nwords = words_of(ent[d][idx].bytes);
          check(ent[d][idx].live || (ent[d][idx].abandon_at >= 0
                                     && taken_at <= ent[d][idx].abandon_at + AbandonLag),
                $sformatf("d%0d seq %0d is live when taken at %0d", d, seq, taken_at));
          check(offered_bytes == ent[d][idx].bytes, "offered length");
          check(resend == ent[d][idx].sent, $sformatf(
                "d%0d seq %0d class %0d matches first send", d, seq, resend));
          ent[d][idx].sent = 1;
          sent_log.push_back('{d, resend, epoch, seq});
        end
        if (rd_data !== stored_word(ent[d][idx], k)) ok = 0;
        word = kept(rd_data, ent[d][idx].bytes, k);
        if (k == 1) begin
          field = word[63:48];
          word[63:48] = 16'd0;
        end
        for (int lane = 0; lane < 4; lane++) sum += 32'(word[16*lane+:16]);
        if (rd_last !== (k == nwords - 1)) ok = 0;
        if (rd_last && rd_keep !== ((ent[d][idx].bytes % 8 == 0) ? 8'hFF
                                    : 8'((1 << (ent[d][idx].bytes % 8)) - 1))) ok = 0;
        if (!rd_last && rd_keep !== 8'hFF) ok = 0;
        k++;
        if (rd_last) break;
      end
    end
    @(negedge clk);
    rd_ready = 1'b0;
    check(ok, $sformatf("d%0d seq %0d read byte for byte", d, seq));

    // The checksum in the held header word, against the bytes as read
    if (k > 1 && !was_cut && ent[d][idx].csum >= 0) begin
      while (sum[31:16] != 0) sum = 32'(sum[15:0]) + 32'(sum[31:16]);
      check(field == ~sum[15:0], $sformatf("d%0d seq %0d checksum %04h want %04h", d, seq,
                                           field, ~sum[15:0]));
      csum_checked++;
    end
  endtask

  initial begin
    rd_ready = 1'b0;
    forever begin
      @(negedge clk);
      take_valid = 1'b0;
      if (sched_on) begin
        bit found;
        int d;
        int c;
        found = 0;
        // Resends first, destinations in turn
        for (int cls = 0; cls < 2 && !found; cls++) begin
          for (int i = 0; i < NumDest && !found; i++) begin
            d = (int'(dest_pick) + i) % NumDest;
            if (offer_valid[d][cls] && sched_class_mask[cls]) begin
              found = 1;
              c     = cls;
            end
          end
        end
        if (found) begin
          int bytes;
          bytes      = int'(offer_bytes[d][c]);
          take_valid = 1'b1;
          take_dest  = DestW'(d);
          take_class = 1'(c);
          dest_pick  = !dest_pick;
          @(posedge clk);
          #0.1;
          take_valid = 1'b0;
          read_frame(d, c == 0, bytes, cycles);
        end
      end
    end
  end

  function automatic int count_sent(input int d, input bit resend);
    int n = 0;
    foreach (sent_log[i]) if (sent_log[i].d == d && sent_log[i].resend == resend) n++;
    return n;
  endfunction

  // ===========================================================================
  // Timer arms
  // ===========================================================================

  bpdc_tmr_arm_t arm_log[$];

  always @(posedge clk) begin
    if (rst_n && tmr_arm_valid && tmr_arm_ready) begin
      arm_log.push_back(tmr_arm);
    end
  end

  function automatic int last_arm(input int d, output bpdc_tmr_arm_t arm);
    for (int i = arm_log.size() - 1; i >= 0; i--) begin
      if (int'(arm_log[i].id) == d) begin
        arm = arm_log[i];
        return 1;
      end
    end
    return 0;
  endfunction

  // ===========================================================================
  // Settled grant wait
  // ===========================================================================

  // A settled request is granted by the 13th cycle after the commit of its
  // destination's previous frame, or in its first cycle when it comes later.
  // A cycle in which another rule refuses every grant restarts the wait.
  localparam int GrantWait = 13;

  int clk_n = 0;
  int req_at = -1;
  int req_dest = 0;
  int commit_at[NumDest] = '{-1000, -1000};
  int wait_max[NumDest] = '{0, 0};
  int grants_timed[NumDest] = '{0, 0};
  int beside_walk[NumDest] = '{0, 0};
  int beside_tail[NumDest] = '{0, 0};
  int late_grants = 0;
  int wait_worst = 0;
  string wait_worst_case = "none";

  function automatic void clear_waits();
    wait_max     = '{0, 0};
    grants_timed = '{0, 0};
    beside_walk  = '{0, 0};
    beside_tail  = '{0, 0};
  endfunction

  always @(posedge clk) begin
    int d;
    int waited;
    bit walking;
    bit tail_moving;
    clk_n++;
    d = int'(seq_req.dest);
    if (!rst_n || !seq_req_valid || !seq_req.settled || !cfg_glb.tx_en
        || !cfg_epoch.epoch_valid || epoch_wr || dut.stopped_q || !dut.alive_q
        || (req_at >= 0 && d != req_dest)) begin
      req_at = -1;
    end
    if (rst_n && seq_req_valid && seq_req.settled && req_at < 0 && cfg_glb.tx_en
        && cfg_epoch.epoch_valid && !epoch_wr && !dut.stopped_q && dut.alive_q) begin
      req_at   = clk_n;
      req_dest = d;
    end
    if (req_at >= 0 && seq_gnt) begin
      // Measured from the commit when the request came within the bound
      waited = (req_at <= commit_at[d] + GrantWait) ? clk_n - commit_at[d] : clk_n - req_at;
      if (clk_n > req_at && clk_n > commit_at[d] + GrantWait) begin
        late_grants++;
        $error("FAIL %s: d%0d settled grant %0d cycles after the commit", current, d,
               clk_n - commit_at[d]);
      end
      walking     = (d == 0) ? dut.g_dest[0].u_retx.walk_busy : dut.g_dest[1].u_retx.walk_busy;
      tail_moving = (d == 0) ? dut.g_dest[0].u_retx.tail_move : dut.g_dest[1].u_retx.tail_move;
      if (waited > wait_max[d]) wait_max[d] = waited;
      if (waited > wait_worst) begin
        wait_worst      = waited;
        wait_worst_case = current;
      end
      grants_timed[d]++;
      beside_walk[d] += int'(walking);
      beside_tail[d] += int'(tail_moving);
      req_at = -1;
    end
    for (int k = 0; k < NumDest; k++) begin
      if (rst_n && done_valid[k]) commit_at[k] = clk_n;
    end
  end

  // ===========================================================================
  // Sequence and epoch helpers
  // ===========================================================================

  task automatic expect_grant(input int d, input bit settled);
    bit            granted;
    bit            skipped;
    bpdc_seq_rsp_t rsp;
    logic   [15:0] stream;
    // A settled request waits while the buffer makes room after a commit
    request(d, settled, granted, skipped, rsp);
    for (int wait_cycles = 0; settled && !granted && wait_cycles < 16; wait_cycles++) begin
      request(d, settled, granted, skipped, rsp);
    end
    stream = settled ? cfg_dest[d].settled_stream : cfg_dest[d].rt_stream;
    check(granted, $sformatf("grant d%0d s%0d", d, settled));
    check(rsp.stream == stream, $sformatf("stream d%0d s%0d", d, settled));
    check(rsp.epoch == cfg_epoch.epoch, "epoch in response");
    check(rsp.seq == ref_seq[d][settled], $sformatf(
          "seq d%0d s%0d got %0h want %0h", d, settled, rsp.seq, ref_seq[d][settled]));
    ref_seq[d][settled]++;
    // A settled grant is cancelled at once, as a copy that could not be sealed
    if (settled && granted && !skipped) begin
      commit(d, 0, 1'b1);
    end
  endtask

  task automatic expect_no_grant(input int d, input bit settled, input string why);
    bit            granted;
    bit            skipped;
    bpdc_seq_rsp_t rsp;
    request(d, settled, granted, skipped, rsp);
    check(!granted, why);
  endtask

  task automatic write_epoch(input logic [31:0] value);
    @(negedge clk);
    cfg_epoch.epoch       = value;
    cfg_epoch.epoch_valid = 1'b1;
    epoch_wr              = 1'b1;
    seq_req_valid         = 1'b1;
    seq_req               = '0;
    #0.5;
    check(!seq_gnt, "no grant in the epoch write cycle");
    @(posedge clk);
    #0.1;
    epoch_wr      = 1'b0;
    seq_req_valid = 1'b0;
    for (int d = 0; d < NumDest; d++) ref_seq[d] = '{0, 0};
  endtask

  task automatic deposit(input int d, input bit settled, input logic [31:0] value);
    @(negedge clk);
    dut.next_seq_q[d][settled] = value;
    ref_seq[d][settled]        = value;
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int d = 0; d < NumDest; d++) begin
      ent[d].delete();
      tail_m[d]       = 0;
      drop_m[d]       = 0;
      ring_head[d]    = 0;
      ref_seq[d]      = '{0, 0};
      peer_sync[d]    = 0;
      ctl_seq_next[d] = 1;
      ctl_epoch[d]    = 32'h7000_0000 + 32'(d);
    end
    sent_log.delete();
    arm_log.delete();
    abandons_m = 0;
    repeat (2) @(posedge clk);
  endtask

  // ===========================================================================
  // Control replay reference
  // ===========================================================================

  bit          peer_sync [NumDest];
  logic [31:0] peer_epoch[NumDest];
  logic [31:0] peer_seq  [NumDest];

  function automatic bit newer(input logic [31:0] a, input logic [31:0] b);
    logic [31:0] diff = a - b;
    return diff != 0 && diff < 32'h8000_0000;
  endfunction

  function automatic bit model_ctl(input int d, input logic [31:0] epoch, input logic [31:0] seq);
    if (!peer_sync[d] || newer(epoch, peer_epoch[d])) begin
      peer_sync[d]  = 1'b1;
      peer_epoch[d] = epoch;
      peer_seq[d]   = seq;
      return 1'b0;
    end
    if (epoch != peer_epoch[d]) return 1'b1;
    if (!newer(seq, peer_seq[d])) return 1'b1;
    peer_seq[d] = seq;
    return 1'b0;
  endfunction

  task automatic ctl_case(input int d, input logic [31:0] epoch, input logic [31:0] seq,
                          input string what);
    int prior;
    bit want_reject;
    want_reject = model_ctl(d, epoch, seq);
    prior       = events[CNT_TT_CTL_REPLAY];
    send_ctl(d, (seq[0] ? PTYPE_NAK : PTYPE_ACK), cfg_dest[d].settled_stream, epoch, seq,
             32'hdead_0000, 32'd0, no_ranges(), 1'b0);
    repeat (3) @(posedge clk);
    check((events[CNT_TT_CTL_REPLAY] - prior) == int'(want_reject), $sformatf(
          "%s: reject %0d want %0d", what, events[CNT_TT_CTL_REPLAY] - prior, want_reject));
  endtask

  // ===========================================================================
  // Cases: sequences, limits and control replay
  // ===========================================================================

  task automatic case_sequences();
    int stops;
    int irqs;
    current = "sequences";
    expect_no_grant(0, 1'b0, "no grant before the epoch");
    expect_no_grant(1, 1'b1, "no grant before the epoch, settled");
    write_epoch(32'h1234_5678);
    for (int i = 0; i < 40; i++) begin
      expect_grant(i % 2, 1'(i % 3 == 0));
    end

    @(negedge clk);
    cfg_glb.tx_en = 1'b0;
    expect_no_grant(0, 1'b0, "no grant with tx_en low");
    @(negedge clk);
    cfg_glb.tx_en = 1'b1;
    expect_grant(0, 1'b0);

    write_epoch(32'h1234_5679);
    expect_grant(0, 1'b0);
    expect_grant(0, 1'b1);
    expect_grant(1, 1'b0);
    expect_grant(1, 1'b1);

    current = "epoch warning";
    deposit(1, 1'b0, Warn - 2);
    irqs  = epoch_irqs;
    stops = events[CNT_TT_LIMIT_STOP];
    expect_grant(1, 1'b0);
    @(posedge clk);
    check(epoch_irqs == irqs, "no warning below 2^30");
    expect_grant(1, 1'b0);
    @(posedge clk);
    check(epoch_irqs == irqs + 1, "warning at 2^30 packets");
    check(events[CNT_TT_LIMIT_STOP] == stops, "no stop at the warning");

    current = "epoch stop";
    deposit(0, 1'b1, Limit - 2);
    irqs = epoch_irqs;
    expect_grant(0, 1'b1);
    expect_grant(0, 1'b1);
    @(posedge clk);
    check(events[CNT_TT_LIMIT_STOP] == stops + 1, "limit stop counted once");
    check(epoch_irqs == irqs + 1, "limit interrupt");
    expect_no_grant(0, 1'b1, "stopped stream");
    expect_no_grant(0, 1'b0, "stopped, other stream");
    expect_no_grant(1, 1'b1, "stopped, other destination");
    write_epoch(32'h2000_0000);
    expect_grant(0, 1'b1);
    expect_grant(1, 1'b0);
    check(events[CNT_TT_LIMIT_STOP] == stops + 1, "no further stop");
  endtask

  task automatic case_replay();
    int prior;
    current = "control replay";
    ctl_case(0, 32'h9000_0000, 32'h8000_0100, "first packet loads");
    ctl_case(0, 32'h9000_0000, 32'h8000_0100, "same sequence");
    ctl_case(0, 32'h9000_0000, 32'h8000_00ff, "older sequence");
    ctl_case(0, 32'h9000_0000, 32'h8000_0101, "next sequence");
    ctl_case(0, 32'h9000_0000, 32'h0000_0105, "sequence far ahead compares older");
    ctl_case(0, 32'h8fff_ffff, 32'h8000_0200, "older epoch");
    ctl_case(0, 32'h9000_0001, 32'h0000_0003, "newer epoch loads");
    ctl_case(0, 32'h9000_0001, 32'h0000_0003, "replay in new epoch");
    ctl_case(0, 32'h9000_0000, 32'h0000_0004, "previous epoch after change");
    ctl_case(1, 32'h0000_0001, 32'hffff_fffe, "other destination loads separately");
    ctl_case(1, 32'h0000_0001, 32'hffff_ffff, "prior wrap");
    ctl_case(1, 32'h0000_0001, 32'h0000_0000, "across wrap");
    ctl_case(1, 32'h0000_0001, 32'hffff_ffff, "behind wrap");
    ctl_case(0, 32'h9000_0001, 32'h0000_0004, "destination 0 unaffected by 1");

    // M3 of the message model: the control epoch is compared first
    current = "M3 control epoch first";
    ctl_case(0, 32'h9000_0010, 32'd5, "sequence 5 of the old epoch");
    ctl_case(0, 32'h9000_0010, 32'd6, "sequence 6 of the old epoch");
    ctl_case(0, 32'h9000_0011, 32'd0, "sequence 0 of the new epoch");
    ctl_case(0, 32'h9000_0010, 32'd6, "replay of sequence 6 of the old epoch");
    ctl_case(0, 32'h9000_0011, 32'd0, "replay of sequence 0 of the new epoch");
    ctl_case(0, 32'h9000_0011, 32'd1, "sequence 1 of the new epoch");

    current = "no destination";
    prior = events[CNT_TT_CTL_NO_DEST];
    send_ctl(0, PTYPE_ACK, 16'h0777, 32'h9000_0011, 32'd9, 32'd0, 32'd0, no_ranges(), 1'b0);
    send_ctl(0, PTYPE_DATA, cfg_dest[0].settled_stream, 32'h9000_0011, 32'd9, 32'd0, 32'd0,
             no_ranges(), 1'b0);
    @(negedge clk);
    cfg_dest[1].enable = 1'b0;
    send_ctl(1, PTYPE_ACK, cfg_dest[1].settled_stream, 32'h0000_0001, 32'd9, 32'd0, 32'd0,
             no_ranges(), 1'b0);
    @(negedge clk);
    cfg_dest[1].enable = 1'b1;
    peer_sync[1]       = 0;
    repeat (3) @(posedge clk);
    check(events[CNT_TT_CTL_NO_DEST] == prior + 3, "foreign stream, data type and disabled counted");

    current = "back-to-back replay";
    @(negedge clk);
    rxc_valid          = 1'b1;
    rxc_pkt            = '0;
    rxc_pkt.hdr.ptype  = PTYPE_ACK;
    rxc_pkt.hdr.stream = cfg_dest[0].settled_stream;
    rxc_pkt.hdr.epoch  = 32'h9000_0011;
    rxc_pkt.hdr.seq    = 32'h0000_0010;
    prior              = events[CNT_TT_CTL_REPLAY];
    @(negedge clk);
    rxc_pkt.hdr.seq = 32'h0000_0010;
    @(negedge clk);
    rxc_pkt.hdr.seq = 32'h0000_0011;
    @(negedge clk);
    rxc_valid = 1'b0;
    repeat (3) @(posedge clk);
    check(events[CNT_TT_CTL_REPLAY] == prior + 1, "back-to-back replay caught");
    void'(model_ctl(0, 32'h9000_0011, 32'h10));
    void'(model_ctl(0, 32'h9000_0011, 32'h10));
    void'(model_ctl(0, 32'h9000_0011, 32'h11));

    @(negedge clk);
    cfg_dest[0].enable = 1'b0;
    @(negedge clk);
    cfg_dest[0].enable = 1'b1;
    peer_sync[0]       = 1'b0;
    ctl_case(0, 32'h0000_0005, 32'h0000_0001, "reload after re-enable");
  endtask

  // ===========================================================================
  // Cases: retransmit buffer
  // ===========================================================================

  task automatic set_window(input int w);
    @(negedge clk);
    cfg_tmr.send_window = 16'(w);
  endtask

  task automatic wait_sends(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic append_many(input int d, input int count, input int bytes);
    bit stored;
    repeat (count) append(d, bytes, stored);
  endtask

  // Scheduler on, then frames of one length appended and sent
  task automatic send_many(input int d, input int count, input int bytes, input int cycles);
    sched_on = 1;
    append_many(d, count, bytes);
    wait_sends(cycles);
  endtask

  task automatic stop_sends();
    sched_on = 0;
    wait_sends(100);
  endtask

  // Fresh unit on a new epoch and send window
  task automatic restart(input logic [31:0] epoch, input int window);
    do_reset();
    write_epoch(epoch);
    set_window(window);
  endtask

  // Resends over one scheduler burst against the model's count
  task automatic check_resends(input int d, input int prior, input int want, input int cycles,
                               input string what);
    sched_on = 1;
    wait_sends(cycles);
    check(count_sent(d, 1) - prior == want, $sformatf(
          "%s %0d want %0d", what, count_sent(d, 1) - prior, want));
    stop_sends();
  endtask

  // Window, acks free entries, identical first send and resend
  task automatic case_window_and_acks();
    bit stored;
    current = "window and acks";
    restart(32'h0000_0100, 4);
    sched_on = 1;
    for (int i = 0; i < 10; i++) begin
      append(0, 234 + 128 * (i % 3), stored);
    end
    wait_sends(3000);
    check(count_sent(0, 0) == 4, $sformatf("window of 4 sends %0d", count_sent(0, 0)));
    foreach (sent_log[i]) check(sent_log[i].seq == 32'(i), "first sends in sequence order");

    // Ack of 0 and 1 opens the window by two
    ack_nak(0, 0, 32'h0000_0100, 32'd1, one_range(0, 2), 0);
    wait_sends(3000);
    check(count_sent(0, 0) == 6, $sformatf("two more after the ack, %0d", count_sent(0, 0)));

    // NAK of 3 resends exactly its stored bytes
    ack_nak(0, 1, 32'h0000_0100, 32'd5, one_range(2, 1), 0);
    wait_sends(3000);
    check(count_sent(0, 1) == 1, "one resend after the NAK");
    check(sent_log[$].resend && sent_log[$].seq == 32'd3, "resend of sequence 3");

    // A NAK with the tail flag asks for everything after the high sequence
    ack_nak(0, 1, 32'h0000_0100, 32'd3, no_ranges(), 1);
    wait_sends(3000);
    check(count_sent(0, 1) == 3, $sformatf("tail NAK resends 4 and 5, %0d", count_sent(0, 1)));

    // Ack with high and a separate range
    ack_nak(0, 0, 32'h0000_0100, 32'd5, one_range(3, 1), 0);
    wait_sends(3000);
    model_tail(0);
    check(count_sent(0, 0) == 7, $sformatf("window moves by one, %0d first sends",
                                            count_sent(0, 0)));

    // An ack of another epoch changes nothing
    ack_nak(0, 0, 32'h0000_0099, 32'd4, one_range(0, 5), 0);
    wait_sends(2000);
    check(count_sent(0, 0) == 7, "foreign epoch ignored");
    sched_on = 0;
    wait_sends(3000);
  endtask

  // Freed after it was queued for resend, never sent
  task automatic case_freed_after_queued();
    int resends_prior;
    current = "freed after queued";
    restart(32'h0000_0200, 8);
    send_many(1, 6, 300, 3000);
    check(count_sent(1, 0) == 6, "six first sends");
    sched_class_mask = '{0, 1};
    ack_nak(1, 1, 32'h0000_0200, 32'd5, one_range(1, 4), 0);
    wait_sends(200);
    check(offer_valid[1][0], "resend offered while held");
    ack_nak(1, 0, 32'h0000_0200, 32'd5, one_range(0, 6), 0);
    wait_sends(50);
    check(!offer_valid[1][0], "no resend offer after the ack");
    resends_prior = count_sent(1, 1);
    sched_class_mask = '{1, 1};
    wait_sends(3000);
    check(count_sent(1, 1) == resends_prior, "acknowledged entries never sent");
    stop_sends();
  endtask

  // Acks back to back, past the ack engine's queue of four
  task automatic case_ctl_queue_full();
    localparam int Burst = 8;
    int prior;
    int dropped;
    int kept;
    int idx;
    current = "control queue full";
    restart(32'h0000_0300, 8);
    send_many(0, 16, 200, 3000);
    check(count_sent(0, 0) == 8, $sformatf("window of 8 sends %0d", count_sent(0, 0)));

    // The engine takes at most two packets in the burst, at 7 cycles or more
    // each, and the queue holds four, so two to four acks are dropped
    prior = events[CNT_TT_CTL_DROP];
    for (int i = 0; i < Burst; i++) begin
      send_ctl(0, PTYPE_ACK, cfg_dest[0].settled_stream, ctl_epoch[0], ctl_seq_next[0],
               32'h0000_0300, 32'(i), no_ranges(), 0);
      ctl_seq_next[0]++;
    end
    @(negedge clk);
    wait_sends(400);
    dropped = events[CNT_TT_CTL_DROP] - prior;
    kept    = Burst - dropped;
    check(dropped >= 2 && dropped <= 4, $sformatf("%0d of %0d acks dropped", dropped, Burst));

    // The queued acks are applied in order, the dropped ones never
    model_tail(0);
    for (int q = 0; q < kept; q++) begin
      idx = model_find(0, 32'h0000_0300, 32'(q));
      if (idx >= 0) ent[0][idx].live = 0;
    end
    wait_sends(3000);
    model_tail(0);
    check(count_sent(0, 0) == 8 + kept, $sformatf("%0d first sends after %0d acks kept, want %0d",
                                                   count_sent(0, 0), kept, 8 + kept));
    sched_on = 0;
    wait_sends(3000);
  endtask

  // Timeout resends the oldest with backoff, then gives up
  task automatic case_timeout_giveup();
    bit            stored;
    bpdc_tmr_arm_t arm;
    int            giveups;
    current = "timeout and give-up";
    restart(32'h0000_0300, 8);
    @(negedge clk);
    cfg_tmr.retx_timeout = 24'(Timeout);
    cfg_tmr.giveup       = 8'd2;
    sched_on             = 1;
    append_many(0, 3, 500);
    wait_sends(3000);
    check(last_arm(0, arm) && !arm.cancel && arm.delay == 24'(Timeout) && arm.kind == TMR_RETX,
          "armed for the timeout at the first send");
    giveups = events[CNT_TT_GIVEUP];
    expire(0);
    wait_sends(2000);
    check(sent_log[$].resend && sent_log[$].seq == 32'd0, "timeout resends the oldest");
    check(last_arm(0, arm) && arm.delay == 24'(2 * Timeout), "delay doubled");
    expire(0);
    wait_sends(2000);
    check(sent_log[$].resend && sent_log[$].seq == 32'd0, "second resend of the oldest");
    check(last_arm(0, arm) && arm.delay == 24'(4 * Timeout), "delay doubled again");
    expire(0);
    wait_sends(200);
    check(events[CNT_TT_GIVEUP] == giveups + 1, "give-up after two resends");
    ent[0][0].live = 0;
    check(last_arm(0, arm) && arm.delay == 24'(Timeout), "restarted delay for the next oldest");
    expire(0);
    wait_sends(2000);
    check(sent_log[$].resend && sent_log[$].seq == 32'd1, "next oldest resent");

    // Acks of everything cancel the timer
    ack_nak(0, 0, 32'h0000_0300, 32'd2, one_range(0, 2), 0);
    wait_sends(100);
    check(last_arm(0, arm) && arm.cancel, "cancel once nothing is outstanding");

    // The backoff stops at 16 times the timeout
    append(0, 400, stored);
    wait_sends(2000);
    @(negedge clk);
    cfg_tmr.giveup = 8'd20;
    for (int i = 0; i < 6; i++) begin
      expire(0);
      wait_sends(2000);
    end
    check(last_arm(0, arm) && arm.delay == 24'(16 * Timeout), "backoff bounded at 16 times");
    stop_sends();
  endtask

  // Abandon rule on ring space and on descriptors
  task automatic case_abandon();
    bit stored;
    int prior;
    int skips_prior;
    int live_n;
    current = "abandon on ring space";
    restart(32'h0000_0400, 0);
    prior = events[CNT_TT_ABANDON];
    for (int i = 0; i < 30; i++) begin
      append(0, (i % 4 == 0) ? 9014 : 1000 + 700 * (i % 4), stored);
      wait_sends(300);
    end
    wait_sends(500);
    check(events[CNT_TT_ABANDON] - prior == abandons_m, $sformatf(
          "abandons %0d want %0d", events[CNT_TT_ABANDON] - prior, abandons_m));
    check(abandons_m > 0, "ring pressure abandons");

    // The survivors, and only they, go out in order
    live_n = 0;
    foreach (ent[0][i]) live_n += int'(ent[0][i].live);
    sent_log.delete();
    set_window(Entries);
    sched_on = 1;
    wait_sends(40000);
    check(count_sent(0, 0) == live_n, $sformatf("survivors sent %0d want %0d",
                                                 count_sent(0, 0), live_n));
    stop_sends();

    current = "abandon on descriptors";
    restart(32'h0000_0401, 0);
    prior = events[CNT_TT_ABANDON];
    for (int i = 0; i < Entries + 40; i++) begin
      append(1, 234, stored);
      check(stored, "no skip for small frames");
      wait_sends(10);
    end
    wait_sends(500);
    check(events[CNT_TT_ABANDON] - prior == abandons_m, $sformatf(
          "abandons %0d want %0d", events[CNT_TT_ABANDON] - prior, abandons_m));
    check(abandons_m == 41, "one abandon per append past the table");

    // A resend read held by the MAC does not hold descriptors back
    current = "abandon on descriptors with a held read";
    restart(32'h0000_0402, 4);
    rd_stall_pct = 90;
    sched_on     = 1;
    prior        = events[CNT_TT_ABANDON];
    skips_prior  = events[CNT_TT_BUF_FULL];
    for (int i = 0; i < Entries + 40; i++) begin
      append(1, 234, stored);
      if (i % 8 == 7) expire(1);
    end
    wait_sends(2000);
    check(events[CNT_TT_BUF_FULL] == skips_prior, "no skip while a read holds the oldest entry");
    check(events[CNT_TT_ABANDON] - prior == abandons_m, $sformatf(
          "abandons %0d want %0d", events[CNT_TT_ABANDON] - prior, abandons_m));
    rd_stall_pct = 0;
    sched_on     = 0;
    wait_sends(20000);

    // The other destination keeps its own buffer
    set_window(4);
    sched_on = 1;
    append(0, 700, stored);
    wait_sends(2000);
    check(count_sent(0, 0) == 1, "other destination unaffected");
    stop_sends();
  endtask

  // A read stalled at the tail is abandoned, and the append that reaches its
  // ring words cuts it, so no grant is skipped
  task automatic case_pinned_read();
    bit                          stored;
    int                          skips;
    int                          cuts;
    int                          cuts_tb;
    int                          resends_prior;
    int                          live_sent;
    bpdc_range_t [NumRanges-1:0] r;
    current = "abandon of the entry being read";
    restart(32'h0000_0500, Entries);
    rd_stall_pct = 97;
    sched_on     = 1;
    skips        = events[CNT_TT_BUF_FULL];
    cuts         = events[CNT_TT_READ_CUT];
    cuts_tb      = cuts_seen;
    append(0, 9014, stored);
    wait_sends(20);
    for (int i = 0; i < 8; i++) begin
      append(0, 9014, stored);
      check(stored, "no skip while the tail read is held");
    end
    check(events[CNT_TT_BUF_FULL] == skips, "no skip counted while the tail read is held");
    check(events[CNT_TT_READ_CUT] > cuts, "the held read is cut");
    rd_stall_pct = 0;
    wait_sends(60000);
    check(!dut.g_dest[0].u_retx.rd_active_o, "read finished");
    check(cuts_seen - cuts_tb == events[CNT_TT_READ_CUT] - cuts, $sformatf(
          "cut beats %0d, cuts counted %0d", cuts_seen - cuts_tb, events[CNT_TT_READ_CUT] - cuts));

    // Skipped sequences hold no entry, so acks by sequence still find theirs
    current = "acks after skipped sequences";
    append(0, 500, stored);
    append(0, 500, stored);
    check(stored, "entries stored after the skips");
    wait_sends(3000);
    r = '0;
    ack_nak(0, 0, 32'h0000_0500, ref_seq[0][1] - 32'd1, r, 0);
    live_sent = 0;
    foreach (ent[0][i]) live_sent += int'(ent[0][i].live && ent[0][i].sent);
    resends_prior = count_sent(0, 1);
    ack_nak(0, 1, 32'h0000_0500, 32'hffff_ffff, no_ranges(), 1);
    wait_sends(40000);
    check(count_sent(0, 1) - resends_prior == live_sent, $sformatf(
          "the ack of the newest sequence freed its own entry, %0d resent, want %0d",
          count_sent(0, 1) - resends_prior, live_sent));
    stop_sends();
  endtask

  // Acks by sequence around a held resend. The held read is a resend of an
  // entry that is then acknowledged, so the appends reach its ring words and
  // cut it, and no grant is skipped.
  task automatic case_skip_runs();
    int          skips;
    int          cuts;
    int          resends_prior;
    int          live_model;
    int          live_design;
    logic [31:0] held_seq;
    logic [31:0] before_high;
    logic [31:0] after_first;
    current = "acks around a held resend";
    restart(32'h0000_0580, Entries);
    sched_on = 1;
    held_seq = ref_seq[0][1];
    append_many(0, 3, 9014);
    append_many(0, 4, 500);
    wait_sends(4000);
    before_high = ref_seq[0][1] - 32'd1;
    ack_nak(0, 0, 32'h0000_0580, held_seq + 32'd2, one_range(0, 2), 0);
    rd_stall_pct  = 97;
    resends_prior = count_sent(0, 1);
    expire(0);
    for (int i = 0; i < 4000 && count_sent(0, 1) == resends_prior; i++) wait_sends(1);
    check(dut.g_dest[0].u_retx.rd_active_o, "resend of the oldest entry held");
    ack_nak(0, 0, 32'h0000_0580, held_seq, no_ranges(), 0);
    skips = events[CNT_TT_BUF_FULL];
    cuts  = events[CNT_TT_READ_CUT];
    append_many(0, 8, 9014);
    check(events[CNT_TT_BUF_FULL] == skips, "no skip while the read is held");
    check(events[CNT_TT_READ_CUT] > cuts, "the held resend of a freed entry is cut");
    rd_stall_pct = 0;
    wait_sends(60000);
    after_first = ref_seq[0][1];
    append_many(0, 4, 500);
    wait_sends(4000);

    // The entries before the skips, then the two oldest after them
    ack_nak(0, 0, 32'h0000_0580, before_high, one_range(0, 4), 0);
    ack_nak(0, 0, 32'h0000_0580, after_first + 32'd1, one_range(0, 2), 0);
    live_model = 0;
    foreach (ent[0][i]) live_model += int'(ent[0][i].live);
    live_design = $countones(dut.g_dest[0].u_retx.live_q);
    check(live_design == live_model, $sformatf("live entries %0d want %0d", live_design,
                                               live_model));

    // Only the two newest entries lie past the NAK's high sequence
    resends_prior = count_sent(0, 1);
    ack_nak(0, 1, 32'h0000_0580, after_first + 32'd1, no_ranges(), 1);
    wait_sends(20000);
    check(count_sent(0, 1) - resends_prior == 2, $sformatf(
          "resends after the acks %0d want 2", count_sent(0, 1) - resends_prior));
    stop_sends();
  endtask

  // Old-epoch entries go on, new ones wait for them
  task automatic case_epoch_renewal();
    bit stored;
    int first_new;
    int prior;
    current = "epoch renewal";
    restart(32'h0000_0600, 16);
    send_many(0, 4, 400, 3000);
    check(count_sent(0, 0) == 4, "old epoch sent");
    write_epoch(32'h0000_0601);
    append_many(0, 3, 400);
    wait_sends(3000);
    check(count_sent(0, 0) == 4, "no new-epoch packet while old entries wait");

    // An old-epoch NAK resends unchanged, an old-epoch ack releases the gate
    ack_nak(0, 1, 32'h0000_0600, 32'd3, one_range(1, 1), 0);
    wait_sends(3000);
    check(sent_log[$].resend && sent_log[$].seq == 32'd2 && sent_log[$].epoch == 32'h0000_0600,
          "old-epoch resend");
    ack_nak(0, 0, 32'h0000_0600, 32'd3, one_range(0, 3), 0);
    wait_sends(3000);
    check(count_sent(0, 0) == 4, "one old entry still unacknowledged");
    ack_nak(0, 0, 32'h0000_0600, 32'd0, no_ranges(), 0);
    wait_sends(3000);
    check(count_sent(0, 0) == 7, "new epoch sent after the old one is done");
    first_new = -1;
    foreach (sent_log[i]) if (sent_log[i].epoch == 32'h0000_0601 && first_new < 0) first_new = i;
    check(first_new >= 0 && sent_log[first_new].seq == 32'd0, "new epoch starts at 0");

    // Two renewals in a row abandon the oldest epoch
    current = "second renewal";
    prior = events[CNT_TT_ABANDON];
    write_epoch(32'h0000_0602);
    append(0, 400, stored);
    wait_sends(3000);
    check(count_sent(0, 0) == 7, "new epoch waits again");
    write_epoch(32'h0000_0603);
    append(0, 400, stored);
    wait_sends(3000);
    check(events[CNT_TT_ABANDON] - prior == 3, $sformatf(
          "three entries of the oldest epoch abandoned, %0d", events[CNT_TT_ABANDON] - prior));
    check(count_sent(0, 0) == 8 && sent_log[$].epoch == 32'h0000_0602,
          "entry of the now old epoch sent, the newest waits");
    stop_sends();
  endtask

  // Random acks and NAKs against the model, observed by tail NAKs
  task automatic case_random_spans();
    bit                          stored;
    bpdc_range_t [NumRanges-1:0] r;
    int                          high;
    int                          live_sent;
    int                          resends_prior;
    current = "random spans";
    restart(32'h0000_0700, 96);
    sched_on = 1;
    for (int i = 0; i < 100; i++) append(1, 234 + 8 * (i % 5), stored);
    wait_sends(20000);
    sched_on = 0;
    wait_sends(2000);
    for (int round = 0; round < 12; round++) begin
      high = $urandom_range(99);
      r    = '0;
      for (int k = 0; k < NumRanges; k++) begin
        r[k].offset = 8'($urandom_range(40));
        r[k].length = 8'($urandom_range(6));
      end
      ack_nak(1, 0, 32'h0000_0700, 32'(high), r, 0);
    end
    model_tail(1);
    live_sent = 0;
    foreach (ent[1][i]) live_sent += int'(ent[1][i].live && ent[1][i].sent);
    resends_prior = count_sent(1, 1);
    ack_nak(1, 1, 32'h0000_0700, 32'hffff_ffff, no_ranges(), 1);
    check_resends(1, resends_prior, live_sent, 40000, "tail NAK resends the live entries,");
  endtask

  // Ring space freed by acks at the tail is granted again
  task automatic case_ring_reclaim();
    bit stored;
    int prior;
    int skips_prior;
    current = "ring space reclaimed by acks";
    restart(32'h0000_0900, Entries);
    sched_on    = 1;
    prior       = events[CNT_TT_ABANDON];
    skips_prior = events[CNT_TT_BUF_FULL];
    append_many(0, 5, 9014);
    wait_sends(8000);
    check(count_sent(0, 0) == 5, $sformatf("five first sends, %0d", count_sent(0, 0)));

    // Four acked frames leave room for four more without an abandon
    ack_nak(0, 0, 32'h0000_0900, 32'd3, one_range(0, 4), 0);
    for (int i = 0; i < 4; i++) begin
      append(0, 9014, stored);
      check(stored, "stored in the reclaimed ring");
    end
    wait_sends(8000);
    check(abandons_m == 0, "model abandons nothing");
    check(events[CNT_TT_ABANDON] - prior == abandons_m, $sformatf(
          "abandons %0d want %0d", events[CNT_TT_ABANDON] - prior, abandons_m));
    check(events[CNT_TT_BUF_FULL] == skips_prior, "no skip after the acks");
    check(count_sent(0, 0) == 9, $sformatf("nine first sends, %0d", count_sent(0, 0)));
    stop_sends();
  endtask

  // One NAK range that wraps into the tail's own group marks entries on both
  // sides of the tail in one cycle. The second pass sends the NAK one cycle
  // later, so the offer alternation meets the marking in both phases.
  task automatic case_resend_order();
    int          first;
    int          resends;
    bit          ascending;
    logic [31:0] epoch;
    for (int phase = 0; phase < 2; phase++) begin
      current = $sformatf("resend order, phase %0d", phase);
      epoch   = 32'h0000_0A00 + 32'(phase);
      restart(epoch, Entries);
      sched_on = 1;

      // Tail at slot 10, entries 10 to 136 sent, the last nine in slots 0 to 8
      append_many(0, 10, 64);
      wait_sends(1000);
      ack_nak(0, 0, epoch, 32'd9, one_range(0, 10), 0);
      append_many(0, Entries - 1, 64);
      wait_sends(4000);
      check(count_sent(0, 0) == 9 + Entries, $sformatf("first sends %0d", count_sent(0, 0)));

      // Sequences 12 to 130
      first = sent_log.size();
      repeat (phase) @(posedge clk);
      ack_nak(0, 1, epoch, 32'd130, one_range(0, 119), 0);
      wait_sends(6000);
      resends = sent_log.size() - first;
      check(resends == 119, $sformatf("resends %0d want 119", resends));
      if (resends > 0) begin
        check(sent_log[first].seq == 32'd12, $sformatf(
              "oldest resent first, sequence %0d", sent_log[first].seq));
      end
      ascending = 1;
      for (int i = first + 1; i < sent_log.size(); i++) begin
        if (!sent_log[i].resend || sent_log[i].seq != sent_log[i-1].seq + 32'd1) ascending = 0;
      end
      check(ascending, "resends in sequence order");
      stop_sends();
    end
  endtask

  // M4 and M5 of the message model, the sender's half
  task automatic case_model_counterexamples();
    bit                          stored;
    bpdc_range_t [NumRanges-1:0] r;
    int                          resends_prior;
    current = "M4 ack far beyond the window";
    restart(32'h0000_0800, 16);
    send_many(0, 6, 300, 3000);
    r           = '0;
    r[0].length = 8'd255;
    ack_nak(0, 0, 32'h0000_0800, 32'h8000_0002, r, 0);
    ack_nak(0, 0, 32'h0000_0800, 32'h8000_0000, no_ranges(), 0);
    resends_prior = count_sent(0, 1);
    ack_nak(0, 1, 32'h0000_0800, 32'hffff_ffff, no_ranges(), 1);
    wait_sends(5000);
    check(count_sent(0, 1) - resends_prior == 6, $sformatf(
          "acks 2^31 away free nothing, %0d resends", count_sent(0, 1) - resends_prior));

    current = "M5 acks by data epoch";
    ack_nak(0, 0, 32'h0000_0800, 32'd5, one_range(0, 6), 0);
    wait_sends(500);
    write_epoch(32'h0000_0801);
    append(0, 300, stored);
    wait_sends(3000);
    check(sent_log[$].epoch == 32'h0000_0801 && sent_log[$].seq == 32'd0 && !sent_log[$].resend,
          "new epoch's sequence 0 sent");
    ack_nak(0, 0, 32'h0000_0800, 32'd0, no_ranges(), 0);
    expire(0);
    wait_sends(3000);
    check(sent_log[$].epoch == 32'h0000_0801 && sent_log[$].seq == 32'd0 && sent_log[$].resend,
          "an old-epoch ack of sequence 0 leaves the new entry 0 to the timeout");
    stop_sends();
  endtask

  // Acks at one per cycle fill the ack queue of four packets, the rest are
  // dropped and counted, and only the entries of the queued acks are freed
  task automatic case_ack_queue_full();
    bit stored;
    int drops;
    int drops_prior;
    int resends_prior;
    current = "ack queue full";
    restart(32'h0000_0900, Entries);
    sched_on = 1;
    for (int i = 0; i < 12; i++) begin
      append(0, 234, stored);
      check(stored, "entry stored");
    end
    wait_sends(6000);
    sched_on = 0;
    wait_sends(200);
    check(count_sent(0, 0) == 12, "twelve entries sent");

    drops_prior = events[CNT_TT_CTL_DROP];
    for (int i = 0; i < 12; i++) begin
      send_ctl(0, PTYPE_ACK, cfg_dest[0].settled_stream, ctl_epoch[0], ctl_seq_next[0],
               32'h0000_0900, ent[0][i].seq, no_ranges(), 1'b0);
      ctl_seq_next[0]++;
    end
    wait_sends(600);
    drops = events[CNT_TT_CTL_DROP] - drops_prior;
    check(drops > 0 && drops < 12, $sformatf("%0d of twelve acks dropped", drops));

    // The entries of the dropped acks stay live, and a tail NAK resends them
    resends_prior = count_sent(0, 1);
    send_ctl(0, PTYPE_NAK, cfg_dest[0].settled_stream, ctl_epoch[0], ctl_seq_next[0],
             32'h0000_0900, 32'hffff_ffff, no_ranges(), 1'b1);
    ctl_seq_next[0]++;
    check_resends(0, resends_prior, drops, 6000, "resends after the tail NAK");
  endtask

  // A resend offer held for a slot whose entry was given up must not come back
  // for the slot's next occupant
  task automatic case_reused_slot_resend();
    bit          stored;
    int          giveups;
    int          offered;
    int          wait_cycles;
    int unsigned newest;
    current = "resend offer of a reused slot";
    restart(32'h0000_0a00, Entries);
    @(negedge clk);
    cfg_tmr.giveup   = 8'd1;
    sched_class_mask = '{0, 1};
    sched_on         = 1;
    giveups          = events[CNT_TT_GIVEUP];

    // Entry 0 marked for resend and held untaken, then given up
    append(0, 64, stored);
    wait_sends(300);
    check(ent[0][0].sent, "entry 0 sent once");
    expire(0);
    wait_sends(20);
    check(offer_valid[0][0] && int'(offer_bytes[0][0]) == 64, "entry 0 offered for resend");
    expire(0);
    ent[0][0].live = 0;
    check(!offer_valid[0][0], "no resend offer after the give-up");

    // Entries 1 to 127 sent and given up without a resend request
    @(negedge clk);
    cfg_tmr.giveup = 8'd0;
    for (int i = 1; i < Entries; i++) begin
      append(0, 72, stored);
      wait_sends(200);
      check(ent[0][i].sent, $sformatf("entry %0d sent once", i));
      expire(0);
      ent[0][i].live = 0;
    end
    check(events[CNT_TT_GIVEUP] - giveups == Entries, $sformatf(
          "give-ups %0d want %0d", events[CNT_TT_GIVEUP] - giveups, Entries));

    // Entry 128 reuses slot 0, is sent and then marked for resend
    append(0, 72, stored);
    newest = Entries;
    check(stored && ent[0].size() == Entries + 1, "entry 128 stored");
    wait_sends(300);
    check(ent[0][newest].sent && !dut.g_dest[0].u_retx.rd_active_o, "entry 128 sent and read");
    sched_on = 0;
    wait_sends(20);
    @(negedge clk);
    cfg_tmr.giveup = 8'd8;
    tmr_exp_valid  = 1'b1;
    tmr_exp.kind   = TMR_RETX;
    tmr_exp.id     = TimerIdW'(0);
    @(posedge clk);
    #0.1;
    check(tmr_exp_ready, "expiry taken");
    tmr_exp_valid = 1'b0;

    // The first resend offer after the mark is taken. The take is driven a
    // little after the falling edge, where the scheduler clears it.
    wait_cycles = 0;
    @(negedge clk);
    while (!offer_valid[0][0] && wait_cycles < 40) begin
      @(negedge clk);
      wait_cycles++;
    end
    check(offer_valid[0][0], "entry 128 offered for resend");
    offered = int'(offer_bytes[0][0]);
    check(offered == ent[0][newest].bytes, $sformatf("offered length %0d want %0d", offered,
                                                       ent[0][newest].bytes));
    #0.2;
    take_valid = 1'b1;
    take_dest  = DestW'(0);
    take_class = 1'b0;
    @(posedge clk);
    #0.1;
    take_valid = 1'b0;
    check(int'(dut.g_dest[0].u_retx.u_read.fetch_addr_q) == int'(ent[0][newest].base), $sformatf(
          "read base %0d want %0d", dut.g_dest[0].u_retx.u_read.fetch_addr_q, ent[0][newest].base));
    read_frame(0, 1'b1, offered, cycles);
    check(sent_log[$].resend && sent_log[$].seq == ent[0][newest].seq, $sformatf(
          "resent sequence %0d want %0d", sent_log[$].seq, ent[0][newest].seq));

    @(negedge clk);
    sched_class_mask = '{1, 1};
    wait_sends(100);
  endtask

  // ===========================================================================
  // Cases: ring words, gather, prefetch and cut reads
  // ===========================================================================

  // Port events of destination 0's ring: a fetch held back by a write, an
  // append word and a read word in one cycle, and an abandon of the entry
  // being read while a fetch of it is on its way
  int port_waits = 0;
  int both_words = 0;
  int abandon_in_flight = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.g_dest[0].u_retx.u_read.wr_valid_q && dut.g_dest[0].u_retx.u_read.reading_q
          && !dut.g_dest[0].u_retx.u_read.cut_q && dut.g_dest[0].u_retx.u_read.fetch_left_q != 0
          && 32'(dut.g_dest[0].u_retx.u_read.prefetch_count)
             + 32'(dut.g_dest[0].u_retx.u_read.flight_q) < 4)
        port_waits++;
      if (app_valid[0] && rd_valid && rd_ready && take_dest == 0) both_words++;
      if (dut.g_dest[0].u_retx.walk_abandon && dut.g_dest[0].u_retx.reading
          && dut.g_dest[0].u_retx.read_slot_q == dut.g_dest[0].u_retx.drop[$clog2(Entries)-1:0]
          && dut.g_dest[0].u_retx.u_read.flight_q != 0)
        abandon_in_flight++;
    end
  end

  // Frames of every length modulo 32 bytes, each with a checksum in its held
  // header word, back to back
  task automatic case_lengths();
    bit stored;
    int bases[3] = '{64, 1024, 8985};
    int gaps_prior;
    int csum_prior;
    int sent_prior;
    current = "every length modulo 32 bytes";
    restart(32'h0000_0b00, Entries);
    rd_stall_pct = 0;
    sched_on     = 1;
    gaps_prior   = read_gaps;
    csum_prior   = csum_checked;
    foreach (bases[b]) begin
      for (int r = 0; r < 32; r++) begin
        append_frame(0, bases[b] + r, 1'b1, stored);
        check(stored, $sformatf("frame of %0d bytes stored", bases[b] + r));
      end
    end
    wait_sends(12000);
    sent_prior = count_sent(0, 0);
    check(csum_checked - csum_prior == sent_prior, $sformatf(
          "checksums checked %0d, first sends %0d", csum_checked - csum_prior, sent_prior));
    check(sent_prior >= 90, $sformatf("first sends %0d of 96", sent_prior));
    check(read_gaps == gaps_prior, $sformatf("%0d missing words inside frames",
                                             read_gaps - gaps_prior));
    stop_sends();
  endtask

  // Resends of the whole ring run while appends go on, for more than a lap
  task automatic case_ring_lap();
    int          gaps_prior;
    int          waits_prior;
    int          both_prior;
    int          cuts_prior;
    logic [31:0] first;
    current = "appends and resends over a ring lap";
    restart(32'h0000_0c00, Entries);
    rd_stall_pct = 0;
    sched_on     = 1;
    first        = ref_seq[0][1];
    append_many(0, 4, 4000);
    wait_sends(3000);
    gaps_prior  = read_gaps;
    waits_prior = port_waits;
    both_prior  = both_words;
    cuts_prior  = cuts_seen;
    fork
      begin
        append_many(0, 20, 4000);
      end
      begin
        repeat (14) begin
          ack_nak(0, 1, 32'h0000_0c00, first - 32'd1, no_ranges(), 1);
          wait_sends(1200);
        end
      end
    join
    wait_sends(20000);
    check(both_words - both_prior >= RingWords * 4, $sformatf(
          "cycles with an append word and a read word %0d, a lap is %0d",
          both_words - both_prior, RingWords * 4));
    check(port_waits > waits_prior, "a full gather register met a fetch");
    check(read_gaps == gaps_prior, $sformatf("%0d missing words inside frames",
                                             read_gaps - gaps_prior));
    check(events[CNT_TT_READ_CUT] >= cuts_seen - cuts_prior, "cut beats counted");
    stop_sends();
  endtask

  // The entry being resent is abandoned while a fetch of it is on its way
  task automatic case_abandon_in_flight();
    int cuts_prior;
    int cut_beats_prior;
    current = "abandon with a fetch in flight";
    restart(32'h0000_0d00, Entries);
    rd_stall_pct    = 50;
    sched_on        = 1;
    cuts_prior      = events[CNT_TT_READ_CUT];
    cut_beats_prior = cuts_seen;
    for (int round = 0; round < 6 && abandon_in_flight == 0; round++) begin
      fork
        begin
          append_many(0, 10, 9014);
        end
        begin
          repeat (12) begin
            expire(0);
            wait_sends(700);
          end
        end
      join
    end
    rd_stall_pct = 0;
    wait_sends(40000);
    // With a one-cycle read the walk's decision after a commit meets the
    // writes of the held words, which hold fetches back, so no fetch is in
    // flight there
    if (READ_LATENCY >= 2) begin
      check(abandon_in_flight > 0, "an entry abandoned with its fetch in flight");
    end else begin
      $display("abandon with a fetch in flight: not reached with a one-cycle read, not checked");
    end
    check(!dut.g_dest[0].u_retx.rd_active_o, "reads ended");
    check(cuts_seen - cut_beats_prior == events[CNT_TT_READ_CUT] - cuts_prior, $sformatf(
          "cut beats %0d, cuts counted %0d", cuts_seen - cut_beats_prior,
          events[CNT_TT_READ_CUT] - cuts_prior));
    stop_sends();
  endtask

  // The MAC holds a 9,000-byte resend with the ring at its reserve while the
  // appends go on. The read ends in one cut beat, counted once, and no word
  // of another frame is read.
  task automatic case_reserve_hold();
    bit          stored;
    int          cuts_prior;
    int          skips_prior;
    int          idx;
    int          beats;
    int          wait_cycles;
    bit          ok;
    logic [63:0] words[$];
    current = "resend held at the ring reserve";
    restart(32'h0000_0e00, Entries);
    rd_stall_pct = 0;
    sched_on     = 1;
    append_many(0, 7, 9014);
    wait_sends(12000);
    check(count_sent(0, 0) == 7, $sformatf("seven first sends, %0d", count_sent(0, 0)));
    sched_on = 0;
    wait_sends(20);

    // Resend of the oldest entry, taken by hand and held after 20 words
    expire(0);
    wait_cycles = 0;
    @(negedge clk);
    while (!offer_valid[0][0] && wait_cycles < 100) begin
      @(negedge clk);
      wait_cycles++;
    end
    check(offer_valid[0][0] && int'(offer_bytes[0][0]) == 9014, "9,014-byte resend offered");
    #0.2;
    take_valid = 1'b1;
    take_dest  = DestW'(0);
    take_class = 1'b0;
    @(posedge clk);
    #0.1;
    take_valid = 1'b0;
    beats      = 0;
    while (beats < 20) begin
      @(negedge clk);
      rd_ready = 1'b1;
      @(posedge clk);
      if (rd_valid) begin
        words.push_back(rd_data);
        check(!rd_cut, "no cut before the appends");
        beats++;
      end
    end
    @(negedge clk);
    rd_ready = 1'b0;
    idx = -1;
    foreach (ent[0][i]) if (ent[0][i].seq == words[0][31:0]) idx = i;
    check(idx >= 0, "held read is a stored entry");
    ok = (idx >= 0);
    foreach (words[k]) if (idx >= 0 && words[k] !== stored_word(ent[0][idx], k)) ok = 0;
    check(ok, "held read words match its entry");

    // Appends go on and cut the read
    cuts_prior  = events[CNT_TT_READ_CUT];
    skips_prior = events[CNT_TT_BUF_FULL];
    for (int i = 0; i < 6; i++) begin
      append(0, 9014, stored);
      check(stored, "append stored with the read held");
    end
    check(events[CNT_TT_BUF_FULL] == skips_prior, "no skip with the read held");
    check(events[CNT_TT_READ_CUT] - cuts_prior == 1, $sformatf(
          "cuts counted %0d want 1", events[CNT_TT_READ_CUT] - cuts_prior));

    // The MAC takes the next beat, which is the cut beat
    @(negedge clk);
    rd_ready    = 1'b1;
    wait_cycles = 0;
    @(posedge clk);
    while (!rd_valid && wait_cycles < 20) begin
      @(posedge clk);
      wait_cycles++;
    end
    check(rd_valid && rd_cut && rd_last && rd_keep == '0, "the held read ends in one cut beat");
    @(negedge clk);
    rd_ready = 1'b0;
    wait_sends(10);
    check(!dut.g_dest[0].u_retx.rd_active_o, "read ended at the cut beat");
    check(events[CNT_TT_READ_CUT] - cuts_prior == 1, "the cut is counted once");
    sched_on = 1;
    wait_sends(20000);
    stop_sends();
  endtask

  // A reset with the gather register half full leaves nothing to write
  task automatic case_reset_gather();
    bit            stored;
    bit            granted;
    bit            skipped;
    bpdc_seq_rsp_t rsp;
    current = "reset with the gather register half full";
    restart(32'h0000_0f00, Entries);
    request(0, 1'b1, granted, skipped, rsp);
    for (int wait_cycles = 0; !granted && wait_cycles < 4000; wait_cycles++) begin
      request(0, 1'b1, granted, skipped, rsp);
    end
    check(granted && !skipped, "settled grant");
    for (int k = HeldWords; k < HeldWords + 6; k++) begin
      @(negedge clk);
      app_valid    = '0;
      app_valid[0] = 1'b1;
      app_word[0]  = 11'(k);
      app_data[0]  = frame_word(0, rsp.epoch, rsp.seq, k);
    end
    @(negedge clk);
    app_valid = '0;
    check(dut.g_dest[0].u_retx.u_read.gather_open_q, "gather register half full");
    do_reset();
    check(!dut.g_dest[0].u_retx.u_read.gather_open_q && !dut.g_dest[0].u_retx.u_read.wr_valid_q
          && dut.g_dest[0].u_retx.u_read.flush_q == '0, "no write left after the reset");
    write_epoch(32'h0000_0f01);
    sched_on = 1;
    append_frame(0, 500, 1'b1, stored);
    append_frame(0, 333, 1'b1, stored);
    wait_sends(2000);
    check(count_sent(0, 0) == 2, $sformatf("both frames after the reset sent, %0d",
                                           count_sent(0, 0)));
    stop_sends();
  endtask

  // ===========================================================================
  // Cases: settled grant wait
  // ===========================================================================

  // Destination 1's center never acks, so its table holds live entries of
  // the first epoch. Two epoch writes then force them out one walk step at a
  // time, and grants of both destinations go on beside that walk.
  task automatic case_grant_forced_walk();
    bit stored;
    int events_prior;
    int model_prior;
    int skips_prior;
    int forced;
    current = "grants beside a forced walk";
    restart(32'h0000_1000, Entries);
    sched_on = 1;
    append_many(1, Entries + 8, 64);
    wait_sends(3000);
    write_epoch(32'h0000_1001);
    append_many(1, 4, 64);
    wait_sends(300);
    forced = 0;
    foreach (ent[1][i]) forced += int'(ent[1][i].live && ent[1][i].epoch == 32'h0000_1000);
    check(forced >= Entries - 8, $sformatf("%0d live entries of the first epoch", forced));

    events_prior = events[CNT_TT_ABANDON];
    model_prior  = abandons_m;
    skips_prior  = events[CNT_TT_BUF_FULL];
    write_epoch(32'h0000_1002);
    model_renew(1, 32'h0000_1000);
    clear_waits();
    for (int i = 0; i < 8; i++) begin
      append(1, 64 + 96 * (i % 3), stored);
      check(stored, "destination 1 stored beside the walk");
      append(1, 64, stored);
      check(stored, "destination 1 stored beside the walk");
      append(0, 234, stored);
      check(stored, "destination 0 stored beside the walk");
      append(0, 64, stored);
      check(stored, "destination 0 stored beside the walk");
    end
    check(beside_walk[1] > 0, $sformatf("%0d of %0d grants of destination 1 beside the walk",
                                        beside_walk[1], grants_timed[1]));
    check(wait_max[0] <= GrantWait && wait_max[1] <= GrantWait, $sformatf(
          "grant waits up to %0d and %0d cycles, bound %0d", wait_max[0], wait_max[1], GrantWait));
    $display("grants beside a forced walk of %0d entries: waits up to %0d (d0) and %0d (d1) cycles, %0d of %0d grants of d1 beside the walk",
             forced, wait_max[0], wait_max[1], beside_walk[1], grants_timed[1]);
    wait_sends(Entries * (READ_LATENCY + 2) + 2000);
    check(events[CNT_TT_BUF_FULL] == skips_prior, "no skip beside the walk");
    check(events[CNT_TT_ABANDON] - events_prior == abandons_m - model_prior, $sformatf(
          "abandons %0d want %0d", events[CNT_TT_ABANDON] - events_prior,
          abandons_m - model_prior));
    stop_sends();
  endtask

  // One ack frees 120 entries, and the tail passes them at one a cycle.
  // Grants of both destinations go on while it moves.
  task automatic case_grant_tail_run();
    bit          stored;
    int          skips_prior;
    int          abandons_prior;
    int          sent_prior;
    logic [31:0] high;
    current = "grants beside a long tail run";
    restart(32'h0000_1100, Entries);
    sched_on = 1;
    append_many(0, Entries - 8, 64);
    wait_sends(3000);
    check(count_sent(0, 0) == Entries - 8, $sformatf("first sends %0d", count_sent(0, 0)));

    high = ref_seq[0][1] - 32'd1;
    foreach (ent[0][i]) ent[0][i].live = 0;
    skips_prior    = events[CNT_TT_BUF_FULL];
    abandons_prior = events[CNT_TT_ABANDON];
    sent_prior     = count_sent(0, 0);
    send_ctl(0, PTYPE_ACK, cfg_dest[0].settled_stream, ctl_epoch[0], ctl_seq_next[0],
             32'h0000_1100, high, one_range(0, Entries - 8), 1'b0);
    ctl_seq_next[0]++;
    clear_waits();
    for (int i = 0; i < 4; i++) begin
      append(0, 64, stored);
      check(stored, "destination 0 stored beside the tail run");
      append(0, 64, stored);
      check(stored, "destination 0 stored beside the tail run");
      append(1, 64, stored);
      check(stored, "destination 1 stored beside the tail run");
      append(1, 64, stored);
      check(stored, "destination 1 stored beside the tail run");
    end
    check(beside_tail[0] > 0, $sformatf("%0d of %0d grants of destination 0 beside the tail run",
                                        beside_tail[0], grants_timed[0]));
    check(wait_max[0] <= GrantWait && wait_max[1] <= GrantWait, $sformatf(
          "grant waits up to %0d and %0d cycles, bound %0d", wait_max[0], wait_max[1], GrantWait));
    $display("grants beside a tail run of %0d entries: waits up to %0d (d0) and %0d (d1) cycles, %0d of %0d grants of d0 beside the tail run",
             Entries - 8, wait_max[0], wait_max[1], beside_tail[0], grants_timed[0]);
    wait_sends(3000);
    check(events[CNT_TT_BUF_FULL] == skips_prior, "no skip beside the tail run");
    check(events[CNT_TT_ABANDON] == abandons_prior, "nothing abandoned");
    check(count_sent(0, 0) - sent_prior == 8, $sformatf("the eight new entries sent, %0d",
                                                        count_sent(0, 0) - sent_prior));
    stop_sends();
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    rst_n = 1'b0;
    idle_inputs();
    tmr_arm_ready = 1'b1;
    cfg_glb       = '0;
    cfg_glb.tx_en = 1'b1;
    cfg_tmr       = '0;
    cfg_tmr.send_window  = 16'd64;
    cfg_tmr.retx_timeout = 24'(Timeout);
    cfg_tmr.giveup       = 8'd8;
    cfg_epoch     = '0;
    cfg_dest      = '0;
    for (int d = 0; d < NumDest; d++) begin
      cfg_dest[d].enable         = 1'b1;
      cfg_dest[d].rt_en          = 1'b1;
      cfg_dest[d].settled_en     = 1'b1;
      cfg_dest[d].rt_stream      = 16'h0100 + 16'(2 * d);
      cfg_dest[d].settled_stream = 16'h0101 + 16'(2 * d);
      ref_seq[d]                 = '{0, 0};
      ctl_seq_next[d]            = 1;
      ctl_epoch[d]               = 32'h7000_0000 + 32'(d);
    end

    // Reset, with a request and a control packet pending through it
    seq_req_valid = 1'b1;
    rxc_valid     = 1'b1;
    repeat (4) @(posedge clk);
    check(!seq_gnt && !rxc_ready, "nothing accepted in reset");
    @(negedge clk);
    rst_n = 1'b1;
    #0.5;
    check(!rxc_ready, "control not accepted resends_prior the first clock");
    idle_inputs();

    case_sequences();
    case_replay();
    case_window_and_acks();
    case_freed_after_queued();
    case_timeout_giveup();
    case_abandon();
    case_pinned_read();
    case_skip_runs();
    case_epoch_renewal();
    case_random_spans();
    case_model_counterexamples();
    case_ring_reclaim();
    case_resend_order();
    case_reused_slot_resend();
    case_ack_queue_full();
    case_ctl_queue_full();
    case_lengths();
    case_ring_lap();
    case_abandon_in_flight();
    case_reserve_hold();
    case_reset_gather();
    case_grant_forced_walk();
    case_grant_tail_run();

    current = "settled grant wait";
    check(late_grants == 0, $sformatf("%0d settled grants later than %0d cycles after the commit",
                                      late_grants, GrantWait));
    $display("settled grant wait: longest %0d cycles, in %s", wait_worst, wait_worst_case);

    current = "reset";
    @(negedge clk);
    seq_req_valid = 1'b1;
    seq_req       = '0;
    rst_n         = 1'b0;
    #0.5;
    check(!seq_gnt && !rxc_ready, "nothing accepted in reset");
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    #0.5;
    check(!seq_gnt, "no grant resends_prior the first clock after reset");
    @(posedge clk);
    #0.1;
    seq_req_valid = 1'b0;

    repeat (5) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "bpdc_tx_transport_tb failed");
    end
    $finish;
  end

endmodule
