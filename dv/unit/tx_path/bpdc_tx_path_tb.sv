// =============================================================================
// bpdc_tx_path_tb.sv : unit testbench of the transmit path
// =============================================================================

`timescale 1ns / 1ps

module bpdc_tx_path_tb;
  import bpdc_pkg::*;

  localparam realtime CorePeriod = 2.0833;
  localparam realtime MacPeriod = 6.4;
  localparam int unsigned LeadBudget = 480;
  localparam int unsigned BuilderFixed = 120;
  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam logic [31:0] Epoch = 32'hA5A5_0001;

  // ===========================================================================
  // Clocks, resets and the unit
  // ===========================================================================

  logic clk_core = 1'b0;
  logic clk_mac = 1'b0;
  logic rst_core_n = 1'b1;
  logic rst_mac_n = 1'b1;

  initial begin
    #0.1;
    rst_core_n = 1'b0;
    rst_mac_n  = 1'b0;
  end

  always #(CorePeriod / 2) clk_core = ~clk_core;
  always #(MacPeriod / 2) clk_mac = ~clk_mac;

  bpdc_cfg_glb_t                    cfg_glb;
  bpdc_cfg_net_t                    cfg_net;
  bpdc_cfg_dest_t     [NumDest-1:0] cfg_dest;
  logic                             rt_deadline = 1'b0;
  logic               [       23:0] rt_slack_ns = '1;
  logic                             seg_valid = 1'b0;
  logic                             seg_ready;
  bpdc_seg_beat_t                   seg_beat = '0;
  bpdc_seg_meta_t                   seg_meta = '0;
  logic                             seq_req_valid;
  bpdc_seq_req_t                    seq_req;
  logic                             seq_gnt;
  bpdc_seq_rsp_t                    seq_rsp;
  logic                             ctl_valid = 1'b0;
  logic                             ctl_ready;
  bpdc_ctl_pkt_t                    ctl_pkt = '0;
  logic                             htx_valid = 1'b0;
  logic                             htx_ready;
  bpdc_host_tx_beat_t               htx_beat = '0;
  logic                             seal_in_valid;
  logic                             seal_in_ready = 1'b1;
  bpdc_seal_beat_t                  seal_in_beat;
  bpdc_seal_ctx_t                   seal_in_ctx;
  logic                             seal_out_valid = 1'b0;
  logic                             seal_out_ready;
  bpdc_seal_beat_t                  seal_out_beat = '0;
  logic                             ctl_seal_valid;
  logic                             ctl_seal_ready = 1'b1;
  bit                               ctl_seal_allow = 1'b1;
  bpdc_thdr_t                       ctl_seal_hdr;
  bpdc_seal_ctx_t                   ctl_seal_ctx;
  logic                             ctl_tag_valid = 1'b0;
  logic                             ctl_tag_ready;
  bpdc_tstamp_t                     mac_time = '0;
  logic                             ets_valid;
  bpdc_egress_ts_t                  ets;
  logic                             tx_tvalid;
  logic               [  DataW-1:0] tx_tdata;
  logic               [  KeepW-1:0] tx_tkeep;
  logic                             tx_tlast;
  logic                             tx_tuser;
  logic                             tx_tready = 1'b1;
  logic               [ NumCnt-1:0] cnt_evt;
  logic               [ NumIrq-1:0] irq_evt;
  logic                             seq_skip = 1'b0;
  logic [NumDest-1:0]               app_valid;
  logic [NumDest-1:0][        10:0] app_word;
  logic [NumDest-1:0][   DataW-1:0] app_data;
  logic [NumDest-1:0]               app_done_valid;
  logic [NumDest-1:0][        13:0] app_done_bytes;
  logic [NumDest-1:0]               app_done_cancel;
  logic [NumDest-1:0][1:0]          ring_valid;
  logic [NumDest-1:0][1:0][   13:0] ring_bytes;
  logic                             take_valid;
  logic               [  DestW-1:0] take_dest;
  logic                             take_class;
  logic                             rd_valid;
  logic               [  DataW-1:0] rd_data;
  logic               [  KeepW-1:0] rd_keep;
  logic                             rd_last;
  logic                             rd_ready;
  logic [NumDest-1:0]               dest_sent;
  logic                             seg_sealed;
  logic                             seg_idle;
  logic                             ctl_hold = 1'b0;
  int                               held_offers = 0;

  bpdc_tx_path dut (
      .clk_core_i      (clk_core),
      .rst_core_n_i    (rst_core_n),
      .clk_mac_i       (clk_mac),
      .rst_mac_n_i     (rst_mac_n),
      .cfg_glb_i       (cfg_glb),
      .cfg_net_i       (cfg_net),
      .cfg_dest_i      (cfg_dest),
      .rt_deadline_i   (rt_deadline),
      .rt_slack_ns_i   (rt_slack_ns),
      .seg_valid_i     (seg_valid),
      .seg_ready_o     (seg_ready),
      .seg_beat_i      (seg_beat),
      .seg_meta_i      (seg_meta),
      .seg_idle_o      (seg_idle),
      .seg_sealed_o    (seg_sealed),
      .ctl_hold_i      (ctl_hold),
      .st_unbound_i    (1'b0),
      .seq_req_valid_o (seq_req_valid),
      .seq_req_o       (seq_req),
      .seq_gnt_i       (seq_gnt),
      .seq_rsp_i       (seq_rsp),
      .seq_skip_i      (seq_skip),
      .app_valid_o      (app_valid),
      .app_word_o       (app_word),
      .app_data_o       (app_data),
      .app_done_valid_o (app_done_valid),
      .app_done_bytes_o (app_done_bytes),
      .app_done_cancel_o(app_done_cancel),
      .ring_valid_i     (ring_valid),
      .ring_bytes_i     (ring_bytes),
      .take_valid_o     (take_valid),
      .take_dest_o      (take_dest),
      .take_class_o     (take_class),
      .rd_valid_i       (rd_valid),
      .rd_data_i        (rd_data),
      .rd_keep_i        (rd_keep),
      .rd_last_i        (rd_last),
      .rd_cut_i         (rd_cut),
      .rd_ready_o       (rd_ready),
      .ctl_valid_i     (ctl_valid),
      .ctl_ready_o     (ctl_ready),
      .ctl_pkt_i       (ctl_pkt),
      .htx_valid_i     (htx_valid),
      .htx_ready_o     (htx_ready),
      .htx_beat_i      (htx_beat),
      .seal_in_valid_o (seal_in_valid),
      .seal_in_ready_i (seal_in_ready),
      .seal_in_beat_o  (seal_in_beat),
      .seal_in_ctx_o   (seal_in_ctx),
      .seal_out_valid_i(seal_out_valid),
      .seal_out_ready_o(seal_out_ready),
      .seal_out_beat_i (seal_out_beat),
      .seal_out_fail_i (1'b0),
      .ctl_seal_valid_o(ctl_seal_valid),
      .ctl_seal_ready_i(ctl_seal_ready),
      .ctl_seal_hdr_o  (ctl_seal_hdr),
      .ctl_seal_ctx_o  (ctl_seal_ctx),
      .ctl_tag_valid_i (ctl_tag_valid),
      .ctl_tag_ready_o (ctl_tag_ready),
      .ctl_tag_i       ('0),
      .ctl_tag_fail_i  (1'b0),
      .mac_time_i      (mac_time),
      .ets_valid_o     (ets_valid),
      .ets_o           (ets),
      .tx_tvalid_o     (tx_tvalid),
      .tx_tdata_o      (tx_tdata),
      .tx_tkeep_o      (tx_tkeep),
      .tx_tlast_o      (tx_tlast),
      .tx_tuser_o      (tx_tuser),
      .tx_tready_i     (tx_tready),
      .dest_sent_o     (dest_sent),
      .cnt_evt_o       (cnt_evt),
      .irq_evt_o       (irq_evt)
  );

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  int passed = 0;
  int failed = 0;
  string phase = "reset";
  longint core_cycle = 0;
  int cnt[NumCnt];
  int irq[NumIrq];
  int cnt_dest_sent[NumDest];

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("FAIL %s", what);
    end
  endtask

  always @(posedge clk_core) begin
    core_cycle++;
    if (rst_core_n) begin
      for (int i = 0; i < NumCnt; i++) cnt[i] += int'(cnt_evt[i]);
      for (int i = 0; i < NumIrq; i++) irq[i] += int'(irq_evt[i]);
      for (int d = 0; d < NumDest; d++) cnt_dest_sent[d] += int'(dest_sent[d]);
    end
    if (core_cycle > WatchdogCycles) begin
      $error("FAIL watchdog in %s", phase);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "bpdc_tx_path_tb watchdog");
    end
  end

  // ===========================================================================
  // Deadline model
  // ===========================================================================

  realtime next_deadline = 1.0e9;
  // A deadline that is due while its close has not been taken reads zero
  bit      deadline_due = 1'b0;
  realtime last_deadline = 0.0;
  longint  deadline_cycle = 0;

  always @(negedge clk_core) begin
    realtime slack;
    rt_deadline = 1'b0;
    if ($realtime >= next_deadline) begin
      rt_deadline    = 1'b1;
      last_deadline  = next_deadline;
      deadline_cycle = core_cycle;
      next_deadline  = 1.0e9;
    end
    slack       = next_deadline - $realtime;
    rt_slack_ns = (slack > 16.0e6) ? 24'hFF_FFFF : 24'(int'(slack));
    if (deadline_due) rt_slack_ns = '0;
  end

  // ===========================================================================
  // Sequence allocation model
  // ===========================================================================

  logic [NumDest-1:0][31:0] seq_next;
  logic [NumDest-1:0][31:0] st_seq_next;
  bit   [NumDest-1:0]       last_settled;
  bit   [NumDest-1:0]       filling = '0;
  bit seq_enable = 1'b1;

  // The transport grants no settled sequence while that destination's
  // previous frame is still being written
  assign seq_gnt        = seq_req_valid && seq_enable && rst_core_n
                        && !(seq_req.settled && filling[seq_req.dest]);
  assign seq_rsp.stream = seq_req.settled ? cfg_dest[seq_req.dest].settled_stream
                                          : cfg_dest[seq_req.dest].rt_stream;
  assign seq_rsp.epoch  = Epoch;
  assign seq_rsp.seq    = seq_req.settled ? st_seq_next[seq_req.dest] : seq_next[seq_req.dest];

  always @(posedge clk_core) begin
    for (int d = 0; d < NumDest; d++) begin
      if (app_done_valid[d]) filling[d] <= 1'b0;
    end
    if (!rst_core_n) filling <= '0;
    if (seq_gnt) begin
      last_settled[seq_req.dest] <= seq_req.settled;
      if (seq_req.settled) filling[seq_req.dest] <= 1'b1;
      if (seq_req.settled) begin
        st_seq_next[seq_req.dest] <= st_seq_next[seq_req.dest] + 1;
      end else begin
        seq_next[seq_req.dest] <= seq_next[seq_req.dest] + 1;
      end
    end
  end

  always @(posedge clk_core) begin
    if (rst_core_n && ctl_hold && ctl_seal_valid) held_offers++;
  end

  // ===========================================================================
  // Settled segment reports
  // ===========================================================================

  // Each settled segment is reported once, in order, and only once every
  // copy that it takes has entered the sealer. Its copies are fixed at its
  // first word.
  bit granted_settled [$];
  int st_copies       [$];
  int st_taken = 0;
  int st_sealed = 0;
  int st_copies_in = 0;
  int st_copies_owed = 0;
  int st_report_errors = 0;

  always @(posedge clk_core) begin
    if (!rst_core_n) begin
      granted_settled.delete();
      st_copies.delete();
      st_copies_in   = 0;
      st_copies_owed = 0;
    end else begin
      if (seq_gnt) granted_settled.push_back(seq_req.settled);
      if (seal_in_valid && seal_in_ready && seal_in_beat.eop && granted_settled.size() != 0) begin
        if (granted_settled.pop_front()) st_copies_in++;
      end
      if (seg_valid && seg_ready && seg_beat.sop && seg_meta.settled) begin
        int copies;
        copies = 0;
        for (int d = 0; d < NumDest; d++) begin
          if (cfg_dest[d].enable && cfg_dest[d].settled_en && cfg_glb.tx_en) copies++;
        end
        st_copies.push_back(copies);
        st_taken++;
      end
      if (seg_sealed) begin
        st_sealed++;
        if (st_copies.size() == 0) begin
          st_report_errors++;
        end else begin
          st_copies_owed += st_copies.pop_front();
          if (st_copies_owed > st_copies_in) st_report_errors++;
        end
      end
    end
  end

  // ===========================================================================
  // Retransmit buffer model: stores each committed frame and offers it
  // ===========================================================================

  typedef struct {
    int          bytes;
    logic [63:0] words[$];
  } stored_t;

  logic    [63:0] fill_words [NumDest][int];
  stored_t        stored     [NumDest][$];
  int             first_next [NumDest];
  int             resend_q   [NumDest][$];
  bit             ring_on = 1'b1;
  bit             reading = 1'b0;
  int             read_dest;
  int             read_index;
  int             read_word;
  int             pop_dest = -1;
  // Word at which the transport cuts the next read, or -1
  int             cut_at = -1;
  logic           rd_cut;

  always_comb begin
    for (int d = 0; d < NumDest; d++) begin
      ring_valid[d][1] = ring_on && !reading && (first_next[d] < stored[d].size());
      ring_bytes[d][1] = (first_next[d] < stored[d].size()) ? 14'(stored[d][first_next[d]].bytes)
                                                            : 14'd0;
      ring_valid[d][0] = ring_on && !reading && (resend_q[d].size() != 0);
      ring_bytes[d][0] = (resend_q[d].size() != 0) ? 14'(stored[d][resend_q[d][0]].bytes) : 14'd0;
    end
  end

  assign rd_valid = reading;
  assign rd_cut   = reading && (read_word == cut_at);
  assign rd_data  = (reading && !rd_cut) ? stored[read_dest][read_index].words[read_word] : '0;
  assign rd_last  = reading && (rd_cut
                  || (read_word == stored[read_dest][read_index].words.size() - 1));
  assign rd_keep  = rd_cut ? 8'h00
                  : (rd_last && (stored[read_dest][read_index].bytes % 8 != 0))
                  ? 8'((1 << (stored[read_dest][read_index].bytes % 8)) - 1) : 8'hFF;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      reading <= 1'b0;
      for (int d = 0; d < NumDest; d++) begin
        fill_words[d].delete();
      end
    end else begin
      for (int d = 0; d < NumDest; d++) begin
        if (app_valid[d]) fill_words[d][int'(app_word[d])] = app_data[d];
        if (app_done_valid[d]) begin
          automatic stored_t f;
          f.bytes = int'(app_done_bytes[d]);
          for (int k = 0; k < (f.bytes + 7) / 8; k++) begin
            f.words.push_back(fill_words[d].exists(k) ? fill_words[d][k] : 64'hx);
          end
          fill_words[d].delete();
          check(!app_done_cancel[d], "no cancel from the path");
          stored[d].push_back(f);
        end
      end
      if (reading && rd_ready) begin
        if (rd_last) reading <= 1'b0;
        read_word <= read_word + 1;
      end
      if (take_valid) begin
        check(ring_valid[take_dest][take_class], "take of an offered frame");
        reading    <= 1'b1;
        read_dest  <= int'(take_dest);
        read_word  <= 0;
        if (take_class) begin
          read_index <= first_next[take_dest];
          first_next[take_dest] <= first_next[take_dest] + 1;
        end else begin
          read_index <= resend_q[take_dest][0];
          pop_dest = int'(take_dest);
        end
      end
    end
  end

  // The queue changes after the edge, so the offers seen at the take hold
  always @(negedge clk_core) begin
    if (pop_dest >= 0) begin
      void'(resend_q[pop_dest].pop_front());
      pop_dest = -1;
    end
  end

  // ===========================================================================
  // Control headers are taken at most one in CtlTakeSpacing cycles, as the
  // crypto unit's intake does, and get a zero tag ctl_tag_delay cycles after
  // they are taken, in the order taken
  int ctl_tag_delay = 40;
  localparam int CtlTakeSpacing = 7;

  longint ctl_tag_due[$];
  longint ctl_tag_now = 0;
  longint ctl_last_take = -100;

  // Driven on the falling edge, as the other inputs are
  always @(negedge clk_core) begin
    ctl_seal_ready <= ctl_seal_allow && (ctl_tag_now - ctl_last_take >= CtlTakeSpacing);
  end

  always @(posedge clk_core) begin
    ctl_tag_now++;
    if (!rst_core_n) begin
      ctl_tag_due.delete();
    end else begin
      if (ctl_tag_valid && ctl_tag_ready) begin
        void'(ctl_tag_due.pop_front());
      end
      if (ctl_seal_valid && ctl_seal_ready) begin
        ctl_tag_due.push_back(ctl_tag_now + ctl_tag_delay);
        ctl_last_take = ctl_tag_now;
      end
    end
    ctl_tag_valid <= ctl_tag_due.size() > 0 && ctl_tag_due[0] <= ctl_tag_now;
  end

  // Sealing model: words pass through, then a 16-byte zero tag
  // ===========================================================================

  bpdc_seal_beat_t        seal_q             [$];
  int                     seal_in_index = 0;
  logic            [15:0] seal_stream;
  bit                     seal_random = 1'b0;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      seal_q.delete();
      seal_out_valid <= 1'b0;
      seal_in_index = 0;
    end else begin
      if (!seal_out_valid || seal_out_ready) begin
        if (seal_q.size() != 0) begin
          bpdc_seal_beat_t next_beat;
          next_beat = seal_q.pop_front();
          seal_out_beat  <= next_beat;
          seal_out_valid <= 1'b1;
        end else begin
          seal_out_valid <= 1'b0;
        end
      end
      if (seal_in_valid && seal_in_ready) begin
        automatic bpdc_seal_beat_t beat = seal_in_beat;
        if (seal_in_index == 0) seal_stream = beat.data[47:32];
        if (beat.sop != (seal_in_index == 0) || beat.aad != (seal_in_index < 4)) begin
          failed++;
          $error("FAIL seal beat flags at word %0d", seal_in_index);
        end
        if (!seal_in_ctx.clear || seal_in_ctx.nonce[95:80] != seal_stream
            || seal_in_ctx.nonce[63:0] != {Epoch, (last_settled[seal_in_ctx.key_slot[0]]
                                                   ? st_seq_next[seal_in_ctx.key_slot[0]]
                                                   : seq_next[seal_in_ctx.key_slot[0]]) - 32'd1}
            || seal_in_ctx.key_slot[9:1] != 9'd256) begin
          failed++;
          $error("FAIL seal context");
        end
        seal_in_index++;
        if (beat.eop) begin
          beat.eop = 1'b0;
          seal_q.push_back(beat);
          seal_q.push_back('{data: 64'd0, sop: 1'b0, eop: 1'b0, aad: 1'b0});
          seal_q.push_back('{data: 64'd0, sop: 1'b0, eop: 1'b1, aad: 1'b0});
          seal_in_index = 0;
        end else begin
          seal_q.push_back(beat);
        end
      end
      seal_in_ready <= seal_random ? 1'($urandom_range(0, 3) != 0) : 1'b1;
    end
  end

  // ===========================================================================
  // MAC side model
  // ===========================================================================

  typedef struct {
    byte unsigned data[$];
    bit           user;
    realtime      t_first;
    realtime      t_end;
    longint       first_cycle;
    bpdc_tstamp_t stamp;
  } mac_frame_t;

  mac_frame_t                   frames                   [$];
  mac_frame_t                   cur;
  bit                           cur_open = 1'b0;
  int                           ready_mode = 0;
  int                           aborts_seen = 0;
  int                           starts_in_core_reset = 0;
  int                           valid_in_mac_reset = 0;
  bit                           abort_done = 1'b0;
  int                           valid_after_abort = 0;

  always @(posedge clk_mac) begin
    mac_time.ns <= mac_time.ns + 30'd6;
    if (!rst_mac_n) begin
      cur_open = 1'b0;
      if (tx_tvalid) valid_in_mac_reset++;
    end else begin
      if (!rst_core_n && abort_done && tx_tvalid) valid_after_abort++;
      if (tx_tvalid && tx_tready) begin
        if (!cur_open) begin
          cur.data.delete();
          cur.user        = 1'b0;
          cur.t_end       = 0.0;
          cur.t_first     = $realtime;
          cur.first_cycle = core_cycle;
          cur.stamp       = mac_time;
          cur_open        = 1'b1;
          if (!rst_core_n && !tx_tuser) starts_in_core_reset++;
        end
        for (int b = 0; b < KeepW; b++) begin
          if (tx_tkeep[b]) cur.data.push_back(tx_tdata[8*b+:8]);
        end
        if (tx_tlast) begin
          cur.user  = tx_tuser;
          cur.t_end = $realtime + MacPeriod;
          if (tx_tuser) begin
            aborts_seen++;
            if (!rst_core_n) abort_done = 1'b1;
          end
          frames.push_back(cur);
          cur_open = 1'b0;
        end
      end
    end
    case (ready_mode)
      0:       tx_tready <= 1'b1;
      1:       tx_tready <= 1'b0;
      default: tx_tready <= 1'($urandom_range(0, 1));
    endcase
  end

  // Egress stamps
  bpdc_egress_ts_t ets_q[$];

  always @(posedge clk_mac) begin
    if (rst_mac_n && ets_valid) ets_q.push_back(ets);
  end

  // ===========================================================================
  // Handshake monitors
  // ===========================================================================

  bit seg_fired = 1'b0;
  bit ctl_fired = 1'b0;
  bit htx_fired = 1'b0;

  always @(posedge clk_core) begin
    seg_fired <= seg_valid && seg_ready;
    ctl_fired <= ctl_valid && ctl_ready;
    htx_fired <= htx_valid && htx_ready;
    if (!rst_core_n && (seg_ready || ctl_ready || htx_ready || seal_out_ready)) begin
      failed++;
      $error("FAIL ready asserted in core reset");
    end
  end

  // ===========================================================================
  // Expected traffic
  // ===========================================================================

  typedef struct {
    int          records;
    bit          lead;
    bit          last;
    bit          settled;
    logic [15:0] first_stream;
  } seg_info_t;

  seg_info_t     seg_db         [int];
  bpdc_ctl_pkt_t ctl_db         [int];
  int            ctl_serial = 0;
  typedef byte unsigned bytes_t[$];
  bytes_t        htx_expect     [      $];
  bit            htx_expect_user[      $];
  logic   [31:0] last_seq       [NumDest];
  bytes_t        settled_seen   [NumDest][int];
  bit            seen_seq       [NumDest];

  function automatic logic [63:0] rec_word(input int slot, input int seg, input int i);
    return {16'(slot), 16'(seg), 16'(i), 16'hA55A ^ 16'(i * 7)};
  endfunction

  function automatic logic [7:0] seg_rate(input int slot);
    return 8'(10 + 7 * slot);
  endfunction

  function automatic int seg_key(input int slot, input int seg);
    return slot * 256 + seg;
  endfunction

  // ===========================================================================
  // Drivers
  // ===========================================================================

  // A gap percentage above zero leaves idle cycles between words, so the
  // sealer catches up with the builder
  task automatic send_segment(input int slot, input int seg, input int records, input bit lead,
                              input bit last, input bit settled = 1'b0, input int gap_pct = 0);
    int words = 16 * records;
    seg_db[seg_key(slot, seg)] = '{records, lead, last, settled, 16'(seg * 3)};
    for (int i = 0; i < words; i++) begin
      while (i != 0 && int'($urandom % 100) < gap_pct) begin
        seg_valid = 1'b0;
        @(negedge clk_core);
      end
      seg_valid             = 1'b1;
      seg_beat.data         = rec_word(slot, seg, i);
      seg_beat.sop          = (i == 0);
      seg_beat.eop          = (i == words - 1);
      // The description holds from the first word to the last
      seg_meta              = '0;
      seg_meta.settled      = settled;
      seg_meta.lead         = lead;
      seg_meta.last         = last;
      seg_meta.slot.sec     = 32'h5000 + 32'(slot);
      seg_meta.slot.ns      = NsW'(slot * 1000 + 7);
      seg_meta.slot.index   = 16'(slot);
      seg_meta.seg_index    = 16'(seg);
      seg_meta.first_stream = 16'(seg * 3);
      seg_meta.records      = RecCountW'(records);
      seg_meta.rate         = seg_rate(slot);
      do @(negedge clk_core); while (!seg_fired);
    end
    seg_valid = 1'b0;
  endtask

  task automatic send_ctl(input bit ipv6, input bpdc_ptype_e ptype = PTYPE_ACK);
    bpdc_ctl_pkt_t pkt = '0;
    ctl_serial++;
    pkt.hdr.version = ThdrVersion;
    pkt.hdr.ptype = ptype;
    pkt.hdr.stream = 16'(ctl_serial % 300);
    pkt.hdr.count = 8'd0;
    pkt.hdr.epoch = Epoch;
    pkt.hdr.seq = 32'(ctl_serial);
    pkt.hdr.ack_epoch = 32'h1357_9BDF;
    pkt.hdr.ack_high = 32'(ctl_serial * 1000);
    pkt.hdr.ranges = {$urandom, $urandom};
    pkt.peer.ipv6 = ipv6;
    pkt.peer.mac = 48'h0200_0000_1000 + 48'(ctl_serial);
    pkt.peer.ip       = ipv6 ? {96'hfd00_0000_0000_0000_0000_0000, 32'(ctl_serial)}
                             : {96'd0, 32'h0A01_0000 + 32'(ctl_serial)};
    pkt.peer.port = 16'h7000 + 16'(ctl_serial);
    ctl_db[ctl_serial] = pkt;
    ctl_valid = 1'b1;
    ctl_pkt = pkt;
    do @(negedge clk_core); while (!ctl_fired);
    ctl_valid = 1'b0;
  endtask

  // Host frame in the MAC's lane order
  task automatic send_htx(input bytes_t frame, input bpdc_hclass_e hclass);
    int beats = (frame.size() + 7) / 8;
    htx_expect.push_back(frame);
    for (int i = 0; i < beats; i++) begin
      htx_valid = 1'b1;
      htx_beat  = host_beat(frame, i, hclass);
      do @(negedge clk_core); while (!htx_fired);
    end
    htx_valid = 1'b0;
  endtask

`include "bpdc_tx_host_harness.svh"

  // PTP frame: kind 0 layer 2, 4 over IPv4, 6 over IPv6
  function automatic bytes_t ptp_frame(input int kind, input int msg_type, input int seq_id,
                                       input int dport = 319);
    bytes_t f;
    int ptp_at;
    for (int i = 0; i < 6; i++) f.push_back(8'h01);
    for (int i = 0; i < 6; i++) f.push_back(8'h02);
    if (kind == 0) begin
      f.push_back(8'h88);
      f.push_back(8'hF7);
    end else if (kind == 4) begin
      f.push_back(8'h08);
      f.push_back(8'h00);
      f.push_back(8'h45);
      repeat (8) f.push_back(8'h00);
      f.push_back(8'd17);
      repeat (10) f.push_back(8'h00);
      f.push_back(8'h01);
      f.push_back(8'h3F);
      f.push_back(8'(dport >> 8));
      f.push_back(8'(dport));
      repeat (4) f.push_back(8'h00);
    end else begin
      f.push_back(8'h86);
      f.push_back(8'hDD);
      f.push_back(8'h60);
      repeat (5) f.push_back(8'h00);
      f.push_back(8'd17);
      f.push_back(8'd1);
      repeat (32) f.push_back(8'h00);
      f.push_back(8'h01);
      f.push_back(8'h3F);
      f.push_back(8'(dport >> 8));
      f.push_back(8'(dport));
      repeat (4) f.push_back(8'h00);
    end
    ptp_at = f.size();
    for (int i = 0; i < 44; i++) f.push_back(8'h00);
    f[ptp_at]    = 8'(msg_type);
    f[ptp_at+1]  = 8'h02;
    f[ptp_at+30] = 8'(seq_id >> 8);
    f[ptp_at+31] = 8'(seq_id);
    return f;
  endfunction

  // ===========================================================================
  // Frame checker, written from the frame format
  // ===========================================================================

  function automatic int sum16(input bytes_t b, input int from, input int len);
    int sum = 0;
    for (int i = 0; i < len; i += 2) begin
      sum += (int'(b[from+i]) << 8) | ((i + 1 < len) ? int'(b[from+i+1]) : 0);
    end
    return sum;
  endfunction

  function automatic int fold(input int sum);
    while (sum > 16'hFFFF) sum = (sum & 16'hFFFF) + (sum >> 16);
    return sum;
  endfunction

  function automatic int field(input bytes_t b, input int at, input int len);
    int v = 0;
    for (int i = 0; i < len; i++) v = (v << 8) | int'(b[at+i]);
    return v;
  endfunction

  function automatic bit same_bytes(input bytes_t b, input int at, input logic [127:0] value,
                                    input int len);
    for (int i = 0; i < len; i++) begin
      if (b[at+i] != value[8*(len-1-i)+:8]) return 1'b0;
    end
    return 1'b1;
  endfunction

  typedef struct {
    int kind;  // 0 real-time, 1 control, 2 host or PTP, 3 settled
    int dest;
    int key;
    bit lead;
    int seq;
    bit nak;
    realtime t_first;
    realtime t_end;
  } frame_id_t;

  // Checks the Ethernet, IP and UDP layers against the sender and peer;
  // returns the UDP payload offset
  task automatic check_ip_udp(input bytes_t b, input bpdc_peer_t peer, input logic [15:0] sport,
                              input string tag, output int pay_at);
    int ip_at = 14;
    int udp_at;
    int udp_len;
    int sum;
    check(same_bytes(b, 0, 128'(peer.mac), 6), {tag, " destination MAC"});
    check(same_bytes(b, 6, 128'(cfg_net.mac), 6), {tag, " source MAC"});
    if (!peer.ipv6) begin
      check(field(b, 12, 2) == 16'h0800, {tag, " EtherType IPv4"});
      check(b[14] == 8'h45 && b[15] == 8'h00, {tag, " IPv4 version, IHL, TOS"});
      check(field(b, 16, 2) == b.size() - 14, {tag, " IPv4 total length"});
      check(field(b, 18, 4) == 32'h0000_4000, {tag, " IPv4 identification and DF"});
      check(b[22] == 8'd64 && b[23] == 8'd17, {tag, " IPv4 TTL and protocol"});
      check(fold(sum16(b, 14, 20)) == 16'hFFFF, {tag, " IPv4 header checksum"});
      check(same_bytes(b, 26, 128'(cfg_net.ip4), 4), {tag, " IPv4 source"});
      check(same_bytes(b, 30, 128'(peer.ip[31:0]), 4), {tag, " IPv4 destination"});
      udp_at = 34;
    end else begin
      check(field(b, 12, 2) == 16'h86DD, {tag, " EtherType IPv6"});
      check(field(b, 14, 4) == 32'h6000_0000, {tag, " IPv6 version and flow"});
      check(field(b, 18, 2) == b.size() - 54, {tag, " IPv6 payload length"});
      check(b[20] == 8'd17 && b[21] == 8'd64, {tag, " IPv6 next header and hop limit"});
      check(same_bytes(b, 22, cfg_net.ip6, 16), {tag, " IPv6 source"});
      check(same_bytes(b, 38, peer.ip, 16), {tag, " IPv6 destination"});
      udp_at = 54;
    end
    udp_len = b.size() - udp_at;
    check(field(b, udp_at, 2) == sport, {tag, " UDP source port"});
    check(field(b, udp_at + 2, 2) == peer.port, {tag, " UDP destination port"});
    check(field(b, udp_at + 4, 2) == udp_len, {tag, " UDP length"});
    check(field(b, udp_at + 6, 2) != 0, {tag, " UDP checksum present"});
    if (!peer.ipv6) begin
      sum = sum16(b, 26, 8);
    end else begin
      sum = sum16(b, 22, 32);
    end
    sum += 17 + udp_len + sum16(b, udp_at, udp_len);
    check(fold(sum) == 16'hFFFF, {tag, " UDP checksum"});
    pay_at = udp_at + 8;
  endtask

  task automatic check_frame(input mac_frame_t f, output frame_id_t id);
    bytes_t b = f.data;
    int     sport;
    int     pay_at;
    string  tag;
    bit     is_udp;
    id = '{kind: 2, dest: 0, key: 0, lead: 0, seq: 0, nak: 0, t_first: 0.0, t_end: 0.0};
    is_udp = (b.size() > 42) && ((field(b, 12, 2) == 16'h0800 && b[23] == 8'd17) ||
                                 (field(b, 12, 2) == 16'h86DD && b[20] == 8'd17));
    if (is_udp) begin
      automatic int udp_at = (field(b, 12, 2) == 16'h0800) ? 34 : 54;
      sport = field(b, udp_at, 2);
      if (sport == cfg_net.port) id.kind = 1;
      for (int d = 0; d < NumDest; d++) begin
        if (sport == cfg_dest[d].src_port) begin
          id.kind = 0;
          id.dest = d;
        end
      end
    end

    if (id.kind == 2) begin
      bytes_t want;
      if (htx_expect.size() == 0) begin
        check(1'b0, "unexpected host frame");
        return;
      end
      want = htx_expect.pop_front();
      check(b == want, $sformatf("host frame bytes (%0d vs %0d)", b.size(), want.size()));
      id.key = (field(b, 12, 2) == 16'h88B5) ? field(b, 14, 2) : -1;
      return;
    end

    if (id.kind == 1) begin
      bpdc_ctl_pkt_t pkt;
      int key;
      key    = field(b, (field(b, 12, 2) == 16'h0800 ? 42 : 62) + 12, 4);
      id.key = key;
      if (!ctl_db.exists(key)) begin
        check(1'b0, "unknown control packet");
        return;
      end
      pkt = ctl_db[key];
      id.nak = (pkt.hdr.ptype == PTYPE_NAK);
      tag = $sformatf("control %0d", key);
      check_ip_udp(b, pkt.peer, cfg_net.port, tag, pay_at);
      check(b.size() == pay_at + 48, {tag, " length"});
      check(same_bytes(b, pay_at, pkt.hdr[255:128], 16) && same_bytes(
            b, pay_at + 16, pkt.hdr[127:0], 16), {tag, " header"});
      check(same_bytes(b, pay_at + 32, 128'd0, 16), {tag, " zero tag"});
      ctl_db.delete(key);
      return;
    end

    begin
      automatic int d = id.dest;
      int slot;
      int seg;
      int records;
      int seq;
      seg_info_t info;
      bit settled;
      tag = $sformatf("data d%0d", d);
      check_ip_udp(b, cfg_dest[d].peer, cfg_dest[d].src_port, tag, pay_at);
      settled = (field(b, pay_at + 2, 2) == cfg_dest[d].settled_stream);
      if (settled) id.kind = 3;
      slot   = field(b, pay_at + 46, 2);
      seg    = field(b, pay_at + 40, 2);
      id.key = seg_key(slot, seg);
      if (!seg_db.exists(id.key)) begin
        check(1'b0, {tag, " unknown segment"});
        return;
      end
      info    = seg_db[id.key];
      id.lead = info.lead;
      records = info.records;
      tag     = $sformatf("%s d%0d slot %0d seg %0d", settled ? "settled" : "real-time", d, slot,
                          seg);
      check(info.settled == settled, {tag, " stream of its kind"});
      check(b.size() == pay_at + 32 + 16 + 128 * records + 16, {tag, " length"});
      check(b[pay_at] == ThdrVersion && b[pay_at+1] == PTYPE_DATA, {tag, " version and type"});
      check(field(b, pay_at + 2, 2) == (settled ? cfg_dest[d].settled_stream
                                                : cfg_dest[d].rt_stream), {tag, " stream"});
      check(b[pay_at+4] == 8'h09, {tag, " flags clear and outbound"});
      check(b[pay_at+5] == 8'(records), {tag, " count"});
      check(field(b, pay_at + 6, 2) == 16 + 128 * records, {tag, " transport length"});
      check(field(b, pay_at + 8, 4) == Epoch, {tag, " epoch"});
      seq = field(b, pay_at + 12, 4);
      id.seq = seq;
      if (settled) begin
        check(32'(seq) < st_seq_next[d], {tag, " settled sequence was granted"});
        if (settled_seen[d].exists(seq)) begin
          check(b == settled_seen[d][seq], {tag, " resend identical to the first send"});
        end else begin
          settled_seen[d][seq] = b;
        end
      end else begin
        check(!seen_seq[d] || (32'(seq) - last_seq[d]) inside {[1 : 32'h7FFF_FFFF]}, {
              tag, " sequence increases"});
        check(32'(seq) < seq_next[d], {tag, " sequence was granted"});
        seen_seq[d] = 1'b1;
        last_seq[d] = 32'(seq);
      end
      check(same_bytes(b, pay_at + 16, 128'd0, 16), {tag, " ack fields zero"});
      check(field(b, pay_at + 32, 4) == 32'h5000 + slot, {tag, " slot seconds"});
      check(field(b, pay_at + 36, 4) == slot * 1000 + 7, {tag, " slot nanoseconds"});
      check(field(b, pay_at + 42, 2) == info.first_stream, {tag, " first stream"});
      check(b[pay_at+44] == seg_rate(slot), {tag, " rate"});
      check(b[pay_at+45] == 8'(info.last), {tag, " last flag"});
      for (int i = 0; i < 16 * records; i++) begin
        if (!same_bytes(b, pay_at + 48 + 8 * i, 128'(rec_word(slot, seg, i)), 8)) begin
          check(1'b0, $sformatf("%s record word %0d", tag, i));
          break;
        end
        if (i == 16 * records - 1) passed++;
      end
      check(same_bytes(b, b.size() - 16, 128'd0, 16), {tag, " tag"});
    end
  endtask

  // Frames that left while the wire guard applied must end before the deadline
  bit guard_check = 1'b0;
  int guard_errors = 0;
  realtime guard_latest = 0.0;
  int guard_count = 0;
  realtime host_start = 0.0;
  realtime guard_deadline = 1.0e9;

  task automatic wait_frames(input int count, input string what, input int limit = 200000);
    int waited = 0;
    // Drivers change inputs on the falling edge only
    while (frames.size() < count && waited < limit) begin
      @(negedge clk_core);
      waited++;
    end
    @(negedge clk_core);
    check(frames.size() >= count, $sformatf("%s: %0d of %0d frames", what, frames.size(), count));
  endtask

  task automatic take_frames(input int count, input string what, output frame_id_t ids[$]);
    ids.delete();
    wait_frames(count, what);
    for (int i = 0; i < count && frames.size() != 0; i++) begin
      automatic mac_frame_t f = frames.pop_front();
      frame_id_t id;
      if (f.user) begin
        check(1'b0, {what, ": aborted frame"});
        continue;
      end
      check_frame(f, id);
      id.t_first = f.t_first;
      id.t_end   = f.t_end;
      if ($test$plusargs("trace")) begin
        $display("%s: frame kind %0d dest %0d key %0d, %0d bytes, %0t to %0t", what, id.kind,
                 id.dest, id.key, f.data.size(), f.t_first, f.t_end);
      end
      if (id.kind == 2) host_start = f.t_first;
      if (guard_check && f.t_first < guard_deadline && f.t_first > guard_latest) begin
        guard_latest = f.t_first;
      end
      if (guard_check && f.t_first < guard_deadline && !(id.kind == 0 && id.lead)) begin
        if (f.t_end + 24 * 0.8 > guard_deadline) begin
          guard_errors++;
          $display("guard: kind %0d key %0d from %0t to %0t, deadline %0t", id.kind, id.key,
                   f.t_first, f.t_end, guard_deadline);
        end
      end
      ids.push_back(id);
    end
  endtask

  task automatic idle_core(input int cycles);
    repeat (cycles) @(negedge clk_core);
  endtask

  // One host or PTP frame queued with the deadline a given spare time past
  // the guard's bound for that frame, followed by the lead of the slot. A
  // frame that fits leaves before the deadline and one that does not
  // leaves after both leads.
  task automatic guard_case(input bytes_t frame, input bpdc_hclass_e hclass, input realtime spare,
                            input int slot, input string what);
    frame_id_t ids[$];
    int        wire_bytes;
    realtime   bound;
    bit        fits;
    wire_bytes     = (frame.size() < 60) ? 60 : frame.size();
    bound          = (wire_bytes + 224) * 0.8;
    fits           = (spare > 0.0);
    guard_errors   = 0;
    host_start     = 0.0;
    next_deadline  = $realtime + bound + spare;
    guard_deadline = next_deadline;
    fork
      send_htx(frame, hclass);
      begin
        @(posedge rt_deadline);
        repeat (BuilderFixed) @(negedge clk_core);
        send_segment(slot, 0, 4, 1'b1, 1'b0);
      end
    join
    take_frames(3, what, ids);
    check(guard_errors == 0, $sformatf("%s: no frame overlaps the deadline", what));
    if (ids.size() != 3) return;
    if (fits) begin
      check(ids[0].kind == 2 && host_start < guard_deadline, $sformatf(
            "%s: sent ahead of the deadline with %0.0f ns to spare", what, spare));
    end else begin
      check(ids[2].kind == 2 && host_start >= guard_deadline, $sformatf(
            "%s: held past the deadline, %0.0f ns short", what, -spare));
    end
    for (int i = 0; i < 3; i++) begin
      if (ids[i].kind == 0) begin
        check(ids[i].lead && (ids[i].t_first - guard_deadline) / CorePeriod <= LeadBudget,
              $sformatf("%s: lead to d%0d within %0d cycles (%0.0f)", what, ids[i].dest,
                        LeadBudget, (ids[i].t_first - guard_deadline) / CorePeriod));
      end
    end
  endtask

  // ===========================================================================
  // Configuration
  // ===========================================================================

  task automatic configure(input bit dest0_ipv6, input bit dest1_ipv6);
    cfg_glb       = '0;
    cfg_glb.tx_en = 1'b1;
    cfg_glb.clear_en = 1'b1;
    cfg_net.mac   = 48'h0200_0000_0001;
    cfg_net.ip4   = 32'h0A00_0001;
    cfg_net.ip6   = 128'hfd00_0000_0000_0000_0000_0000_0000_0001;
    cfg_net.port  = 16'h5000;
    for (int d = 0; d < NumDest; d++) begin
      cfg_dest[d] = '0;
      cfg_dest[d].enable = 1'b1;
      cfg_dest[d].rt_en = 1'b1;
      cfg_dest[d].settled_en = 1'b1;
      cfg_dest[d].peer.ipv6 = (d == 0) ? dest0_ipv6 : dest1_ipv6;
      cfg_dest[d].peer.mac = 48'h0200_0000_00A0 + 48'(16 * d);
      cfg_dest[d].peer.ip        = cfg_dest[d].peer.ipv6
                                 ? 128'hfd00_0000_0000_0000_0000_0000_0000_00A0 + 128'(16 * d)
                                 : 128'h0A00_00A0 + 128'(16 * d);
      cfg_dest[d].peer.port = 16'h6000 + 16'(d);
      cfg_dest[d].src_port = 16'h5100 + 16'(d);
      cfg_dest[d].rt_stream = 16'h0010 + 16'(2 * d);
      cfg_dest[d].settled_stream = 16'h0011 + 16'(2 * d);
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    frame_id_t ids  [     $];
    int        prior[NumCnt];
    longint    lat0;
    longint    lat1;
    int        slot;

    configure(1'b0, 1'b1);
    seq_next = '0;
    st_seq_next = '0;
    for (int d = 0; d < NumDest; d++) begin
      stored[d].delete();
      resend_q[d].delete();
      first_next[d] = 0;
    end
    for (int d = 0; d < NumDest; d++) seen_seq[d] = 1'b0;

    // -------------------------------------------------------------------------
    // Reset, and an access in the first cycle after it
    // -------------------------------------------------------------------------
    phase = "reset, and an access in the first cycle after it";
    repeat (10) @(negedge clk_core);
    rst_mac_n = 1'b1;
    repeat (4) @(negedge clk_core);
    rst_core_n = 1'b1;
    fork
      send_ctl(1'b0);
      send_segment(1, 0, 2, 1'b0, 1'b0);
      send_htx(host_frame(1, 64), HCLASS_HOST);
    join
    take_frames(4, "first cycle after reset", ids);
    check(ids.size() == 4, "frames after reset");

    // -------------------------------------------------------------------------
    // Lead segments after a deadline, IPv4 primary and IPv6 backup
    // -------------------------------------------------------------------------
    phase = "lead segments after a deadline, ipv4 primary and ipv6 backup";
    guard_check    = 1'b1;
    next_deadline  = $realtime + 2000.0;
    guard_deadline = next_deadline;
    @(posedge rt_deadline);
    repeat (BuilderFixed) @(negedge clk_core);
    send_segment(2, 0, 4, 1'b1, 1'b0);
    send_segment(2, 1, 10, 1'b0, 1'b0);
    send_segment(2, 2, 69, 1'b0, 1'b1);
    take_frames(6, "lead", ids);
    if (ids.size() == 6) begin
      check(ids[0].kind == 0 && ids[0].dest == 0 && ids[0].key == seg_key(2, 0),
            "lead to primary first");
      check(ids[1].kind == 0 && ids[1].dest == 1 && ids[1].key == seg_key(2, 0),
            "lead to backup second");
      check(ids[2].key == seg_key(2, 1) && ids[3].key == seg_key(2, 1),
            "second segment after leads");
      check(ids[4].key == seg_key(2, 2) && ids[5].key == seg_key(2, 2), "third segment");
    end

    // Latency of each lead, repeated with the families swapped
    for (int round = 0; round < 3; round++) begin
      automatic longint first0 = 0;
      automatic longint first1 = 0;
      automatic int lead_records = (round == 2) ? 3 : 4;
      configure(round == 0, round == 1);
      idle_core(40);
      next_deadline  = $realtime + 1000.0;
      guard_deadline = next_deadline;
      @(posedge rt_deadline);
      repeat (BuilderFixed) @(negedge clk_core);
      send_segment(3 + round, 0, lead_records, 1'b1, 1'b1);
      wait_frames(2, "lead latency");
      if (frames.size() >= 2) begin
        first0 = frames[0].first_cycle;
        first1 = frames[1].first_cycle;
      end
      take_frames(2, "lead latency", ids);
      lat0 = first0 - deadline_cycle;
      lat1 = first1 - deadline_cycle;
      $display("lead latency, %0d records, round %0d: primary %0d, backup %0d core cycles",
               lead_records, round, lat0, lat1);
      check(lat0 <= LeadBudget, $sformatf("primary lead within %0d cycles (%0d)", LeadBudget, lat0
            ));
      check(lat1 <= LeadBudget, $sformatf("backup lead within %0d cycles (%0d)", LeadBudget, lat1));
    end
    configure(1'b0, 1'b1);

    // -------------------------------------------------------------------------
    // Scheduler priorities
    // -------------------------------------------------------------------------
    phase = "scheduler priorities";
    guard_check = 1'b0;
    send_htx(ptp_frame(0, 2, 7), HCLASS_PTP);
    send_htx(host_frame(2, 80), HCLASS_HOST);
    take_frames(2, "share reset", ids);
    ready_mode = 1;
    fork
      begin
        send_htx(host_frame(3, 400), HCLASS_HOST);
        send_htx(host_frame(4, 100), HCLASS_HOST);
      end
    join_none
    idle_core(50);
    fork
      send_segment(6, 9, 3, 1'b0, 1'b0);
      send_ctl(1'b1);
    join
    idle_core(300);
    ready_mode = 0;
    wait fork;
    take_frames(5, "priorities", ids);
    if (ids.size() == 5) begin
      check(ids[0].kind == 2, "stalled host frame first");
      check(ids[1].kind == 1, "control before real-time");
      check(ids[2].kind == 0 && ids[3].kind == 0, "real-time before host");
      check(ids[4].kind == 2, "host frame last");
    end

    // -------------------------------------------------------------------------
    // One frame in sixteen for PTP and for host frames
    // -------------------------------------------------------------------------
    phase = "one frame in sixteen for ptp and for host frames";
    begin
      int ptp_at[$];
      int host_at[$];
      automatic int total = 0;
      fork
        begin
          for (int i = 0; i < 60; i++) send_ctl(1'(i % 2));
        end
        begin
          idle_core(30);
          for (int i = 0; i < 3; i++) begin
            send_htx(ptp_frame(0, 9, 100 + i), HCLASS_PTP);
            send_htx(host_frame(10 + i, 70), HCLASS_HOST);
          end
        end
      join
      take_frames(66, "shares", ids);
      foreach (ids[i]) begin
        if (ids[i].kind == 2 && ids[i].key >= 0) host_at.push_back(i);
        else if (ids[i].kind == 2) ptp_at.push_back(i);
      end
      check(ptp_at.size() == 3 && host_at.size() == 3, "all shared frames sent");
      for (int i = 1; i < ptp_at.size(); i++) begin
        check(ptp_at[i] - ptp_at[i-1] <= 16, $sformatf("PTP gap %0d", ptp_at[i] - ptp_at[i-1]));
      end
      for (int i = 1; i < host_at.size(); i++) begin
        check(host_at[i] - host_at[i-1] <= 16, $sformatf("host gap %0d", host_at[i] - host_at[i-1]
              ));
      end
      check(ptp_at.size() != 0 && ptp_at[0] <= 16, "first PTP frame within sixteen");
    end

    // -------------------------------------------------------------------------
    // Control packets in the order handed over, acks ahead of later NAKs
    // -------------------------------------------------------------------------
    phase = "acks and naks sealed in the order handed over";
    begin
      automatic int keys[$];
      automatic int pos[int];
      // The sealer is busy, as with a long data packet, while three acks and
      // then two NAKs are handed over. The first ack is already offered.
      ctl_seal_allow = 1'b0;
      for (int i = 0; i < 3; i++) begin
        send_ctl(1'(i % 2), PTYPE_ACK);
        keys.push_back(ctl_serial);
      end
      for (int i = 0; i < 2; i++) begin
        send_ctl(1'(i % 2), PTYPE_NAK);
        keys.push_back(ctl_serial);
      end
      idle_core(100);
      ctl_seal_allow = 1'b1;
      take_frames(5, "handover order", ids);
      foreach (ids[i]) pos[ids[i].key] = i;
      check(pos.size() == 5, "all five sent");
      if (pos.size() == 5) begin
        foreach (keys[i]) begin
          check(pos[keys[i]] == i, $sformatf("%s handed over as packet %0d left as frame %0d",
                                             i < 3 ? "ack" : "NAK", i, pos[keys[i]]));
        end
      end
    end

    // -------------------------------------------------------------------------
    // The aligner's control hold keeps headers off the sealer
    // -------------------------------------------------------------------------
    phase = "control headers held off the sealer";
    begin
      @(negedge clk_core);
      ctl_hold = 1'b1;
      for (int i = 0; i < 3; i++) send_ctl(1'(i % 2), PTYPE_ACK);
      idle_core(200);
      check(frames.size() == 0, "no control frame sent while its header is held");
      @(negedge clk_core);
      ctl_hold = 1'b0;
      take_frames(3, "after the control hold", ids);
      check(ids.size() == 3 && ids[0].kind == 1 && ids[2].kind == 1,
            "held control packets sent after the hold");
      check(held_offers == 0, $sformatf("%0d control headers offered while held", held_offers));
    end

    // -------------------------------------------------------------------------
    // Control packets back to back after a maximum frame, PTP share kept
    // -------------------------------------------------------------------------
    phase = "control packets back to back after a maximum frame";
    begin
      automatic int controls = 24;
      automatic int ctl_runs = 0;
      automatic int since_ptp = 0;
      automatic realtime worst_gap = 0.0;
      automatic int last_ctl = -1;
      fork
        begin
          send_htx(host_frame(30, 9018), HCLASS_HOST);
          for (int i = 0; i < 2; i++) send_htx(ptp_frame(0, 9, 200 + i), HCLASS_PTP);
        end
        begin
          idle_core(200);
          for (int i = 0; i < controls; i++) send_ctl(1'(i % 3 == 0), (i % 2) ? PTYPE_NAK : PTYPE_ACK);
        end
      join
      take_frames(controls + 3, "back to back", ids);
      check(ids.size() == controls + 3 && ids[0].kind == 2, "maximum frame first");
      for (int i = 1; i < ids.size(); i++) begin
        if (ids[i].kind == 1) begin
          if (last_ctl == i - 1) begin
            if (ids[i].t_first - ids[i-1].t_end > worst_gap) begin
              worst_gap = ids[i].t_first - ids[i-1].t_end;
            end
          end
          last_ctl = i;
          since_ptp++;
        end else begin
          check(ids[i].kind == 2 && ids[i].key < 0, $sformatf("frame %0d is a PTP share", i));
          check(i == 1 || since_ptp >= 15, $sformatf("PTP share after %0d controls", since_ptp));
          since_ptp = 0;
        end
      end
      check(worst_gap <= MacPeriod, $sformatf(
            "control frames back to back, largest gap %0.1f ns", worst_gap));
      $display("back to back: %0d control frames, largest gap %0.1f ns", controls, worst_gap);
    end

    // -------------------------------------------------------------------------
    // Control packets back to back while data packets hold the sealer
    // -------------------------------------------------------------------------
    phase = "control packets back to back between data packets at the sealer";
    begin
      // Tags that wait behind the output of data packets come late
      ctl_tag_delay = 106;
      automatic int controls = 320;
      automatic int blocks = 0;
      automatic bit sending = 1'b1;
      automatic realtime worst_gap = 0.0;
      fork
        begin
          for (int i = 0; i < controls; i++) send_ctl(1'(i % 4 == 0), (i % 3) ? PTYPE_NAK : PTYPE_ACK);
          sending = 1'b0;
        end
        // A data packet of 1,127 words holds the sealer for 1,130 cycles,
        // and the control headers waiting at its end are taken before the
        // next one
        begin
          idle_core(300);
          while (sending) begin
            ctl_seal_allow = 1'b0;
            idle_core(1130);
            ctl_seal_allow = 1'b1;
            blocks++;
            do @(negedge clk_core); while (ctl_seal_valid);
          end
        end
      join
      take_frames(controls, "between data packets", ids);
      for (int i = 1; i < ids.size(); i++) begin
        check(ids[i].kind == 1, $sformatf("frame %0d is a control packet", i));
        if (ids[i].t_first - ids[i-1].t_end > MacPeriod) begin
          $display("gap %0.1f ns before control frame %0d at %0t", ids[i].t_first - ids[i-1].t_end,
                   i, ids[i].t_first);
        end
        if (ids[i].t_first - ids[i-1].t_end > worst_gap) begin
          worst_gap = ids[i].t_first - ids[i-1].t_end;
        end
      end
      check(blocks >= 3, $sformatf("sealer held %0d times", blocks));
      check(worst_gap <= MacPeriod, $sformatf(
            "control frames back to back between data packets, largest gap %0.1f ns", worst_gap));
      $display("between data packets: %0d control frames, sealer held %0d times, largest gap %0.1f ns",
               controls, blocks, worst_gap);
      ctl_tag_delay = 40;
    end

    // -------------------------------------------------------------------------
    // Wire guard
    // -------------------------------------------------------------------------
    phase = "wire guard";
    begin
      guard_check    = 1'b1;
      guard_errors   = 0;
      guard_latest   = 0.0;
      next_deadline  = $realtime + 5000.0;
      guard_deadline = next_deadline;
      guard_count = 0;
      fork
        while ($realtime < guard_deadline + 300.0) begin
          send_ctl(1'(guard_count % 3 == 0));
          guard_count++;
          idle_core(40);
        end
        send_htx(host_frame(20, 9018), HCLASS_HOST);
        begin
          @(posedge rt_deadline);
          repeat (BuilderFixed) @(negedge clk_core);
          send_segment(12, 0, 4, 1'b1, 1'b0);
        end
      join
      take_frames(guard_count + 3, "guard", ids);
      begin
        automatic int after = 0;
        foreach (ids[i]) begin
          if (ids[i].t_first >= guard_deadline) begin
            if (after < 2) begin
              check(ids[i].kind == 0 && ids[i].lead && ids[i].dest == after, $sformatf(
                    "frame %0d after the deadline is the lead to destination %0d", after, after));
            end
            after++;
          end
        end
      end
      check(guard_errors == 0, $sformatf("no frame overlaps the deadline (%0d did)", guard_errors));
      check(last_deadline == guard_deadline, "deadline passed during the guard test");
      check(host_start >= guard_deadline, "long host frame held until the deadline");
      check(guard_latest > guard_deadline - 600.0, $sformatf(
            "control frames kept flowing up to %0.0f ns before the deadline",
            guard_deadline - guard_latest
            ));
    end

    // A run of control frames meets a deadline: none overlaps it, the leads
    // go first, and the run goes on back to back after them
    phase = "control frames at a deadline";
    begin
      automatic int controls = 60;
      automatic int after = 0;
      automatic int first_after = -1;
      automatic realtime worst_gap = 0.0;
      idle_core(200);
      guard_check    = 1'b1;
      guard_errors   = 0;
      guard_latest   = 0.0;
      next_deadline  = $realtime + 3000.0;
      guard_deadline = next_deadline;
      fork
        for (int i = 0; i < controls; i++) send_ctl(1'(i % 3 == 0), PTYPE_NAK);
        begin
          @(posedge rt_deadline);
          repeat (BuilderFixed) @(negedge clk_core);
          send_segment(13, 0, 4, 1'b1, 1'b0);
        end
      join
      take_frames(controls + 2, "controls at a deadline", ids);
      foreach (ids[i]) begin
        if (ids[i].t_first >= guard_deadline) begin
          if (after < 2) begin
            check(ids[i].kind == 0 && ids[i].lead && ids[i].dest == after, $sformatf(
                  "frame %0d after the deadline is the lead to destination %0d", after, after));
          end else if (after == 2) begin
            first_after = i;
          end
          after++;
        end
      end
      check(guard_errors == 0, $sformatf("no control frame overlaps the deadline (%0d did)",
                                         guard_errors));
      check(guard_latest > guard_deadline - 600.0, $sformatf(
            "control frames up to %0.0f ns before the deadline", guard_deadline - guard_latest));
      for (int i = first_after + 1; first_after > 0 && i < ids.size(); i++) begin
        if (ids[i].t_first - ids[i-1].t_end > worst_gap) begin
          worst_gap = ids[i].t_first - ids[i-1].t_end;
        end
      end
      check(first_after > 0 && worst_gap <= MacPeriod, $sformatf(
            "control frames back to back after the leads, largest gap %0.1f ns", worst_gap));
      guard_check = 1'b0;
    end

    // Short frames by their own length, padded to 60 bytes, and a frame
    // longer than the MTU by its whole length
    phase = "wire guard of short frames";
    idle_core(200);
    guard_case(ptp_frame(0, 0, 16'h0101), HCLASS_PTP, 20.0, 20, "short PTP frame, fits");
    guard_case(ptp_frame(0, 0, 16'h0102), HCLASS_PTP, -20.0, 21, "short PTP frame, too late");
    guard_case(ptp_frame(4, 1, 16'h0103), HCLASS_PTP, 20.0, 22, "IPv4 PTP frame, fits");
    guard_case(host_frame(21, 300), HCLASS_HOST, 20.0, 23, "300-byte frame, fits");
    guard_case(host_frame(22, 300), HCLASS_HOST, -20.0, 24, "300-byte frame, too late");
    guard_case(host_frame(23, 1500), HCLASS_HOST, 20.0, 25, "1,500-byte frame, fits");
    guard_case(host_frame(24, 1500), HCLASS_HOST, -20.0, 26, "1,500-byte frame, too late");
    guard_case(host_frame(25, 12000), HCLASS_HOST, -20.0, 27, "12,000-byte frame, too late");

    // A long frame right behind a short one is guarded with its own length,
    // although the scheduler is free in the cycle it reaches the head
    guard_errors   = 0;
    next_deadline  = $realtime + 3000.0;
    guard_deadline = next_deadline;
    fork
      begin
        send_htx(host_frame(26, 300), HCLASS_HOST);
        send_htx(host_frame(27, 9018), HCLASS_HOST);
      end
      begin
        @(posedge rt_deadline);
        repeat (BuilderFixed) @(negedge clk_core);
        send_segment(29, 0, 4, 1'b1, 1'b0);
      end
    join
    take_frames(4, "long frame behind a short one", ids);
    check(guard_errors == 0, "long frame behind a short one: no frame overlaps the deadline");
    if (ids.size() == 4) begin
      check(ids[0].kind == 2 && ids[0].key == 26 && ids[0].t_first < guard_deadline,
            "short frame sent ahead of the deadline");
      check(ids[3].kind == 2 && ids[3].key == 27 && ids[3].t_first >= guard_deadline,
            "long frame behind it held until after the leads");
    end
    guard_check = 1'b0;

    // -------------------------------------------------------------------------
    // Unsent real-time segments dropped at the deadline
    // -------------------------------------------------------------------------
    phase = "unsent real-time segments dropped at the deadline";
    begin
      automatic int sent = 0;
      int drops;
      guard_check = 1'b0;
      prior       = cnt;
      ready_mode  = 1;
      fork
        for (int i = 0; i < 4; i++) send_segment(6, i, 8, 1'b0, i == 3);
      join_none
      idle_core(600);
      next_deadline = $realtime + 100.0;
      @(posedge rt_deadline);
      idle_core(20);
      ready_mode = 0;
      wait fork;
      idle_core(4000);
      drops = cnt[CNT_OB_RT_DROP] - prior[CNT_OB_RT_DROP];
      sent  = frames.size();
      take_frames(sent, "drop", ids);
      $display("deadline drop: %0d copies sent, %0d dropped", sent, drops);
      check(drops > 0, "copies dropped at the deadline");
      check(sent + drops == 8, $sformatf("sent %0d plus dropped %0d is 8", sent, drops));
      check(irq[IRQ_RT_DROP] > 0, "drop interrupt");
      check(cnt[CNT_TX_RT] - prior[CNT_TX_RT] == sent, "real-time frames counted");

      // Deadline while the primary copy is being sealed. Sealing follows the
      // builder a few words behind, so the deadline comes just after the last word.
      // Each case below starts a frame with its lead, so no segment is dropped
      // for belonging to a frame that began before an earlier deadline.
      prior = cnt;
      send_segment(11, 0, 69, 1'b1, 1'b0);
      idle_core(2);
      next_deadline = $realtime + 1.0;
      @(posedge rt_deadline);
      idle_core(3000);
      check(cnt[CNT_OB_RT_DROP] - prior[CNT_OB_RT_DROP] == 2, "both copies dropped while sealing");
      check(frames.size() == 0, "no copy of a segment sealed across the deadline");

      // Deadline while the builder is still writing the segment
      prior = cnt;
      fork
        send_segment(12, 0, 20, 1'b1, 1'b0);
        begin
          idle_core(100);
          next_deadline = $realtime + 1.0;
        end
      join
      idle_core(600);
      check(cnt[CNT_OB_RT_DROP] - prior[CNT_OB_RT_DROP] == 2,
            "segment written across the deadline dropped");
      check(frames.size() == 0, "no copy of a segment written across the deadline");
      idle_core(1100);

      // While the deadline is due, a late segment of the slot before is dropped
      // and the new slot's lead still goes
      send_segment(13, 0, 4, 1'b1, 1'b0);
      take_frames(2, "lead before the due deadline", ids);
      prior        = cnt;
      deadline_due = 1'b1;
      idle_core(4);
      send_segment(13, 1, 6, 1'b0, 1'b0);
      idle_core(1500);
      check(cnt[CNT_OB_RT_DROP] - prior[CNT_OB_RT_DROP] == 2, $sformatf(
            "late segment dropped while the deadline is due (%0d)",
            cnt[CNT_OB_RT_DROP] - prior[CNT_OB_RT_DROP]));
      check(frames.size() == 0, "no copy of a late segment sent");
      send_segment(14, 0, 4, 1'b1, 1'b0);
      take_frames(2, "lead while the deadline is due", ids);
      check(ids.size() == 2 && ids[0].lead && ids[1].lead, "both lead copies sent");
      deadline_due = 1'b0;
      idle_core(200);

      // A frame whose lead came before the deadline keeps no later segment,
      // even one that the builder writes after the close is taken
      prior      = cnt;
      ready_mode = 1;
      send_segment(15, 0, 4, 1'b1, 1'b0);
      idle_core(300);
      next_deadline = $realtime + 1.0;
      @(posedge rt_deadline);
      idle_core(20);
      send_segment(15, 1, 4, 1'b0, 1'b1);
      idle_core(600);
      ready_mode = 0;
      idle_core(3000);
      drops = cnt[CNT_OB_RT_DROP] - prior[CNT_OB_RT_DROP];
      sent  = frames.size();
      take_frames(sent, "late segment", ids);
      foreach (ids[i]) begin
        check(ids[i].key != seg_key(15, 1), "no copy of a segment written after the deadline");
      end
      check(sent + drops == 4, $sformatf("late frame: sent %0d plus dropped %0d is 4", sent,
                                         drops));

      // The next frame starts with its lead, as the builder's frames do
      send_segment(16, 0, 4, 1'b1, 1'b1);
      take_frames(2, "lead after a late frame", ids);
      check(ids.size() == 2 && ids[0].lead && ids[1].lead, "both lead copies after a late frame");
      idle_core(200);
    end

    // -------------------------------------------------------------------------
    // Backpressure from the MAC and the sealer
    // -------------------------------------------------------------------------
    phase = "backpressure from the mac and the sealer";
    ready_mode = 2;
    seal_random = 1'b1;
    fork
      begin
        send_segment(7, 0, 5, 1'b0, 1'b0);
        send_segment(7, 1, 12, 1'b0, 1'b0, 1'b0, 40);
        send_segment(7, 2, 3, 1'b0, 1'b1, 1'b0, 80);
      end
      for (int i = 0; i < 4; i++) send_ctl(1'(i % 2));
      begin
        send_htx(host_frame(30, 333), HCLASS_HOST);
        send_htx(host_frame(31, 61), HCLASS_HOST);
      end
    join
    take_frames(12, "backpressure", ids);
    seal_random = 1'b0;
    ready_mode = 0;

    // -------------------------------------------------------------------------
    // Segment order over long frames
    // -------------------------------------------------------------------------
    phase = "segment order over long frames";
    for (int round = 0; round < 3; round++) begin
      automatic int dests = (round == 1) ? 2 : 1;
      automatic int segments = (round == 0) ? 52 : 40;
      automatic int order_slot = 20 + round;
      automatic int index_errors = 0;
      automatic int seq_errors = 0;
      int next_index[NumDest];
      int seq_of[NumDest][int];

      // Round 0 runs at full rate, rounds 1 and 2 add builder gaps, sealer
      // stalls and MAC backpressure
      configure(1'b0, 1'b1);
      cfg_dest[1].rt_en = (dests == 2);
      seal_random = (round != 0);
      ready_mode = (round != 0) ? 2 : 0;
      idle_core(20);
      fork
        for (int seg = 0; seg < segments; seg++) begin
          automatic int records;
          if (seg == 0) records = 4;
          else if (round == 0) records = (seg % 6 == 5) ? 69 : 1 + seg % 3;
          else records = (seg % 7 == 3) ? 40 : 1 + (seg * 5) % 4;
          send_segment(order_slot, seg, records, seg == 0, seg == segments - 1, 1'b0,
                       (round == 0 || seg % 3 == 0) ? 0 : 30);
        end
      join_none
      take_frames(segments * dests, "segment order", ids);
      wait fork;

      for (int d = 0; d < NumDest; d++) next_index[d] = 0;
      foreach (ids[i]) begin
        automatic int d = ids[i].dest;
        if (ids[i].kind != 0 || ids[i].key / 256 != order_slot) continue;
        seq_of[d][ids[i].key%256] = ids[i].seq;
        if (ids[i].key % 256 != next_index[d]) begin
          index_errors++;
          if (index_errors <= 4) begin
            $display("order: d%0d copy %0d carries segment %0d", d, next_index[d],
                     ids[i].key % 256);
          end
        end
        next_index[d]++;
      end
      for (int d = 0; d < dests; d++) begin
        for (int seg = 1; seg < segments; seg++) begin
          automatic bit both = seq_of[d].exists(seg) && seq_of[d].exists(seg - 1);
          if (!both || seq_of[d][seg] != seq_of[d][seg-1] + 1) seq_errors++;
        end
      end
      for (int d = 0; d < dests; d++) begin
        check(next_index[d] == segments, $sformatf(
              "round %0d: %0d of %0d segments to d%0d", round, next_index[d], segments, d));
      end
      check(index_errors == 0, $sformatf(
            "round %0d: segments leave in index order (%0d out of place)", round, index_errors));
      check(seq_errors == 0, $sformatf(
            "round %0d: sequence numbers follow the index (%0d out of place)", round, seq_errors));
    end
    seal_random = 1'b0;
    ready_mode  = 0;
    configure(1'b0, 1'b1);

    // -------------------------------------------------------------------------
    // Egress stamps of PTP event messages
    // -------------------------------------------------------------------------
    phase = "egress stamps of ptp event messages";
    begin
      mac_frame_t   f;
      bpdc_tstamp_t stamps[$];
      ets_q.delete();
      send_htx(ptp_frame(0, 0, 16'h1234), HCLASS_PTP);
      send_htx(ptp_frame(4, 1, 16'h2345), HCLASS_PTP);
      send_htx(ptp_frame(6, 3, 16'h3456), HCLASS_PTP);
      send_htx(ptp_frame(0, 8, 16'h4567), HCLASS_PTP);
      send_htx(ptp_frame(4, 0, 16'h5678, 320), HCLASS_PTP);
      send_htx(host_frame(40, 120), HCLASS_HOST);
      wait_frames(6, "stamps");
      for (int i = 0; i < 6 && i < frames.size(); i++) stamps.push_back(frames[i].stamp);
      take_frames(6, "stamps", ids);
      idle_core(20);
      check(ets_q.size() == 3, $sformatf("three event stamps (%0d)", ets_q.size()));
      if (ets_q.size() == 3 && stamps.size() == 6) begin
        check(ets_q[0].msg_type == 0 && ets_q[0].seq_id == 16'h1234, "layer-2 Sync stamp");
        check(ets_q[1].msg_type == 1 && ets_q[1].seq_id == 16'h2345, "IPv4 Delay_Req stamp");
        check(ets_q[2].msg_type == 3 && ets_q[2].seq_id == 16'h3456, "IPv6 Pdelay_Resp stamp");
        check(ets_q[0].stamp == stamps[0], "stamp of the first frame");
        check(ets_q[1].stamp == stamps[1], "stamp of the second frame");
        check(ets_q[2].stamp == stamps[2], "stamp of the third frame");
      end
    end

    // -------------------------------------------------------------------------
    // MAC reset alone in mid-frame
    // -------------------------------------------------------------------------
    phase = "mac reset alone in mid-frame";
    begin
      prior = cnt;
      fork
        send_segment(8, 0, 69, 1'b0, 1'b0);
        begin
          wait (cur_open && cur.data.size() > 2000);
          @(negedge clk_mac);
          rst_mac_n = 1'b0;
          repeat (20) @(negedge clk_mac);
          rst_mac_n = 1'b1;
        end
      join
      idle_core(6000);
      check(cnt[CNT_TX_RESET_DROP] - prior[CNT_TX_RESET_DROP] >= 1,
            "frame in flight dropped and counted");
      check(valid_in_mac_reset == 0, "no valid during the MAC reset");
      // Whatever survived of the segment must be whole
      take_frames(frames.size(), "after MAC reset", ids);
      send_segment(8, 1, 3, 1'b0, 1'b1);
      send_ctl(1'b1);
      take_frames(3, "traffic after MAC reset", ids);
      check(ids.size() == 3, "three frames after the MAC reset");
    end

    // -------------------------------------------------------------------------
    // Core reset alone in mid-frame
    // -------------------------------------------------------------------------
    phase = "core reset alone in mid-frame";
    for (int round = 0; round < 2; round++) begin
      automatic int aborts = aborts_seen;
      automatic int abort_count = cnt[CNT_TX_ABORT];
      ready_mode = 2;
      fork
        begin : host_sender
          send_htx(host_frame(50 + round, 3000), HCLASS_HOST);
        end
        begin
          wait (cur_open && cur.data.size() > 800);
          @(negedge clk_core);
          // The host beat stays offered until the reset, as the queue behind it
          // is reset with the core
          disable host_sender;
          ready_mode = 1;
          repeat (3) @(negedge clk_mac);
          @(negedge clk_core);
          check(tx_tvalid && !tx_tuser, "data beat presented when the core reset starts");
          rst_core_n = 1'b0;
          htx_valid  = 1'b0;
          void'(htx_expect.pop_back());
        end
      join
      repeat (10) @(negedge clk_mac);
      check(tx_tvalid && !tx_tuser, "presented beat held through the core reset");
      ready_mode = 2;
      repeat (150) @(negedge clk_core);
      check(aborts_seen == aborts + 1, "open frame ended with one aborted beat");
      check(valid_after_abort == 0, "no valid after the abort in core reset");
      check(starts_in_core_reset == 0, "no new frame during core reset");
      ready_mode = 0;
      if (frames.size() != 0 && frames[frames.size()-1].user) void'(frames.pop_back());
      frames.delete();
      seq_next = '0;
      st_seq_next = '0;
      for (int d = 0; d < NumDest; d++) begin
        stored[d].delete();
        resend_q[d].delete();
        first_next[d] = 0;
      end
    st_seq_next = '0;
    for (int d = 0; d < NumDest; d++) begin
      stored[d].delete();
      resend_q[d].delete();
      first_next[d] = 0;
    end
      for (int d = 0; d < NumDest; d++) seen_seq[d] = 1'b0;

      // The first round leaves reset for three cycles only, which is shorter
      // than the FIFO's reset handshake, so the abort waits for the next release
      if (round == 0) begin
        rst_core_n = 1'b1;
        idle_core(3);
        rst_core_n = 1'b0;
        check(cnt[CNT_TX_ABORT] == abort_count, "abort not reported in a short release");
        idle_core(30);
      end
      rst_core_n = 1'b1;
      abort_done = 1'b0;
      send_ctl(1'b0);
      idle_core(40);
      check(cnt[CNT_TX_ABORT] == abort_count + 1, $sformatf(
            "round %0d: abort counted once after the core reset", round));
      send_segment(9, 0, 2, 1'b0, 1'b1);
      take_frames(3, "after core reset", ids);
      check(ids.size() == 3 && ids[0].kind == 1, "control sent first after core reset");
    end

    // -------------------------------------------------------------------------
    // Settled segments are not sent by this path
    // -------------------------------------------------------------------------
    phase = "settled segments framed whole into the retransmit buffers";
    begin
      int sizes[3] = '{1, 5, 69};
      int sent_before[NumDest];
      int dest_frames[NumDest];
      for (int d = 0; d < NumDest; d++) sent_before[d] = cnt_dest_sent[d];
      configure(1'b0, 1'b1);
      for (int i = 0; i < 3; i++) begin
        send_segment(10, i, sizes[i], 1'b0, i == 2, 1'b1, 10);
      end
      take_frames(6, "settled first sends", ids);
      for (int d = 0; d < NumDest; d++) dest_frames[d] = 0;
      foreach (ids[i]) begin
        check(ids[i].kind == 3, "settled frame");
        dest_frames[ids[i].dest]++;
      end
      check(dest_frames[0] == 3 && dest_frames[1] == 3, "three settled frames to each destination");
      check(st_sealed == st_taken && st_taken >= 3, $sformatf(
            "%0d settled segments reported sealed of %0d taken", st_sealed, st_taken));
      check(st_report_errors == 0, $sformatf(
            "%0d settled segments reported before their copies were sealed", st_report_errors));
      for (int d = 0; d < NumDest; d++) begin
        check(stored[d].size() == 3, $sformatf("three frames stored for d%0d", d));
        check(stored[d][2].bytes == (d == 0 ? 42 : 62) + 32 + 16 + 128 * 69 + 16,
              $sformatf("frame length stored for d%0d", d));
        check(cnt_dest_sent[d] - sent_before[d] == 3, $sformatf("packets counted for d%0d", d));
      end

      // Resends read the stored frames again and must match byte for byte
      phase = "settled resends shared between the destinations";
      prior = cnt;
      @(negedge clk_core);
      ring_on = 1'b0;
      resend_q[0].push_back(0);
      resend_q[0].push_back(1);
      resend_q[0].push_back(2);
      resend_q[1].push_back(2);
      resend_q[1].push_back(1);
      resend_q[1].push_back(0);
      send_segment(11, 0, 2, 1'b0, 1'b1, 1'b1);
      idle_core(400);
      check(frames.size() == 0, "nothing offered, nothing sent");
      @(negedge clk_core);
      ring_on = 1'b1;
      take_frames(8, "resends", ids);
      for (int i = 0; i < 6; i++) begin
        check(ids[i].kind == 3 && ids[i].dest == i % 2, $sformatf(
              "resend %0d alternates destinations (d%0d)", i, ids[i].dest));
      end
      check(ids[6].kind == 3 && ids[7].kind == 3, "first sends after the resends");
      check(cnt[CNT_TX_RETX] - prior[CNT_TX_RETX] == 6, $sformatf("resends counted, %0d and %0d first sends", cnt[CNT_TX_RETX] - prior[CNT_TX_RETX], cnt[CNT_TX_SETTLED] - prior[CNT_TX_SETTLED]));

      // A resend cut by the transport after ten words ends in one abort beat,
      // and one cut before its first word leaves nothing on the wire
      phase = "settled read cut by the transport";
      begin
        int aborts_prior;
        int sent_prior;
        wait_frames(0, phase);
        frames.delete();
        prior        = cnt;
        aborts_prior = aborts_seen;
        sent_prior   = cnt_dest_sent[0];
        @(negedge clk_core);
        cut_at = 10;
        resend_q[0].push_back(2);
        idle_core(3000);
        check(frames.size() == 1 && frames[0].user, "cut resend ends in one abort beat");
        check(frames.size() == 1 && frames[0].data.size() == 10 * 8 + 1, $sformatf(
              "ten words and the abort beat on the wire, %0d bytes",
              (frames.size() != 0) ? frames[0].data.size() : 0));
        check(aborts_seen - aborts_prior == 1, "one abort at the MAC port");
        check(cnt[CNT_TX_RETX] == prior[CNT_TX_RETX] && cnt[CNT_TX_FRAMES] == prior[CNT_TX_FRAMES]
              && cnt[CNT_TX_ABORT] == prior[CNT_TX_ABORT], "the cut frame is not counted as sent");
        check(cnt_dest_sent[0] == sent_prior, "the cut frame is not reported as sent");
        frames.delete();
        @(negedge clk_core);
        cut_at = 0;
        resend_q[0].push_back(1);
        idle_core(3000);
        check(frames.size() == 0 && aborts_seen - aborts_prior == 1,
              "a read cut before its first word leaves nothing on the wire");
        @(negedge clk_core);
        cut_at = -1;
        resend_q[0].push_back(0);
        take_frames(1, "resend after the cuts", ids);
        check(ids.size() == 1 && ids[0].kind == 3, "resend after the cuts sent whole");
      end
    end

    // -------------------------------------------------------------------------
    // A settled offer that changes in the cycle the scheduler is free again
    // -------------------------------------------------------------------------
    // Drops of the slack hold every start. A short resend is offered while
    // they last, and in the first cycle a start is allowed again the offer
    // becomes the 69-record frame, which does not fit before the deadline.
    phase = "settled offer changed in the first free cycle";
    begin
      int drops;
      drops = 12;
      @(negedge clk_core);
      ring_on        = 1'b0;
      guard_check    = 1'b1;
      guard_errors   = 0;
      next_deadline  = $realtime + 5000.0;
      guard_deadline = next_deadline;
      idle_core(20);
      #0.1;
      for (int i = 0; i < drops; i++) begin
        next_deadline  = next_deadline - 10.0;
        guard_deadline = next_deadline;
        if (i == 2) begin
          resend_q[0].push_back(0);
          ring_on = 1'b1;
        end
        @(negedge clk_core);
        #0.1;
      end
      // The last drop shows at the next falling edge, and starts are held
      // for the three cycles after the rising edge that sees it
      idle_core(4);
      check(frames.size() == 0 && !reading, "nothing started while the slack drops");
      resend_q[0].push_front(2);
      fork
        begin
          @(posedge rt_deadline);
          repeat (BuilderFixed) @(negedge clk_core);
          send_segment(28, 0, 4, 1'b1, 1'b0);
        end
      join
      take_frames(4, "offer changed in the first free cycle", ids);
      check(guard_errors == 0, "no settled frame overlaps the deadline after its offer changed");
      if (ids.size() == 4) begin
        check(ids[0].kind == 0 && ids[0].lead && ids[1].kind == 0 && ids[1].lead, $sformatf(
              "both leads first (kinds %0d, %0d)", ids[0].kind, ids[1].kind));
        check(ids[2].kind == 3 && ids[2].t_first >= guard_deadline, $sformatf(
              "69-record resend held past the deadline (kind %0d at %0.0f ns to the deadline)",
              ids[2].kind, guard_deadline - ids[2].t_first));
      end
      guard_check = 1'b0;
    end

    // -------------------------------------------------------------------------
    // Segments while tx_en is 0
    // -------------------------------------------------------------------------
    phase = "segments dropped while tx_en is 0";
    begin
      int taken_prior;
      wait_frames(0, phase);
      frames.delete();
      prior = cnt;
      taken_prior = st_taken;
      @(negedge clk_core);
      cfg_glb.tx_en = 1'b0;
      send_segment(20, 0, 3, 1'b0, 1'b0, 1'b1);
      send_segment(20, 1, 2, 1'b0, 1'b1, 1'b1);
      send_segment(21, 0, 2, 1'b1, 1'b1);
      idle_core(200);
      check(seg_idle === 1'b1, "segment buffer idle with tx_en 0");
      check(st_taken - taken_prior == 2 && st_sealed == st_taken, $sformatf(
            "settled segments reported while tx_en is 0 (%0d of %0d)", st_sealed, st_taken));
      check(cnt[CNT_OB_RT_DROP] - prior[CNT_OB_RT_DROP] == 6, $sformatf(
            "every copy counted as dropped, %0d", cnt[CNT_OB_RT_DROP] - prior[CNT_OB_RT_DROP]));
      check(frames.size() == 0, "nothing sent while tx_en is 0");
      @(negedge clk_core);
      cfg_glb.tx_en = 1'b1;
      send_segment(22, 0, 2, 1'b1, 1'b1);
      take_frames(2, "real-time copies after tx_en is set again", ids);
      check(st_report_errors == 0, "settled reports in order");
    end

    // -------------------------------------------------------------------------
    // Counters
    // -------------------------------------------------------------------------
    phase = "counters";
    check(
        cnt[CNT_TX_FRAMES] == cnt[CNT_TX_RT] + cnt[CNT_TX_CONTROL] + cnt[CNT_TX_PTP]
          + cnt[CNT_TX_HOST] + cnt[CNT_TX_SETTLED] + cnt[CNT_TX_RETX],
        "frame counter is the sum of the classes");
    check(cnt_dest_sent[0] + cnt_dest_sent[1] == cnt[CNT_TX_RT] + cnt[CNT_TX_SETTLED]
          + cnt[CNT_TX_RETX], "packets per destination are the data frames");
    check(cnt[CNT_TX_PTP] > 0 && cnt[CNT_TX_HOST] > 0 && cnt[CNT_TX_CONTROL] > 0, "class counters");
    check(ctl_db.size() == 0, "every control packet sent");
    check(htx_expect.size() == 0, "every host frame sent");

    idle_core(10);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "bpdc_tx_path_tb failed");
    end
    $finish;
  end

endmodule
