// =============================================================================
// bpdc_out_builder_tb.sv : output builder unit testbench
// =============================================================================

`timescale 1ns / 1ps

module bpdc_out_builder_tb;
  import bpdc_pkg::*;

  localparam int unsigned MaxCycles = 200_000;
  localparam int unsigned SegOverhead = 112;
  localparam int unsigned CutDepth = 8;

  // ===========================================================================
  // Clock, reset and the builder
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = !clk;

  bpdc_cfg_out_t                  cfg_out = '{mtu: MtuW'(1500), lead_records: RecCountW'(4)};
  bpdc_cfg_slot_t                 cfg_slot = '{rate: 8'd50, period_ns: NsW'(20_000), default: '0};
  logic                           rt_deadline = 1'b0;
  logic           [         23:0] rt_slack_ns = 24'hFF_FFFF;
  logic                           cut_valid = 1'b0;
  logic           [RecCountW-1:0] cut_records = '0;
  logic                           sub_valid = 1'b0;
  logic                           sub_ready;
  bpdc_sub_word_t                 sub_word = '0;
  logic                           seg_valid;
  logic                           seg_ready = 1'b1;
  bpdc_seg_beat_t                 seg_beat;
  bpdc_seg_meta_t                 seg_meta;
  logic           [   NumCnt-1:0] ob_cnt;
  logic                           record_built;

  bpdc_out_builder u_builder (
      .clk_i         (clk),
      .rst_n_i       (rst_n),
      .cfg_out_i     (cfg_out),
      .cfg_slot_i    (cfg_slot),
      .rt_deadline_i (rt_deadline),
      .rt_slack_ns_i (rt_slack_ns),
      .cut_valid_i   (cut_valid),
      .cut_records_i (cut_records),
      .sub_valid_i   (sub_valid),
      .sub_ready_o   (sub_ready),
      .sub_i         (sub_word),
      .seg_valid_o   (seg_valid),
      .seg_ready_i   (seg_ready),
      .seg_beat_o    (seg_beat),
      .seg_meta_o    (seg_meta),
      .record_built_o(record_built),
      .cnt_evt_o     (ob_cnt)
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
  // Reference model, fed by the words the builder takes
  // ===========================================================================

  typedef struct packed {
    bpdc_seg_beat_t beat;
    bpdc_seg_meta_t meta;
  } seg_expect_t;

  seg_expect_t expect_seg        [$];
  int          model_sent = 0;
  int          model_dropped = 0;
  int          count_sent = 0;
  int          count_dropped = 0;
  int          count_built = 0;
  int          model_taken = 0;
  int          drops_before = 0;
  int          queue_mtu         [2] = '{240, 576};

  bit          rt_open = 1'b0;
  bit          rt_late = 1'b0;
  bit          rt_due = 1'b0;
  bit          seg_open = 1'b0;
  bit          seg_drop;
  bit          seg_lead;
  int          seg_records;
  int          seg_cap;
  int          seg_index;
  int          seg_first_stream;
  // Segment index of the open frame of each kind, and the settled sizes
  // sent ahead of each settled segment
  int          frame_index       [2];
  int          cut_sizes         [$];
  seg_expect_t seg_beats         [$];

  function automatic int fit_records();
    int fit;
    fit = (int'(cfg_out.mtu) - int'(SegOverhead)) / 128;
    if (fit > int'(MaxSegRecords)) fit = int'(MaxSegRecords);
    return (int'(cfg_out.mtu) < int'(SegOverhead) + 128) ? 1 : fit;
  endfunction

  function automatic int lead_limit();
    int lead;
    lead = (cfg_out.lead_records == 0) ? 1 : int'(cfg_out.lead_records);
    return (lead < fit_records()) ? lead : fit_records();
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rt_open  = 1'b0;
      rt_late  = 1'b0;
      rt_due   = 1'b0;
      seg_open = 1'b0;
      seg_beats.delete();
      cut_sizes.delete();
    end else begin
      if (ob_cnt[CNT_OB_SEGMENTS]) count_sent++;
      if (ob_cnt[CNT_OB_RT_DROP]) count_dropped++;
      if (record_built) count_built++;
      if (sub_valid && sub_ready && sub_word.word == WordIdxW'(RecordWords - 1)) model_taken++;

      // A deadline pulse, or a slack of zero in the cycle before, counts
      // before a word taken in the same cycle
      if ((rt_deadline || rt_due) && rt_open) rt_late = 1'b1;
      rt_due = (rt_slack_ns == 0);

      if (sub_valid && sub_ready) begin
        seg_expect_t e;
        bpdc_job_t   job;
        job = sub_word.job;
        if (sub_word.word == '0 && job.first && !job.settled) begin
          rt_open = 1'b1;
          rt_late = 1'b0;
        end

        if (sub_word.word == '0 && !seg_open) begin
          seg_open                 = 1'b1;
          seg_drop                 = !job.settled && rt_late;
          seg_lead                 = !job.settled && job.first;
          seg_records              = 1;
          seg_index                = job.first ? 0 : frame_index[job.settled] + 1;
          frame_index[job.settled] = seg_index;
          seg_first_stream         = int'(job.stream);
          if (job.settled) begin
            if (cut_sizes.size() == 0) begin
              error("settled segment started with no size sent");
              seg_cap = fit_records();
            end else begin
              seg_cap = cut_sizes.pop_front();
            end
          end else begin
            seg_cap = seg_lead ? lead_limit() : fit_records();
          end
        end else if (sub_word.word == '0) begin
          seg_records++;
        end

        e = '0;
        e.beat.data = sub_word.data;
        e.beat.sop = (sub_word.word == '0) && (seg_records == 1);
        if (sub_word.word == WordIdxW'(RecordWords - 1) && (job.last || seg_records == seg_cap))
        begin
          e.beat.eop = 1'b1;
          e.meta.settled = job.settled;
          e.meta.lead = seg_lead;
          e.meta.last = job.last;
          e.meta.slot = job.slot;
          e.meta.seg_index = 16'(seg_index);
          e.meta.first_stream = 16'(seg_first_stream);
          e.meta.records = RecCountW'(seg_records);
          e.meta.rate = cfg_slot.rate;
          seg_open = 1'b0;
          if (seg_drop) model_dropped++;
          else model_sent++;
        end
        if (!seg_drop) expect_seg.push_back(e);

        if (sub_word.word == WordIdxW'(RecordWords - 1) && job.last && !job.settled) begin
          rt_open = 1'b0;
          rt_late = 1'b0;
        end
      end

      if (seg_valid && seg_ready) begin
        seg_expect_t want;
        if (expect_seg.size() == 0) begin
          error("segment beat with none expected");
        end else begin
          want = expect_seg.pop_front();
          // The description is compared on the last beat of each segment
          if (seg_beat !== want.beat || (seg_beat.eop && seg_meta !== want.meta)) begin
            error($sformatf(
                  "beat sop %0d eop %0d records %0d index %0d lead %0d last %0d, want sop %0d eop %0d records %0d index %0d lead %0d last %0d",
                  seg_beat.sop,
                  seg_beat.eop,
                  seg_meta.records,
                  seg_meta.seg_index,
                  seg_meta.lead,
                  seg_meta.last,
                  want.beat.sop,
                  want.beat.eop,
                  want.meta.records,
                  want.meta.seg_index,
                  want.meta.lead,
                  want.meta.last
                  ));
          end
        end
      end
    end
  end

  // ===========================================================================
  // Driver
  // ===========================================================================

  int gap_pct = 0;
  int ready_pct = 100;

  // Pulse the deadline when a given word of a given record is presented
  int pulse_record[$];
  int pulse_word[$];

  // The aligner's part: a settled frame is cut with the MTU at its first
  // record, and each segment's size is sent before its first word, or all
  // of them ahead of the frame
  int feed_size = 1;
  int mtu_after_cut = -1;
  bit cuts_sent = 1'b0;

  always @(negedge clk) seg_ready = ($urandom_range(99) < ready_pct);

  task automatic send_cut(input int r);
    if (cuts_sent) return;
    if (r == 0) feed_size = fit_records();
    if (r % feed_size != 0) return;
    @(negedge clk);
    sub_valid   = 1'b0;
    rt_deadline = 1'b0;
    cut_valid   = 1'b1;
    cut_records = RecCountW'(feed_size);
    cut_sizes.push_back(feed_size);
    @(negedge clk);
    cut_valid = 1'b0;
    if (mtu_after_cut >= 0) begin
      cfg_out.mtu   = MtuW'(mtu_after_cut);
      mtu_after_cut = -1;
    end
  endtask

  task automatic send_frame(input int records, input bit settled, input int slot_index,
                            input int first_stream);
    send_part(records, settled, slot_index, first_stream, 0, records);
  endtask

  // Records from and up to, not including, to of a frame of the given size
  task automatic send_part(input int records, input bit settled, input int slot_index,
                           input int first_stream, input int from, input int to);
    bpdc_job_t job;
    job               = '0;
    job.settled       = settled;
    job.slot.sec      = 32'(1000 + slot_index);
    job.slot.ns       = NsW'(20_000 * slot_index);
    job.slot.index    = 16'(slot_index);
    job.frame_records = (StreamW + 1)'(records);
    for (int r = from; r < to; r++) begin
      job.stream = StreamW'(first_stream + r);
      job.first  = (r == 0);
      job.last   = (r == records - 1);
      if (settled) send_cut(r);
      for (int w = 0; w < RecordWords; w++) begin
        @(negedge clk);
        while (gap_pct != 0 && $urandom_range(
            99
        ) < gap_pct) begin
          sub_valid   = 1'b0;
          rt_deadline = 1'b0;
          @(negedge clk);
        end
        sub_valid     = 1'b1;
        sub_word.data = {$urandom, $urandom};
        sub_word.word = WordIdxW'(w);
        sub_word.job  = job;
        rt_deadline   = 1'b0;
        if (pulse_record.size() != 0 && pulse_record[0] == r && pulse_word[0] == w) begin
          rt_deadline = 1'b1;
          void'(pulse_record.pop_front());
          void'(pulse_word.pop_front());
        end
        @(posedge clk);
        while (!sub_ready) begin
          @(negedge clk);
          rt_deadline = 1'b0;
          @(posedge clk);
        end
      end
    end
    @(negedge clk);
    sub_valid   = 1'b0;
    rt_deadline = 1'b0;
  endtask

  // Every segment size of a settled frame, sent before its first word
  task automatic send_cuts_ahead(input int records);
    feed_size = fit_records();
    for (int r = 0; r < records; r += feed_size) begin
      @(negedge clk);
      cut_valid   = 1'b1;
      cut_records = RecCountW'(feed_size);
      cut_sizes.push_back(feed_size);
    end
    @(negedge clk);
    cut_valid = 1'b0;
    cuts_sent = 1'b1;
  endtask

  task automatic pulse_between();
    @(negedge clk);
    rt_deadline = 1'b1;
    @(negedge clk);
    rt_deadline = 1'b0;
  endtask

  task automatic wait_drained();
    int idle;
    idle = 0;
    while (idle < 20) begin
      @(negedge clk);
      idle = (expect_seg.size() == 0 && !seg_valid) ? idle + 1 : 0;
    end
  endtask

  task automatic check_counts(input string name);
    if (count_sent != model_sent || count_dropped != model_dropped) begin
      error($sformatf(
            "counted %0d sent and %0d dropped, want %0d and %0d",
            count_sent,
            count_dropped,
            model_sent,
            model_dropped
            ));
    end
    if (count_built != model_taken)
      error($sformatf("%0d records reported built, %0d taken", count_built, model_taken));
    finish_case(name);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // 69-record segments at the largest MTU
    cfg_out.mtu = MtuW'(9000);
    send_frame(140, 1'b1, 1, 0);
    send_frame(140, 1'b0, 2, 200);
    cfg_out.lead_records = RecCountW'(127);
    send_frame(70, 1'b0, 3, 300);
    wait_drained();
    check_counts("mtu_9000");

    // Slots with one enabled stream and with 512
    send_frame(1, 1'b0, 18, 511);
    send_frame(1, 1'b1, 18, 0);
    send_frame(512, 1'b0, 19, 0);
    send_frame(512, 1'b1, 19, 0);
    wait_drained();
    check_counts("one_and_512_streams");

    // One byte either side of the 69-record size
    cfg_out.mtu = MtuW'(8943);
    send_frame(70, 1'b0, 4, 0);
    send_frame(70, 1'b1, 4, 0);
    cfg_out.mtu = MtuW'(8944);
    send_frame(70, 1'b0, 5, 0);
    wait_drained();
    check_counts("mtu_edges");

    // MTUs past the 69-record limit, up to the largest register value
    cfg_out.mtu = MtuW'(9071);
    send_frame(140, 1'b0, 8, 0);
    cfg_out.mtu = MtuW'(9072);
    send_frame(140, 1'b0, 9, 0);
    send_frame(140, 1'b1, 9, 0);
    cfg_out.mtu = MtuW'(9216);
    send_frame(140, 1'b1, 10, 0);
    cfg_out.mtu = MtuW'(16000);
    send_frame(140, 1'b0, 11, 0);
    cfg_out.mtu = MtuW'(16383);
    send_frame(140, 1'b1, 12, 0);
    cfg_out.mtu = MtuW'(1500);
    wait_drained();
    check_counts("mtu_limit");

    // MTU below one record and a lead size of 0
    cfg_out.mtu = MtuW'(239);
    cfg_out.lead_records = RecCountW'(4);
    send_frame(3, 1'b0, 6, 0);
    cfg_out.mtu = MtuW'(0);
    send_frame(2, 1'b1, 6, 0);
    cfg_out.mtu = MtuW'(1500);
    cfg_out.lead_records = RecCountW'(0);
    send_frame(12, 1'b0, 7, 0);
    cfg_out.lead_records = RecCountW'(4);
    wait_drained();
    check_counts("small_mtu_and_lead");

    // Deadline on the first and on the last word of a real-time frame
    pulse_record = '{0};
    pulse_word   = '{0};
    send_frame(20, 1'b0, 8, 0);
    pulse_record = '{19};
    pulse_word   = '{15};
    send_frame(20, 1'b0, 9, 0);
    pulse_between();
    send_frame(20, 1'b0, 10, 0);
    wait_drained();
    if (count_dropped != 0) error("a deadline at a frame edge dropped segments");
    check_counts("deadline_at_frame_edges");

    // Deadline inside the lead, at a segment start, and twice in one frame
    pulse_record = '{1};
    pulse_word   = '{7};
    send_frame(40, 1'b0, 11, 0);
    send_frame(15, 1'b0, 12, 0);
    pulse_record = '{14};
    pulse_word   = '{0};
    send_frame(40, 1'b0, 13, 0);
    pulse_record = '{5, 30};
    pulse_word   = '{3, 9};
    send_frame(40, 1'b0, 14, 0);
    send_frame(15, 1'b0, 15, 0);
    wait_drained();
    if (model_dropped == 0) error("no segment dropped from late frames");
    check_counts("deadline_inside_frames");

    // Deadlines while a settled frame is built
    cfg_out.mtu  = MtuW'(9000);
    pulse_record = '{3, 68, 70};
    pulse_word   = '{0, 15, 0};
    send_frame(100, 1'b1, 16, 0);
    wait_drained();
    check_counts("deadline_in_settled");

    // A real-time frame between two segments of a settled frame
    cfg_out.mtu = MtuW'(1500);
    send_part(30, 1'b1, 40, 0, 0, 10);
    send_frame(12, 1'b0, 42, 0);
    send_part(30, 1'b1, 40, 0, 10, 20);
    send_frame(3, 1'b0, 43, 100);
    send_part(30, 1'b1, 40, 0, 20, 30);
    wait_drained();
    check_counts("settled_frame_passed");

    // A settled frame keeps the segment size of its first record
    cfg_out.mtu = MtuW'(1500);
    send_part(35, 1'b1, 44, 0, 0, 10);
    cfg_out.mtu = MtuW'(9000);
    send_part(35, 1'b1, 44, 0, 10, 35);
    send_frame(20, 1'b0, 45, 0);
    cfg_out.mtu = MtuW'(1500);
    wait_drained();
    check_counts("settled_size_held");

    // An MTU write between a segment's size and its first word, both ways,
    // with a real-time frame at the new MTU after each
    cfg_out.mtu   = MtuW'(9000);
    mtu_after_cut = 1500;
    send_frame(80, 1'b1, 48, 0);
    send_frame(25, 1'b0, 49, 0);
    mtu_after_cut = 9000;
    send_frame(80, 1'b1, 50, 0);
    send_frame(80, 1'b0, 51, 0);
    cfg_out.mtu = MtuW'(1500);
    wait_drained();
    check_counts("settled_size_before_mtu");

    // A settled segment starts at any slack, a slack of zero included
    foreach (queue_mtu[k]) begin
      rt_slack_ns = (k == 0) ? 24'd1 : 24'd0;
      send_frame(4, 1'b1, 46 + k, 0);
      wait_drained();
    end
    rt_slack_ns = 24'hFF_FFFF;
    check_counts("settled_any_slack");

    // A slack of zero inside a real-time frame cuts it as a deadline does,
    // also when the slack rises again without a pulse
    drops_before = model_dropped;
    fork
      send_frame(30, 1'b0, 48, 0);
      begin
        repeat (100) @(negedge clk);
        rt_slack_ns = 24'd0;
        repeat (3) @(negedge clk);
        rt_slack_ns = 24'hFF_FFFF;
      end
    join
    wait_drained();
    if (model_dropped == drops_before) error("a slack of zero inside a frame dropped nothing");
    check_counts("slack_zero_in_frame");

    // Eight settled segment sizes queued ahead of their first words, with
    // segments of one and of three records, and backpressure
    ready_pct = 30;
    foreach (queue_mtu[k]) begin
      cfg_out.mtu = MtuW'(queue_mtu[k]);
      repeat (4) @(negedge clk);
      send_cuts_ahead(CutDepth * fit_records());
      send_frame(CutDepth * fit_records(), 1'b1, 17 + k, 0);
      cuts_sent = 1'b0;
      wait_drained();
    end
    ready_pct   = 100;
    cfg_out.mtu = MtuW'(1500);
    check_counts("settled_sizes_queued");

    // Random gaps, backpressure and deadlines
    gap_pct   = 20;
    ready_pct = 60;
    for (int n = 0; n < 30; n++) begin
      cfg_out.mtu = MtuW'($urandom_range(200, 16383));
      cfg_out.lead_records = RecCountW'($urandom_range(0, 10));
      if ($urandom_range(1) == 1) begin
        pulse_record = '{$urandom_range(0, 30)};
        pulse_word   = '{$urandom_range(0, 15)};
      end
      send_frame($urandom_range(1, 30), 1'($urandom_range(1)), 20 + n, $urandom_range(0, 400));
      pulse_record.delete();
      pulse_word.delete();
    end
    wait_drained();
    gap_pct   = 0;
    ready_pct = 100;
    check_counts("random_frames");

    // Reset inside a segment, then a frame in the first cycle after reset
    cfg_out.mtu = MtuW'(1500);
    fork
      send_frame(8, 1'b0, 60, 0);
      repeat (40) @(negedge clk);
    join_any
    disable fork;
    rst_n       = 1'b0;
    sub_valid   = 1'b0;
    rt_deadline = 1'b0;
    expect_seg.delete();
    fork
      send_frame(14, 1'b0, 61, 0);
      begin
        @(negedge clk);
        rst_n = 1'b1;
        #0.5;
        if (!sub_ready) error("not ready in the first cycle after reset");
      end
    join
    wait_drained();
    count_sent    = 0;
    count_dropped = 0;
    count_built   = 0;
    model_sent    = 0;
    model_dropped = 0;
    model_taken   = 0;
    finish_case("reset_mid_segment");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "output builder test failed");
    $finish;
  end

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog expired");
  end

endmodule
