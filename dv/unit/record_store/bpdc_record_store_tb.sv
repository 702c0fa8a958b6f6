// =============================================================================
// bpdc_record_store_tb.sv : record store unit testbench
// =============================================================================

`timescale 1ns / 1ps

module bpdc_record_store_tb
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_RECORDS = 1024
);

  localparam int unsigned MaxCycles = 160 * NUM_RECORDS + 300_000;
  localparam int unsigned MaxResv = (1 << RecCountW) - 1;
  localparam int unsigned Burst = (NUM_RECORDS >= 128) ? 64 : NUM_RECORDS / 2;
  localparam int unsigned Drains = (NUM_RECORDS >= 64) ? 20 : 4;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = !clk;

  logic                          resv_valid = 1'b0;
  logic          [RecCountW-1:0] resv_count = '0;
  logic                          resv_ok;
  logic                          rec_wr_valid = 1'b0;
  logic                          rec_wr_ready;
  bpdc_rec_wr_t                  rec_wr = '0;
  logic                          arr_valid;
  logic                          arr_ready = 1'b0;
  bpdc_arrival_t                 arr;
  logic                          ref_valid = 1'b0;
  logic                          ref_ready;
  bpdc_ref_op_t                  ref_op = '0;
  logic                          job_valid = 1'b0;
  logic                          job_ready;
  bpdc_job_t                     job = '0;
  logic                          rd_valid;
  logic                          rd_ready = 1'b0;
  bpdc_rec_rd_t                  rd;
  logic          [   NumCnt-1:0] cnt_evt;
  logic          [   NumIrq-1:0] irq_evt;
  logic          [          1:0] ecc_mode = '0;
  logic          [ WordIdxW-1:0] ecc_word = '0;
  logic                          ecc_done;

  bpdc_record_store #(
      .NUM_RECORDS(NUM_RECORDS)
  ) dut (
      .clk_i            (clk),
      .rst_n_i          (rst_n),
      .rst_free_n_i     ({3{rst_n}}),
      .rst_array_n_i    (rst_n),
      .resv_valid_i     (resv_valid),
      .resv_count_i     (resv_count),
      .resv_ok_o        (resv_ok),
      .rec_wr_valid_i   (rec_wr_valid),
      .rec_wr_ready_o   (rec_wr_ready),
      .rec_wr_i         (rec_wr),
      .arr_valid_o      (arr_valid),
      .arr_ready_i      (arr_ready),
      .arr_o            (arr),
      .ref_valid_i      (ref_valid),
      .ref_ready_o      (ref_ready),
      .ref_i            (ref_op),
      .job_valid_i      (job_valid),
      .job_ready_o      (job_ready),
      .job_i            (job),
      .rd_valid_o       (rd_valid),
      .rd_ready_i       (rd_ready),
      .rd_o             (rd),
      .ecc_mode_i       (ecc_mode),
      .ecc_word_i       (ecc_word),
      .ecc_inject_done_o(ecc_done),
      .cnt_evt_o        (cnt_evt),
      .irq_evt_o        (irq_evt)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  logic          [  DataW-1:0] model_data          [NUM_RECORDS] [RecordWords];
  logic          [StreamW-1:0] model_stream        [NUM_RECORDS];
  int                          model_count         [NUM_RECORDS];
  int                          model_free          [          $];
  int                          model_avail;

  bpdc_arrival_t               expect_arr          [          $];
  bpdc_rec_rd_t                expect_rd           [          $];
  int                          job_taken           [          $];
  int                          read_latency        [          $];

  int                          passed;
  int                          failed;
  int                          case_errors;
  int                          cycle;
  int                          corrected_events;
  int                          poison_events;
  int                          irq_events;
  int                          arr_ready_pct = 100;
  int                          rd_ready_pct = 100;
  int                          wr_words;
  int                          rd_words;
  int                          inject_events;
  // Free running: words and arrivals are collected, not compared
  bit                          free_run;
  bpdc_arrival_t               seen_arr            [          $];
  int                          seen_at             [          $];
  bpdc_rec_rd_t                seen_rd             [          $];

  // Cycle number of the current rising edge
  function automatic int now();
    return int'(($realtime - 1.0) / 2.0);
  endfunction

  function automatic logic chance(input int percent);
    return $urandom % 100 < percent;
  endfunction

  task automatic error(input string msg);
    $display("ERROR @%0d: %s", cycle, msg);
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
  // Monitors
  // ===========================================================================

  always @(posedge clk) begin
    cycle++;
    if (cycle > MaxCycles) begin
      $display("ERROR: watchdog expired at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (cnt_evt[CNT_RS_CORRECTED]) corrected_events++;
      if (cnt_evt[CNT_RS_POISON]) poison_events++;
      if (irq_evt[IRQ_POISON]) irq_events++;
      if (rec_wr_valid && rec_wr_ready) wr_words++;
      if (ecc_done) inject_events++;
    end
  end

  always @(posedge clk) begin
    bpdc_arrival_t want;
    if (rst_n && arr_valid && arr_ready && free_run) begin
      seen_arr.push_back(arr);
    end else if (rst_n && arr_valid && arr_ready) begin
      if (expect_arr.size() == 0) begin
        error($sformatf("unexpected arrival index %0d", arr.index));
      end else begin
        want = expect_arr.pop_front();
        if (arr !== want) begin
          error($sformatf(
                "arrival got stream %0d index %0d ts %h, want %0d %0d %h",
                arr.stream,
                arr.index,
                arr.ts,
                want.stream,
                want.index,
                want.ts
                ));
        end
      end
    end
  end

  always @(posedge clk) begin
    bpdc_rec_rd_t want;
    if (rst_n && rd_valid && rd_ready && free_run) begin
      seen_rd.push_back(rd);
      seen_at.push_back(cycle);
    end else if (rst_n && rd_valid && rd_ready) begin
      rd_words++;
      if (rd.word == '0 && (rd.src == RSRC_RECORD || (!rd.job.present && rd.src != RSRC_NEXT))
          && job_taken.size() != 0) begin
        read_latency.push_back(now() - job_taken.pop_front());
      end
      if (expect_rd.size() == 0) begin
        error($sformatf("unexpected read word %0d src %0d", rd.word, rd.src));
      end else begin
        want = expect_rd.pop_front();
        if (rd !== want) begin
          error($sformatf(
                "read word %0d src %0d poison %0d last %0d data %h, want %0d %0d %0d %0d %h",
                rd.word,
                rd.src,
                rd.poison,
                rd.job_last,
                rd.data,
                want.word,
                want.src,
                want.poison,
                want.job_last,
                want.data
                ));
        end
      end
    end
  end

  // Random ready on the outputs
  always @(negedge clk) begin
    arr_ready <= chance(arr_ready_pct);
    rd_ready  <= chance(rd_ready_pct);
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  // Probe the reservation answer without taking anything
  task automatic check_avail(input string where);
    int probe;
    probe = (model_avail < MaxResv) ? model_avail : MaxResv;
    resv_valid = 1'b0;
    resv_count = RecCountW'(probe);
    #0.1;
    if (!resv_ok) error($sformatf("%s: %0d free records refused", where, probe));
    if (model_avail < MaxResv) begin
      resv_count = RecCountW'(model_avail + 1);
      #0.1;
      if (resv_ok)
        error($sformatf("%s: %0d records granted with %0d free", where, model_avail + 1, model_avail
              ));
    end
  endtask

  // Reserve at the next edge and compare with the model
  task automatic reserve(input int count, input logic expect_ok);
    @(negedge clk);
    resv_valid = 1'b1;
    resv_count = RecCountW'(count);
    #0.1;
    if (resv_ok !== expect_ok) begin
      error($sformatf(
            "reserve %0d with %0d free: ok %0d, want %0d", count, model_avail, resv_ok, expect_ok));
    end
    if (resv_ok) model_avail -= count;
    @(negedge clk);
    resv_valid = 1'b0;
  endtask

  task automatic reserve_many(input int count);
    int chunk;
    while (count > 0) begin
      chunk = (count > MaxResv) ? MaxResv : count;
      reserve(chunk, 1'b1);
      count -= chunk;
    end
  endtask

  // One record of random words; the model learns its index from the free list
  task automatic write_record(input logic [StreamW-1:0] stream, input int gap_pct);
    logic          [DataW-1:0] words   [RecordWords];
    bpdc_arrival_t             arrival;
    int                        index;
    for (int w = 0; w < RecordWords; w++) begin
      words[w] = {$urandom, $urandom};
    end
    index          = model_free.pop_front();
    arrival.stream = stream;
    arrival.index  = RecordW'(index);
    arrival.ts     = words[RecWordTime];
    expect_arr.push_back(arrival);
    model_stream[index] = stream;
    model_count[index]  = 1;
    for (int w = 0; w < RecordWords; w++) begin
      model_data[index][w] = words[w];
    end
    for (int w = 0; w < RecordWords; w++) begin
      while (chance(
          gap_pct
      )) begin
        rec_wr_valid = 1'b0;
        @(negedge clk);
      end
      rec_wr_valid  = 1'b1;
      rec_wr.data   = words[w];
      rec_wr.word   = WordIdxW'(w);
      rec_wr.stream = stream;
      do @(posedge clk); while (!rec_wr_ready);
      @(negedge clk);
      rec_wr_valid = 1'b0;
    end
  endtask

  task automatic ref_update(input int index, input int delta);
    ref_valid    = 1'b1;
    ref_op.index = RecordW'(index);
    ref_op.delta = 3'(delta);
    do @(posedge clk); while (!ref_ready);
    @(negedge clk);
    ref_valid = 1'b0;
    model_count[index] += delta;
    if (model_count[index] == 0) begin
      model_free.push_back(index);
      model_avail++;
    end
  endtask

  function automatic bpdc_job_t make_job(input logic present, input int index,
                                         input logic anchor_valid, input int anchor,
                                         input logic next_valid = 1'b0, input int next = 0);
    bpdc_job_t j;
    j              = '0;
    j.settled      = 1'($urandom);
    j.slot.sec     = $urandom;
    j.slot.ns      = NsW'($urandom);
    j.slot.index   = 16'($urandom);
    j.stream       = StreamW'($urandom);
    j.present      = present;
    j.index        = RecordW'(index);
    j.late         = 1'($urandom);
    j.offnom       = 1'($urandom);
    j.anchor_valid = anchor_valid;
    j.anchor       = RecordW'(anchor);
    j.first        = 1'($urandom);
    j.last         = 1'($urandom);
    // The later end comes only with an anchor, on settled jobs
    if (next_valid && anchor_valid) begin
      j.settled    = 1'b1;
      j.next_valid = 1'b1;
      j.next_index = RecordW'(next);
      j.gap_len    = GapW'($urandom_range(2, MaxGap));
      j.gap_pos    = GapW'($urandom_range(1, int'(j.gap_len) - 1));
    end
    return j;
  endfunction

  // Expected words of one record of a job
  task automatic expect_record(input bpdc_job_t j, input bpdc_rsrc_e src, input int index,
                               input logic poison, input logic job_last);
    bpdc_rec_rd_t w;
    for (int i = 0; i < RecordWords; i++) begin
      w.data     = (src == RSRC_NONE) ? '0 : model_data[index][i];
      w.word     = WordIdxW'(i);
      w.src      = src;
      w.poison   = (i == RecordWords - 1) && poison;
      w.job_last = (i == RecordWords - 1) && job_last;
      w.job      = j;
      expect_rd.push_back(w);
    end
  endtask

  // Issue a job; the bad flags tell the expected reads which records are
  // poisoned. The read order is record, then anchor and later end. A
  // poisoned real-time record ends its job, because the substitution
  // datapath holds a copy of the anchor.
  task automatic issue_job(input bpdc_job_t j, input logic record_bad, input logic anchor_bad,
                           input logic next_bad = 1'b0);
    if (j.present && !(record_bad && j.anchor_valid && j.settled)) begin
      expect_record(j, RSRC_RECORD, j.index, record_bad, 1'b1);
    end else if (j.anchor_valid) begin
      if (j.present) expect_record(j, RSRC_RECORD, j.index, 1'b1, 1'b0);
      expect_record(j, RSRC_ANCHOR, j.anchor, anchor_bad, !j.next_valid);
      if (j.next_valid) expect_record(j, RSRC_NEXT, j.next_index, next_bad, 1'b1);
    end else begin
      expect_record(j, RSRC_NONE, 0, 1'b0, 1'b1);
    end
    job_valid = 1'b1;
    job       = j;
    do @(posedge clk); while (!job_ready);
    job_taken.push_back(now());
    @(negedge clk);
    job_valid = 1'b0;
  endtask

  // Two data bits of word 9 of a record inverted, so its reads are
  // poisoned, or restored by a second call
  task automatic poison_record(input int index);
    dut.u_record_ram.flip_bit(ram_row(index, 9), ram_bit(9, 5));
    dut.u_record_ram.flip_bit(ram_row(index, 9), ram_bit(9, 33));
    model_data[index][9] ^= 64'h0000_0002_0000_0020;
  endtask

  task automatic wait_reads_done();
    int guard;
    guard = 0;
    while ((expect_rd.size() != 0 || expect_arr.size() != 0) && guard < 20000) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= 20000) error("outputs did not drain");
    repeat (8) @(negedge clk);
  endtask

  // Row and bit of a data bit of a word in the record array
  function automatic int ram_row(input int index, input int word);
    return index * 8 + word / 2;
  endfunction

  function automatic int ram_bit(input int word, input int data_bit);
    return (word % 2) * CodeW + data_bit;
  endfunction

  // Release records until count of them are free, then reserve them
  task automatic make_room(input int count);
    int index;
    for (int n = 0; n < count; n++) begin
      index = live_record();
      while (model_count[index] > 0) ref_update(index, -1);
    end
    reserve_many(count);
  endtask

  // The register returns MODE to 0 when the store takes it
  always @(posedge clk) begin
    if (rst_n && ecc_done) ecc_mode <= '0;
  end

  function automatic int live_record();
    int index;
    do index = $urandom_range(NUM_RECORDS - 1); while (model_count[index] == 0);
    return index;
  endfunction

  // ===========================================================================
  // Corner cases, each from a reset
  // ===========================================================================

  int start_corrected;
  int start_poisoned;
  int start_irqs;

  task automatic check(input bit ok, input string what);
    if (!ok) error(what);
  endtask

  function automatic logic [DataW-1:0] word_data(int unsigned tag, int unsigned w);
    return {16'hC0DE, 16'(tag), 16'(w), 16'(tag ^ (w << 8))};
  endfunction

  // Reserve count records, asserting the request until it is granted
  task automatic probe_reserve(input int unsigned count);
    @(negedge clk);
    resv_valid = 1'b1;
    resv_count = RecCountW'(count);
    @(posedge clk);
    while (!resv_ok) @(posedge clk);
    @(negedge clk);
    resv_valid = 1'b0;
  endtask

  task automatic probe_write_record(input int unsigned tag, input int unsigned stream);
    for (int unsigned w = 0; w < RecordWords; w++) begin
      @(negedge clk);
      rec_wr_valid  = 1'b1;
      rec_wr.word   = WordIdxW'(w);
      rec_wr.stream = StreamW'(stream);
      rec_wr.data   = (w == RecWordTime) ? {32'(tag), 32'(1000 + tag)} : word_data(tag, w);
      @(posedge clk);
      while (!rec_wr_ready) @(posedge clk);
    end
    @(negedge clk);
    rec_wr_valid = 1'b0;
  endtask

  // Store one record and return the index that its arrival names
  task automatic probe_store(input int unsigned tag, output int index);
    int seen_arr_before;
    seen_arr_before = seen_arr.size();
    probe_reserve(1);
    probe_write_record(tag, tag % 4);
    for (int i = 0; i < 20 && seen_arr.size() == seen_arr_before; i++) @(posedge clk);
    index = (seen_arr.size() > seen_arr_before) ? int'(seen_arr[$].index) : -1;
  endtask

  // Reference update, returns the cycle in which it was taken
  task automatic probe_update(input int unsigned index, input int delta, output int taken);
    @(negedge clk);
    ref_valid    = 1'b1;
    ref_op.index = RecordW'(index);
    ref_op.delta = 3'(delta);
    @(posedge clk);
    while (!ref_ready) @(posedge clk);
    taken = cycle;
    @(negedge clk);
    ref_valid = 1'b0;
  endtask

  task automatic probe_start();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (NUM_RECORDS + 4) @(negedge clk);
    seen_arr.delete();
    begin
      seen_rd.delete();
      seen_at.delete();
    end
    start_corrected = corrected_events;
    start_poisoned  = poison_events;
    start_irqs      = irq_events;
  endtask

  // Fill the store, so that every record holds one reference
  task automatic probe_fill(output int index_of[NUM_RECORDS]);
    bit in_order;
    in_order = 1'b1;
    for (int unsigned r = 0; r < NUM_RECORDS; r++) begin
      probe_store(r, index_of[r]);
      if (index_of[r] != int'(r)) in_order = 1'b0;
    end
    check(in_order, "indices handed out from 0 upwards after reset");
  endtask

  // resv_ok_o for one record, sampled before the edge of each cycle
  task automatic probe_ok(input int cycles, output bit ok[$]);
    ok = {};
    @(negedge clk);
    resv_count = RecCountW'(1);
    for (int i = 0; i < cycles; i++) begin
      @(posedge clk);
      ok.push_back(resv_ok);
    end
  endtask

  // ===========================================================================
  // Cases
  // ===========================================================================

  // A count that reaches zero frees its record for reservations exactly two
  // cycles after the update was taken, and not before
  task automatic case_release_timing();
    int index_of[NUM_RECORDS];
    int taken;
    int victim;
    int again;
    bit ok[$];
    probe_start();
    probe_fill(index_of);
    @(negedge clk);
    resv_count = RecCountW'(1);
    @(posedge clk);
    check(!resv_ok, "full store refuses one more record");

    victim = index_of[NUM_RECORDS/2];
    fork
      probe_update(victim, -1, taken);
      probe_ok(6, ok);
    join
    // ok[i] is the answer in the i-th cycle after the update's negedge
    check(ok.size() == 6 && !ok[0] && !ok[1] && ok[2], $sformatf(
          "release visible two cycles after the update (%p)", ok));
    probe_store(900, again);
    check(again == victim, $sformatf("freed record %0d handed out again (got %0d)", victim, again));
  endtask

  // Updates in consecutive cycles on one record and on two alternating
  // records, up to the largest count and back to zero
  task automatic case_count_chain();
    int index_of[NUM_RECORDS];
    int a;
    int b;
    int ops_index[$];
    int ops_delta[$];
    int zero_at;
    bit early;
    bit late;
    int first;
    int second;
    probe_start();
    probe_fill(index_of);
    a         = index_of[1];
    b         = index_of[2];

    // a: 1 +2 +2 +2 = 7 and back, b: 1 +1 = 2 and back, b reaches zero first
    ops_index = {a, b, a, a, a, a, b, a, a, b, a, a, a};
    ops_delta = {2, 1, 2, 2, -1, -1, -1, -1, -1, -1, -1, -1, -1};
    zero_at   = 9;
    early     = 1'b0;
    late      = 1'b0;
    for (int i = 0; i < ops_index.size(); i++) begin
      @(negedge clk);
      ref_valid  = 1'b1;
      ref_op     = '{index: RecordW'(ops_index[i]), delta: 3'(ops_delta[i])};
      resv_count = RecCountW'(1);
      @(posedge clk);
      if (!ref_ready) late = 1'b1;
      if (i <= zero_at + 1 && resv_ok) early = 1'b1;
      if (i == zero_at + 2 && !resv_ok) late = 1'b1;
    end
    @(negedge clk);
    ref_valid = 1'b0;
    repeat (3) @(negedge clk);
    check(!early && !late, "first record free exactly two cycles after its count reached zero");

    @(negedge clk);
    resv_count = RecCountW'(2);
    @(posedge clk);
    check(resv_ok, "both records free after the chains reach zero");
    probe_store(901, first);
    probe_store(902, second);
    check(first == b && second == a, $sformatf(
          "records handed out in the order their counts reached zero (%0d %0d, want %0d %0d)",
          first,
          second,
          b,
          a
          ));
  endtask

  // A poisoned settled record with an anchor, then a clean record with an
  // anchor, then a job with no source, back to back: the anchor follows in
  // the same job after two lost read slots, and none is lost at the clean
  // decision
  task automatic case_poison_anchor_back_to_back();
    int        index_of   [NUM_RECORDS];
    bpdc_job_t first_job;
    bpdc_job_t second_job;
    bpdc_job_t third_job;
    int        p;
    int        anchor;
    int        q;
    bit        gapless;
    bit        data_ok;
    bit        flags_ok;
    probe_start();
    probe_fill(index_of);
    p      = index_of[3];
    anchor = index_of[4];
    q      = index_of[5];

    // Two bits of word 6 of record p (row 3, low half)
    dut.u_record_ram.flip_bit(8 * p + 3, 8'd5);
    dut.u_record_ram.flip_bit(8 * p + 3, 8'd40);
    // One bit of word 9 of the second job's record (row 4, high half)
    dut.u_record_ram.flip_bit(8 * q + 4, 8'(CodeW + 11));

    first_job               = '0;
    first_job.present       = 1'b1;
    first_job.index         = RecordW'(p);
    first_job.anchor_valid  = 1'b1;
    first_job.anchor        = RecordW'(anchor);
    first_job.stream        = 9'd3;
    first_job.settled       = 1'b1;
    second_job              = '0;
    second_job.present      = 1'b1;
    second_job.index        = RecordW'(q);
    second_job.anchor_valid = 1'b1;
    second_job.anchor       = RecordW'(anchor);
    second_job.stream       = 9'd5;
    second_job.settled      = 1'b1;
    third_job               = '0;
    third_job.stream        = 9'd6;

    begin
      seen_rd.delete();
      seen_at.delete();
    end
    for (int k = 0; k < 3; k++) begin
      @(negedge clk);
      job_valid = 1'b1;
      job       = (k == 0) ? first_job : (k == 1) ? second_job : third_job;
      @(posedge clk);
      while (!job_ready) @(posedge clk);
    end
    @(negedge clk);
    job_valid = 1'b0;
    repeat (80) @(negedge clk);

    check(seen_rd.size() == 64, $sformatf("jobs of 32, 16 and 16 words (got %0d)", seen_rd.size()));
    if (seen_rd.size() == 64) begin
      gapless  = 1'b1;
      data_ok  = 1'b1;
      flags_ok = 1'b1;
      // The anchor decision waits for the decode of the poisoned record's
      // last row, which costs exactly two read slots before the anchor.
      for (int i = 1; i < 64; i++) begin
        if (seen_at[i] != seen_at[i-1] + ((i == 16) ? 5 : 1)) gapless = 1'b0;
      end
      for (int i = 0; i < 64; i++) begin
        bpdc_rec_rd_t w;
        int           tag;
        bit           is_last;
        w       = seen_rd[i];
        tag     = (i < 16) ? 3 : (i < 32) ? 4 : 5;
        is_last = (i == 31) || (i == 47) || (i == 63);
        if (w.word != WordIdxW'(i % 16)) flags_ok = 1'b0;
        if (w.src != ((i >= 48) ? RSRC_NONE : (i >= 16 && i < 32) ? RSRC_ANCHOR : RSRC_RECORD))
          flags_ok = 1'b0;
        if (w.job_last != is_last) flags_ok = 1'b0;
        if (w.poison != (i == 15)) flags_ok = 1'b0;
        if (w.job.stream != ((i < 32) ? 9'd3 : (i < 48) ? 9'd5 : 9'd6)) flags_ok = 1'b0;
        // Word 6 of the first record is uncorrectable and is delivered as stored
        if (i >= 48) begin
          if (w.data != '0) data_ok = 1'b0;
        end else if (i != 6 && w.data != ((i % 16 == RecWordTime) ? {32'(tag), 32'(1000 + tag)} :
                                          word_data(
                tag, i % 16
            ))) begin
          data_ok = 1'b0;
        end
      end
      check(gapless, "two read slots lost before the anchor, none before the next job");
      check(flags_ok, "word index, source, poison and job_last of both jobs");
      check(data_ok, "record words, the corrected word and the zero words delivered");
    end
    check(
        poison_events - start_poisoned == 1 && irq_events - start_irqs == 1
          && corrected_events - start_corrected == 1,
        $sformatf(
        "one poison pulse with its interrupt and one correction (%0d %0d %0d)",
        poison_events - start_poisoned,
        irq_events - start_irqs,
        corrected_events - start_corrected
        ));
  endtask

  // The same jobs in a real-time close: the poisoned record ends its job and
  // the next job follows without a lost read slot
  task automatic case_rt_poison_back_to_back();
    int        index_of[NUM_RECORDS];
    bpdc_job_t jobs    [3];
    int        p;
    int        anchor;
    int        q;
    bit        gapless;
    bit        flags_ok;
    probe_start();
    probe_fill(index_of);
    p      = index_of[3];
    anchor = index_of[4];
    q      = index_of[5];
    dut.u_record_ram.flip_bit(8 * p + 7, 8'd5);
    dut.u_record_ram.flip_bit(8 * p + 7, 8'd40);

    jobs[0]              = '0;
    jobs[0].present      = 1'b1;
    jobs[0].index        = RecordW'(p);
    jobs[0].anchor_valid = 1'b1;
    jobs[0].anchor       = RecordW'(anchor);
    jobs[0].stream       = 9'd3;
    jobs[0].first        = 1'b1;
    jobs[1]              = jobs[0];
    jobs[1].index        = RecordW'(q);
    jobs[1].stream       = 9'd5;
    jobs[1].first        = 1'b0;
    jobs[2]              = '0;
    jobs[2].stream       = 9'd6;

    begin
      seen_rd.delete();
      seen_at.delete();
    end
    for (int k = 0; k < 3; k++) begin
      @(negedge clk);
      job_valid = 1'b1;
      job       = jobs[k];
      @(posedge clk);
      while (!job_ready) @(posedge clk);
    end
    @(negedge clk);
    job_valid = 1'b0;
    repeat (80) @(negedge clk);

    check(seen_rd.size() == 48, $sformatf("jobs of 16 words each (got %0d)", seen_rd.size()));
    if (seen_rd.size() == 48) begin
      gapless  = 1'b1;
      flags_ok = 1'b1;
      for (int i = 1; i < 48; i++) begin
        if (seen_at[i] != seen_at[i-1] + 1) gapless = 1'b0;
      end
      for (int i = 0; i < 48; i++) begin
        if (seen_rd[i].src != ((i >= 32) ? RSRC_NONE : RSRC_RECORD)) flags_ok = 1'b0;
        if (seen_rd[i].job_last != (i % 16 == 15)) flags_ok = 1'b0;
        if (seen_rd[i].poison != (i == 15)) flags_ok = 1'b0;
      end
      check(gapless, "no read slot lost after the poisoned real-time record");
      check(flags_ok, "the poisoned real-time record ends its job");
    end
    check(poison_events - start_poisoned == 1, "one poisoned word counted");
  endtask

  // Two seen_arr can wait. The third record's last word and the first word
  // of a fourth wait in the input registers, so the second word of the
  // fourth is not taken.
  task automatic case_arrival_backpressure();
    bit held;
    probe_start();
    arr_ready_pct = 0;
    repeat (2) @(negedge clk);
    probe_reserve(4);
    probe_write_record(10, 1);
    probe_write_record(11, 2);
    held = 1'b0;
    fork
      begin
        probe_write_record(12, 3);
        probe_write_record(13, 0);
      end
      begin
        repeat (40) @(posedge clk);
        held = rec_wr_valid && !rec_wr_ready && (rec_wr.word == WordIdxW'(1));
        @(negedge clk);
        arr_ready_pct = 100;
      end
    join
    repeat (20) @(negedge clk);
    check(held, "words after the third record's last word wait while two seen_arr wait");
    check(
        seen_arr.size() == 4 && seen_arr[0].index == 0 && seen_arr[1].index == 1
          && seen_arr[2].index == 2 && seen_arr[2].stream == 9'd3
          && seen_arr[2].ts == {32'd12, 32'd1012} && seen_arr[3].index == 3,
        "four seen_arr in order with stream and time");
  endtask

  // While rec_wr_valid_i is low the bus carries another even word with other
  // data, which must not reach the row being assembled
  task automatic case_idle_bus_inside_record();
    int               index;
    int               seen_arr_before;
    bpdc_job_t        read_job;
    bit               data_ok;
    logic      [63:0] want;
    probe_start();
    seen_arr_before = seen_arr.size();
    probe_reserve(1);
    for (int unsigned w = 0; w < RecordWords; w++) begin
      @(negedge clk);
      rec_wr_valid  = 1'b1;
      rec_wr.word   = WordIdxW'(w);
      rec_wr.stream = StreamW'(7);
      rec_wr.data   = (w == RecWordTime) ? {32'd77, 32'd1077} : word_data(77, w);
      @(posedge clk);
      while (!rec_wr_ready) @(posedge clk);

      @(negedge clk);
      rec_wr_valid = 1'b0;
      rec_wr.word  = WordIdxW'((w + 4) & 14);
      rec_wr.data  = {$urandom, $urandom};
      @(posedge clk);
    end
    @(negedge clk);
    rec_wr_valid = 1'b0;
    for (int i = 0; i < 20 && seen_arr.size() == seen_arr_before; i++) @(posedge clk);
    index = (seen_arr.size() > seen_arr_before) ? int'(seen_arr[$].index) : -1;
    check(index >= 0, "arrival for a record written with idle cycles");

    read_job         = '0;
    read_job.present = 1'b1;
    read_job.index   = RecordW'(index);
    read_job.stream  = 9'd7;
    begin
      seen_rd.delete();
      seen_at.delete();
    end
    @(negedge clk);
    job_valid = 1'b1;
    job       = read_job;
    @(posedge clk);
    while (!job_ready) @(posedge clk);
    @(negedge clk);
    job_valid = 1'b0;
    repeat (40) @(negedge clk);

    data_ok = (seen_rd.size() == RecordWords);
    for (int i = 0; i < seen_rd.size(); i++) begin
      want = (i == RecWordTime) ? {32'd77, 32'd1077} : word_data(77, i);
      if (seen_rd[i].data != want || seen_rd[i].poison) data_ok = 1'b0;
    end
    check(data_ok, $sformatf(
          "record read back as written, idle bus ignored (%0d words)", seen_rd.size()));
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    int seed_cycle;
    int index;
    int other;
    int picks[3];
    int chosen;
    int delta;
    int start_corr;
    int start_poison;
    int start_irq;
    int window_start;
    int wr_start;
    int rd_start;
    int rd_begin;
    int wr_span;
    int rd_span;
    int wr_count;
    int rd_count;
    int bw_present[64];
    int bw_anchor[64];
    int injected[$];
    bpdc_job_t j;

    rst_n = 1'b0;
    free_run = 1'b0;
    inject_events = 0;
    passed = 0;
    failed = 0;
    case_errors = 0;
    cycle = 0;
    for (int i = 0; i < NUM_RECORDS; i++) model_count[i] = 0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // -------------------------------------------------------------------------
    // Free list sweep after reset
    // -------------------------------------------------------------------------

    // A job with no source is read during the sweep
    rd_ready_pct = 100;
    fork
      begin
        int sweep_job_at;
        issue_job(make_job(1'b0, 0, 1'b0, 0), 1'b0, 1'b0);
        sweep_job_at = cycle;
        if (sweep_job_at > NUM_RECORDS / 2 + 12) begin
          error($sformatf("job taken %0d cycles after reset, during the sweep", sweep_job_at));
        end
      end
    join_none
    resv_count = RecCountW'(1);
    seed_cycle = 0;
    while (!resv_ok && seed_cycle < 2 * NUM_RECORDS) begin
      @(negedge clk);
      seed_cycle++;
    end
    if (seed_cycle < NUM_RECORDS - 2 || seed_cycle > NUM_RECORDS + 2) begin
      error($sformatf("reservations refused for %0d cycles, want about %0d", seed_cycle, NUM_RECORDS
            ));
    end
    for (int i = 0; i < NUM_RECORDS; i++) model_free.push_back(i);
    model_avail = NUM_RECORDS;
    wait_reads_done();
    finish_case("init_sweep");

    // -------------------------------------------------------------------------
    // Reservation exact at the boundary
    // -------------------------------------------------------------------------

    check_avail("after init");
    reserve_many(NUM_RECORDS - 5);
    reserve(6, 1'b0);
    reserve(5, 1'b1);
    reserve(1, 1'b0);
    check_avail("all reserved");
    finish_case("reserve_boundary");

    // -------------------------------------------------------------------------
    // Writes and arrivals, every index once in free-list order
    // -------------------------------------------------------------------------

    arr_ready_pct = 60;
    for (int r = 0; r < NUM_RECORDS; r++) begin
      write_record(StreamW'($urandom), (r < 64) ? 30 : 0);
    end
    wait_reads_done();
    if (model_free.size() != 0) error("model free list not empty");
    finish_case("write_all_records");

    // -------------------------------------------------------------------------
    // Reads of present, anchor and none with output backpressure
    // -------------------------------------------------------------------------

    rd_ready_pct = 70;
    for (int n = 0; n < 200; n++) begin
      index = $urandom_range(NUM_RECORDS - 1);
      other = $urandom_range(NUM_RECORDS - 1);
      case (int'($urandom % 3))
        0: j = make_job(1'b1, index, 1'($urandom), other);
        1: j = make_job(1'b0, index, 1'b1, other);
        default: j = make_job(1'b0, index, 1'b0, other);
      endcase
      issue_job(j, 1'b0, 1'b0);
      repeat ($urandom_range(3)) @(negedge clk);
    end
    wait_reads_done();
    finish_case("read_sources");

    // -------------------------------------------------------------------------
    // First word of a job read by an idle reader
    // -------------------------------------------------------------------------

    rd_ready_pct = 100;
    job_taken.delete();
    read_latency.delete();
    for (int n = 0; n < 8; n++) begin
      repeat (n % 2) @(negedge clk);
      issue_job(
          make_job(
          n % 3 == 0, $urandom_range(NUM_RECORDS - 1), n % 3 == 1, $urandom_range(NUM_RECORDS - 1)),
          1'b0, 1'b0);
      wait_reads_done();
    end
    foreach (read_latency[n]) begin
      if (read_latency[n] < 7 || read_latency[n] > 8) begin
        error($sformatf("first word taken %0d cycles after the job, want 7 or 8", read_latency[n]));
      end
    end
    if (read_latency.size() != 8) error("first words of the jobs missing");
    finish_case("job_first_word");

    // -------------------------------------------------------------------------
    // Reference counts with back-to-back updates of the same records
    // -------------------------------------------------------------------------

    for (int n = 0; n < 3; n++) picks[n] = $urandom_range(NUM_RECORDS - 1);
    for (int n = 0; n < 3000; n++) begin
      if (n % 500 < 250) begin
        chosen = picks[$urandom_range(2)];
        if (model_count[chosen] == 0) chosen = live_record();
      end else begin
        chosen = live_record();
      end
      // Keep each count inside 0..7; a count of 1 drops to 0 only now and
      // then, and never below half the records live
      if (model_count[chosen] >= 6) begin
        delta = -1;
      end else if (model_count[chosen] == 1) begin
        delta = (chance(10) && 2 * model_free.size() < NUM_RECORDS) ? -1 : 1 + int'($urandom % 2);
      end else begin
        delta = chance(50) ? -1 : 1 + int'($urandom % 2);
      end
      ref_update(chosen, delta);
    end
    repeat (4) @(negedge clk);
    check_avail("after updates");
    finish_case("ref_counts_forwarding");

    // -------------------------------------------------------------------------
    // Records come back exactly when their count reaches zero
    // -------------------------------------------------------------------------

    // Drain a few records to zero one step at a time and check the pool
    for (int n = 0; n < Drains; n++) begin
      index = live_record();
      while (model_count[index] > 1) ref_update(index, -1);
      check_avail("before last release");
      ref_update(index, -1);
      repeat (3) @(negedge clk);
      check_avail("after last release");
    end
    // New records must take the freed indices in release order
    index = model_avail;
    reserve_many(index);
    for (int n = 0; n < index; n++) begin
      write_record(StreamW'($urandom), 10);
    end
    wait_reads_done();
    finish_case("free_at_zero");

    // -------------------------------------------------------------------------
    // Single-bit error corrected and counted
    // -------------------------------------------------------------------------

    rd_ready_pct = 100;
    start_corr = corrected_events;
    start_poison = poison_events;
    index = live_record();
    dut.u_record_ram.flip_bit(ram_row(index, 5), ram_bit(5, 17));
    dut.u_record_ram.flip_bit(ram_row(index, 12), ram_bit(12, 70));
    issue_job(make_job(1'b1, index, 1'b0, 0), 1'b0, 1'b0);
    wait_reads_done();
    if (corrected_events - start_corr != 2) begin
      error($sformatf("%0d corrections counted, want 2", corrected_events - start_corr));
    end
    if (poison_events != start_poison) error("single-bit error counted as poison");
    finish_case("single_bit_corrected");

    // -------------------------------------------------------------------------
    // Double-bit error: poison, then the anchor within the same job
    // -------------------------------------------------------------------------

    start_poison = poison_events;
    start_irq    = irq_events;
    index = live_record();
    do other = live_record(); while (other == index);
    dut.u_record_ram.flip_bit(ram_row(index, 3), ram_bit(3, 2));
    dut.u_record_ram.flip_bit(ram_row(index, 3), ram_bit(3, 40));
    // An uncorrectable word is delivered as stored
    model_data[index][3] ^= 64'h0000_0100_0000_0004;
    j         = make_job(1'b1, index, 1'b1, other);
    j.settled = 1'b1;
    issue_job(j, 1'b1, 1'b0);
    // The next job must follow the anchor, not overtake it
    issue_job(make_job(1'b1, other, 1'b0, 0), 1'b0, 1'b0);
    // A real-time record ends its job without the anchor
    j.settled = 1'b0;
    issue_job(j, 1'b1, 1'b0);
    // Without an anchor the poisoned record ends the job
    issue_job(make_job(1'b1, index, 1'b0, 0), 1'b1, 1'b0);
    // A poisoned anchor read for a missing record
    issue_job(make_job(1'b0, 0, 1'b1, index), 1'b0, 1'b1);
    wait_reads_done();
    if (poison_events - start_poison != 4) begin
      error($sformatf("%0d poisoned words counted, want 4", poison_events - start_poison));
    end
    if (irq_events - start_irq != 4) begin
      error($sformatf("%0d poison interrupts, want 4", irq_events - start_irq));
    end
    // Repair the word so later reads are clean
    dut.u_record_ram.flip_bit(ram_row(index, 3), ram_bit(3, 2));
    dut.u_record_ram.flip_bit(ram_row(index, 3), ram_bit(3, 40));
    model_data[index][3] ^= 64'h0000_0100_0000_0004;
    finish_case("double_bit_anchor_reread");

    // -------------------------------------------------------------------------
    // Real-time records poisoned at every position of a close end their jobs
    // without the anchor, whichever streams hold the lead
    // -------------------------------------------------------------------------

    start_poison = poison_events;
    start_corr   = corrected_events;
    begin
      int records[8];
      int bad;
      int read_poisoned;

      // Clean anchors apart from the one poisoned record
      for (int n = 0; n < 8; n++) begin
        bit seen;
        do begin
          records[n] = live_record();
          seen = 1'b0;
          for (int m = 0; m < n; m++) seen |= (records[m] == records[n]);
        end while (seen);
      end
      bad = records[7];
      poison_record(bad);
      // A corrected word in every anchor would count if an anchor were read
      for (int n = 0; n < 7; n++) begin
        dut.u_record_ram.flip_bit(ram_row(records[n], 4), ram_bit(4, 3));
      end
      read_poisoned = 0;

      rd_ready_pct = 70;
      // Close A: streams 10 to 15 clean. Close B: streams 10 to 13 have left
      // and streams 14 and 15 lead with poisoned records, then a stream that
      // joins below them. Close C: every stream poisoned, back to back.
      for (int n = 0; n < 6; n++) begin
        j          = make_job(1'b1, records[n], 1'b0, 0);
        j.settled  = 1'b0;
        j.first    = (n == 0);
        j.stream   = StreamW'(10 + n);
        issue_job(j, 1'b0, 1'b0);
      end
      for (int n = 4; n < 7; n++) begin
        j              = make_job(1'b1, bad, 1'b1, records[n]);
        j.settled      = 1'b0;
        j.first        = (n == 4);
        j.stream       = StreamW'((n == 6) ? 3 : 10 + n);
        if (n == 6) j.index = RecordW'(records[6]);
        issue_job(j, n != 6, 1'b0);
        read_poisoned += (n != 6);
      end
      for (int n = 0; n < 7; n++) begin
        j              = make_job(1'b1, bad, 1'b1, records[n]);
        j.settled      = 1'b0;
        j.first        = (n == 0);
        j.stream       = StreamW'(10 + n);
        issue_job(j, 1'b1, 1'b0);
        read_poisoned++;
      end
      // The same stream in closes queued back to back
      for (int n = 0; n < 4; n++) begin
        j          = make_job(1'b1, (n % 2 == 0) ? bad : records[0], 1'b1, records[0]);
        j.settled  = 1'b0;
        j.first    = 1'b1;
        j.stream   = StreamW'(77);
        issue_job(j, n % 2 == 0, 1'b0);
        read_poisoned += (n % 2 == 0);
      end
      wait_reads_done();
      rd_ready_pct = 100;
      if (poison_events - start_poison != read_poisoned) begin
        error($sformatf(
              "%0d poisoned words counted, want %0d", poison_events - start_poison, read_poisoned));
      end
      // Six records of close A, the joining stream's and two back to back
      if (corrected_events - start_corr != 9) begin
        error($sformatf(
              "%0d corrected words counted, want 9 from the clean records", corrected_events - start_corr));
      end
      poison_record(bad);
      for (int n = 0; n < 7; n++) begin
        dut.u_record_ram.flip_bit(ram_row(records[n], 4), ram_bit(4, 3));
      end
    end
    finish_case("rt_poison_alone");

    // -------------------------------------------------------------------------
    // Settled jobs with a later end, clean, with output backpressure
    // -------------------------------------------------------------------------

    rd_ready_pct = 70;
    for (int n = 0; n < 200; n++) begin
      index  = live_record();
      other  = live_record();
      chosen = live_record();
      case (int'($urandom % 4))
        0: j = make_job(1'b1, index, 1'b1, other, 1'b1, chosen);
        1: j = make_job(1'b0, index, 1'b1, other, 1'b1, chosen);
        2: j = make_job(1'b0, index, 1'b1, other, 1'b0, chosen);
        default: j = make_job(1'b1, index, 1'($urandom), other, 1'b0, chosen);
      endcase
      issue_job(j, 1'b0, 1'b0);
      repeat ($urandom_range(2)) @(negedge clk);
    end
    wait_reads_done();
    finish_case("settled_later_end");

    // -------------------------------------------------------------------------
    // Poisoned present record replaced by anchor and later end in its job
    // -------------------------------------------------------------------------

    rd_ready_pct = 100;
    start_poison = poison_events;
    index = live_record();
    do other = live_record(); while (other == index);
    do chosen = live_record(); while (chosen == index || chosen == other);
    dut.u_record_ram.flip_bit(ram_row(index, 8), ram_bit(8, 9));
    dut.u_record_ram.flip_bit(ram_row(index, 8), ram_bit(8, 33));
    model_data[index][8] ^= 64'h0000_0002_0000_0200;
    // Record poisoned: anchor and later end follow, then the next job
    issue_job(make_job(1'b1, index, 1'b1, other, 1'b1, chosen), 1'b1, 1'b0, 1'b0);
    issue_job(make_job(1'b1, chosen, 1'b1, other, 1'b1, other), 1'b0, 1'b0);
    // Missing record whose later end is poisoned, then whose anchor is
    issue_job(make_job(1'b0, 0, 1'b1, other, 1'b1, index), 1'b0, 1'b0, 1'b1);
    issue_job(make_job(1'b0, 0, 1'b1, index, 1'b1, other), 1'b0, 1'b1, 1'b0);
    // Back to back with backpressure
    rd_ready_pct = 60;
    for (int n = 0; n < 6; n++) begin
      issue_job(make_job(1'b1, index, 1'b1, other, n % 2 == 0, chosen), 1'b1, 1'b0, 1'b0);
    end
    wait_reads_done();
    if (poison_events - start_poison != 9) begin
      error($sformatf("%0d poisoned words counted, want 9", poison_events - start_poison));
    end
    dut.u_record_ram.flip_bit(ram_row(index, 8), ram_bit(8, 9));
    dut.u_record_ram.flip_bit(ram_row(index, 8), ram_bit(8, 33));
    model_data[index][8] ^= 64'h0000_0002_0000_0200;
    finish_case("poison_redo_later_end");

    // -------------------------------------------------------------------------
    // ECC_INJECT: one and two inverted code bits in the next record written
    // -------------------------------------------------------------------------

    rd_ready_pct  = 100;
    arr_ready_pct = 100;
    make_room(6);
    for (int mode = 1; mode <= 2; mode++) begin
      for (int k = 0; k < 3; k++) begin
        int word;
        int before_inject;
        word = (k == 0) ? 0 : (k == 1) ? RecordWords - 1 : $urandom_range(1, RecordWords - 2);
        start_corr = corrected_events;
        start_poison = poison_events;
        before_inject = inject_events;
        @(negedge clk);
        ecc_mode = 2'(mode);
        ecc_word = WordIdxW'(word);
        index    = model_free[0];
        injected.push_back(index);
        write_record(StreamW'(k), 20);
        wait_reads_done();
        if (inject_events - before_inject != 1) error("injection not taken exactly once");
        if (ecc_mode != '0) error("MODE did not return to 0");
        // A two-bit error is delivered as stored
        if (mode == 2) model_data[index][word] ^= 64'h3;
        issue_job(make_job(1'b1, index, 1'b0, 0), mode == 2, 1'b0);
        wait_reads_done();
        if (corrected_events - start_corr != ((mode == 1) ? 1 : 0)
            || poison_events - start_poison != ((mode == 2) ? 1 : 0)) begin
          error($sformatf(
                "mode %0d word %0d: %0d corrected, %0d poisoned",
                mode,
                word,
                corrected_events - start_corr,
                poison_events - start_poison
                ));
        end
      end
    end
    // A request made while a record is being written waits for the next one
    make_room(2);
    start_corr = corrected_events;
    index = model_free[0];
    other = model_free[1];
    injected.push_back(other);
    fork
      write_record(StreamW'(1), 0);
      begin
        repeat (4) @(negedge clk);
        ecc_mode = 2'd1;
        ecc_word = WordIdxW'(2);
      end
    join
    write_record(StreamW'(2), 0);
    wait_reads_done();
    issue_job(make_job(1'b1, index, 1'b0, 0), 1'b0, 1'b0);
    issue_job(make_job(1'b1, other, 1'b0, 0), 1'b0, 1'b0);
    wait_reads_done();
    if (corrected_events - start_corr != 1)
      error("mid-record request not applied to the next record");
    // MODE 3 is never taken
    @(negedge clk);
    ecc_mode = 2'd3;
    make_room(1);
    start_corr = corrected_events;
    start_poison = poison_events;
    index = model_free[0];
    write_record(StreamW'(3), 0);
    wait_reads_done();
    issue_job(make_job(1'b1, index, 1'b0, 0), 1'b0, 1'b0);
    wait_reads_done();
    if (corrected_events != start_corr || poison_events != start_poison) error("MODE 3 injected");
    ecc_mode = '0;
    // Corrupted records leave the store before the next case
    foreach (injected[n]) begin
      while (model_count[injected[n]] > 0) ref_update(injected[n], -1);
    end
    finish_case("ecc_inject");

    // -------------------------------------------------------------------------
    // Both sides busy: each keeps one word per cycle
    // -------------------------------------------------------------------------

    // Free enough records for a long write burst
    for (int n = 0; n < Burst; n++) begin
      index = live_record();
      while (model_count[index] > 0) ref_update(index, -1);
    end
    reserve_many(Burst);
    for (int n = 0; n < Burst; n++) begin
      bw_present[n] = live_record();
      bw_anchor[n]  = live_record();
    end
    rd_ready_pct  = 100;
    arr_ready_pct = 100;
    @(negedge clk);
    fork
      begin
        wr_start = wr_words;
        window_start = cycle;
        for (int n = 0; n < Burst; n++) write_record(StreamW'(n), 0);
        wr_span  = cycle - window_start;
        wr_count = wr_words - wr_start;
      end
      begin
        // The read window opens at the first word, because the job-to-word
        // latency is checked on its own and would dominate a short burst.
        rd_start = rd_words;
        rd_begin = cycle;
        fork
          begin
            while (rd_words == rd_start) @(negedge clk);
            rd_begin = cycle - 1;
          end
        join_none
        for (int n = 0; n < Burst; n++) begin
          issue_job(make_job(1'b1, bw_present[n], 1'b1, bw_anchor[n]), 1'b0, 1'b0);
        end
        while (expect_rd.size() != 0) @(negedge clk);
        rd_span  = cycle - rd_begin;
        rd_count = rd_words - rd_start;
      end
    join
    $display("bandwidth: write %0d words in %0d cycles, read %0d words in %0d cycles", wr_count,
             wr_span, rd_count, rd_span);
    if (real'(wr_count) / real'(wr_span) < 0.95) error("write side below one word per cycle");
    if (real'(rd_count) / real'(rd_span) < 0.95) error("read side below one word per cycle");
    wait_reads_done();
    finish_case("bandwidth_both_sides");

    // -------------------------------------------------------------------------
    // Reset in mid-traffic, then an access in the first cycle after it
    // -------------------------------------------------------------------------

    for (int n = 0; n < 8; n++) begin
      index = live_record();
      while (model_count[index] > 0) ref_update(index, -1);
    end
    reserve_many(8);
    for (int n = 0; n < 8; n++) bw_present[n] = live_record();
    rd_ready_pct = 50;
    fork
      begin
        for (int n = 0; n < 8; n++) write_record(StreamW'(n), 10);
      end
      begin
        for (int n = 0; n < 8; n++) issue_job(make_job(1'b1, bw_present[n], 1'b0, 0), 1'b0, 1'b0);
      end
      begin
        repeat (70) @(negedge clk);
      end
    join_any
    disable fork;
    rst_n = 1'b0;
    rec_wr_valid = 1'b0;
    job_valid    = 1'b0;
    ref_valid    = 1'b0;
    resv_valid   = 1'b0;
    repeat (3) @(negedge clk);
    expect_rd.delete();
    expect_arr.delete();
    rst_n = 1'b1;
    resv_valid = 1'b1;
    resv_count = RecCountW'(1);
    rec_wr.word = '0;
    #0.1;
    if (resv_ok || rec_wr_ready || job_ready || ref_ready) begin
      error($sformatf(
            "first cycle after reset: ok %0d write %0d job %0d ref %0d",
            resv_ok,
            rec_wr_ready,
            job_ready,
            ref_ready
            ));
    end
    @(negedge clk);
    resv_valid = 1'b0;
    model_free.delete();
    for (int i = 0; i < NUM_RECORDS; i++) begin
      model_free.push_back(i);
      model_count[i] = 0;
    end
    model_avail = NUM_RECORDS;
    repeat (NUM_RECORDS + 2) @(negedge clk);
    check_avail("after reset");
    reserve(2, 1'b1);
    write_record(StreamW'(7), 0);
    write_record(StreamW'(8), 0);
    issue_job(make_job(1'b1, 1, 1'b1, 0), 1'b0, 1'b0);
    wait_reads_done();
    finish_case("reset_mid_traffic");

    // -------------------------------------------------------------------------
    // Corner cases at the ports, words collected rather than predicted
    // -------------------------------------------------------------------------

    free_run      = 1'b1;
    rd_ready_pct  = 100;
    arr_ready_pct = 100;
    case_release_timing();
    finish_case("release_two_cycles_after_zero");
    case_count_chain();
    finish_case("count_chain_order");
    case_poison_anchor_back_to_back();
    finish_case("poison_anchor_back_to_back");
    case_rt_poison_back_to_back();
    finish_case("rt_poison_back_to_back");
    case_arrival_backpressure();
    finish_case("arrival_backpressure");
    case_idle_bus_inside_record();
    finish_case("idle_bus_inside_record");
    free_run = 1'b0;

    // -------------------------------------------------------------------------
    // Done
    // -------------------------------------------------------------------------

    if (expect_rd.size() != 0 || expect_arr.size() != 0) failed++;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "record store test failed");
    $finish;
  end

endmodule
