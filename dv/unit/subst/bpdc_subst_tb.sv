// =============================================================================
// bpdc_subst_tb.sv : substitution and output builder unit testbench
// =============================================================================

`timescale 1ns / 1ps

module bpdc_subst_tb;
  import bpdc_pkg::*;

  localparam int unsigned MaxCycles = 300_000;
  localparam int unsigned SegOverhead = 112;
  localparam int unsigned FixedLatency = 19;

  // ===========================================================================
  // Clock, reset and DUTs
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = !clk;

  bpdc_cfg_glb_t                 cfg_glb = '0;
  logic                          rd_valid = 1'b0;
  logic                          rd_ready;
  bpdc_rec_rd_t                  rd = '0;
  logic                          sub_valid;
  logic                          sub_ready = 1'b0;
  bpdc_sub_word_t                sub;
  logic                          anc_valid;
  logic                          anc_ready = 1'b0;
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

  bpdc_cfg_out_t               cfg_out = '0;
  bpdc_cfg_slot_t              cfg_slot = '0;
  logic                        rt_deadline = 1'b0;
  logic           [      23:0] rt_slack_ns = 24'hFF_FFFF;
  logic                        ob_valid = 1'b0;
  logic                        ob_ready;
  bpdc_sub_word_t              ob_word = '0;
  logic                        seg_valid;
  logic                        seg_ready = 1'b0;
  bpdc_seg_beat_t              seg_beat;
  bpdc_seg_meta_t              seg_meta;
  logic           [NumCnt-1:0] ob_cnt;

  bpdc_out_builder u_builder (
      .clk_i        (clk),
      .rst_n_i      (rst_n),
      .cfg_out_i    (cfg_out),
      .cfg_slot_i   (cfg_slot),
      .rt_deadline_i(rt_deadline),
      .rt_slack_ns_i(rt_slack_ns),
      .sub_valid_i  (ob_valid),
      .sub_ready_o  (ob_ready),
      .sub_i        (ob_word),
      .seg_valid_o  (seg_valid),
      .seg_ready_i  (seg_ready),
      .seg_beat_o   (seg_beat),
      .seg_meta_o   (seg_meta),
      .cnt_evt_o    (ob_cnt)
  );

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  typedef struct packed {
    bpdc_seg_beat_t beat;
    bpdc_seg_meta_t meta;
  } seg_expect_t;

  bpdc_sub_word_t   expect_sub          [$];
  bpdc_anchor_upd_t expect_anc          [$];
  seg_expect_t      expect_seg          [$];
  int               job_start_cycle     [$];
  int               latencies           [$];

  int               passed;
  int               failed;
  int               case_errors;
  int               cycle;
  int               held_events;
  int               nodata_events;
  int               segment_events;
  int               sub_ready_pct = 100;
  int               anc_ready_pct = 100;
  int               seg_ready_pct = 100;
  int               seg_beats;
  int               model_segments;
  int               model_drops;
  int               drop_events;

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

  always @(negedge clk) begin
    sub_ready <= chance(sub_ready_pct);
    anc_ready <= chance(anc_ready_pct);
    seg_ready <= chance(seg_ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (sb_cnt[CNT_SB_HELD]) held_events++;
      if (sb_cnt[CNT_SB_NODATA]) nodata_events++;
      if (ob_cnt[CNT_OB_SEGMENTS]) segment_events++;
      if (ob_cnt[CNT_OB_RT_DROP]) drop_events++;
    end
  end

  always @(posedge clk) begin
    bpdc_sub_word_t want;
    if (rst_n && sub_valid && sub_ready) begin
      if (sub.word == '0 && job_start_cycle.size() != 0) begin
        latencies.push_back(now() - job_start_cycle.pop_front());
      end
      if (expect_sub.size() == 0) begin
        error($sformatf("unexpected output word %0d", sub.word));
      end else begin
        want = expect_sub.pop_front();
        if (sub !== want) begin
          error($sformatf(
                "output word %0d data %h, want word %0d data %h (job match %0d)",
                sub.word,
                sub.data,
                want.word,
                want.data,
                sub.job === want.job
                ));
        end
      end
    end
  end

  always @(posedge clk) begin
    bpdc_anchor_upd_t want;
    if (rst_n && anc_valid && anc_ready) begin
      if (expect_anc.size() == 0) begin
        error("unexpected completion");
      end else begin
        want = expect_anc.pop_front();
        if (anc !== want) begin
          error($sformatf(
                "completion index %0d present %0d clean %0d, want %0d %0d %0d",
                anc.index,
                anc.present,
                anc.clean,
                want.index,
                want.present,
                want.clean
                ));
        end
      end
    end
  end

  always @(posedge clk) begin
    seg_expect_t want;
    if (rst_n && seg_valid && seg_ready) begin
      seg_beats++;
      if (expect_seg.size() == 0) begin
        error("unexpected segment beat");
      end else begin
        want = expect_seg.pop_front();
        if (seg_beat !== want.beat) begin
          error($sformatf(
                "segment beat sop %0d eop %0d data %h, want %0d %0d %h",
                seg_beat.sop,
                seg_beat.eop,
                seg_beat.data,
                want.beat.sop,
                want.beat.eop,
                want.beat.data
                ));
        end
        if (seg_meta !== want.meta) begin
          error($sformatf(
                {
                  "segment meta settled %0d lead %0d last %0d seg %0d first %0d ",
                  "records %0d rate %0d, want %0d %0d %0d %0d %0d %0d %0d"
                },
                seg_meta.settled,
                seg_meta.lead,
                seg_meta.last,
                seg_meta.seg_index,
                seg_meta.first_stream,
                seg_meta.records,
                seg_meta.rate,
                want.meta.settled,
                want.meta.lead,
                want.meta.last,
                want.meta.seg_index,
                want.meta.first_stream,
                want.meta.records,
                want.meta.rate
                ));
        end
      end
    end
  end

  // ===========================================================================
  // Substitution model
  // ===========================================================================

  typedef logic [DataW-1:0] record_t[RecordWords];

  function automatic bpdc_job_t random_job(input logic present, input logic anchor_valid);
    bpdc_job_t j;
    j              = '0;
    j.settled      = 1'($urandom);
    j.slot.sec     = $urandom;
    j.slot.ns      = NsW'($urandom_range(999_999_999));
    j.slot.index   = 16'($urandom);
    j.stream       = StreamW'($urandom);
    j.present      = present;
    j.index        = RecordW'($urandom);
    j.late         = 1'($urandom);
    j.offnom       = 1'($urandom);
    j.anchor_valid = anchor_valid;
    j.anchor       = RecordW'($urandom);
    j.first        = 1'($urandom);
    j.last         = 1'($urandom);
    return j;
  endfunction

  task automatic random_record(output record_t rec);
    for (int w = 0; w < RecordWords; w++) rec[w] = {$urandom, $urandom};
  endtask

  // Expected output words for one job, built field by field
  task automatic expect_output(input bpdc_job_t j, input bpdc_subst_e code, input record_t rec);
    bpdc_sub_word_t w;
    logic [63:0]    slot_time;
    slot_time = {j.slot.sec, 2'b00, j.slot.ns};
    for (int i = 0; i < RecordWords; i++) begin
      w.word = WordIdxW'(i);
      w.job  = j;
      case (code)
        SUBST_NONE: w.data = rec[i];
        SUBST_HELD: w.data = (i == 1) ? slot_time : rec[i];
        default:    w.data = (i == 1) ? slot_time : 64'd0;
      endcase
      if (i == 0) begin
        // station, status and phasor count stay unless no data
        if (code == SUBST_NODATA) w.data[63:24] = '0;
        w.data[23:21] = code;
        w.data[20]    = (code == SUBST_NONE) ? j.late : 1'b0;
        w.data[19]    = (code == SUBST_NONE) ? j.offnom : 1'b0;
        w.data[18:16] = 3'b000;
        w.data[15:0]  = 16'(j.stream);
      end
      expect_sub.push_back(w);
    end
  endtask

  task automatic expect_completion(input bpdc_job_t j, input logic clean);
    bpdc_anchor_upd_t a;
    a.settled = j.settled;
    a.stream  = j.stream;
    a.present = j.present;
    a.index   = j.index;
    a.clean   = clean;
    expect_anc.push_back(a);
  endtask

  // Words of one record as the store sends them
  task automatic send_record(input bpdc_job_t j, input bpdc_rsrc_e src, input record_t rec,
                             input logic poison, input logic job_last, input int gap_pct);
    for (int w = 0; w < RecordWords; w++) begin
      while (chance(
          gap_pct
      )) begin
        rd_valid = 1'b0;
        @(negedge clk);
      end
      rd_valid    = 1'b1;
      rd.data     = (src == RSRC_NONE) ? 64'd0 : rec[w];
      rd.word     = WordIdxW'(w);
      rd.src      = src;
      rd.poison   = (w == RecordWords - 1) && poison;
      rd.job_last = (w == RecordWords - 1) && job_last;
      rd.job      = j;
      do @(posedge clk); while (!rd_ready);
      if (w == 0 && (src == RSRC_RECORD || !j.present)) begin
        job_start_cycle.push_back(now());
      end
      @(negedge clk);
      rd_valid = 1'b0;
    end
  endtask

  // One job of a given kind: the store's words, the expected output and completion
  typedef enum int {
    KIND_PRESENT,
    KIND_PRESENT_BAD_ANCHOR_OK,
    KIND_PRESENT_BAD_ANCHOR_BAD,
    KIND_PRESENT_BAD_NO_ANCHOR,
    KIND_MISSING_ANCHOR_OK,
    KIND_MISSING_ANCHOR_BAD,
    KIND_MISSING_NO_ANCHOR
  } kind_e;

  task automatic run_job(input kind_e kind, input int gap_pct);
    bpdc_job_t j;
    record_t   rec;
    record_t   anchor;
    random_record(rec);
    random_record(anchor);
    case (kind)
      KIND_PRESENT: begin
        j = random_job(1'b1, 1'($urandom));
        expect_output(j, SUBST_NONE, rec);
        expect_completion(j, 1'b1);
        send_record(j, RSRC_RECORD, rec, 1'b0, 1'b1, gap_pct);
      end
      KIND_PRESENT_BAD_ANCHOR_OK: begin
        j = random_job(1'b1, 1'b1);
        expect_output(j, SUBST_HELD, anchor);
        expect_completion(j, 1'b0);
        send_record(j, RSRC_RECORD, rec, 1'b1, 1'b0, gap_pct);
        send_record(j, RSRC_ANCHOR, anchor, 1'b0, 1'b1, gap_pct);
      end
      KIND_PRESENT_BAD_ANCHOR_BAD: begin
        j = random_job(1'b1, 1'b1);
        expect_output(j, SUBST_NODATA, anchor);
        expect_completion(j, 1'b0);
        send_record(j, RSRC_RECORD, rec, 1'b1, 1'b0, gap_pct);
        send_record(j, RSRC_ANCHOR, anchor, 1'b1, 1'b1, gap_pct);
      end
      KIND_PRESENT_BAD_NO_ANCHOR: begin
        j = random_job(1'b1, 1'b0);
        expect_output(j, SUBST_NODATA, rec);
        expect_completion(j, 1'b0);
        send_record(j, RSRC_RECORD, rec, 1'b1, 1'b1, gap_pct);
      end
      KIND_MISSING_ANCHOR_OK: begin
        j = random_job(1'b0, 1'b1);
        expect_output(j, SUBST_HELD, anchor);
        expect_completion(j, 1'b0);
        send_record(j, RSRC_ANCHOR, anchor, 1'b0, 1'b1, gap_pct);
      end
      KIND_MISSING_ANCHOR_BAD: begin
        j = random_job(1'b0, 1'b1);
        expect_output(j, SUBST_NODATA, anchor);
        expect_completion(j, 1'b0);
        send_record(j, RSRC_ANCHOR, anchor, 1'b1, 1'b1, gap_pct);
      end
      default: begin
        j = random_job(1'b0, 1'b0);
        expect_output(j, SUBST_NODATA, rec);
        expect_completion(j, 1'b0);
        send_record(j, RSRC_NONE, rec, 1'b0, 1'b1, gap_pct);
      end
    endcase
  endtask

  task automatic wait_drained();
    int guard;
    guard = 0;
    while ((expect_sub.size() != 0 || expect_anc.size() != 0 || expect_seg.size() != 0)
           && guard < 50000) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= 50000) begin
      error($sformatf(
            "outputs did not drain: %0d words, %0d completions, %0d beats left",
            expect_sub.size(),
            expect_anc.size(),
            expect_seg.size()
            ));
      expect_sub.delete();
      expect_anc.delete();
      expect_seg.delete();
    end
    repeat (8) @(negedge clk);
  endtask

  // ===========================================================================
  // Output builder model
  // ===========================================================================

  // Records that fit one segment at this MTU, counted the long way round
  function automatic int fit_records(input int mtu);
    int n;
    n = 0;
    while (SegOverhead + 128 * (n + 1) <= mtu) n++;
    return (n < 1) ? 1 : n;
  endfunction

  // One frame through the builder with its expected beats. A deadline pulse
  // at word 5 of record late_record drops every later segment of the frame.
  task automatic send_frame(input int records, input logic settled, input int gap_pct,
                            input int seg_base_stream, input int late_record = -1);
    bpdc_job_t      j;
    bpdc_slot_t     slot;
    int             fit;
    int             limit;
    int             in_seg;
    int             seg_size;
    int             seg_index;
    int             first_stream;
    int             seg_first;
    int             remaining;
    seg_expect_t    e;
    bpdc_sub_word_t w;
    logic           late;
    logic           seg_dropped;

    late        = 1'b0;
    seg_dropped = 1'b0;
    slot.sec    = $urandom;
    slot.ns     = NsW'($urandom_range(999_999_999));
    slot.index  = 16'($urandom);
    fit         = fit_records(int'(cfg_out.mtu));
    in_seg      = 0;
    seg_index   = 0;
    remaining   = records;

    for (int r = 0; r < records; r++) begin
      j               = random_job(1'b1, 1'b0);
      j.settled       = settled;
      j.slot          = slot;
      j.stream        = StreamW'(seg_base_stream + r);
      j.first         = (r == 0);
      j.last          = (r == records - 1);
      j.frame_records = (StreamW + 1)'(records);

      if (in_seg == 0) begin
        limit = fit;
        if (!settled && seg_index == 0) begin
          limit = (int'(cfg_out.lead_records) < 1) ? 1 : int'(cfg_out.lead_records);
          if (limit > fit) limit = fit;
        end
        seg_size     = (remaining < limit) ? remaining : limit;
        first_stream = seg_base_stream + r;
        seg_first    = r;
        seg_dropped  = late;
      end

      for (int i = 0; i < RecordWords; i++) begin
        w.data              = {$urandom, $urandom};
        w.word              = WordIdxW'(i);
        w.job               = j;

        e.beat.data         = w.data;
        e.beat.sop          = (in_seg == 0) && (i == 0);
        e.beat.eop          = (in_seg == seg_size - 1) && (i == RecordWords - 1);
        e.meta.settled      = settled;
        e.meta.lead         = !settled && (seg_index == 0);
        e.meta.last         = (seg_first + seg_size == records);
        e.meta.rate         = cfg_slot.rate;
        e.meta.slot         = slot;
        e.meta.seg_index    = 16'(seg_index);
        e.meta.first_stream = 16'(first_stream);
        e.meta.records      = RecCountW'(seg_size);
        if (!seg_dropped) expect_seg.push_back(e);

        if (r == late_record && i == 5) begin
          rt_deadline = 1'b1;
          @(negedge clk);
          rt_deadline = 1'b0;
          late = 1'b1;
        end

        while (chance(
            gap_pct
        )) begin
          ob_valid = 1'b0;
          @(negedge clk);
        end
        ob_valid = 1'b1;
        ob_word  = w;
        do @(posedge clk); while (!ob_ready);
        @(negedge clk);
        ob_valid = 1'b0;
      end

      remaining--;
      in_seg++;
      if (in_seg == seg_size) begin
        in_seg = 0;
        seg_index++;
        if (seg_dropped) model_drops++;
        else model_segments++;
      end
    end
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    int start_held;
    int start_nodata;
    int lat_present;
    int lat_missing;
    int lat_reread;
    int frames;
    int mtus[5];
    int beats_before;
    kind_e kind;

    rst_n = 1'b0;
    passed = 0;
    failed = 0;
    case_errors = 0;
    cycle = 0;
    held_events = 0;
    nodata_events = 0;
    segment_events = 0;
    seg_beats = 0;
    model_segments = 0;
    model_drops = 0;
    drop_events = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // -------------------------------------------------------------------------
    // Codes and fields of every case
    // -------------------------------------------------------------------------

    start_held   = held_events;
    start_nodata = nodata_events;
    for (int k = 0; k < 7; k++) begin
      run_job(kind_e'(k), 0);
    end
    wait_drained();
    if (held_events - start_held != 2) begin
      error($sformatf("%0d held counted, want 2", held_events - start_held));
    end
    if (nodata_events - start_nodata != 4) begin
      error($sformatf("%0d no-data counted, want 4", nodata_events - start_nodata));
    end
    finish_case("codes_per_case");

    // -------------------------------------------------------------------------
    // Fixed latency from the first word of a job
    // -------------------------------------------------------------------------

    latencies.delete();
    job_start_cycle.delete();
    run_job(KIND_PRESENT, 0);
    wait_drained();
    lat_present = latencies.pop_front();
    job_start_cycle.delete();
    run_job(KIND_MISSING_ANCHOR_OK, 0);
    wait_drained();
    lat_missing = latencies.pop_front();
    job_start_cycle.delete();
    run_job(KIND_MISSING_NO_ANCHOR, 0);
    wait_drained();
    if (latencies.pop_front() != lat_missing) error("no-data latency differs");
    job_start_cycle.delete();
    run_job(KIND_PRESENT_BAD_ANCHOR_OK, 0);
    wait_drained();
    lat_reread = latencies.pop_front();
    $display("latency: present %0d, missing %0d, poisoned with anchor %0d cycles", lat_present,
             lat_missing, lat_reread);
    if (lat_present != FixedLatency || lat_missing != FixedLatency) begin
      error($sformatf("latency %0d and %0d, want %0d", lat_present, lat_missing, FixedLatency));
    end
    if (lat_reread != FixedLatency + RecordWords) begin
      error($sformatf("re-read latency %0d, want %0d", lat_reread, FixedLatency + RecordWords));
    end
    finish_case("fixed_latency");

    // -------------------------------------------------------------------------
    // Back-to-back jobs keep one word per cycle
    // -------------------------------------------------------------------------

    latencies.delete();
    job_start_cycle.delete();
    for (int n = 0; n < 40; n++) begin
      run_job((n % 2 == 0) ? KIND_PRESENT : KIND_MISSING_ANCHOR_OK, 0);
    end
    wait_drained();
    foreach (latencies[i]) begin
      if (latencies[i] != FixedLatency) begin
        error($sformatf("job %0d latency %0d in a back-to-back run", i, latencies[i]));
      end
    end
    finish_case("back_to_back");

    // -------------------------------------------------------------------------
    // Random cases with backpressure and gaps
    // -------------------------------------------------------------------------

    sub_ready_pct = 60;
    anc_ready_pct = 40;
    start_held = held_events;
    for (int n = 0; n < 300; n++) begin
      kind = kind_e'($urandom_range(6));
      run_job(kind, 20);
    end
    wait_drained();
    sub_ready_pct = 100;
    anc_ready_pct = 100;
    finish_case("random_backpressure");

    // -------------------------------------------------------------------------
    // Segments at several MTUs, lead size and meta
    // -------------------------------------------------------------------------

    mtus   = '{1500, 9000, 576, 240, 1000};
    frames = 0;
    foreach (mtus[m]) begin
      cfg_out.mtu          = MtuW'(mtus[m]);
      cfg_out.lead_records = RecCountW'(4);
      cfg_slot.rate        = 8'(10 + 50 * m);
      send_frame(100, 1'b0, 0, 0);
      send_frame(37, 1'b1, 0, 100);
      send_frame(3, 1'b0, 0, 200);
      send_frame(1, 1'b0, 0, 300);
      wait_drained();
    end
    finish_case("segments_mtu");

    // Lead sizes other than the default
    cfg_out.mtu = MtuW'(9000);
    foreach (mtus[m]) begin
      cfg_out.lead_records = RecCountW'(m * 3);
      send_frame(80, 1'b0, 0, 0);
      wait_drained();
    end
    cfg_out.mtu = MtuW'(1500);
    cfg_out.lead_records = RecCountW'(16);
    send_frame(30, 1'b0, 0, 0);
    wait_drained();
    finish_case("lead_size");

    // Backpressure on both sides of the builder
    seg_ready_pct = 50;
    cfg_out.mtu = MtuW'(1500);
    cfg_out.lead_records = RecCountW'(4);
    for (int n = 0; n < 6; n++) begin
      send_frame(1 + $urandom_range(40), 1'($urandom), 25, n * 50);
    end
    wait_drained();
    seg_ready_pct = 100;
    finish_case("segments_backpressure");

    // -------------------------------------------------------------------------
    // Settled segments wait for real-time slack
    // -------------------------------------------------------------------------

    cfg_out.mtu  = MtuW'(1500);
    rt_slack_ns  = 24'd1000;
    beats_before = seg_beats;
    fork
      send_frame(25, 1'b1, 0, 0);
      begin
        repeat (200) @(negedge clk);
        if (seg_beats != beats_before) error("settled segment started without slack");
        rt_slack_ns = 24'd20000;
        // The slack drops halfway through the first segment, which finishes
        // while the second waits
        while (seg_beats < beats_before + 5 * RecordWords) @(negedge clk);
        rt_slack_ns = 24'd10;
        repeat (200) @(negedge clk);
        if (seg_beats != beats_before + 10 * RecordWords) begin
          error($sformatf(
                "%0d beats sent with no slack, want %0d", seg_beats - beats_before, 10 * RecordWords
                ));
        end
        rt_slack_ns = 24'hFF_FFFF;
      end
    join
    wait_drained();
    // A real-time frame never waits
    rt_slack_ns = 24'd0;
    send_frame(12, 1'b0, 0, 0);
    wait_drained();
    rt_slack_ns = 24'hFF_FFFF;
    finish_case("settled_guard");

    // -------------------------------------------------------------------------
    // A real-time frame still open at the next deadline is cut short
    // -------------------------------------------------------------------------

    cfg_out.mtu          = MtuW'(1500);
    cfg_out.lead_records = RecCountW'(4);
    seg_ready_pct        = 60;
    send_frame(60, 1'b0, 10, 0, 17);
    send_frame(20, 1'b0, 0, 100, 2);
    send_frame(8, 1'b0, 0, 200);
    send_frame(30, 1'b1, 0, 300);
    wait_drained();
    seg_ready_pct = 100;
    if (drop_events != model_drops || model_drops == 0) begin
      error($sformatf("%0d dropped segments counted, want %0d", drop_events, model_drops));
    end
    finish_case("late_frame_drop");

    // -------------------------------------------------------------------------
    // Segment count
    // -------------------------------------------------------------------------

    repeat (4) @(negedge clk);
    if (segment_events != model_segments) begin
      error($sformatf("%0d segments counted, want %0d", segment_events, model_segments));
    end
    finish_case("segment_counter");

    // -------------------------------------------------------------------------
    // Reset in mid-traffic, then a job in the first cycle after it
    // -------------------------------------------------------------------------

    sub_ready_pct = 70;
    fork
      begin
        for (int n = 0; n < 6; n++) run_job(kind_e'($urandom_range(6)), 10);
      end
      send_frame(40, 1'b0, 10, 0);
      repeat (90) @(negedge clk);
    join_any
    disable fork;
    rst_n    = 1'b0;
    rd_valid = 1'b0;
    ob_valid = 1'b0;
    repeat (3) @(negedge clk);
    expect_sub.delete();
    expect_anc.delete();
    expect_seg.delete();
    job_start_cycle.delete();
    rst_n = 1'b1;
    if (!rd_ready || !ob_ready) error("not ready in the first cycle after reset");
    fork
      run_job(KIND_PRESENT_BAD_ANCHOR_OK, 0);
      send_frame(12, 1'b0, 0, 0);
    join
    run_job(KIND_MISSING_ANCHOR_OK, 0);
    wait_drained();
    sub_ready_pct = 100;
    finish_case("reset_mid_traffic");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "substitution test failed");
    $finish;
  end

endmodule
