// =============================================================================
// bpdc_record_store_probe_tb.sv : record store corner cases
// =============================================================================

`timescale 1ns / 1ps

module bpdc_record_store_probe_tb
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_RECORDS = 16
);

  localparam int unsigned MaxCycles = 80 * NUM_RECORDS + 40_000;

  // ===========================================================================
  // Clock, reset and the unit
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = !clk;

  logic                          resv_valid = 1'b0;
  logic          [RecCountW-1:0] resv_count = '0;
  logic                          resv_ok;
  logic                          rec_wr_valid = 1'b0;
  logic                          rec_wr_ready;
  bpdc_rec_wr_t                  rec_wr = '0;
  logic                          arr_valid;
  logic                          arr_ready = 1'b1;
  bpdc_arrival_t                 arr;
  logic                          ref_valid = 1'b0;
  logic                          ref_ready;
  bpdc_ref_op_t                  ref_op = '0;
  logic                          job_valid = 1'b0;
  logic                          job_ready;
  bpdc_job_t                     job = '0;
  logic                          rd_valid;
  logic                          rd_ready = 1'b1;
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
  // Monitors
  // ===========================================================================

  typedef struct {
    int           at;
    bpdc_rec_rd_t word;
  } rd_seen_t;

  bpdc_arrival_t arrivals    [$];
  rd_seen_t      words       [$];
  int            corrected;
  int            poisoned;
  int            poison_irqs;

  always @(posedge clk) begin
    if (rst_n) begin
      if (arr_valid && arr_ready) arrivals.push_back(arr);
      if (rd_valid && rd_ready) words.push_back('{at: cycle, word: rd});
      if (cnt_evt[CNT_RS_CORRECTED]) corrected++;
      if (cnt_evt[CNT_RS_POISON]) poisoned++;
      if (irq_evt[IRQ_POISON]) poison_irqs++;
    end
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  function automatic logic [DataW-1:0] word_data(int unsigned tag, int unsigned w);
    return {16'hC0DE, 16'(tag), 16'(w), 16'(tag ^ (w << 8))};
  endfunction

  // Reserve count records, asserting the request until it is granted
  task automatic reserve(input int unsigned count);
    @(negedge clk);
    resv_valid = 1'b1;
    resv_count = RecCountW'(count);
    @(posedge clk);
    while (!resv_ok) @(posedge clk);
    @(negedge clk);
    resv_valid = 1'b0;
  endtask

  task automatic write_record(input int unsigned tag, input int unsigned stream);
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
  task automatic store(input int unsigned tag, output int index);
    int arrivals_before;
    arrivals_before = arrivals.size();
    reserve(1);
    write_record(tag, tag % 4);
    for (int i = 0; i < 20 && arrivals.size() == arrivals_before; i++) @(posedge clk);
    index = (arrivals.size() > arrivals_before) ? int'(arrivals[$].index) : -1;
  endtask

  // Reference update, returns the cycle in which it was taken
  task automatic update(input int unsigned index, input int delta, output int taken);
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

  task automatic start();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (NUM_RECORDS + 4) @(negedge clk);
    arrivals.delete();
    words.delete();
    corrected   = 0;
    poisoned    = 0;
    poison_irqs = 0;
  endtask

  // Fill the store, so that every record holds one reference
  task automatic fill(output int index_of[NUM_RECORDS]);
    bit in_order;
    in_order = 1'b1;
    for (int unsigned r = 0; r < NUM_RECORDS; r++) begin
      store(r, index_of[r]);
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
    start();
    fill(index_of);
    @(negedge clk);
    resv_count = RecCountW'(1);
    @(posedge clk);
    check(!resv_ok, "full store refuses one more record");

    victim = index_of[NUM_RECORDS/2];
    fork
      update(victim, -1, taken);
      probe_ok(6, ok);
    join
    // ok[i] is the answer in the i-th cycle after the update's negedge
    check(ok.size() == 6 && !ok[0] && !ok[1] && ok[2], $sformatf(
          "release visible two cycles after the update (%p)", ok));
    store(900, again);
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
    start();
    fill(index_of);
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
    store(901, first);
    store(902, second);
    check(first == b && second == a, $sformatf(
          "records handed out in the order their counts reached zero (%0d %0d, want %0d %0d)",
          first,
          second,
          b,
          a
          ));
  endtask

  // A poisoned record with an anchor, then a clean record with an anchor,
  // then a job with no source, back to back: the anchor follows in the same
  // job after two lost read slots, and none is lost at the clean decision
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
    start();
    fill(index_of);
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
    second_job              = '0;
    second_job.present      = 1'b1;
    second_job.index        = RecordW'(q);
    second_job.anchor_valid = 1'b1;
    second_job.anchor       = RecordW'(anchor);
    second_job.stream       = 9'd5;
    third_job               = '0;
    third_job.stream        = 9'd6;

    words.delete();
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

    check(words.size() == 64, $sformatf("jobs of 32, 16 and 16 words (got %0d)", words.size()));
    if (words.size() == 64) begin
      gapless  = 1'b1;
      data_ok  = 1'b1;
      flags_ok = 1'b1;
      // The anchor decision waits for the decode of the poisoned record's
      // last row, which costs exactly two read slots before the anchor.
      for (int i = 1; i < 64; i++) begin
        if (words[i].at != words[i-1].at + ((i == 16) ? 5 : 1)) gapless = 1'b0;
      end
      for (int i = 0; i < 64; i++) begin
        bpdc_rec_rd_t w;
        int           tag;
        bit           is_last;
        w       = words[i].word;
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
    check(poisoned == 1 && poison_irqs == 1 && corrected == 1, $sformatf(
          "one poison pulse with its interrupt and one correction (%0d %0d %0d)",
          poisoned,
          poison_irqs,
          corrected
          ));
  endtask

  // Two arrivals can wait, and the third record's last word waits for room
  task automatic case_arrival_backpressure();
    bit held;
    start();
    arr_ready = 1'b0;
    reserve(3);
    write_record(10, 1);
    write_record(11, 2);
    held = 1'b0;
    fork
      write_record(12, 3);
      begin
        repeat (40) @(posedge clk);
        held = rec_wr_valid && !rec_wr_ready && (rec_wr.word == WordIdxW'(RecordWords - 1));
        @(negedge clk);
        arr_ready = 1'b1;
      end
    join
    repeat (20) @(negedge clk);
    check(held, "last word of a third record waits while two arrivals wait");
    check(
        arrivals.size() == 3 && arrivals[0].index == 0 && arrivals[1].index == 1
          && arrivals[2].index == 2 && arrivals[2].stream == 9'd3
          && arrivals[2].ts == {32'd12, 32'd1012},
        "three arrivals in order with stream and time");
  endtask

  // While rec_wr_valid_i is low the bus carries another even word with other
  // data, which must not reach the row being assembled
  task automatic case_idle_bus_inside_record();
    int               index;
    int               arrivals_before;
    bpdc_job_t        read_job;
    bit               data_ok;
    logic      [63:0] want;
    start();
    arrivals_before = arrivals.size();
    reserve(1);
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
    for (int i = 0; i < 20 && arrivals.size() == arrivals_before; i++) @(posedge clk);
    index = (arrivals.size() > arrivals_before) ? int'(arrivals[$].index) : -1;
    check(index >= 0, "arrival for a record written with idle cycles");

    read_job         = '0;
    read_job.present = 1'b1;
    read_job.index   = RecordW'(index);
    read_job.stream  = 9'd7;
    words.delete();
    @(negedge clk);
    job_valid = 1'b1;
    job       = read_job;
    @(posedge clk);
    while (!job_ready) @(posedge clk);
    @(negedge clk);
    job_valid = 1'b0;
    repeat (40) @(negedge clk);

    data_ok = (words.size() == RecordWords);
    for (int i = 0; i < words.size(); i++) begin
      want = (i == RecWordTime) ? {32'd77, 32'd1077} : word_data(77, i);
      if (words[i].word.data != want || words[i].word.poison) data_ok = 1'b0;
    end
    check(data_ok, $sformatf(
          "record read back as written, idle bus ignored (%0d words)", words.size()));
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    #0.1 rst_n = 1'b0;
    case_release_timing();
    case_count_chain();
    case_poison_anchor_back_to_back();
    case_arrival_backpressure();
    case_idle_bus_inside_record();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "probe failed");
    $finish;
  end

endmodule
