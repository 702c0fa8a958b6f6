// =============================================================================
// bpdc_gcm_tb.sv : cipher testbench against generated cases
// =============================================================================

`timescale 1ns / 1ps

module bpdc_gcm_tb
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 16
);

  localparam int unsigned MaxCycles    = 2_000_000;
  localparam int unsigned QuietLimit   = 20_000;
  localparam logic [15:0] PrimaryRt    = 16'h8000;
  localparam logic [15:0] PrimarySetl  = 16'h8001;
  localparam logic [15:0] BackupRt     = 16'h8002;
  localparam logic [15:0] BackupSetl   = 16'h8003;

  // Receive outcomes as the case generator numbers them
  localparam int OutData         = 0;
  localparam int OutControl      = 1;
  localparam int OutBadFrame     = 2;
  localparam int OutClearRefused = 3;
  localparam int OutNoKey        = 4;
  localparam int OutAuthFail     = 5;
  localparam int OutDropped      = 6;

  // Counters in the order of the cases' end lines
  localparam int NumChecked = 7;
  localparam int Checked[NumChecked] = '{
      CNT_CR_DATA, CNT_CR_CONTROL, CNT_CR_CLEAR_REFUSED, CNT_CR_AUTH_FAIL, CNT_CR_NO_KEY,
      CNT_CR_BAD_FRAME, CNT_CR_TX_NO_KEY
  };

  // ===========================================================================
  // Harness
  // ===========================================================================

  `include "bpdc_crypto_harness.svh"

  // ===========================================================================
  // Cases
  // ===========================================================================

  typedef logic [63:0] word_q_t[$];

  typedef struct {
    int          id;
    bit          good;
    bit          accept;
    int          outcome;
    bit          gaps;
    bpdc_peer_t  peer;
    word_q_t     words;
    word_q_t     plain;
  } rx_case_t;

  typedef struct {
    int                  id;
    bpdc_seal_ctx_t      ctx;
    word_q_t             words;
    word_q_t             sealed;
    bit                  fail;
  } tx_case_t;

  typedef struct {
    int             id;
    bpdc_seal_ctx_t ctx;
    bpdc_thdr_t     hdr;
    logic [127:0]   tag;
    bit             fail;
  } ctl_case_t;

  typedef struct {
    int unsigned  slot;
    bit           phase;
    int unsigned  delay;
    logic [255:0] key;
  } key_case_t;

  // A commit and the first packet of each direction that runs beside it
  typedef struct {
    key_case_t commit;
    int        rx_first;
    int        tx_first;
    int        ctl_first;
  } step_t;

  int        case_fd;
  string     token;
  int        group_index;
  bit        group_clear;
  bit        group_burst;
  key_case_t keys[$];
  key_case_t background[$];
  rx_case_t  rx_cases[$];
  tx_case_t  tx_cases[$];
  ctl_case_t ctl_cases[$];
  step_t     steps[$];
  int        expect_total[NumChecked];
  int        commit_cycles;
  int        commit_max;
  int        groups_read;

  function automatic word_q_t read_words(input int count);
    word_q_t     words;
    logic [63:0] value;
    for (int k = 0; k < count; k++) begin
      void'($fscanf(case_fd, "%h", value));
      words.push_back(value);
    end
    return words;
  endfunction

  function automatic bpdc_seal_ctx_t read_ctx();
    bpdc_seal_ctx_t ctx;
    int             slot;
    int             phase;
    int             clear;
    logic [95:0]    nonce;
    void'($fscanf(case_fd, "%d %d %d %h", slot, phase, clear, nonce));
    ctx.key_slot = KeySlotW'(slot);
    ctx.phase    = phase[0];
    ctx.nonce    = nonce;
    ctx.clear    = clear[0];
    return ctx;
  endfunction

  // Read one group up to its end line; returns 0 at the end of the file
  function automatic bit read_group();
    keys.delete();
    background.delete();
    rx_cases.delete();
    tx_cases.delete();
    ctl_cases.delete();
    steps.delete();
    forever begin
      if ($fscanf(case_fd, "%s", token) != 1) return 1'b0;
      case (token)
        "group": begin
          int clear;
          int burst;
          void'($fscanf(case_fd, "%d %d %d", group_index, clear, burst));
          group_clear = clear[0];
          group_burst = burst[0];
        end

        "key", "bgkey": begin
          key_case_t item;
          int        phase;
          void'($fscanf(case_fd, "%d %d", item.slot, phase));
          item.phase = phase[0];
          item.delay = 0;
          if (token == "bgkey") void'($fscanf(case_fd, "%d", item.delay));
          void'($fscanf(case_fd, "%h", item.key));
          if (token == "key") keys.push_back(item);
          else background.push_back(item);
        end

        "step": begin
          step_t item;
          int    phase;
          void'($fscanf(case_fd, "%d %d %d %h", item.commit.slot, phase, item.commit.delay,
                        item.commit.key));
          item.commit.phase = phase[0];
          item.rx_first     = rx_cases.size();
          item.tx_first     = tx_cases.size();
          item.ctl_first    = ctl_cases.size();
          steps.push_back(item);
        end

        "rx": begin
          rx_case_t item;
          int       good;
          int       accept;
          int       gaps;
          int       count;
          void'($fscanf(case_fd, "%d %d %d %d %d %d", item.id, good, accept, item.outcome,
                        gaps, count));
          item.good   = good[0];
          item.accept = accept[0];
          item.gaps   = gaps[0];
          item.peer   = bpdc_peer_t'({$urandom, $urandom, $urandom, $urandom, $urandom,
                                      $urandom, $urandom});
          item.words  = read_words(count);
          rx_cases.push_back(item);
        end

        "plain": begin
          int id;
          int count;
          void'($fscanf(case_fd, "%d %d", id, count));
          rx_cases[$].plain = read_words(count);
          if (rx_cases[$].id != id) $fatal(1, "case file: plain %0d out of place", id);
        end

        "tx": begin
          tx_case_t item;
          int       count;
          void'($fscanf(case_fd, "%d", item.id));
          item.ctx = read_ctx();
          void'($fscanf(case_fd, "%d", count));
          item.words = read_words(count);
          tx_cases.push_back(item);
        end

        "txout": begin
          int id;
          int fail;
          int count;
          void'($fscanf(case_fd, "%d %d %d", id, fail, count));
          tx_cases[$].fail   = fail[0];
          tx_cases[$].sealed = read_words(count);
          if (tx_cases[$].id != id) $fatal(1, "case file: txout %0d out of place", id);
        end

        "ctl": begin
          ctl_case_t    item;
          logic [255:0] header;
          void'($fscanf(case_fd, "%d", item.id));
          item.ctx = read_ctx();
          void'($fscanf(case_fd, "%h", header));
          item.hdr = bpdc_thdr_t'(header);
          ctl_cases.push_back(item);
        end

        "ctltag": begin
          int id;
          int fail;
          void'($fscanf(case_fd, "%d %d %h", id, fail, ctl_cases[$].tag));
          ctl_cases[$].fail = fail[0];
          if (ctl_cases[$].id != id) $fatal(1, "case file: ctltag %0d out of place", id);
        end

        "end": begin
          int index;
          void'($fscanf(case_fd, "%d", index));
          for (int i = 0; i < NumChecked; i++) void'($fscanf(case_fd, "%d", expect_total[i]));
          return 1'b1;
        end

        default: begin
          string rest;
          if (token.substr(0, 0) != "#") $fatal(1, "case file: unknown item %s", token);
          void'($fgets(rest, case_fd));
        end
      endcase
    end
  endfunction

  // ===========================================================================
  // Key commits
  // ===========================================================================

  semaphore key_port = new(1);

  // The register file refuses a commit while the unit is busy, so wait first
  task automatic commit(input key_case_t item);
    key_port.get(1);
    while (key_busy !== 1'b0) @(negedge clk);
    key_wr_valid = 1'b1;
    key_wr.slot  = KeySlotW'(item.slot);
    key_wr.phase = item.phase;
    key_wr.key   = item.key;
    @(negedge clk);
    key_wr_valid = 1'b0;
    key_wr       = '0;
    check(key_busy === 1'b1, $sformatf("key_busy_o after the commit of slot %0d phase %0d",
                                       item.slot, item.phase));
    commit_cycles = 1;
    while (key_busy !== 1'b0) begin
      @(negedge clk);
      commit_cycles++;
    end
    if (commit_cycles > commit_max) commit_max = commit_cycles;
    key_port.put(1);
  endtask

  // ===========================================================================
  // Receive driver and checks
  // ===========================================================================

  rx_case_t         exp_rxd[$];
  rx_case_t         exp_rxc[$];
  bpdc_rx_verdict_t verdict_queue[$];
  int unsigned      verdict_wait;
  word_q_t          owed_words[$];
  int unsigned      owed_stream[$];
  int unsigned      rec_taken;
  int unsigned      got_cnt[NumCnt];

  task automatic drive_rx(input rx_case_t item);
    bpdc_peer_t noise;
    for (int k = 0; k < item.words.size(); k++) begin
      while (item.gaps && !group_burst && $urandom_range(7) == 0) begin
        tp_valid = 1'b0;
        @(negedge clk);
      end
      noise        = bpdc_peer_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                                   $urandom});
      tp_valid     = 1'b1;
      tp_beat.data = item.words[k];
      tp_beat.sop  = (k == 0);
      tp_beat.eop  = (k == item.words.size() - 1);
      tp_beat.good = tp_beat.eop && item.good;
      tp_peer      = (k == 0) ? item.peer : noise;
      @(negedge clk);
    end
    tp_valid = 1'b0;
    tp_beat  = '0;
  endtask

  task automatic run_rx(input int first, input int last);
    for (int i = first; i < last; i++) begin
      if (rx_cases[i].outcome == OutData) exp_rxd.push_back(rx_cases[i]);
      if (rx_cases[i].outcome == OutControl) exp_rxc.push_back(rx_cases[i]);
      drive_rx(rx_cases[i]);
      if (!group_burst) repeat ($urandom_range(3)) @(negedge clk);
    end
  endtask

  function automatic bpdc_thdr_t header_of(input rx_case_t item);
    return bpdc_thdr_t'({item.words[0], item.words[1], item.words[2], item.words[3]});
  endfunction

  // Transport stand-in: the case's verdict on every data packet, in order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxd_ready     <= 1'b0;
      rxc_ready     <= 1'b0;
      rec_wr_ready  <= 1'b0;
      verdict_valid <= 1'b0;
      verdict_wait  <= 0;
    end else begin
      rxd_ready     <= $urandom_range(3) != 0;
      rxc_ready     <= $urandom_range(3) != 0;
      rec_wr_ready  <= group_burst || $urandom_range(7) != 0;
      verdict_valid <= 1'b0;
      if (verdict_wait > 0) begin
        verdict_wait <= verdict_wait - 1;
      end else if (verdict_queue.size() > 0) begin
        verdict_valid <= 1'b1;
        verdict       <= verdict_queue.pop_front();
        verdict_wait  <= $urandom_range(4);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (rxd_valid && rxd_ready) begin
        if (exp_rxd.size() == 0) begin
          check(1'b0, $sformatf("data packet on stream %0d not expected", rxd_pkt.hdr.stream));
        end else begin
          rx_case_t item;
          item = exp_rxd.pop_front();
          check(rxd_pkt.hdr == header_of(item) && rxd_pkt.peer == item.peer,
                $sformatf("data packet %0d header and peer", item.id));
          verdict_queue.push_back('{accept: item.accept, stream: StreamW'(rxd_pkt.hdr.stream)});
          if (item.accept) begin
            owed_words.push_back(item.plain);
            owed_stream.push_back(rxd_pkt.hdr.stream);
          end
        end
      end

      if (rec_wr_valid && rec_wr_ready) begin
        if (owed_words.size() == 0 || owed_words[0].size() == 0) begin
          check(1'b0, $sformatf("record word %h of stream %0d not expected", rec_wr.data,
                                rec_wr.stream));
        end else begin
          logic [63:0] want;
          want = owed_words[0].pop_front();
          check(rec_wr.data == want && rec_wr.stream == StreamW'(owed_stream[0])
                  && rec_wr.word == WordIdxW'(rec_taken),
                $sformatf("record word %0d of stream %0d: %h, expected %h", rec_taken,
                          owed_stream[0], rec_wr.data, want));
          rec_taken++;
          if (owed_words[0].size() == 0) begin
            void'(owed_words.pop_front());
            void'(owed_stream.pop_front());
            rec_taken = 0;
          end
        end
      end

      if (rxc_valid && rxc_ready) begin
        if (exp_rxc.size() == 0) begin
          check(1'b0, $sformatf("control packet on stream %0h not expected", rxc_pkt.hdr.stream));
        end else begin
          rx_case_t item;
          item = exp_rxc.pop_front();
          check(rxc_pkt.hdr == header_of(item) && rxc_pkt.peer == item.peer,
                $sformatf("control packet %0d header and peer", item.id));
        end
      end

      for (int i = 0; i < NumCnt; i++) begin
        if (cnt_evt[i]) got_cnt[i]++;
      end
    end
  end

  // ===========================================================================
  // Sealing driver and checks
  // ===========================================================================

  tx_case_t  exp_seal[$];
  ctl_case_t exp_tag[$];
  int        seal_word;

  task automatic drive_seal(input tx_case_t item);
    for (int k = 0; k < item.words.size(); k++) begin
      while (!group_burst && $urandom_range(4) == 0) begin
        seal_in_valid = 1'b0;
        @(negedge clk);
      end
      seal_in_valid     = 1'b1;
      seal_in_beat.data = item.words[k];
      seal_in_beat.sop  = (k == 0);
      seal_in_beat.eop  = (k == item.words.size() - 1);
      seal_in_beat.aad  = (k < ThdrWords);
      seal_in_ctx       = item.ctx;
      @(posedge clk);
      while (!seal_in_ready) @(posedge clk);
      @(negedge clk);
    end
    seal_in_valid = 1'b0;
    seal_in_beat  = '0;
  endtask

  task automatic run_seal(input int first, input int last);
    for (int i = first; i < last; i++) begin
      exp_seal.push_back(tx_cases[i]);
      drive_seal(tx_cases[i]);
      if (!group_burst) repeat ($urandom_range(6)) @(negedge clk);
    end
  endtask

  task automatic run_ctl(input int first, input int last);
    for (int i = first; i < last; i++) begin
      exp_tag.push_back(ctl_cases[i]);
      ctl_seal_valid = 1'b1;
      ctl_seal_hdr   = ctl_cases[i].hdr;
      ctl_seal_ctx   = ctl_cases[i].ctx;
      @(posedge clk);
      while (!ctl_seal_ready) @(posedge clk);
      @(negedge clk);
      ctl_seal_valid = 1'b0;
      if (!group_burst) repeat ($urandom_range(40)) @(negedge clk);
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seal_out_ready <= 1'b0;
      ctl_tag_ready  <= 1'b0;
    end else begin
      seal_out_ready <= group_burst || $urandom_range(4) != 0;
      ctl_tag_ready  <= group_burst || $urandom_range(2) != 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (seal_out_valid && seal_out_ready) begin
        if (exp_seal.size() == 0) begin
          check(1'b0, $sformatf("sealed word %h not expected", seal_out_beat.data));
        end else begin
          bit last;
          last = (seal_word == exp_seal[0].sealed.size() - 1);
          check(seal_out_beat.data == exp_seal[0].sealed[seal_word]
                  && seal_out_beat.sop == (seal_word == 0) && seal_out_beat.eop == last,
                $sformatf("packet %0d sealed word %0d: %h, expected %h (sop %0d eop %0d)",
                          exp_seal[0].id, seal_word, seal_out_beat.data,
                          exp_seal[0].sealed[seal_word], seal_out_beat.sop, seal_out_beat.eop));
          if (last) begin
            check(seal_out_fail == exp_seal[0].fail,
                  $sformatf("packet %0d fail mark %0d", exp_seal[0].id, seal_out_fail));
            void'(exp_seal.pop_front());
            seal_word = 0;
          end else begin
            seal_word++;
          end
        end
      end

      if (ctl_tag_valid && ctl_tag_ready) begin
        if (exp_tag.size() == 0) begin
          check(1'b0, $sformatf("control tag %h not expected", ctl_tag));
        end else begin
          ctl_case_t item;
          item = exp_tag.pop_front();
          check(ctl_tag == item.tag && ctl_tag_fail == item.fail,
                $sformatf("control header %0d tag %h fail %0d, expected %h fail %0d", item.id,
                          ctl_tag, ctl_tag_fail, item.tag, item.fail));
        end
      end
    end
  end

  // ===========================================================================
  // Groups
  // ===========================================================================

  task automatic background_commit(input key_case_t item);
    repeat (item.delay) @(negedge clk);
    commit(item);
  endtask

  task automatic run_group();
    int unsigned quiet;
    int unsigned group_start;
    group_start      = cycle;
    cfg_glb.clear_en = group_clear;
    foreach (keys[i]) commit(keys[i]);

    // Both directions and the background commits at once
    fork
      run_rx(0, (steps.size() > 0) ? steps[0].rx_first : rx_cases.size());
      run_seal(0, (steps.size() > 0) ? steps[0].tx_first : tx_cases.size());
      run_ctl(0, (steps.size() > 0) ? steps[0].ctl_first : ctl_cases.size());
      begin
        foreach (background[i]) begin
          automatic key_case_t item = background[i];
          fork
            background_commit(item);
          join_none
        end
        wait fork;
      end
    join

    // Steps: each commit beside its own packets, the next step once both
    // are done
    foreach (steps[k]) begin
      int rx_last;
      int tx_last;
      int ctl_last;
      rx_last  = (k + 1 < steps.size()) ? steps[k+1].rx_first : rx_cases.size();
      tx_last  = (k + 1 < steps.size()) ? steps[k+1].tx_first : tx_cases.size();
      ctl_last = (k + 1 < steps.size()) ? steps[k+1].ctl_first : ctl_cases.size();
      fork
        run_rx(steps[k].rx_first, rx_last);
        run_seal(steps[k].tx_first, tx_last);
        run_ctl(steps[k].ctl_first, ctl_last);
        background_commit(steps[k].commit);
      join
    end

    quiet = 0;
    while ((exp_rxd.size() > 0 || exp_rxc.size() > 0 || owed_words.size() > 0
            || verdict_queue.size() > 0 || exp_seal.size() > 0 || exp_tag.size() > 0)
           && quiet < QuietLimit) begin
      @(negedge clk);
      quiet++;
    end
    repeat (100) @(negedge clk);
    check(quiet < QuietLimit, $sformatf(
          "group %0d drained (%0d data, %0d control, %0d sealed, %0d tags left)", group_index,
          exp_rxd.size(), exp_rxc.size(), exp_seal.size(), exp_tag.size()));
    for (int i = 0; i < NumChecked; i++) begin
      check(got_cnt[Checked[i]] == expect_total[i],
            $sformatf("group %0d counter %0d: %0d, expected %0d", group_index, Checked[i],
                      got_cnt[Checked[i]], expect_total[i]));
    end
    check(got_cnt[CNT_CR_HOLD_FULL] == 0, $sformatf("group %0d hold buffer never full",
                                                    group_index));
    $display("group %0d%s: %0d received, %0d sealed, %0d tags, %0d commits beside them in %0d cycles",
             group_index, group_burst ? " (burst)" : "", rx_cases.size(), tx_cases.size(),
             ctl_cases.size(), steps.size(), cycle - group_start);
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    string path;
    rst_n                      = 1'b0;
    cycle                      = 0;
    key_wr_valid               = 1'b0;
    key_wr                     = '0;
    tp_valid                   = 1'b0;
    tp_beat                    = '0;
    tp_peer                    = '0;
    seal_in_valid              = 1'b0;
    seal_in_beat               = '0;
    seal_in_ctx                = '0;
    ctl_seal_valid             = 1'b0;
    ctl_seal_hdr               = '0;
    ctl_seal_ctx               = '0;
    seal_word                  = 0;
    commit_max                 = 0;
    groups_read                = 0;
    rec_taken                  = 0;
    group_burst                = 1'b0;
    cfg_glb                    = '0;
    cfg_dest                   = '0;
    cfg_dest[0].enable         = 1'b1;
    cfg_dest[0].rt_stream      = PrimaryRt;
    cfg_dest[0].settled_stream = PrimarySetl;
    cfg_dest[1].enable         = 1'b1;
    cfg_dest[1].rt_stream      = BackupRt;
    cfg_dest[1].settled_stream = BackupSetl;

    path = "gcm_unit.txt";
    void'($value$plusargs("cases=%s", path));
    case_fd = $fopen(path, "r");
    if (case_fd == 0) $fatal(1, "cannot open %s", path);

    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    while (read_group()) begin
      run_group();
      groups_read++;
    end
    check(groups_read > 0, "case file read to its end");
    $fclose(case_fd);

    $display("%0d data, %0d control, %0d bad, %0d refused, %0d no key, %0d auth, %0d tx no key",
             got_cnt[CNT_CR_DATA], got_cnt[CNT_CR_CONTROL], got_cnt[CNT_CR_BAD_FRAME],
             got_cnt[CNT_CR_CLEAR_REFUSED], got_cnt[CNT_CR_NO_KEY], got_cnt[CNT_CR_AUTH_FAIL],
             got_cnt[CNT_CR_TX_NO_KEY]);
    $display("longest key commit %0d cycles from the write to usable", commit_max);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "failures");
    $finish;
  end

endmodule
