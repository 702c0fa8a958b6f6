// =============================================================================
// bpdc_record_store_tb.sv : record store unit testbench
// =============================================================================

`timescale 1ns / 1ps

module bpdc_record_store_tb
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_RECORDS = 1024
);

  localparam int unsigned MaxCycles = 64 * NUM_RECORDS + 200_000;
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

  bpdc_record_store #(
      .NUM_RECORDS(NUM_RECORDS)
  ) dut (
      .clk_i         (clk),
      .rst_n_i       (rst_n),
      .resv_valid_i  (resv_valid),
      .resv_count_i  (resv_count),
      .resv_ok_o     (resv_ok),
      .rec_wr_valid_i(rec_wr_valid),
      .rec_wr_ready_o(rec_wr_ready),
      .rec_wr_i      (rec_wr),
      .arr_valid_o   (arr_valid),
      .arr_ready_i   (arr_ready),
      .arr_o         (arr),
      .ref_valid_i   (ref_valid),
      .ref_ready_o   (ref_ready),
      .ref_i         (ref_op),
      .job_valid_i   (job_valid),
      .job_ready_o   (job_ready),
      .job_i         (job),
      .rd_valid_o    (rd_valid),
      .rd_ready_i    (rd_ready),
      .rd_o          (rd),
      .cnt_evt_o     (cnt_evt),
      .irq_evt_o     (irq_evt)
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
    end
  end

  always @(posedge clk) begin
    bpdc_arrival_t want;
    if (rst_n && arr_valid && arr_ready) begin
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
    if (rst_n && rd_valid && rd_ready) begin
      rd_words++;
      if (rd.word == '0 && (rd.src == RSRC_RECORD || !rd.job.present)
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
                                         input logic anchor_valid, input int anchor);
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

  // Issue a job; poisoned tells the expected reads which records are bad
  task automatic issue_job(input bpdc_job_t j, input logic record_bad, input logic anchor_bad);
    if (j.present) begin
      if (record_bad && j.anchor_valid) begin
        expect_record(j, RSRC_RECORD, j.index, 1'b1, 1'b0);
        expect_record(j, RSRC_ANCHOR, j.anchor, anchor_bad, 1'b1);
      end else begin
        expect_record(j, RSRC_RECORD, j.index, record_bad, 1'b1);
      end
    end else if (j.anchor_valid) begin
      expect_record(j, RSRC_ANCHOR, j.anchor, anchor_bad, 1'b1);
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

  function automatic int live_record();
    int index;
    do index = $urandom_range(NUM_RECORDS - 1); while (model_count[index] == 0);
    return index;
  endfunction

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
    bpdc_job_t j;

    rst_n = 1'b0;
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
    issue_job(make_job(1'b1, index, 1'b1, other), 1'b1, 1'b0);
    // The next job must follow the anchor, not overtake it
    issue_job(make_job(1'b1, other, 1'b0, 0), 1'b0, 1'b0);
    // Without an anchor the poisoned record ends the job
    issue_job(make_job(1'b1, index, 1'b0, 0), 1'b1, 1'b0);
    // A poisoned anchor read for a missing record
    issue_job(make_job(1'b0, 0, 1'b1, index), 1'b0, 1'b1);
    wait_reads_done();
    if (poison_events - start_poison != 3) begin
      error($sformatf("%0d poisoned words counted, want 3", poison_events - start_poison));
    end
    if (irq_events - start_irq != 3) begin
      error($sformatf("%0d poison interrupts, want 3", irq_events - start_irq));
    end
    // Repair the word so later reads are clean
    dut.u_record_ram.flip_bit(ram_row(index, 3), ram_bit(3, 2));
    dut.u_record_ram.flip_bit(ram_row(index, 3), ram_bit(3, 40));
    model_data[index][3] ^= 64'h0000_0100_0000_0004;
    finish_case("double_bit_anchor_reread");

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
    rst_n        = 1'b0;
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
    // Done
    // -------------------------------------------------------------------------

    if (expect_rd.size() != 0 || expect_arr.size() != 0) failed++;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "record store test failed");
    $finish;
  end

endmodule
