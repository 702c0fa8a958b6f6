// =============================================================================
// bpdc_aligner_tb.sv : placement, closes, draining and reference holds
// =============================================================================

module bpdc_aligner_tb;
  import bpdc_pkg::*;

  parameter int unsigned NumStreams = 16;
  parameter longint unsigned BaseLen = 1_000_000;
  parameter longint unsigned Rate = 50;
  parameter longint unsigned Deadline = 5_000;
  parameter longint unsigned Horizon = 45_000;
  parameter longint unsigned Future = 25_000;
  parameter longint unsigned Tolerance = 1_500;
  parameter int unsigned Mtu = 1500;
  parameter int unsigned Quiet = 1500;
  parameter bit WantPasses = 1'b0;
  parameter logic [1:0] Dests = 2'b11;

  localparam int unsigned NumRecords = 1024;
  localparam int unsigned WatchdogCycles = 3_000_000;
  localparam longint unsigned Billion = 64'd1_000_000_000;
  localparam longint unsigned Period = BaseLen / Rate;
  localparam longint unsigned Guard = 64'd600;
  localparam int unsigned Enabled = NumStreams * 3 / 4;
  localparam int unsigned MtuRecords = (Mtu < 240) ? 1 :
      ((Mtu - 112) / 128 > MaxSegRecords) ? MaxSegRecords : (Mtu - 112) / 128;
  // Bound of the settled segments, as the aligner chapter gives it, with the
  // control queue and under the control hold near a deadline
  localparam longint unsigned FixedNs = 2225;
  localparam longint unsigned HeldFixedNs = 378;
  localparam longint unsigned HoldNs = 3500;
  localparam int unsigned OwedMax = 8;
  localparam int unsigned Copies = (Dests == 2'b11) ? 2 : 1;

  // Bound of one segment of n records with the given copies, in ns
  function automatic longint unsigned bound_ns(input int unsigned n, input int unsigned copies);
    longint unsigned reads;
    longint unsigned copy;
    reads = longint'(n) * 52 + 7;
    copy  = longint'(n) * 16 + 106;
    return ((((reads > copy) ? reads : copy) + (copies == 2 ? copy : 0)) * 2955 + 1023) / 1024;
  endfunction

  // Largest segment whose bound with two copies fits three quarters of the
  // period
  function automatic int unsigned period_cap();
    int unsigned n;
    n = 1;
    while (n < MaxSegRecords && FixedNs + bound_ns(n + 1, 2) <= Period / 2 + Period / 4) n++;
    return n;
  endfunction

  localparam int unsigned SegmentRecords = (MtuRecords > period_cap()) ? period_cap() : MtuRecords;
  // First real-time job after its close, as the aligner chapter gives it
  localparam int unsigned FirstJobCycles = 38;

  int unsigned passed;
  int unsigned failed;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  // ===========================================================================
  // Devices: the timer wheel raises the closes, the aligner is under test
  // ===========================================================================

  bpdc_cfg_glb_t                     cfg_glb;
  bpdc_cfg_slot_t                    cfg_slot;
  bpdc_cfg_tmr_t                     cfg_tmr;
  bpdc_phc_t                         phc;
  logic             [NumStreams-1:0] stream_en;
  logic             [NumStreams-1:0] drained;
  logic                              sweep;
  logic                              arr_valid;
  logic                              arr_ready;
  bpdc_arrival_t                     arr;
  logic                              ref_valid;
  logic                              ref_ready;
  bpdc_ref_op_t                      ref_op;
  logic                              wheel_valid;
  logic                              wheel_ready;
  logic                              close_valid;
  logic                              close_ready;
  bpdc_close_t                       close_evt;
  logic                              gate;
  logic                              job_valid;
  logic                              job_ready;
  bpdc_job_t                         job;
  logic                              anc_valid;
  logic                              anc_ready;
  bpdc_anchor_upd_t                  anc;
  logic                              record_built;
  logic                              seg_idle;
  logic                              seg_sealed;
  logic                              ctl_hold;
  logic                              st_unbound;
  logic                              cut_valid;
  logic             [ RecCountW-1:0] cut_records;
  logic             [    NumCnt-1:0] cnt_evt;
  logic                              rt_deadline;
  logic             [          23:0] rt_slack;
  logic             [          23:0] dut_slack;
  logic                              release_walks;
  bpdc_cfg_out_t                     cfg_out;
  logic                              unused_ready;
  logic                              unused_exp;
  bpdc_tmr_exp_t                     unused_exp_word;
  logic                              unused_ready_tx;
  logic                              unused_exp_tx;
  bpdc_tmr_exp_t                     unused_exp_word_tx;

  // Closes pass only while the gate is open, so that arrivals and closes
  // never meet inside the aligner and the model stays exact
  assign close_valid = wheel_valid && gate;
  assign wheel_ready = close_ready && gate;
  // A settled walk paused for a real-time deadline that the closed gate
  // holds back is released, so the walks end before a burst
  assign dut_slack   = release_walks ? '1 : rt_slack;

  bpdc_timer_wheel #(
      .NUM_STREAMS(NumStreams)
  ) u_wheel (
      .clk_i             (clk),
      .rst_n_i           (rst_n),
      .cfg_glb_i         (cfg_glb),
      .cfg_slot_i        (cfg_slot),
      .cfg_tmr_i         (cfg_tmr),
      .phc_i             (phc),
      .close_valid_o     (wheel_valid),
      .close_ready_i     (wheel_ready),
      .close_o           (close_evt),
      .rt_deadline_o     (rt_deadline),
      .rt_slack_ns_o     (rt_slack),
      .rx_tmr_arm_valid_i(1'b0),
      .rx_tmr_arm_ready_o(unused_ready),
      .rx_tmr_arm_i      ('0),
      .rx_tmr_exp_valid_o(unused_exp),
      .rx_tmr_exp_ready_i(1'b1),
      .rx_tmr_exp_o      (unused_exp_word),
      .tx_tmr_arm_valid_i(1'b0),
      .tx_tmr_arm_ready_o(unused_ready_tx),
      .tx_tmr_arm_i      ('0),
      .tx_tmr_exp_valid_o(unused_exp_tx),
      .tx_tmr_exp_ready_i(1'b1),
      .tx_tmr_exp_o      (unused_exp_word_tx)
  );

  bpdc_aligner #(
      .NUM_STREAMS(NumStreams),
      .NUM_RECORDS(NumRecords)
  ) u_dut (
      .clk_i           (clk),
      .rst_n_i         (rst_n),
      .cfg_glb_i       (cfg_glb),
      .cfg_slot_i      (cfg_slot),
      .cfg_out_i       (cfg_out),
      .rt_slack_ns_i   (dut_slack),
      .phc_i           (phc),
      .stream_en_i     (stream_en),
      .stream_drained_o(drained),
      .sweep_o         (sweep),
      .arr_valid_i     (arr_valid),
      .arr_ready_o     (arr_ready),
      .arr_i           (arr),
      .ref_valid_o     (ref_valid),
      .ref_ready_i     (ref_ready),
      .ref_o           (ref_op),
      .close_valid_i   (close_valid),
      .close_ready_o   (close_ready),
      .close_i         (close_evt),
      .job_valid_o     (job_valid),
      .job_ready_i     (job_ready),
      .job_o           (job),
      .anc_valid_i     (anc_valid),
      .anc_ready_o     (anc_ready),
      .anc_i           (anc),
      .record_built_i  (record_built),
      .seg_idle_i      (seg_idle),
      .seg_sealed_i    (seg_sealed),
      .st_dest_en_i    (Dests),
      .st_unbound_o    (st_unbound),
      .ctl_hold_o      (ctl_hold),
      .cut_valid_o     (cut_valid),
      .cut_records_o   (cut_records),
      .cnt_evt_o       (cnt_evt)
  );

  // ===========================================================================
  // PHC
  // ===========================================================================

  typedef struct {
    longint unsigned ns;
    longint unsigned frac;
  } tb_time_t;

  function automatic bit time_ge(input tb_time_t a, input tb_time_t b);
    return (a.ns > b.ns) || (a.ns == b.ns && a.frac >= b.frac);
  endfunction

  tb_time_t    now;
  int unsigned cycle;
  int unsigned ready_mismatches;

  // Both slot mappers must be ready in the same cycle, or the two units can
  // start from different slots. The check shares the clock process so that
  // the random streams of the other processes stay as they were.
  always @(negedge clk) begin
    cycle++;
    if (rst_n && u_wheel.map_ready !== u_dut.map_ready) ready_mismatches++;
    phc.sec  = SecW'(now.ns / Billion);
    phc.ns   = NsW'(now.ns % Billion);
    phc.frac = FracW'(now.frac);
    now.frac = now.frac + 64'h1555_5555;
    now.ns   = now.ns + 2 + (now.frac >> 32);
    now.frac = now.frac & 64'hFFFF_FFFF;
  end

  function automatic tb_time_t phc_now();
    tb_time_t t;
    t.ns   = longint'(phc.sec) * Billion + longint'(phc.ns);
    t.frac = longint'(phc.frac);
    return t;
  endfunction

  // ===========================================================================
  // Slot model
  // ===========================================================================

  localparam longint unsigned PerSecond = (Billion / BaseLen) * Rate;

  function automatic longint unsigned slot_of(input longint unsigned t);
    longint unsigned ns;
    ns = t % Billion;
    return (t / Billion) * PerSecond + (2 * ns * Rate + BaseLen) / (2 * BaseLen);
  endfunction

  function automatic tb_time_t slot_time(input longint unsigned n);
    tb_time_t        t;
    longint unsigned in_second;
    longint unsigned j;
    longint unsigned fine;
    in_second = n % PerSecond;
    j = in_second % Rate;
    fine = j * longint'(cfg_slot.period_frac);
    t.ns      = (n / PerSecond) * Billion + (in_second / Rate) * BaseLen
              + j * longint'(cfg_slot.period_ns) + (fine >> 32);
    t.frac = fine & 64'hFFFF_FFFF;
    return t;
  endfunction

  function automatic bit off_nominal(input longint unsigned t, input longint unsigned n);
    tb_time_t      s;
    longint signed distance;
    s        = slot_time(n);
    distance = ((longint'(t) - longint'(s.ns)) <<< 32) - longint'(s.frac);
    return distance > longint'(Tolerance << 32) || distance < -longint'(Tolerance << 32);
  endfunction

  // ===========================================================================
  // Aligner model
  // ===========================================================================

  typedef enum {
    OUT_ON_TIME,
    OUT_LATE,
    OUT_DUPLICATE,
    OUT_FUTURE,
    OUT_PAST,
    OUT_DRAIN
  } outcome_e;

  typedef struct {
    int unsigned index;
    bit          late;
    bit          offnom;
  } entry_t;

  typedef struct {
    bit              valid;
    int unsigned     index;
    longint unsigned slot;
  } anchor_t;

  longint unsigned tag          [        32];
  bit              rt_done      [        32];
  entry_t          entries      [longint unsigned];
  anchor_t         rt_anchor    [NumStreams];
  anchor_t         st_anchor    [NumStreams];
  int unsigned     want_cnt     [    NumCnt];
  int unsigned     ring_futures;
  longint unsigned last_close   [         2];
  int unsigned     seen_cnt     [    NumCnt];

  function automatic longint unsigned entry_key(input int unsigned s, input longint unsigned n);
    return (n << 10) | longint'(s);
  endfunction

  function automatic bit has_content(input int unsigned s);
    foreach (entries[k]) begin
      if ((k & 64'h3FF) == longint'(s)) return 1'b1;
    end
    return rt_anchor[s].valid || st_anchor[s].valid;
  endfunction

  task automatic ring_start(input longint unsigned first);
    for (int p = 0; p < 32; p++) begin
      tag[p]     = first + ((64'(p) - (first % 32)) % 32);
      rt_done[p] = 1'b0;
    end
  endtask

  function automatic outcome_e decide(input int unsigned s, input longint unsigned t,
                                      input tb_time_t at, input bit bad_ns,
                                      output longint unsigned n);
    int unsigned p;
    n = 0;
    if (!stream_en[s] || !cfg_glb.align_en) return OUT_DRAIN;
    if (bad_ns) return OUT_FUTURE;
    if (longint'(t) - longint'(at.ns) > longint'(Future)) return OUT_FUTURE;
    n = slot_of(t);
    if (time_ge(at, '{slot_time(n).ns + Horizon, slot_time(n).frac})) return OUT_PAST;
    p = int'(n % 32);
    if (tag[p] == n) begin
      if (entries.exists(entry_key(s, n))) return OUT_DUPLICATE;
      return rt_done[p] ? OUT_LATE : OUT_ON_TIME;
    end
    if (n > tag[p]) begin
      ring_futures++;
      return OUT_FUTURE;
    end
    return OUT_PAST;
  endfunction

  // ===========================================================================
  // Record store model
  // ===========================================================================

  int          refs           [NumRecords];
  int          arrival_delta  [NumRecords];
  bit          awaiting       [NumRecords];
  int unsigned free_pool      [         $];
  int unsigned awaiting_count;

  always @(posedge clk) begin
    if (rst_n && ref_valid && ref_ready) begin
      int unsigned idx;
      idx = int'(ref_op.index);
      check(refs[idx] > 0, $sformatf("reference op %0d on free record %0d", ref_op.delta, idx));
      check(ref_op.delta inside {-3'sd1, 3'sd0, 3'sd1}, $sformatf("delta %0d", ref_op.delta));
      if (awaiting[idx]) begin
        check(int'(ref_op.delta) == arrival_delta[idx], $sformatf(
              "record %0d: arrival op %0d, want %0d", idx, ref_op.delta, arrival_delta[idx]));
        awaiting[idx] = 1'b0;
        awaiting_count--;
      end
      refs[idx] = refs[idx] + int'(ref_op.delta);
      check(refs[idx] >= 0, $sformatf("record %0d count went negative", idx));
      if (refs[idx] == 0) free_pool.push_back(idx);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NumCnt; c++) begin
        if (cnt_evt[c]) seen_cnt[c]++;
      end
    end
  end

  // ===========================================================================
  // Jobs and completions
  // ===========================================================================

  typedef struct {
    bpdc_slot_t  slot;
    int unsigned stream;
    bit          present;
    int unsigned index;
    bit          late;
    bit          offnom;
    bit          anchor_valid;
    int unsigned anchor;
    bit          next_valid;
    int unsigned next_index;
    int unsigned gap_pos;
    int unsigned gap_len;
    bit          first;
    bit          last;
    int unsigned frame_records;
  } want_job_t;

  typedef struct {
    int unsigned     due;
    bit              settled;
    longint unsigned slot;
    int unsigned     stream;
    bit              present;
    int unsigned     index;
    bit              clean;
  } done_t;

  want_job_t       want_jobs     [2]                [$];
  done_t           dones         [$];
  // Cycles in which the builder model ends the record of each job, in order
  int unsigned     builds        [$];
  bit              build_kinds   [$];

  // Settled segments in issue order, with the jobs issued and built
  typedef struct {
    int unsigned jobs;
    int unsigned built;
    bit          closed;
  } seg_model_t;
  seg_model_t      st_segs       [$];
  bpdc_close_t     closes_in     [2]                [$];
  longint unsigned job_slot      [2];
  int unsigned     st_frame_jobs;
  int unsigned     st_frame_size;
  int unsigned     passes;
  int unsigned     later_ends;
  int unsigned     jobs_seen;
  int unsigned     frame_jobs    [2];
  int unsigned     frame_size    [2];
  int unsigned     rt_closes;
  int unsigned     st_closes;
  int unsigned     rt_skips;
  longint unsigned rt_walked     [$];
  int unsigned     rt_frame_jobs [longint unsigned];
  bit              anc_busy;

  always @(posedge clk) begin
    if (rst_n && job_valid && job_ready) begin
      want_job_t   w;
      done_t       d;
      int unsigned k;
      int unsigned build_due;
      k = job.settled;
      jobs_seen++;
      // A real-time frame may pass a settled one only where a segment ends
      if (!job.settled && job.first && st_frame_jobs != 0 && st_frame_jobs < st_frame_size) begin
        passes++;
        check(st_frame_jobs % SegmentRecords == 0, $sformatf(
              "real-time frame after %0d jobs of a settled frame, segments of %0d",
              st_frame_jobs,
              SegmentRecords
              ));
      end
      if (job.settled) begin
        if (job.first) st_frame_jobs = 0;
        if (st_frame_jobs % SegmentRecords == 0) begin
          check(cuts_ahead != 0, $sformatf(
                "settled job %0d of a frame with no segment size sent", st_frame_jobs));
          if (cuts_ahead != 0) cuts_ahead--;
        end
        st_frame_jobs++;
        st_frame_size = 32'(job.frame_records);
      end
      if (want_jobs[k].size() == 0) begin
        check(1'b0, $sformatf("unexpected job for stream %0d settled %0b", job.stream, job.settled
              ));
      end else begin
        w = want_jobs[k].pop_front();
        check(job.slot == w.slot && 32'(job.stream) == w.stream, $sformatf(
              "job settled %0b stream %0d slot %0d.%0d, want stream %0d slot %0d.%0d",
              job.settled,
              job.stream,
              job.slot.sec,
              job.slot.ns,
              w.stream,
              w.slot.sec,
              w.slot.ns
              ));
        check(
            job.present == w.present && (!w.present || 32'(job.index) == w.index)
              && job.offnom == (w.present && w.offnom) && job.late == (w.present && w.late),
            $sformatf(
            "stream %0d settled %0b job present %0b index %0d offnom %0b late %0b, want %0b %0d %0b %0b",
            w.stream,
            job.settled,
            job.present,
            job.index,
            job.offnom,
            job.late,
            w.present,
            w.index,
            w.offnom,
            w.late
            ));
        check(
            job.anchor_valid == w.anchor_valid && (!w.anchor_valid || 32'(job.anchor) == w.anchor),
            $sformatf(
            "stream %0d settled %0b job anchor %0b/%0d, want %0b/%0d",
            w.stream,
            job.settled,
            job.anchor_valid,
            job.anchor,
            w.anchor_valid,
            w.anchor
            ));
        check(
            job.next_valid == w.next_valid && (!w.next_valid || (32'(job.next_index) == w.next_index))
              && 32'(job.gap_pos) == w.gap_pos && 32'(job.gap_len) == w.gap_len,
            $sformatf(
            "stream %0d settled %0b later end %0b/%0d gap %0d of %0d, want %0b/%0d %0d of %0d",
            w.stream,
            job.settled,
            job.next_valid,
            job.next_index,
            job.gap_pos,
            job.gap_len,
            w.next_valid,
            w.next_index,
            w.gap_pos,
            w.gap_len
            ));
        check(32'(job.frame_records) == w.frame_records, $sformatf(
              "stream %0d frame records %0d, want %0d", w.stream, job.frame_records, w.frame_records
              ));
        check(job.first == w.first && job.last == w.last, $sformatf(
              "stream %0d first/last %0b%0b, want %0b%0b",
              w.stream,
              job.first,
              job.last,
              w.first,
              w.last
              ));
      end
      // Jobs counted from first to last must match the count every job carries
      if (job.first) begin
        frame_jobs[k] = 0;
        frame_size[k] = 32'(job.frame_records);
      end
      frame_jobs[k]++;
      check(32'(job.frame_records) == frame_size[k], "frame records constant over the frame");
      if (job.last) begin
        check(frame_jobs[k] == frame_size[k], $sformatf(
              "frame of %0d jobs carried frame records %0d", frame_jobs[k], frame_size[k]));
        if (!job.settled) rt_frame_jobs[job_slot[0]] = frame_jobs[0];
      end
      if (job.present) check(refs[job.index] > 0, "job names a freed record");
      if (job.anchor_valid)
        check(refs[job.anchor] > 0, $sformatf(
              "job for stream %0d names freed anchor %0d", job.stream, job.anchor));
      if (job.next_valid) begin
        later_ends++;
        check(refs[job.next_index] > 0, $sformatf(
              "job for stream %0d names freed later end %0d", job.stream, job.next_index));
      end
      build_due = cycle + $urandom_range(8, 20);
      if (builds.size() != 0 && builds[$] >= build_due) build_due = builds[$] + 1;
      builds.push_back(build_due);
      build_kinds.push_back(job.settled);
      if (job.settled) begin
        if ((st_frame_jobs - 1) % SegmentRecords == 0) st_segs.push_back('{0, 0, 1'b0});
        if (st_segs.size() == 0) begin
          check(1'b0, "settled job outside a segment");
        end else begin
          st_segs[$].jobs++;
          st_segs[$].closed = job.last || (st_segs[$].jobs == SegmentRecords);
        end
      end
      d.due     = cycle + $urandom_range(2, 40);
      d.settled = job.settled;
      d.slot    = job_slot[k];
      d.stream  = 32'(job.stream);
      d.present = job.present;
      d.index   = 32'(job.index);
      d.clean   = ($urandom_range(0, 9) != 0);
      dones.push_back(d);
    end
  end

  always @(posedge clk) begin
    if (rst_n && anc_valid && anc_ready) begin
      done_t d;
      d = dones.pop_front();
      if (d.present) begin
        check(refs[d.index] > 0, "completion for a freed record");
        if (d.clean && stream_en[d.stream]) begin
          if (d.settled) st_anchor[d.stream] = '{1'b1, d.index, d.slot};
          else rt_anchor[d.stream] = '{1'b1, d.index, d.slot};
        end
      end
    end
  end

  always @(negedge clk) begin
    record_built = 1'b0;
    if (builds.size() != 0 && cycle >= builds[0]) begin
      record_built = 1'b1;
      void'(builds.pop_front());
      if (build_kinds.pop_front()) begin
        foreach (st_segs[i]) begin
          if (st_segs[i].built < st_segs[i].jobs) begin
            st_segs[i].built++;
            break;
          end
        end
      end
    end
  end

  // The transmit path holds a record for 8 to 40 cycles after it is built,
  // a spread that draws nothing from the seed, and reports each settled
  // segment as sealed that long after its last record, in order
  int unsigned     seal_due;
  int unsigned     cuts_ahead;
  int unsigned     cuts_total;
  int unsigned     owed_most;
  int unsigned     queued_most;
  int unsigned     held_cycles;
  int unsigned     sealed_due   [$];
  longint unsigned owed_ns      [$];
  int unsigned     owed_kind    [$];
  longint unsigned sealed_ns    [$];
  int unsigned     sealed_at    [$];
  logic            rt_built_idle;
  logic            cut_recent;
  longint unsigned slack_before [2];
  int unsigned     hold_misses;
  int unsigned     hold_at_zero;

  always @(posedge clk) begin
    if (rst_n && 32'(u_dut.st_count) > queued_most) queued_most = 32'(u_dut.st_count);
    if (rst_n && u_dut.rt_held === 1'b1) held_cycles++;
  end

  always @(negedge clk) begin
    if (record_built) seal_due = cycle + 8 + (cycle * 7) % 33;
    seg_idle = (cycle >= seal_due);
    while (st_segs.size() != 0 && st_segs[0].closed && st_segs[0].built == st_segs[0].jobs) begin
      int unsigned due;
      due = cycle + 8 + (cycle * 5) % 33;
      if (sealed_due.size() != 0 && sealed_due[$] >= due) due = sealed_due[$] + 1;
      sealed_due.push_back(due);
      void'(st_segs.pop_front());
    end
    seg_sealed = 1'b0;
    if (sealed_due.size() != 0 && cycle >= sealed_due[0]) begin
      seg_sealed = 1'b1;
      void'(sealed_due.pop_front());
    end
  end

  // A settled segment's size leaves with its first job, once every
  // real-time job before it is built and the path has been seen idle after
  // them, and only while the slack covers the bound of the segments owed and
  // of this one
  function automatic longint unsigned segment_ns();
    return bound_ns(SegmentRecords, Copies);
  endfunction

  // Whether the aligner counts a segment as bounded at a slack of s
  function automatic bit bounded_at(input longint signed s, input longint unsigned full_need,
                                    input longint unsigned held_need, input bit none_owed);
    return (s >= longint'(full_need)) || (s < longint'(HoldNs) && s >= longint'(held_need))
        || (none_owed && s >= longint'(Period * 3 / 4));
  endfunction

  // Kind of a segment for st_unbound_o. It is bounded or not at every slack
  // within 8 ns of the last three, or it may be flagged either way. The
  // aligner's bound still holds a segment for four cycles after its seal, so
  // the bound is also taken with the segments sealed in the last five.
  localparam int unsigned KindBounded = 0;
  localparam int unsigned KindUnbounded = 1;
  localparam int unsigned KindEither = 2;

  function automatic int unsigned segment_kind(input longint unsigned full_need,
                                               input longint unsigned held_need,
                                               input bit none_owed);
    longint signed   samples[3];
    longint unsigned recent;
    int unsigned     yes;
    int unsigned     no;
    samples = '{longint'(dut_slack), longint'(slack_before[0]), longint'(slack_before[1])};
    recent  = 0;
    foreach (sealed_ns[i]) if (sealed_at[i] + 5 >= cycle) recent += sealed_ns[i];
    yes = 0;
    no  = 0;
    foreach (samples[i]) begin
      for (longint signed d = -8; d <= 8; d += 8) begin
        if (bounded_at(samples[i] + d, full_need, held_need, none_owed)) yes++;
        else no++;
        if (bounded_at(samples[i] + d, full_need + recent, held_need + recent * 200 / 256,
                       none_owed && recent == 0))
          yes++;
        else no++;
      end
    end
    if (no == 0) return KindBounded;
    if (yes == 0) return KindUnbounded;
    return KindEither;
  endfunction

  always @(posedge clk) begin
    if (rst_n && cut_valid) begin
      longint unsigned need;
      longint unsigned held_need;
      longint unsigned full_need;
      cuts_ahead++;
      check(rt_built_idle, "settled segment issued behind a real-time frame");
      check(32'(cut_records) == SegmentRecords, $sformatf(
            "segment size %0d sent, want %0d", cut_records, SegmentRecords));
      check(owed_ns.size() < OwedMax, $sformatf(
            "settled segment issued with %0d owed", owed_ns.size()));
      need = segment_ns();
      foreach (owed_ns[i]) need += owed_ns[i];
      held_need = HeldFixedNs + need * 200 / 256;
      need += FixedNs;
      full_need = need;
      if (dut_slack < HoldNs + 8 && need > held_need) need = held_need;
      if (owed_ns.size() == 0 && need > Period * 3 / 4) need = Period * 3 / 4;
      // The aligner decides on the slack of two cycles before
      if (u_dut.rt_held !== 1'b1 && u_dut.behind !== 1'b1)
        check(longint'(dut_slack) + 8 >= need, $sformatf(
              "settled segment issued at a slack of %0d ns, bound %0d ns", dut_slack, need));
      owed_kind.push_back(segment_kind(full_need, held_need, owed_ns.size() == 0));
      if (owed_kind[$] == KindUnbounded) unbound_cuts++;
      owed_ns.push_back(segment_ns());
      cuts_total++;
      if (owed_ns.size() > owed_most) owed_most = owed_ns.size();
    end
    if (rst_n && seg_sealed) begin
      if (owed_ns.size() == 0) check(1'b0, "segment sealed with none owed");
      else begin
        sealed_ns.push_back(owed_ns.pop_front());
        sealed_at.push_back(cycle);
        void'(owed_kind.pop_front());
      end
    end
    while (sealed_at.size() != 0 && sealed_at[0] + 5 < cycle) begin
      void'(sealed_ns.pop_front());
      void'(sealed_at.pop_front());
    end
    // Control headers are held while segments are owed near a deadline, and
    // never once the slack reads zero. The aligner sees the slack two cycles
    // late.
    if (rst_n && owed_ns.size() != 0 && !cut_valid && !cut_recent && dut_slack != 0
        && slack_before[1] != 0 && slack_before[1] + 16 < HoldNs && dut_slack + 16 < HoldNs
        && ctl_hold !== 1'b1) begin
      hold_misses++;
    end
    if (rst_n && slack_before[1] == 0 && ctl_hold !== 1'b0) hold_at_zero++;
    cut_recent   <= cut_valid;
    slack_before[1] <= slack_before[0];
    slack_before[0] <= longint'(dut_slack);
    if (job_valid && job_ready && !job.settled) rt_built_idle <= 1'b0;
    else if (builds.size() == 0 && seg_idle) rt_built_idle <= 1'b1;
  end

  // st_unbound_o is high while a segment issued unbounded is owed and from
  // the cycle after a real-time close is held by a settled walk, and low
  // otherwise. The flag leaves a cycle after the seal that the model counts.
  int unsigned unbound_cuts;
  int unsigned unbound_misses;
  int unsigned unbound_extra;
  int unsigned held_flagged;
  bit          owes_unbound_q;
  bit          may_unbound_q;
  bit          held_q;

  always @(negedge clk) begin
    bit owes_unbound;
    bit may_unbound;
    owes_unbound = 1'b0;
    may_unbound  = 1'b0;
    foreach (owed_kind[i]) begin
      if (owed_kind[i] == KindUnbounded) owes_unbound = 1'b1;
      if (owed_kind[i] != KindBounded) may_unbound = 1'b1;
    end
    if (rst_n) begin
      if ((owes_unbound && owes_unbound_q) || held_q) begin
        if (st_unbound !== 1'b1) unbound_misses++;
        else if (held_q) held_flagged++;
      end else if (!may_unbound && !may_unbound_q && st_unbound !== 1'b0) begin
        unbound_extra++;
      end
    end
    owes_unbound_q = rst_n && owes_unbound;
    may_unbound_q  = rst_n && may_unbound;
    held_q         = rst_n && (u_dut.rt_held === 1'b1);
  end

  always @(negedge clk) begin
    anc_valid = 1'b0;
    anc       = '0;
    if (dones.size() != 0 && cycle >= dones[0].due) begin
      anc_valid   = 1'b1;
      anc.settled = dones[0].settled;
      anc.stream  = StreamW'(dones[0].stream);
      anc.present = dones[0].present;
      anc.index   = RecordW'(dones[0].index);
      anc.clean   = dones[0].clean;
    end
    // The output path holds a few dozen jobs at most
    job_ready = ($urandom_range(0, 3) != 0) && (builds.size() < 32);
    ref_ready = ($urandom_range(0, 7) != 0);
  end

  // ===========================================================================
  // Close model
  // ===========================================================================

  // The close's 32-bit seconds, extended to the value nearest the PHC
  function automatic longint unsigned close_number(input bpdc_slot_t s);
    longint unsigned now_sec;
    longint unsigned t;
    now_sec = longint'(phc.sec);
    t       = (now_sec & ~64'hFFFF_FFFF) | longint'(s.sec);
    if (t > now_sec + 64'h8000_0000) t = t - 64'h1_0000_0000;
    else if (t + 64'h8000_0000 < now_sec) t = t + 64'h1_0000_0000;
    return slot_of(t * Billion + longint'(s.ns));
  endfunction

  // Slot of the first real-time close counted after the first count of them
  function automatic longint unsigned first_rt_after(input int unsigned count);
    return (rt_walked.size() > count) ? rt_walked[count] : 0;
  endfunction

  task automatic release_position(input int unsigned p);
    longint unsigned keys[$];
    foreach (entries[k]) begin
      if (((k >> 10) % 32) == p) keys.push_back(k);
    end
    foreach (keys[i]) entries.delete(keys[i]);
  endtask

  task automatic release_draining_anchors();
    for (int s = 0; s < NumStreams; s++) begin
      if (!stream_en[s]) begin
        rt_anchor[s].valid = 1'b0;
        st_anchor[s].valid = 1'b0;
      end
    end
  endtask

  // Earliest later end of a settled gap, as the presence bitmap gives it
  task automatic later_end(input int unsigned s, input longint unsigned n, inout want_job_t w);
    longint unsigned a;
    w.next_valid = 1'b0;
    w.next_index = 0;
    w.gap_pos    = 0;
    w.gap_len    = 0;
    if (!st_anchor[s].valid) return;
    a = st_anchor[s].slot;
    if (n <= a || n - a > 8) return;
    for (longint unsigned b = n + 1; b <= a + 9; b++) begin
      if (entries.exists(entry_key(s, b))) begin
        w.next_valid = 1'b1;
        w.next_index = entries[entry_key(s, b)].index;
        w.gap_pos    = int'(n - a);
        w.gap_len    = int'(b - a);
        return;
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && close_valid && close_ready) begin
      longint unsigned n;
      n = close_number(close_evt.slot);
      check(n > last_close[close_evt.settled], $sformatf(
            "close of slot %0d after slot %0d", n, last_close[close_evt.settled]));
      last_close[close_evt.settled] = n;
      closes_in[close_evt.settled].push_back(close_evt);
    end
  end

  // The jobs of a close are predicted when its walk starts, which the close
  // counters mark a cycle later
  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < 2; k++) begin
        if (cnt_evt[k?CNT_AL_ST_CLOSE : CNT_AL_RT_CLOSE]) begin
          if (closes_in[k].size() == 0) check(1'b0, "walk started without a close");
          else predict_close(closes_in[k].pop_front());
        end
      end
    end
  end

  task automatic predict_close(input bpdc_close_t c);
    longint unsigned n;
    int unsigned     p;
    int unsigned     k;
    bit              stale;
    bit              skip;
    int unsigned     last_stream;
    int unsigned     enabled;
    bit              first;
    n = close_number(c.slot);
    p = int'(n % 32);
    k = c.settled;
    skip = tag[p] > n;
    stale = tag[p] < n;
    if (c.settled) begin
      st_closes++;
      want_cnt[CNT_AL_ST_CLOSE]++;
    end else begin
      rt_closes++;
      rt_walked.push_back(n);
      want_cnt[CNT_AL_RT_CLOSE]++;
    end
    if (skip) begin
      if (!c.settled) rt_skips++;
      return;
    end
    job_slot[k] = n;
    last_stream = NumStreams;
    enabled     = 0;
    for (int s = 0; s < NumStreams; s++) begin
      if (stream_en[s]) begin
        last_stream = s;
        enabled++;
      end
    end
    first = 1'b1;
    if (stale) release_position(p);
    for (int s = 0; s < NumStreams; s++) begin
      if (stream_en[s]) begin
        want_job_t w;
        bit        here;
        here           = entries.exists(entry_key(s, n));
        w.slot         = c.slot;
        w.stream       = s;
        w.present      = here && (c.settled || !entries[entry_key(s, n)].late);
        w.index        = w.present ? entries[entry_key(s, n)].index : 0;
        w.offnom       = w.present && entries[entry_key(s, n)].offnom;
        w.late         = c.settled && w.present && entries[entry_key(s, n)].late;
        w.anchor_valid = c.settled ? st_anchor[s].valid : rt_anchor[s].valid;
        w.anchor       = c.settled ? st_anchor[s].index : rt_anchor[s].index;
        w.next_valid   = 1'b0;
        w.next_index   = 0;
        w.gap_pos      = 0;
        w.gap_len      = 0;
        if (c.settled) later_end(s, n, w);
        w.first         = first;
        w.last          = (s == last_stream);
        w.frame_records = enabled;
        first           = 1'b0;
        want_jobs[k].push_back(w);
      end
    end
    release_draining_anchors();
    if (c.settled) begin
      release_position(p);
      tag[p]     = n + 32;
      rt_done[p] = 1'b0;
    end else begin
      tag[p]     = n;
      rt_done[p] = 1'b1;
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic run_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // With the gate closed, wait until every close taken has walked and
  // issued its jobs
  task automatic wait_walks();
    run_cycles(60);
    for (
        int i = 0;
        closes_in[0].size() != 0 || closes_in[1].size() != 0
         || want_jobs[0].size() != 0 || want_jobs[1].size() != 0;
        i++
    ) begin
      if (i == 400) release_walks = 1'b1;
      @(posedge clk);
    end
    run_cycles(8);
    release_walks = 1'b0;
  endtask

  // Send one record and predict its outcome from the PHC at the handshake
  task automatic send(input int unsigned s, input longint unsigned t, input bit bad_ns);
    int unsigned     idx;
    outcome_e        out;
    longint unsigned n;
    bit              offnom;
    if (free_pool.size() == 0) begin
      check(1'b0, "record pool empty");
      return;
    end
    idx = free_pool.pop_front();
    refs[idx] = 1;
    @(negedge clk);
    arr_valid  = 1'b1;
    arr.stream = StreamW'(s);
    arr.index  = RecordW'(idx);
    arr.ts.sec = 32'(t / Billion);
    arr.ts.ns  = bad_ns ? 32'(Billion + (t % Billion)) : 32'(t % Billion);
    @(posedge clk);
    while (!arr_ready) @(posedge clk);
    out = decide(s, t, phc_now(), bad_ns, n);
    @(negedge clk);
    arr_valid = 1'b0;
    offnom    = (out == OUT_ON_TIME || out == OUT_LATE) && off_nominal(t, n);
    arrival_delta[idx] = (out == OUT_ON_TIME) ? 1 : (out == OUT_LATE) ? 0 : -1;
    awaiting[idx] = 1'b1;
    awaiting_count++;
    unique case (out)
      OUT_ON_TIME, OUT_LATE: begin
        entries[entry_key(s, n)] = '{idx, out == OUT_LATE, offnom};
        want_cnt[CNT_AL_RECORDS]++;
        if (out == OUT_LATE) want_cnt[CNT_AL_LATE]++;
        if (offnom) want_cnt[CNT_AL_OFFNOM]++;
      end
      OUT_DUPLICATE: want_cnt[CNT_AL_DUPLICATE]++;
      OUT_FUTURE:    want_cnt[CNT_AL_FUTURE]++;
      OUT_PAST:      want_cnt[CNT_AL_PAST]++;
      OUT_DRAIN:     want_cnt[CNT_AL_DRAIN_DROP]++;
      default:       ;
    endcase
  endtask

  // Close the gate, let walks already started finish, send a burst, wait
  // for every decision, then open the gate again
  task automatic burst(input int unsigned count, input int unsigned mix);
    tb_time_t        at;
    longint unsigned n;
    longint unsigned t;
    longint unsigned pick;
    int unsigned     s;
    @(negedge clk);
    gate = 1'b0;
    wait_walks();
    for (int i = 0; i < count; i++) begin
      at   = phc_now();
      s    = $urandom_range(0, NumStreams - 1);
      pick = $urandom_range(0, 99);
      n    = slot_of(at.ns);
      if (pick < mix) begin
        // On time, in a slot whose real-time close is still ahead
        n = n + $urandom_range(0, 1);
        if ($urandom_range(0, 1) == 0) begin
          t = 64'(longint'(slot_time(n).ns) + longint'($urandom_range(0, 2 * Tolerance + 2)) -
                  longint'(Tolerance) - 1);
        end else begin
          t = 64'(longint'(slot_time(n).ns) + longint'($urandom_range(0, Period - 2)) -
                  longint'(Period / 2) + 1);
        end
        if (slot_time(n).ns + Deadline < at.ns + Guard || t > at.ns + Future - Guard) continue;
      end else if (pick < mix + 10) begin
        // Late: the real-time close has passed, the settled one has not
        n = n - 1;
        t = slot_time(n).ns + $urandom_range(0, 3000);
        if (slot_time(n).ns + Deadline + Guard > at.ns || slot_time(n).ns + Horizon < at.ns + Guard)
          continue;
      end else if (pick < mix + 14) begin
        // Past the settled horizon
        t = at.ns - Horizon - Period - $urandom_range(0, 10 * Period);
      end else if (pick < mix + 18) begin
        // Beyond the future limit, at the limit, and one past it
        unique case ($urandom_range(
            0, 2
        ))
          0: t = at.ns + Future + 40 + $urandom_range(0, 2 * Period);
          1: t = at.ns + Future - 200;
          default: t = at.ns + Future + 200;
        endcase
      end else if (pick < mix + 20) begin
        t = at.ns;
        send(s, t, 1'b1);
        continue;
      end else begin
        // Duplicate of a record already placed
        t = at.ns - $urandom_range(0, 2 * Period);
      end
      n = slot_of(t);
      if (slot_time(n).ns + Horizon < at.ns + Guard && slot_time(n).ns + Horizon + Guard > at.ns)
        continue;
      send(s, t, 1'b0);
    end
    while (awaiting_count != 0) @(posedge clk);
    run_cycles(4);
    @(negedge clk);
    gate = 1'b1;
  endtask

  task automatic place_one(input int unsigned s);
    tb_time_t        at;
    longint unsigned n;
    @(negedge clk);
    gate = 1'b0;
    wait_walks();
    at = phc_now();
    // slot_of() rounds to the nearest slot, so the next slot time may be up
    // to one and a half periods ahead, past the future limit
    n  = slot_of(at.ns);
    if (slot_time(n).ns <= at.ns) n++;
    send(s, slot_time(n).ns, 1'b0);
    while (awaiting_count != 0) @(posedge clk);
    @(negedge clk);
    gate = 1'b1;
  endtask

  task automatic traffic(input int unsigned rounds, input int unsigned mix);
    for (int r = 0; r < rounds; r++) begin
      burst($urandom_range(4, 20), mix);
      run_cycles($urandom_range(400, Quiet));
    end
  endtask

  task automatic wait_quiet();
    int unsigned idle;
    idle = 0;
    while (idle < 300) begin
      @(posedge clk);
      // A settled walk paused for a deadline issues nothing for a while
      if (wheel_valid || job_valid || anc_valid || dones.size() != 0 || ref_valid
          || want_jobs[0].size() != 0 || want_jobs[1].size() != 0 || closes_in[0].size() != 0
          || closes_in[1].size() != 0)
        idle = 0;
      else idle++;
    end
  endtask

  // Start half-way between two real-time deadlines, so that the model's
  // first slot cannot differ from the one the units find
  task automatic start_alignment(input longint unsigned deadline = Deadline);
    longint unsigned first;
    while ((phc_now().ns + Period - deadline) % Period < Period / 2 - 500
           || (phc_now().ns + Period - deadline) % Period > Period / 2 + 500)
      @(posedge clk);
    @(negedge clk);
    cfg_glb.align_en = 1'b1;
    @(posedge clk);
    first = slot_of(phc_now().ns - deadline);
    if (slot_time(first).ns + deadline <= phc_now().ns) first++;
    ring_start(first);
    run_cycles(200);
  endtask

  // Core reset in mid-traffic: the record store and the register file reset
  // with the aligner, so the model starts again from nothing
  task automatic core_reset();
    @(negedge clk);
    rst_n            = 1'b0;
    cfg_glb.align_en = 1'b0;
    stream_en        = '0;
    arr_valid        = 1'b1;
    arr              = '0;
    dones.delete();
    builds.delete();
    build_kinds.delete();
    st_segs.delete();
    sealed_due.delete();
    owed_ns.delete();
    owed_kind.delete();
    sealed_ns.delete();
    sealed_at.delete();
    cuts_ahead = 0;
    want_jobs[0].delete();
    want_jobs[1].delete();
    closes_in[0].delete();
    closes_in[1].delete();
    st_frame_jobs = 0;
    entries.delete();
    free_pool.delete();
    foreach (refs[i]) begin
      refs[i]     = 0;
      awaiting[i] = 1'b0;
      free_pool.push_back(i);
    end
    awaiting_count = 0;
    foreach (want_cnt[c]) begin
      want_cnt[c] = 0;
      seen_cnt[c] = 0;
    end
    foreach (rt_anchor[i]) begin
      rt_anchor[i] = '{1'b0, 0, 0};
      st_anchor[i] = '{1'b0, 0, 0};
    end
    last_close = '{0, 0};
    repeat (6) begin
      @(posedge clk);
      check(!arr_ready && !close_ready && !anc_ready && !ref_valid && !job_valid,
            "a port is active in reset");
    end
    @(negedge clk);
    arr_valid = 1'b0;
    rst_n     = 1'b1;
    // An arrival in the first cycle after reset
    send(0, phc_now().ns, 1'b0);
    while (awaiting_count != 0) @(posedge clk);
  endtask

  // Enables change only while no close is on its way through the aligner
  task automatic set_enables(input logic [NumStreams-1:0] value);
    @(negedge clk);
    gate = 1'b0;
    wait_walks();
    @(negedge clk);
    stream_en = value;
    run_cycles(2);
    @(negedge clk);
    gate = 1'b1;
  endtask

  task automatic phc_step(input longint signed delta);
    @(posedge clk);
    now.ns = 64'(longint'(now.ns) + delta);
  endtask

  // PHC m cycles after a PHC value, as the clock process advances it
  function automatic tb_time_t phc_after(input tb_time_t t, input int unsigned m);
    tb_time_t r;
    r = t;
    repeat (m) begin
      r.frac = r.frac + 64'h1555_5555;
      r.ns   = r.ns + 2 + (r.frac >> 32);
      r.frac = r.frac & 64'hFFFF_FFFF;
    end
    return r;
  endfunction

  // Stop the aligner with every job complete and wait for its sweep
  task automatic stop_and_sweep();
    @(negedge clk);
    gate = 1'b0;
    wait_walks();
    for (int idle = 0; idle < 300; idle++) begin
      @(posedge clk);
      if (job_valid || anc_valid || ref_valid || dones.size() != 0) idle = 0;
    end
    @(negedge clk);
    cfg_glb.align_en = 1'b0;
    for (int i = 0; i < 100_000 && sweep !== 1'b0; i++) @(posedge clk);
    check(sweep === 1'b0, "sweep never ended");
    run_cycles(20);

    // The sweep has released every ring entry
    entries.delete();
  endtask

  // Glitch the reciprocal so that both slot mappers derive again, and
  // return the negedges until the timer wheel's mapper is ready
  task automatic glitch_recip(input bit enable, output int unsigned settle);
    @(negedge clk);
    cfg_slot.recip = cfg_slot.recip + 32'd1;
    @(negedge clk);
    cfg_slot.recip = cfg_slot.recip - 32'd1;
    if (enable) cfg_glb.align_en = 1'b1;
    settle = 1;
    while (u_wheel.map_ready !== 1'b1) begin
      @(negedge clk);
      settle++;
    end
  endtask

  // Enable while both slot mappers derive, with a real-time deadline in the
  // cycle after the start sample. The first slot whose deadline is ahead of
  // the sample must be closed, walked and sent, not skipped.
  task automatic late_start();
    int unsigned     settle;
    int unsigned     unused;
    int unsigned     skips;
    int unsigned     closes;
    int unsigned     sent;
    int unsigned     want;
    longint unsigned n;
    longint unsigned first;
    tb_time_t        deadline;
    tb_time_t        start_phc;
    tb_time_t        next_phc;
    tb_time_t        at;

    stop_and_sweep();
    glitch_recip(1'b0, settle);
    run_cycles(100);

    // Glitch so that the start search samples the PHC just before a
    // deadline. At a posedge, now holds the PHC of the next negedge, where
    // the glitch starts.
    at = phc_now();
    n = slot_of(at.ns) + 1;
    deadline = '{slot_time(n).ns + Deadline, slot_time(n).frac};
    while (1) begin
      @(posedge clk);
      start_phc = phc_after(now, settle);
      next_phc  = phc_after(now, settle + 1);
      if (time_ge(next_phc, deadline)) begin
        if (!time_ge(start_phc, deadline)) break;
        n++;
        deadline = '{slot_time(n).ns + Deadline, slot_time(n).frac};
      end
    end
    skips  = rt_skips;
    closes = rt_closes;
    glitch_recip(1'b1, unused);
    check(unused == settle, $sformatf("mappers settled after %0d cycles, before %0d", unused, settle
          ));

    first = slot_of(start_phc.ns - Deadline);
    if (time_ge(start_phc, '{slot_time(first).ns + Deadline, slot_time(first).frac})) first++;
    check(first == n, $sformatf("start slot %0d, want %0d", first, n));
    ring_start(first);
    @(negedge clk);
    gate = 1'b1;

    // The first real-time close is walked and its frame sent
    for (int i = 0; i < 4 * Period && !rt_frame_jobs.exists(n); i++) @(posedge clk);
    check(rt_closes > closes, "no real-time close after the enable");
    check(rt_skips == skips, $sformatf(
          "%0d real-time closes skipped after the enable", rt_skips - skips));
    check(first_rt_after(closes) == n, $sformatf(
          "first real-time close after the enable for slot %0d, want %0d", first_rt_after(closes), n
          ));
    sent = rt_frame_jobs.exists(n) ? rt_frame_jobs[n] : 0;
    want = $countones(stream_en);
    check(sent == want, $sformatf(
          "real-time frame of slot %0d has %0d jobs, want %0d", n, sent, want));

    // Jobs the model still waits for would hold every later step
    if (!rt_frame_jobs.exists(n)) begin
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "late start");
    end
    traffic(6, 70);
  endtask

  // A settled horizon below the real-time deadline, which the slot registers
  // accept. Each slot's settled close comes first and retags its position,
  // so its real-time close is counted and skipped. The deadline is placed
  // well past the horizon, so that each settled walk ends before its
  // real-time close arrives.
  task automatic settled_first();
    int unsigned     skips;
    int unsigned     closes;
    longint unsigned deadline;

    stop_and_sweep();
    deadline             = Period / 4 + 12_000;
    cfg_slot.horizon_ns  = NsW'(Period / 4);
    cfg_slot.deadline_ns = NsW'(deadline);
    run_cycles(100);
    skips = rt_skips;
    closes = st_closes;
    // A restart with other offsets may close slots again that closed
    // before the stop
    last_close = '{0, 0};
    start_alignment(deadline);
    @(negedge clk);
    gate = 1'b1;
    // The first real-time close comes about three periods after its settled
    // close, so the gate stays open until it has been taken
    while (st_closes < closes + 3 || rt_skips == skips) @(posedge clk);
    @(negedge clk);
    gate = 1'b0;
    wait_walks();
    check(rt_skips > skips, "no real-time close skipped with the horizon below the deadline");

    stop_and_sweep();
    cfg_slot.horizon_ns  = NsW'(Horizon);
    cfg_slot.deadline_ns = NsW'(Deadline);
    run_cycles(100);
    last_close = '{0, 0};
    start_alignment();
    @(negedge clk);
    gate = 1'b1;
  endtask

  // Records of every model entry's hold count, anchors included
  function automatic int unsigned anchor_holds(input int unsigned idx);
    int unsigned n;
    n = 0;
    for (int s = 0; s < NumStreams; s++) begin
      if (rt_anchor[s].valid && rt_anchor[s].index == idx) n++;
      if (st_anchor[s].valid && st_anchor[s].index == idx) n++;
    end
    return n;
  endfunction

  // Stop with records in every ring position, sweep, and start again. The
  // closes are held back while the PHC steps one period at a time, so each
  // step reaches a position that the held settled closes leave open.
  task automatic restart_sweep();
    int unsigned     held_positions;
    int unsigned     count;
    int unsigned     sweep_cycles;
    int unsigned     stop_cycles;
    int unsigned     sweep_bound;
    bit              held_streams [int unsigned];
    int unsigned     pool;
    int unsigned     bad;
    longint unsigned n;
    bit              used           [32];
    tb_time_t        at;

    // Hold the closes just after a settled close, so that the oldest slot
    // still open is a whole period from its horizon
    do @(posedge clk); while (!(close_valid && close_ready && close_evt.settled));
    @(negedge clk);
    gate = 1'b0;
    wait_walks();

    // Slots whose settled close is still ahead, late ones included
    at = phc_now();
    n  = slot_of(at.ns);
    for (longint unsigned m = n - 8; m <= n; m++) begin
      if (slot_time(m).ns + Horizon > at.ns + Guard) send(1, slot_time(m).ns, 1'b0);
    end
    while (awaiting_count != 0) @(posedge clk);

    held_positions = 0;
    for (int step = 0; step < 40 && held_positions < 32; step++) begin
      at = phc_now();
      n++;
      if (slot_time(n).ns > at.ns) phc_step(longint'(slot_time(n).ns) - longint'(at.ns));
      run_cycles(40);
      at = phc_now();
      pool = free_pool.size();
      count = (pool > 40) ? (pool - 40) / 34 : 0;
      if (count > Enabled) count = Enabled;
      for (int s = 0; s < count; s++) send(s, slot_time(n).ns, 1'b0);
      while (awaiting_count != 0) @(posedge clk);
      foreach (used[p]) used[p] = 1'b0;
      foreach (entries[k]) used[(k>>10)%32] = 1'b1;
      held_positions = 0;
      foreach (used[p]) if (used[p]) held_positions++;
    end
    check(held_positions == 32, $sformatf("records held in %0d ring positions", held_positions));
    count = entries.size();
    held_streams.delete();
    foreach (entries[k]) held_streams[k & 1023] = 1'b1;

    // Every job completes, so the model's anchors are final. The closes
    // held back keep the wheel busy, so wait_quiet cannot be used.
    for (int idle = 0; idle < 300; idle++) begin
      @(posedge clk);
      if (job_valid || anc_valid || ref_valid || dones.size() != 0) idle = 0;
    end

    // Stop: the sweep starts with the first cycle of align_en at 0
    @(negedge clk);
    cfg_glb.align_en = 1'b0;
    @(posedge clk);
    #0;
    check(sweep === 1'b1, "sweep flag not raised in the cycle of the stop");
    // The sweep proper is timed from the start of its walk, after the walks
    // in hand, which may still pause for the slack and the transmit path
    sweep_cycles = 0;
    stop_cycles  = 0;
    while (sweep === 1'b1 && stop_cycles < 200_000) begin
      @(posedge clk);
      stop_cycles++;
      if (sweep_cycles != 0 || u_dut.u_table.sweep_walk === 1'b1) sweep_cycles++;
      // Records during the sweep are drained
      if (stop_cycles == 100) send(NumStreams - 1, phc_now().ns, 1'b0);
    end
    check(sweep === 1'b0, "sweep never ended");
    while (awaiting_count != 0) @(posedge clk);
    run_cycles(20);
    // One cycle for each stream with entries in each position, one for each
    // 64-stream group and about 14 for each position
    sweep_bound = 32 * (held_streams.size() + (NumStreams + 63) / 64 + 16);
    $display("sweep of %0d records of %0d streams took %0d cycles, %0d from the stop", count,
             held_streams.size(), sweep_cycles, stop_cycles);
    check(sweep_cycles >= count && sweep_cycles <= sweep_bound, $sformatf(
          "sweep of %0d records took %0d cycles, bound %0d", count, sweep_cycles, sweep_bound));
    entries.delete();

    // Every reference of the ring is back once, the anchors keep theirs
    bad  = 0;
    pool = 0;
    for (int i = 0; i < NumRecords; i++) begin
      if (refs[i] != int'(anchor_holds(i))) bad++;
      if (refs[i] == 0) pool++;
    end
    check(bad == 0, $sformatf(
          "%0d records with counts other than their anchors' after the sweep", bad));
    check(free_pool.size() == pool, $sformatf(
          "%0d records free after the sweep, want %0d", free_pool.size(), pool));
    check(!sweep && !ref_valid && !job_valid, "aligner busy after the sweep");

    // Start again: the first lap is placed like any other
    start_alignment();
    @(negedge clk);
    gate = 1'b1;
    ring_futures = 0;
    burst(16, 100);
    check(ring_futures == 0, "a record of the first lap met a position held from before the stop");
    check(want_cnt[CNT_AL_RECORDS] == seen_cnt[CNT_AL_RECORDS], "first lap records not placed");
  endtask

  // Hold the closes at the wheel until the walks, the models and the table
  // are idle and the wheel offers its next close
  task automatic hold_until_idle();
    @(negedge clk);
    gate = 1'b0;
    wait_walks();
    while (dones.size() != 0 || anc_valid || job_valid || ref_valid
           || u_dut.table_busy !== 1'b0)
      @(posedge clk);
    while (wheel_valid !== 1'b1) @(posedge clk);
  endtask

  // Hold the closes until the aligner and the models are idle, passing
  // settled closes one at a time, then take the next real-time close alone
  // and return the cycles from its take to its first job
  task automatic first_job_offset(output int unsigned offset);
    bit taken;
    taken = 1'b0;
    while (!taken) begin
      hold_until_idle();
      @(negedge clk);
      gate = 1'b1;
      @(posedge clk);
      while (!(close_valid && close_ready)) @(posedge clk);
      taken = !close_evt.settled;
      @(negedge clk);
      gate = 1'b0;
    end
    offset = 0;
    do begin
      @(posedge clk);
      offset++;
    end while (!(job_valid && job.first && !job.settled) && offset < 4000);
    wait_walks();
    @(negedge clk);
    gate = 1'b1;
  endtask

  // Hold a settled close at the wheel until the real-time close behind it is
  // due, let the settled walk run without regard to the slack until it has
  // issued its last job, then take the real-time close. The settled walk
  // visits its draining streams after its last job, and the real-time walk
  // must not wait for those visits. Returns the cycles from the real-time
  // close to its first job and whether the settled walk was still walking.
  task automatic first_job_beside_settled(output int unsigned offset, output bit beside);
    bit found;
    found  = 1'b0;
    offset = 0;
    beside = 1'b0;
    while (!found) begin
      hold_until_idle();
      found = close_evt.settled;
      @(negedge clk);
      if (!found) begin
        gate = 1'b1;
        @(posedge clk);
        while (!(close_valid && close_ready)) @(posedge clk);
        @(negedge clk);
        gate = 1'b0;
      end
    end

    while (rt_slack !== '0) @(posedge clk);
    @(negedge clk);
    release_walks = 1'b1;
    gate = 1'b1;
    @(posedge clk);
    while (!(close_valid && close_ready)) @(posedge clk);
    @(negedge clk);
    gate = 1'b0;
    for (int i = 0; i < 200_000; i++) begin
      @(posedge clk);
      if (u_dut.u_table.wctl[1] == bpdc_aligner_pkg::WCTL_WALK
          && u_dut.u_table.step_valid[1] === 1'b1 && u_dut.u_table.jobs_left[1] === 1'b0)
        break;
    end

    @(negedge clk);
    gate = 1'b1;
    @(posedge clk);
    while (!(close_valid && close_ready)) @(posedge clk);
    @(negedge clk);
    gate = 1'b0;
    do begin
      @(posedge clk);
      offset++;
    end while (!(job_valid && job.first && !job.settled) && offset < 4000);
    beside = (u_dut.u_table.wctl[1] == bpdc_aligner_pkg::WCTL_WALK);
    wait_walks();
    @(negedge clk);
    gate = 1'b1;
  endtask

  // Enable every stream, give each stream that is to drain a record while
  // the pool allows, and disable them again
  task automatic start_draining(input logic [NumStreams-1:0] lead, output int unsigned ahead,
                                output int unsigned between);
    int unsigned budget;
    int unsigned first_lead;
    set_enables('1);
    @(negedge clk);
    gate = 1'b0;
    wait_walks();
    budget = (free_pool.size() > 96) ? (free_pool.size() - 96) : 0;
    for (int s = 0; s < NumStreams && budget != 0; s++) begin
      if (!lead[s]) begin
        send(s, phc_now().ns, 1'b0);
        budget--;
      end
    end
    while (awaiting_count != 0) @(posedge clk);
    @(negedge clk);
    gate = 1'b1;
    set_enables(lead);

    first_lead = NumStreams;
    for (int s = NumStreams - 1; s >= 0; s--) begin
      if (lead[s]) first_lead = s;
    end
    ahead   = 0;
    between = 0;
    for (int s = 0; s < NumStreams; s++) begin
      if (!lead[s] && has_content(s)) begin
        if (s < first_lead) ahead++;
        else between++;
      end
    end
    $display("streams draining: %0d ahead of the first enabled stream, %0d between enabled ones",
             ahead, between);
    check(ahead != 0 && between != 0, $sformatf(
          "%0d streams draining ahead and %0d between, want some of each", ahead, between));
  endtask

  task automatic wait_drained(input logic [NumStreams-1:0] lead);
    for (int i = 0; i < 60 && (~lead & ~drained) != '0; i++) traffic(1, 70);
    check((~lead & ~drained) == '0, $sformatf("streams not drained %h", ~lead & ~drained));
  endtask

  // Streams below a quarter of the range drain ahead of the enabled ones,
  // and above it every even stream drains between two odd ones. Each holds
  // a record, or anchors from the traffic before. The walk visits them only
  // after its last job, so every real-time close offers its first job as
  // early as with none, FirstJobCycles after the close is taken.
  task automatic drain_ahead();
    logic [NumStreams-1:0] kept;
    logic [NumStreams-1:0] lead;
    int unsigned           ahead;
    int unsigned           between;
    int unsigned           offset;
    bit                    beside;

    kept = stream_en;
    for (int s = 0; s < NumStreams; s++) lead[s] = (s >= NumStreams / 4) && (s % 2 == 1);

    start_draining(lead, ahead, between);
    for (int i = 0; i < 3; i++) begin
      first_job_offset(offset);
      $display("first real-time job %0d cycles after its close", offset);
      check(offset == FirstJobCycles, $sformatf(
            "first real-time job %0d cycles after its close with streams draining, want %0d",
            offset, FirstJobCycles));
    end
    wait_drained(lead);

    // A real-time walk beside the settled walk's visits to draining streams.
    // Only a long second pass is sure to outlast the real-time close's way
    // to its first job.
    start_draining(lead, ahead, between);
    first_job_beside_settled(offset, beside);
    if (beside) $display("first real-time job %0d cycles after its close, settled walk on", offset);
    else $display("first real-time job %0d cycles after its close, settled walk ended", offset);
    if (ahead + between >= 32)
      check(beside, $sformatf(
            "real-time walk waited for the settled walk's %0d draining streams", ahead + between));
    wait_drained(lead);

    // Enable the streams again only once they have drained
    set_enables(kept);
  endtask

  // Alignment across the carry of the PHC seconds into bit 32. Records of
  // the last slot before the carry, sent once the PHC has passed it, are
  // still inside the horizon.
  task automatic second_carry();
    longint unsigned carry;
    longint unsigned m;
    int unsigned     placed;

    stop_and_sweep();
    carry = 64'h1_0000_0000 * Billion;
    phc_step(longint'(carry) - 4 * longint'(Period) - longint'(phc_now().ns));
    run_cycles(100);
    start_alignment();
    @(negedge clk);
    gate = 1'b1;
    while (phc_now().ns + 3 * Period < carry) traffic(1, 70);

    m = slot_of(carry) - 1;
    if (slot_time(m).ns + Horizon > carry + 4 * Guard) begin
      while (phc_now().ns < carry + Guard) @(posedge clk);
      @(negedge clk);
      gate = 1'b0;
      wait_walks();
      placed = want_cnt[CNT_AL_RECORDS];
      for (int s = 0; s < NumStreams; s++) begin
        if (phc_now().ns + Guard > slot_time(m).ns + Horizon) break;
        if (stream_en[s] && !entries.exists(entry_key(s, m))) send(s, slot_time(m).ns, 1'b0);
      end
      while (awaiting_count != 0) @(posedge clk);
      check(want_cnt[CNT_AL_RECORDS] > placed,
            "no record of the slot before the seconds carry was placed after it");
      run_cycles(4);
      @(negedge clk);
      gate = 1'b1;
    end
    traffic(10, 70);
  endtask

  // ===========================================================================
  // Scenario
  // ===========================================================================

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

  initial begin
    passed           = 0;
    failed           = 0;
    cycle            = 0;
    awaiting_count   = 0;
    ring_futures     = 0;
    last_close       = '{0, 0};
    jobs_seen        = 0;
    rt_closes        = 0;
    st_closes        = 0;
    rt_skips         = 0;
    ready_mismatches = 0;
    gate             = 1'b1;
    release_walks    = 1'b0;
    arr_valid        = 1'b0;
    arr              = '0;
    anc_valid        = 1'b0;
    anc              = '0;
    record_built     = 1'b0;
    seal_due         = 0;
    cuts_ahead       = 0;
    seg_sealed       = 1'b0;
    rt_built_idle    = 1'b1;
    cut_recent       = 1'b0;
    hold_misses      = 0;
    hold_at_zero     = 0;
    unbound_cuts     = 0;
    unbound_misses   = 0;
    unbound_extra    = 0;
    held_flagged     = 0;
    job_ready        = 1'b1;
    ref_ready        = 1'b1;
    stream_en        = '0;
    cfg_glb          = '0;
    cfg_tmr          = '0;
    cfg_tmr.tick_div = 16'd480;
    cfg_out          = '{mtu: MtuW'(Mtu), lead_records: RecCountW'(4)};
    later_ends       = 0;
    passes           = 0;
    st_frame_jobs    = 0;
    now.ns           = 64'd200_000 * Billion + 64'd123_456;
    now.frac         = 64'($urandom());
    foreach (refs[i]) begin
      refs[i]     = 0;
      awaiting[i] = 1'b0;
      free_pool.push_back(i);
    end
    foreach (want_cnt[c]) begin
      want_cnt[c] = 0;
      seen_cnt[c] = 0;
    end
    foreach (rt_anchor[s]) begin
      rt_anchor[s] = '{1'b0, 0, 0};
      st_anchor[s] = '{1'b0, 0, 0};
    end
    cfg_slot             = '0;
    cfg_slot.rate        = 8'(Rate);
    cfg_slot.base_ns     = NsW'(BaseLen);
    cfg_slot.recip       = 32'((64'd1 << 44) / BaseLen);
    cfg_slot.period_ns   = NsW'(Period);
    cfg_slot.period_frac = 32'((((BaseLen % Rate) << 32) + Rate - 1) / Rate);
    cfg_slot.deadline_ns = NsW'(Deadline);
    cfg_slot.horizon_ns  = NsW'(Horizon);
    cfg_slot.future_ns   = NsW'(Future);
    cfg_slot.offnom_ns   = NsW'(Tolerance);
    rst_n                = 1'b0;
    run_cycles(5);
    rst_n = 1'b1;
    run_cycles(100);

    // Records before alignment starts are drained
    stream_en = NumStreams'((64'd1 << Enabled) - 1);
    burst(4, 100);

    start_alignment();

    // Steady traffic with every kind of record
    traffic(60, 60);
    while (rt_closes < 6) traffic(4, 60);
    check(rt_closes > 5 && st_closes > 3, $sformatf(
          "%0d rt and %0d settled closes", rt_closes, st_closes));

    // Draining: stream 2 stops while it still holds records
    if (!has_content(2)) place_one(2);
    set_enables(stream_en & ~(NumStreams'(1) << 2));
    check(has_content(2), "model: stream 2 held nothing when it was disabled");
    traffic(20, 70);
    // The anchors may outlive the model's by a close while jobs of the other
    // kind are out
    for (int i = 0; i < 40 && (has_content(2) || !drained[2]); i++) traffic(1, 70);
    check(!has_content(2), "model: stream 2 still holds records");
    wait_quiet();
    check(drained[2], "stream 2 not drained after its last close");
    set_enables(stream_en | (NumStreams'(1) << 2) | (NumStreams'(1) << (NumStreams - 1)));
    traffic(20, 70);

    // Many streams draining ahead of and between the enabled ones
    drain_ahead();
    traffic(10, 70);

    // Forward step of a few slots: every slot closes in order
    @(negedge clk);
    gate = 1'b0;
    phc_step(64'sd3 * longint'(Period) + 64'sd700);
    run_cycles(50);
    @(negedge clk);
    gate = 1'b1;
    wait_quiet();
    traffic(15, 70);

    // Forward step past the ring: records wait for their position to close
    @(negedge clk);
    gate = 1'b0;
    phc_step(64'sd100 * longint'(Period));
    run_cycles(200);
    ring_futures = 0;
    burst(10, 90);
    check(ring_futures > 0, "no record met a ring position still held by an older slot");
    wait_quiet();
    traffic(15, 70);

    // Backward step: closed slots stay closed
    @(negedge clk);
    gate = 1'b0;
    phc_step(-64'sd2 * longint'(Period));
    run_cycles(50);
    burst(12, 40);
    traffic(20, 60);

    // Stop and start with records in every ring position
    restart_sweep();
    traffic(20, 60);

    // Enable while the slot mappers derive, one cycle before a deadline
    late_start();
    traffic(10, 60);

    // Horizon below the deadline: no real-time frame
    settled_first();
    traffic(10, 60);

    // PHC seconds carrying into bit 32
    second_carry();

    // Reset in mid-traffic, then start again
    fork
      traffic(4, 60);
      begin
        run_cycles($urandom_range(200, 3000));
        disable fork;
      end
    join
    core_reset();
    set_enables(NumStreams'((64'd1 << Enabled) - 1));
    start_alignment();
    traffic(30, 60);

    // Wind down: every record must be freed
    set_enables('0);
    run_cycles(int'(4 * Period));
    wait_quiet();
    check(drained == '1, $sformatf("drained %h", drained));
    check(free_pool.size() == NumRecords, $sformatf(
          "%0d records still held", NumRecords - free_pool.size()));
    check(want_jobs[0].size() + want_jobs[1].size() == 0, $sformatf(
          "%0d jobs never issued", want_jobs[0].size() + want_jobs[1].size()));
    check(later_ends > 0, "no settled job had a later end");
    check(ready_mismatches == 0, $sformatf(
          "slot mappers of the wheel and the aligner differed in %0d cycles", ready_mismatches));
    if (WantPasses) check(passes > 0, "no real-time frame passed a settled one");
    for (int c = CNT_AL_RECORDS; c <= CNT_AL_ST_CLOSE; c++) begin
      check(seen_cnt[c] == want_cnt[c], $sformatf(
            "counter %0d: %0d, want %0d", c, seen_cnt[c], want_cnt[c]));
    end
    $display("records %0d late %0d offnom %0d dup %0d future %0d past %0d drain %0d",
             seen_cnt[CNT_AL_RECORDS], seen_cnt[CNT_AL_LATE], seen_cnt[CNT_AL_OFFNOM],
             seen_cnt[CNT_AL_DUPLICATE], seen_cnt[CNT_AL_FUTURE], seen_cnt[CNT_AL_PAST],
             seen_cnt[CNT_AL_DRAIN_DROP]);
    $display("closes rt %0d settled %0d, jobs %0d, later ends %0d, settled frames passed %0d",
             rt_closes, st_closes, jobs_seen, later_ends, passes);
    $display("settled segments %0d, at most %0d owed at a cut, at most %0d settled closes queued",
             cuts_total, owed_most, queued_most);
    $display("real-time closes held by the settled walk on their position for %0d cycles",
             held_cycles);
    check(hold_misses == 0, $sformatf(
          "%0d cycles without the control hold while segments were owed near a deadline",
          hold_misses));
    check(hold_at_zero == 0, $sformatf("%0d cycles of control hold at a slack of zero",
                                       hold_at_zero));
    $display("unbound settled segments %0d, cycles flagged for a held real-time close %0d",
             unbound_cuts, held_flagged);
    check(held_flagged > 0, "no real-time close was held by a settled walk");
    check(unbound_misses == 0, $sformatf("st_unbound_o low in %0d cycles where it is due",
                                         unbound_misses));
    check(unbound_extra == 0, $sformatf("st_unbound_o high in %0d cycles where it is not due",
                                        unbound_extra));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "failures");
    $finish;
  end

endmodule
