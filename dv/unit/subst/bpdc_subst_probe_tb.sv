// =============================================================================
// bpdc_subst_probe_tb.sv : substitution datapath corner cases
// =============================================================================

`timescale 1ns / 1ps

module bpdc_subst_probe_tb;
  import bpdc_pkg::*;

  localparam int unsigned MaxCycles = 100_000;

  // ===========================================================================
  // Clock, reset and the unit
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = !clk;

  bpdc_cfg_glb_t                 cfg_glb = '0;
  logic                          rd_valid = 1'b0;
  logic                          rd_ready;
  bpdc_rec_rd_t                  rd = '0;
  logic                          sub_valid;
  logic                          sub_ready = 1'b1;
  bpdc_sub_word_t                sub;
  logic                          anc_valid;
  logic                          anc_ready = 1'b1;
  bpdc_anchor_upd_t              anc;
  logic             [NumCnt-1:0] sb_cnt;

  bpdc_subst #(
      .NUM_PHASORS(12)
  ) u_subst (
      .clk_i      (clk),
      .rst_n_i    (rst_n),
      .cfg_glb_i  (cfg_glb),
      .rd_valid_i (rd_valid),
      .rd_ready_o (rd_ready),
      .rd_i       (rd),
      .sub_valid_o(sub_valid),
      .sub_ready_i(sub_ready),
      .sub_o      (sub),
      .anc_valid_o(anc_valid),
      .anc_ready_i(anc_ready),
      .anc_o      (anc),
      .cnt_evt_o  (sb_cnt)
  );

  // ===========================================================================
  // Results
  // ===========================================================================

  int passed = 0;
  int failed = 0;
  int case_errors = 0;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic error(input string msg);
    if (case_errors < 8) $display("ERROR @%0d: %s", cycle, msg);
    case_errors++;
  endtask

  task automatic finish_case(input string name);
    if (case_errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, case_errors);
    end
    case_errors = 0;
  endtask

  // ===========================================================================
  // Jobs and the expected output
  // ===========================================================================

  typedef enum int {
    KIND_PRESENT,
    KIND_POISON_ANCHOR_OK,
    KIND_POISON_ANCHOR_POISON,
    KIND_POISON_NO_ANCHOR,
    KIND_MISSING_ANCHOR_OK,
    KIND_MISSING_ANCHOR_POISON,
    KIND_MISSING_NO_ANCHOR
  } kind_e;

  bpdc_sub_word_t   expect_sub        [$];
  bpdc_anchor_upd_t expect_anc        [$];
  int               expect_held = 0;
  int               expect_nodata = 0;
  int               count_held = 0;
  int               count_nodata = 0;
  int               words_taken = 0;

  function automatic logic [DataW-1:0] random_word();
    return {$urandom, $urandom};
  endfunction

  // Build the store's words for one job and the expected output record
  task automatic make_job(input kind_e kind, input bpdc_job_t job, output bpdc_rec_rd_t words[$]);
    logic             [DataW-1:0] record        [RecordWords];
    logic             [DataW-1:0] anchor        [RecordWords];
    logic             [DataW-1:0] source        [RecordWords];
    bpdc_subst_e                  code;
    bit                           has_record;
    bit                           record_poison;
    bit                           has_anchor;
    bit                           anchor_poison;
    bpdc_rec_head_t               head;
    bpdc_sub_word_t               out;
    bpdc_anchor_upd_t             done;
    bpdc_rec_rd_t                 word;

    foreach (record[w]) record[w] = random_word();
    foreach (anchor[w]) anchor[w] = random_word();
    has_record    = kind inside {KIND_PRESENT, KIND_POISON_ANCHOR_OK, KIND_POISON_ANCHOR_POISON,
                                 KIND_POISON_NO_ANCHOR};
    record_poison = kind inside {KIND_POISON_ANCHOR_OK, KIND_POISON_ANCHOR_POISON,
                                 KIND_POISON_NO_ANCHOR};
    has_anchor    = kind inside {KIND_POISON_ANCHOR_OK, KIND_POISON_ANCHOR_POISON,
                                 KIND_MISSING_ANCHOR_OK, KIND_MISSING_ANCHOR_POISON};
    anchor_poison = kind inside {KIND_POISON_ANCHOR_POISON, KIND_MISSING_ANCHOR_POISON};
    job.present = has_record;
    job.anchor_valid = has_anchor;

    // Store words, as the record store's read table gives them
    words.delete();
    if (has_record) begin
      for (int w = 0; w < RecordWords; w++) begin
        word = '0;
        word.data = record[w];
        word.word = WordIdxW'(w);
        word.src = RSRC_RECORD;
        word.poison = record_poison && (w == RecordWords - 1);
        word.job_last = (w == RecordWords - 1) && !(record_poison && has_anchor);
        word.job = job;
        words.push_back(word);
      end
    end
    if (has_anchor && (!has_record || record_poison)) begin
      for (int w = 0; w < RecordWords; w++) begin
        word = '0;
        word.data = anchor[w];
        word.word = WordIdxW'(w);
        word.src = RSRC_ANCHOR;
        word.poison = anchor_poison && (w == RecordWords - 1);
        word.job_last = (w == RecordWords - 1);
        word.job = job;
        words.push_back(word);
      end
    end
    if (!has_record && !has_anchor) begin
      for (int w = 0; w < RecordWords; w++) begin
        word = '0;
        word.word = WordIdxW'(w);
        word.src = RSRC_NONE;
        word.job_last = (w == RecordWords - 1);
        word.job = job;
        words.push_back(word);
      end
    end

    // Code from the last record of the job
    if (has_record && !record_poison) begin
      code   = SUBST_NONE;
      source = record;
    end else if (has_anchor && !anchor_poison) begin
      code   = SUBST_HELD;
      source = anchor;
    end else begin
      code = SUBST_NODATA;
      foreach (source[w]) source[w] = '0;
    end

    for (int w = 0; w < RecordWords; w++) begin
      out      = '0;
      out.word = WordIdxW'(w);
      out.job  = job;
      if (w == RecWordHead) begin
        head = source[0];
        head.flags.code = code;
        head.flags.late = (code == SUBST_NONE) && job.late;
        head.flags.offnom = (code == SUBST_NONE) && job.offnom;
        head.flags.reserved = '0;
        head.stream = 16'(job.stream);
        out.data = head;
      end else if (w == RecWordTime && code != SUBST_NONE) begin
        out.data = {job.slot.sec, 32'(job.slot.ns)};
      end else begin
        out.data = source[w];
      end
      expect_sub.push_back(out);
    end

    done         = '0;
    done.settled = job.settled;
    done.stream  = job.stream;
    done.present = job.present;
    done.index   = job.index;
    done.clean   = has_record && !record_poison;
    expect_anc.push_back(done);
    if (code == SUBST_HELD) expect_held++;
    if (code == SUBST_NODATA) expect_nodata++;
  endtask

  function automatic bpdc_job_t random_job();
    bpdc_job_t job;
    job            = '0;
    job.settled    = 1'($urandom);
    job.slot.sec   = $urandom;
    job.slot.ns    = NsW'($urandom_range(0, 999_999_999));
    job.slot.index = 16'($urandom);
    job.stream     = StreamW'($urandom);
    job.index      = RecordW'($urandom);
    job.late       = 1'($urandom);
    job.offnom     = 1'($urandom);
    job.anchor     = RecordW'($urandom);
    job.first      = 1'($urandom);
    job.last       = 1'($urandom);
    return job;
  endfunction

  // ===========================================================================
  // Monitors
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      if (sb_cnt[CNT_SB_HELD]) count_held++;
      if (sb_cnt[CNT_SB_NODATA]) count_nodata++;
      if (rd_valid && rd_ready) words_taken++;
      if (sub_valid && sub_ready) begin
        if (expect_sub.size() == 0) begin
          error("output word with none expected");
        end else begin
          bpdc_sub_word_t want;
          want = expect_sub.pop_front();
          if (sub !== want) begin
            error(
                $sformatf(
                "word %0d data %h, want word %0d data %h", sub.word, sub.data, want.word, want.data
                ));
          end
        end
      end
      if (anc_valid && anc_ready) begin
        if (expect_anc.size() == 0) begin
          error("completion with none expected");
        end else begin
          bpdc_anchor_upd_t want;
          want = expect_anc.pop_front();
          if (anc !== want) error($sformatf("completion %p, want %p", anc, want));
        end
      end
    end
  end

  // ===========================================================================
  // Driver
  // ===========================================================================

  task automatic drive(input bpdc_rec_rd_t words[$]);
    foreach (words[i]) begin
      @(negedge clk);
      rd_valid = 1'b1;
      rd       = words[i];
      @(posedge clk);
      while (!rd_ready) @(posedge clk);
    end
    @(negedge clk);
    rd_valid = 1'b0;
  endtask

  task automatic run_job(input kind_e kind, input bpdc_job_t job);
    bpdc_rec_rd_t words[$];
    make_job(kind, job, words);
    drive(words);
  endtask

  task automatic wait_drained();
    int idle;
    idle = 0;
    while (idle < 30) begin
      @(negedge clk);
      idle = (expect_sub.size() == 0 && expect_anc.size() == 0) ? idle + 1 : 0;
    end
  endtask

  task automatic check_counts(input string name);
    if (count_held != expect_held || count_nodata != expect_nodata) begin
      error($sformatf(
            "counted %0d held and %0d no-data, want %0d and %0d",
            count_held,
            count_nodata,
            expect_held,
            expect_nodata
            ));
    end
    finish_case(name);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    bpdc_job_t job;
    int        taken_before;

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Every kind with late and off-nominal set, the largest stream and slot
    for (int k = 0; k <= int'(KIND_MISSING_NO_ANCHOR); k++) begin
      job          = random_job();
      job.late     = 1'b1;
      job.offnom   = 1'b1;
      job.stream   = StreamW'(511);
      job.slot.sec = 32'hFFFF_FFFF;
      job.slot.ns  = NsW'(999_999_999);
      run_job(kind_e'(k), job);
    end
    wait_drained();
    check_counts("kinds_at_field_ends");

    // Completions waiting: the third job's last word waits for room
    anc_ready = 1'b0;
    taken_before = words_taken;
    fork
      begin
        for (int n = 0; n < 3; n++) run_job(KIND_PRESENT, random_job());
      end
      begin
        repeat (120) @(negedge clk);
        if (words_taken - taken_before != 3 * RecordWords - 1) begin
          error($sformatf(
                "%0d words taken with both completions waiting, want %0d",
                words_taken - taken_before,
                3 * RecordWords - 1
                ));
        end
        if (rd_ready || !rd_valid || rd.word != WordIdxW'(RecordWords - 1)) begin
          error("last word of the third job not held");
        end
        anc_ready = 1'b1;
      end
    join
    wait_drained();
    check_counts("completions_full");

    // Output stalled: both buffers fill and the store waits
    sub_ready = 1'b0;
    taken_before = words_taken;
    fork
      begin
        run_job(KIND_POISON_ANCHOR_OK, random_job());
        run_job(KIND_MISSING_NO_ANCHOR, random_job());
        run_job(KIND_PRESENT, random_job());
      end
      begin
        repeat (150) @(negedge clk);
        if (words_taken - taken_before != 3 * RecordWords) begin
          error($sformatf(
                "%0d words taken with the output stalled, want %0d",
                words_taken - taken_before,
                3 * RecordWords
                ));
        end
        sub_ready = 1'b1;
      end
    join
    wait_drained();
    check_counts("output_stalled");

    // Random kinds with backpressure on both outputs
    fork
      begin
        for (int n = 0; n < 60; n++) run_job(kind_e'($urandom_range(0, 6)), random_job());
      end
      begin
        repeat (3000) begin
          @(negedge clk);
          sub_ready = 1'($urandom_range(0, 2) != 0);
          anc_ready = 1'($urandom_range(0, 3) == 0);
        end
        sub_ready = 1'b1;
        anc_ready = 1'b1;
      end
    join
    wait_drained();
    check_counts("random_kinds");

    // Reset inside a job, then a job whose first word is taken in the first
    // cycle after reset
    fork
      run_job(KIND_POISON_ANCHOR_OK, random_job());
      repeat (20) @(negedge clk);
    join_any
    disable fork;
    rst_n    = 1'b0;
    rd_valid = 1'b0;
    expect_sub.delete();
    expect_anc.delete();
    fork
      run_job(KIND_MISSING_ANCHOR_OK, random_job());
      begin
        @(negedge clk);
        rst_n = 1'b1;
        #0.5;
        if (!rd_ready) error("not ready in the first cycle after reset");
      end
    join
    run_job(KIND_PRESENT, random_job());
    wait_drained();
    finish_case("reset_inside_job");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "substitution probe failed");
    $finish;
  end

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog expired");
  end

endmodule
