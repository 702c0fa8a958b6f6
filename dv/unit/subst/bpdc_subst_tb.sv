// =============================================================================
// bpdc_subst_tb.sv : substitution and output builder unit testbench
// =============================================================================

`timescale 1ns / 1ps

module bpdc_subst_tb
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 16
);

  localparam int unsigned MaxCycles = 600_000;
  localparam int unsigned SegOverhead = 112;
  // From a job's last word to its output word 0
  localparam int unsigned RealTimeLatency = 35;
  localparam int unsigned SettledLatency = 70;
  localparam int unsigned OutDepth = 64;
  localparam int unsigned Tolerance = 2048;
  localparam real Pi = 3.14159265358979323846;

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
  logic             [NumIrq-1:0] sb_irq;

  bpdc_subst #(
      .NUM_STREAMS(NUM_STREAMS),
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
      .cnt_evt_o  (sb_cnt),
      .irq_evt_o  (sb_irq)
  );

  bpdc_cfg_out_t               cfg_out = '0;
  bpdc_cfg_slot_t              cfg_slot = '0;
  logic                        rt_deadline = 1'b0;
  logic           [      23:0] rt_slack_ns = 24'hFF_FFFF;
  logic                        cut_valid = 1'b0;
  logic        [RecCountW-1:0] cut_records = '0;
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
      .cut_valid_i  (cut_valid),
      .cut_records_i(cut_records),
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

  // A phasor word made by the CORDIC is compared within the tolerance. One
  // whose angle step lies within 2^-20 turn of a half turn can take either
  // wrap, so only its magnitude is compared.
  typedef struct packed {
    bpdc_sub_word_t word;
    logic           approx;
    logic           either_wrap;
  } sub_expect_t;

  typedef struct {
    int    last_cycle;
    logic  settled;
  } job_end_t;

  sub_expect_t      expect_sub          [$];
  bpdc_anchor_upd_t expect_anc          [$];
  seg_expect_t      expect_seg          [$];
  job_end_t         job_ends            [$];
  int               latencies           [$];
  logic             latency_kinds       [$];

  int               passed;
  int               failed;
  int               case_errors;
  int               cycle;
  int               code_events         [4];
  int               code_expected       [4];
  // Corrected and uncorrectable words of the copies that jobs used
  int               copy_events         [2];
  int               copy_expected       [2];
  int               segment_events;
  int               sub_ready_pct = 100;
  int               anc_ready_pct = 100;
  int               seg_ready_pct = 100;
  int               seg_beats;
  int               model_segments;
  int               model_drops;
  int               drop_events;
  int               words_taken;
  int               worst_error;
  int               approx_words;
  int               wrap_words;
  logic             near_wrap;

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
      if (sb_cnt[CNT_SB_HELD]) code_events[0]++;
      if (sb_cnt[CNT_SB_EXTRAP]) code_events[1]++;
      if (sb_cnt[CNT_SB_INTERP]) code_events[2]++;
      if (sb_cnt[CNT_SB_NODATA]) code_events[3]++;
      if (sb_cnt[CNT_SB_CORRECTED]) copy_events[0]++;
      if (sb_cnt[CNT_SB_POISON]) copy_events[1]++;
      if (sb_irq != (NumIrq'(sb_cnt[CNT_SB_POISON]) << IRQ_POISON)) begin
        error($sformatf("interrupt pulses %b with CNT_SB_POISON %b", sb_irq,
                        sb_cnt[CNT_SB_POISON]));
      end
      if (ob_cnt[CNT_OB_SEGMENTS]) segment_events++;
      if (ob_cnt[CNT_OB_RT_DROP]) drop_events++;
      if (rd_valid && rd_ready) words_taken++;
    end
  end

  function automatic int part_error(input logic [31:0] got, input logic [31:0] want);
    longint diff;
    diff = longint'(signed'(got)) - longint'(signed'(want));
    return int'((diff < 0) ? -diff : diff);
  endfunction

  always @(posedge clk) begin
    sub_expect_t want;
    job_end_t    done;
    int          err;
    if (rst_n && sub_valid && sub_ready) begin
      if (sub.word == '0 && job_ends.size() != 0) begin
        done = job_ends.pop_front();
        latencies.push_back(now() - done.last_cycle);
        latency_kinds.push_back(done.settled);
      end
      if (expect_sub.size() == 0) begin
        error($sformatf("unexpected output word %0d", sub.word));
      end else begin
        want = expect_sub.pop_front();
        if (sub.word !== want.word.word || sub.job !== want.word.job) begin
          error($sformatf("output word %0d stream %0d, want word %0d stream %0d", sub.word,
                          sub.job.stream, want.word.word, want.word.job.stream));
        end else if (want.approx && want.either_wrap) begin
          wrap_words++;
          err = int'($sqrt(real'(signed'(sub.data[63:32])) ** 2 + real'(signed'(sub.data[31:0])) ** 2)
                - $sqrt(real'(signed'(want.word.data[63:32])) ** 2
                + real'(signed'(want.word.data[31:0])) ** 2));
          if (err < 0) err = -err;
          if (err > Tolerance) begin
            error($sformatf("phasor word %0d stream %0d magnitude off by %0d LSB", sub.word,
                            sub.job.stream, err));
          end
        end else if (want.approx) begin
          err = part_error(sub.data[63:32], want.word.data[63:32]);
          if (part_error(sub.data[31:0], want.word.data[31:0]) > err) begin
            err = part_error(sub.data[31:0], want.word.data[31:0]);
          end
          approx_words++;
          if (err > worst_error) worst_error = err;
          if (err > Tolerance) begin
            error($sformatf("phasor word %0d stream %0d data %h, model %h, error %0d LSB",
                            sub.word, sub.job.stream, sub.data, want.word.data, err));
          end
        end else if (sub.data !== want.word.data) begin
          error($sformatf("output word %0d stream %0d data %h, want %h", sub.word,
                          sub.job.stream, sub.data, want.word.data));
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

  // What the unit's copy of each stream must hold: the last clean real-time
  // record of the stream since reset, which is the stream's real-time anchor
  bit                 copy_valid [NUM_STREAMS];
  logic [RecordW-1:0] copy_index [NUM_STREAMS];
  record_t            copy_record[NUM_STREAMS];

  typedef enum int {
    KIND_PRESENT,
    KIND_POISON_ANCHOR,
    KIND_POISON_ANCHOR_BAD,
    KIND_POISON_NO_ANCHOR,
    KIND_MISSING_ANCHOR,
    KIND_MISSING_ANCHOR_BAD,
    KIND_MISSING_NONE,
    KIND_GAP,
    KIND_POISON_GAP,
    KIND_GAP_NEXT_BAD,
    KIND_GAP_ANCHOR_BAD,
    KIND_NONE_NEXT,
    KIND_PRESENT_ENDS
  } kind_e;

  localparam int unsigned NumKinds = 13;
  localparam int unsigned FirstGapKind = 7;

  // Phasor patterns
  typedef enum int {
    PH_RANDOM,
    PH_FULL_SCALE,
    PH_ZERO,
    PH_ONE_LSB,
    PH_NEAR_PI,
    PH_AXES,
    PH_SMALL
  } style_e;

  typedef struct {
    longint dt;
    longint span;
    int     freq_a;
    int     freq_b;
    int     count;
    style_e style_a;
    style_e style_b;
    int     gap_len;
    int     gap_pos;
    logic   hold;
  } shape_t;

  function automatic logic [31:0] round_sat(input real value);
    real r;
    r = $floor(value + 0.5);
    if (r > 2147483647.0) return 32'h7fff_ffff;
    if (r < -2147483648.0) return 32'h8000_0000;
    return 32'(longint'(r));
  endfunction

  // (num mod den) / den, in [0, 1)
  function automatic real turns_frac(input longint num, input longint den);
    longint m;
    m = num % den;
    if (m < 0) m += den;
    return real'(m) / real'(den);
  endfunction

  function automatic longint time_ns(input logic [63:0] word);
    return longint'(word[63:32]) * 64'd1_000_000_000 + longint'(word[31:0]);
  endfunction

  // Span from early to late and whether it is within the limit
  function automatic logic span_ok(input logic [63:0] late, input logic [63:0] early,
                                   output longint span);
    logic [31:0] sec_diff;
    sec_diff = late[63:32] - early[63:32];
    span = longint'(sec_diff) * 64'd1_000_000_000 + longint'(late[31:0]) - longint'(early[31:0]);
    return (sec_diff <= 32'd2) && (span >= 0) && (span < (64'd1 << 30));
  endfunction

  function automatic logic [63:0] extrapolate(input logic [63:0] phasor, input int freq,
                                              input longint dt);
    real re;
    real im;
    real angle;
    re    = real'(signed'(phasor[63:32]));
    im    = real'(signed'(phasor[31:0]));
    angle = 2.0 * Pi * turns_frac(longint'(freq) * dt, 64'd1_000_000_000_000_000);
    return {round_sat(re * $cos(angle) - im * $sin(angle)),
            round_sat(re * $sin(angle) + im * $cos(angle))};
  endfunction

  function automatic logic [63:0] interpolate(input logic [63:0] phasor_a,
                                              input logic [63:0] phasor_b, input int freq_a,
                                              input int freq_b, input longint span,
                                              input int gap_len, input int gap_pos);
    real    re_a;
    real    im_a;
    real    re_b;
    real    im_b;
    real    mag_a;
    real    mag_b;
    real    angle_a;
    real    angle_b;
    real    w;
    real    step;
    real    mag;
    real    angle;
    longint product;
    longint den;
    longint weighted;
    re_a     = real'(signed'(phasor_a[63:32]));
    im_a     = real'(signed'(phasor_a[31:0]));
    re_b     = real'(signed'(phasor_b[63:32]));
    im_b     = real'(signed'(phasor_b[31:0]));
    mag_a    = $sqrt(re_a * re_a + im_a * im_a);
    mag_b    = $sqrt(re_b * re_b + im_b * im_b);
    angle_a  = (mag_a == 0.0) ? 0.0 : $atan2(im_a, re_a);
    angle_b  = (mag_b == 0.0) ? 0.0 : $atan2(im_b, re_b);
    w        = real'(gap_pos) / real'(gap_len);
    // R and w x R are taken modulo a turn in integers, so a large R keeps
    // its precision
    product  = (longint'(freq_a) + longint'(freq_b)) * span;
    den      = 64'd2_000_000_000_000_000 * longint'(gap_len);
    weighted = product % den;
    if (weighted < 0) weighted += den;
    weighted = (weighted * gap_pos) % den;
    step     = angle_b - angle_a - 2.0 * Pi * turns_frac(product, 64'd2_000_000_000_000_000);
    step     = step - 2.0 * Pi * $floor((step + Pi) / (2.0 * Pi));
    near_wrap = (Pi - ((step < 0.0) ? -step : step)) < 2.0 * Pi * (1.0 / 1048576.0);
    mag      = mag_a + w * (mag_b - mag_a);
    angle    = angle_a + 2.0 * Pi * real'(weighted) / real'(den) + w * step;
    return {round_sat(mag * $cos(angle)), round_sat(mag * $sin(angle))};
  endfunction

  function automatic logic [63:0] make_phasor(input style_e style);
    logic [31:0] re;
    logic [31:0] im;
    re = $urandom;
    im = $urandom;
    unique case (style)
      PH_FULL_SCALE: begin
        unique case ($urandom_range(3))
          0: begin
            re = 32'h8000_0000;
            im = 32'h8000_0000;
          end
          1: begin
            re = 32'h7fff_ffff;
            im = 32'h7fff_ffff;
          end
          2: begin
            re = 32'h8000_0000;
            im = 32'h7fff_ffff;
          end
          default: begin
            re = 32'h7fff_ffff;
            im = 32'h8000_0000;
          end
        endcase
      end
      PH_ZERO: begin
        re = '0;
        im = '0;
      end
      PH_ONE_LSB: begin
        re = ($urandom_range(1) != 0) ? 32'd1 : 32'hffff_ffff;
        im = ($urandom_range(1) != 0) ? 32'd0 : 32'd1;
      end
      PH_NEAR_PI: begin
        re = 32'h8000_0000 + $urandom_range(1000);
        im = 32'($urandom_range(4)) - 32'd2;
      end
      PH_AXES: begin
        unique case ($urandom_range(3))
          0: begin
            re = $urandom & 32'h7fff_ffff;
            im = '0;
          end
          1: begin
            re = '0;
            im = $urandom & 32'h7fff_ffff;
          end
          2: begin
            re = 32'h8000_0000 | $urandom;
            im = '0;
          end
          default: begin
            re = '0;
            im = 32'h8000_0000 | $urandom;
          end
        endcase
      end
      PH_SMALL: begin
        re = 32'($urandom_range(2000)) - 32'd1000;
        im = 32'($urandom_range(2000)) - 32'd1000;
      end
      default: ;
    endcase
    return {re, im};
  endfunction

  function automatic style_e random_style();
    return (chance(75)) ? PH_RANDOM : style_e'($urandom_range(6));
  endfunction

  function automatic int random_freq();
    int pick;
    pick = $urandom_range(99);
    if (pick < 65) return $urandom_range(10_000_000) - 5_000_000;
    if (pick < 75) return 0;
    if (pick < 85) return $urandom_range(100_000_000) - 50_000_000;
    if (pick < 90) return 32'h8000_0000;
    if (pick < 95) return 32'h7fff_ffff;
    return $urandom;
  endfunction

  function automatic shape_t random_shape();
    shape_t s;
    longint period;
    unique case ($urandom_range(2))
      0:       period = 100_000_000;
      1:       period = 16_666_667;
      default: period = 4_166_667;
    endcase
    s.gap_len = $urandom_range(9, 2);
    s.gap_pos = $urandom_range(s.gap_len - 1, 1);
    s.dt      = longint'(s.gap_pos) * period + longint'($urandom_range(20_000)) - 10_000;
    s.span    = longint'(s.gap_len) * period + longint'($urandom_range(20_000)) - 10_000;
    s.freq_a  = random_freq();
    s.freq_b  = chance(70) ? s.freq_a + $urandom_range(20_000) - 10_000 : random_freq();
    s.count   = chance(80) ? 12 : (chance(50) ? $urandom_range(12) : $urandom_range(255, 13));
    s.style_a = random_style();
    s.style_b = random_style();
    s.hold    = chance(15);
    return s;
  endfunction

  function automatic bpdc_job_t random_job(input logic present, input logic anchor_valid);
    bpdc_job_t j;
    j              = '0;
    j.settled      = 1'($urandom);
    j.slot.sec     = $urandom_range(32'hffff_fff0, 16);
    j.slot.ns      = NsW'($urandom_range(999_999_999));
    j.slot.index   = 16'($urandom);
    j.stream       = StreamW'($urandom_range(NUM_STREAMS - 1));
    j.present      = present;
    j.index        = RecordW'($urandom);
    j.late         = 1'($urandom);
    j.offnom       = 1'($urandom);
    j.anchor_valid = anchor_valid;
    j.anchor       = RecordW'($urandom);
    j.first        = 1'($urandom);
    j.last         = 1'($urandom);
    j.next_index   = RecordW'($urandom);
    return j;
  endfunction

  task automatic random_record(output record_t rec);
    for (int w = 0; w < RecordWords; w++) rec[w] = {$urandom, $urandom};
  endtask

  // A record whose time lies offset ns before the slot time
  task automatic make_record(output record_t rec, input bpdc_job_t j, input longint offset,
                             input int freq, input int count, input style_e style);
    longint t;
    random_record(rec);
    t          = longint'(j.slot.sec) * 64'd1_000_000_000 + longint'(j.slot.ns) - offset;
    rec[0][31:24] = 8'(count);
    rec[1]     = {32'(t / 64'd1_000_000_000), 32'(t % 64'd1_000_000_000)};
    rec[2][63:32] = freq;
    for (int p = 0; p < MaxPhasors; p++) rec[RecWordPh0+p] = make_phasor(style);
  endtask

  // Expected output words for one job, built field by field
  task automatic expect_output(input bpdc_job_t j, input bpdc_subst_e code, input record_t rec,
                               input record_t next, input shape_t s);
    sub_expect_t e;
    logic [63:0] slot_time;
    longint      dt;
    longint      span;
    int          limit;
    void'(span_ok({j.slot.sec, 32'(j.slot.ns)}, rec[1], dt));
    void'(span_ok(next[1], rec[1], span));
    slot_time = {j.slot.sec, 32'(j.slot.ns)};
    limit = int'(rec[0][31:24]);
    if (limit > MaxPhasors) limit = MaxPhasors;
    for (int i = 0; i < RecordWords; i++) begin
      e.word.word = WordIdxW'(i);
      e.word.job     = j;
      e.approx       = 1'b0;
      e.either_wrap  = 1'b0;
      near_wrap      = 1'b0;
      if (code == SUBST_NONE) begin
        e.word.data = rec[i];
      end else if (i == 1) begin
        e.word.data = slot_time;
      end else if (code == SUBST_NODATA || i == RecWordSpare) begin
        e.word.data = '0;
      end else if (i == 0 || i == RecWordFreq) begin
        e.word.data = rec[i];
      end else if (i - RecWordPh0 >= limit) begin
        e.word.data = '0;
      end else if (code == SUBST_HELD) begin
        e.word.data = rec[i];
      end else if (code == SUBST_EXTRAP) begin
        e.word.data = extrapolate(rec[i], signed'(rec[2][63:32]), dt);
        e.approx    = 1'b1;
      end else begin
        e.word.data = interpolate(rec[i], next[i], signed'(rec[2][63:32]),
                                  signed'(next[2][63:32]), span, s.gap_len, s.gap_pos);
        e.approx      = 1'b1;
        e.either_wrap = near_wrap;
      end
      if (i == 0) begin
        if (code == SUBST_NODATA) e.word.data[63:24] = '0;
        e.word.data[23:21] = code;
        e.word.data[20]    = (code == SUBST_NONE) ? j.late : 1'b0;
        e.word.data[19]    = (code == SUBST_NONE) ? j.offnom : 1'b0;
        e.word.data[18:16] = 3'b000;
        e.word.data[15:0]  = 16'(j.stream);
      end
      expect_sub.push_back(e);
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

  // Words of one record as the store sends them. Hold mode is set with the
  // job's first word and kept until the next job's first word.
  task automatic send_record(input bpdc_job_t j, input bpdc_rsrc_e src, input record_t rec,
                             input logic poison, input logic job_last, input int gap_pct,
                             input logic first = 1'b0, input logic hold = 1'b0);
    for (int w = 0; w < RecordWords; w++) begin
      while (chance(
          gap_pct
      )) begin
        rd_valid = 1'b0;
        @(negedge clk);
      end
      if (first && w == 0) cfg_glb.hold_mode = hold;
      rd_valid    = 1'b1;
      rd.data     = (src == RSRC_NONE) ? 64'd0 : rec[w];
      rd.word     = WordIdxW'(w);
      rd.src      = src;
      rd.poison   = (w == RecordWords - 1) && poison;
      rd.job_last = (w == RecordWords - 1) && job_last;
      rd.job      = j;
      do @(posedge clk); while (!rd_ready);
      if (w == RecordWords - 1 && job_last) begin
        job_ends.push_back('{last_cycle: now(), settled: j.settled});
      end
      @(negedge clk);
      rd_valid = 1'b0;
    end
  endtask

  function automatic int code_slot(input bpdc_subst_e code);
    unique case (code)
      SUBST_HELD:   return 0;
      SUBST_EXTRAP: return 1;
      SUBST_INTERP: return 2;
      SUBST_NODATA: return 3;
      default:      return -1;
    endcase
  endfunction

  // One job: the store's words, the expected output and completion
  task automatic run_shaped(input kind_e kind, input bpdc_job_t j, input shape_t s,
                            input int gap_pct);
    record_t     rec;
    record_t     anchor;
    record_t     next;
    bpdc_subst_e code;
    bpdc_subst_e from_anchor;
    logic        gap_kind;
    logic        seed;
    logic        dt_ok;
    logic        gap_ok;
    longint      unused;

    gap_kind       = (int'(kind) >= FirstGapKind);
    j.present      = kind inside {KIND_PRESENT, KIND_POISON_ANCHOR, KIND_POISON_ANCHOR_BAD,
                                  KIND_POISON_NO_ANCHOR, KIND_POISON_GAP, KIND_PRESENT_ENDS};
    j.anchor_valid = !(kind inside {KIND_POISON_NO_ANCHOR, KIND_MISSING_NONE, KIND_NONE_NEXT});
    if (kind == KIND_PRESENT) j.anchor_valid = 1'($urandom);
    // The store reads more than the record of a real-time job only when it
    // is missing
    if (gap_kind || kind == KIND_PRESENT_ENDS) j.settled = 1'b1;
    j.next_valid = gap_kind;
    j.gap_len    = gap_kind ? GapW'(s.gap_len) : '0;
    j.gap_pos    = gap_kind ? GapW'(s.gap_pos) : '0;

    make_record(rec, j, 64'd5_000, s.freq_a, s.count, s.style_a);
    make_record(anchor, j, s.dt, s.freq_a, s.count, s.style_a);
    make_record(next, j, s.dt - s.span, s.freq_b, s.count, s.style_b);

    // A real-time job with a present record and an anchor names its stream's
    // copy. A poisoned record is replaced from the copy that is there, or
    // from a new one written by a clean record just before.
    seed = 1'b0;
    if (!j.settled && j.present && j.anchor_valid) begin
      if (kind == KIND_PRESENT) begin
        j.anchor_valid = copy_valid[j.stream];
      end else if (copy_valid[j.stream] && kind == KIND_POISON_ANCHOR && chance(50)) begin
        anchor = copy_record[j.stream];
      end else begin
        seed = 1'b1;
      end
      j.anchor = seed ? RecordW'($urandom) : copy_index[j.stream];
    end

    dt_ok       = span_ok({j.slot.sec, 32'(j.slot.ns)}, anchor[1], unused);
    gap_ok      = (s.gap_len >= 2) && (s.gap_len <= MaxGap) && (s.gap_pos >= 1)
               && (s.gap_pos < s.gap_len) && span_ok(next[1], anchor[1], unused);
    from_anchor = (s.hold || !dt_ok) ? SUBST_HELD : SUBST_EXTRAP;

    unique case (kind)
      KIND_PRESENT, KIND_PRESENT_ENDS:       code = SUBST_NONE;
      KIND_POISON_ANCHOR, KIND_MISSING_ANCHOR, KIND_GAP_NEXT_BAD: code = from_anchor;
      KIND_GAP, KIND_POISON_GAP: code = gap_ok ? SUBST_INTERP : from_anchor;
      default:                               code = SUBST_NODATA;
    endcase

    if (seed) begin
      send_seed(j, anchor, gap_pct);
      if (kind == KIND_POISON_ANCHOR_BAD) begin
        repeat (12) @(negedge clk);
        spoil_copy(j.stream, $urandom_range(RecordWords - 1), 2);
        copy_valid[j.stream] = 1'b0;
        copy_expected[1]++;
      end
    end
    if (code == SUBST_NONE) expect_output(j, code, rec, next, s);
    else if (code == SUBST_NODATA) expect_output(j, code, rec, next, s);
    else expect_output(j, code, anchor, next, s);
    expect_completion(j, code == SUBST_NONE);
    if (code != SUBST_NONE) code_expected[code_slot(code)]++;
    if (code == SUBST_NONE && !j.settled) copy_note(j, rec);

    unique case (kind)
      KIND_PRESENT: begin
        send_record(j, RSRC_RECORD, rec, 1'b0, 1'b1, gap_pct, 1'b1, s.hold);
      end
      KIND_POISON_ANCHOR, KIND_POISON_ANCHOR_BAD: begin
        send_record(j, RSRC_RECORD, rec, 1'b1, !j.settled, gap_pct, 1'b1, s.hold);
        if (j.settled) begin
          send_record(j, RSRC_ANCHOR, anchor, kind == KIND_POISON_ANCHOR_BAD, 1'b1, gap_pct);
        end
      end
      KIND_POISON_NO_ANCHOR: begin
        send_record(j, RSRC_RECORD, rec, 1'b1, 1'b1, gap_pct, 1'b1, s.hold);
      end
      KIND_MISSING_ANCHOR, KIND_MISSING_ANCHOR_BAD: begin
        send_record(j, RSRC_ANCHOR, anchor, kind == KIND_MISSING_ANCHOR_BAD, 1'b1, gap_pct, 1'b1,
                    s.hold);
      end
      KIND_MISSING_NONE: begin
        send_record(j, RSRC_NONE, rec, 1'b0, 1'b1, gap_pct, 1'b1, s.hold);
      end
      KIND_GAP, KIND_GAP_NEXT_BAD, KIND_GAP_ANCHOR_BAD: begin
        send_record(j, RSRC_ANCHOR, anchor, kind == KIND_GAP_ANCHOR_BAD, 1'b0, gap_pct, 1'b1,
                    s.hold);
        send_record(j, RSRC_NEXT, next, kind == KIND_GAP_NEXT_BAD, 1'b1, gap_pct);
      end
      KIND_POISON_GAP: begin
        send_record(j, RSRC_RECORD, rec, 1'b1, 1'b0, gap_pct, 1'b1, s.hold);
        send_record(j, RSRC_ANCHOR, anchor, 1'b0, 1'b0, gap_pct);
        send_record(j, RSRC_NEXT, next, 1'b0, 1'b1, gap_pct);
      end
      // A store that reads both ends after a clean record
      KIND_PRESENT_ENDS: begin
        send_record(j, RSRC_RECORD, rec, 1'b0, 1'b0, gap_pct, 1'b1, s.hold);
        send_record(j, RSRC_ANCHOR, anchor, 1'b0, 1'b0, gap_pct);
        send_record(j, RSRC_NEXT, next, 1'b0, 1'b1, gap_pct);
      end
      default: begin
        send_record(j, RSRC_NONE, rec, 1'b0, 1'b0, gap_pct, 1'b1, s.hold);
        send_record(j, RSRC_NEXT, next, 1'b0, 1'b1, gap_pct);
      end
    endcase
  endtask

  // A clean real-time record of the job's stream, sent as a job of its own
  // just before, so that the unit's copy holds rec under the job's anchor
  task automatic send_seed(input bpdc_job_t j, input record_t rec, input int gap_pct);
    bpdc_job_t seed;
    shape_t    s;
    s                 = random_shape();
    seed              = j;
    seed.present      = 1'b1;
    seed.index        = j.anchor;
    seed.anchor_valid = copy_valid[j.stream];
    seed.anchor       = copy_index[j.stream];
    seed.first        = 1'b1;
    expect_output(seed, SUBST_NONE, rec, rec, s);
    expect_completion(seed, 1'b1);
    copy_note(seed, rec);
    send_record(seed, RSRC_RECORD, rec, 1'b0, 1'b1, gap_pct, 1'b1, 1'b0);
  endtask

  function automatic void copy_note(input bpdc_job_t j, input record_t rec);
    copy_valid[j.stream]  = 1'b1;
    copy_index[j.stream]  = j.index;
    copy_record[j.stream] = rec;
  endfunction

  function automatic void copies_clear();
    for (int n = 0; n < NUM_STREAMS; n++) begin
      copy_valid[n] = 1'b0;
      copy_index[n] = '0;
    end
  endfunction

  // One or two bits of one word of a stream's copy inverted, in its data or
  // check bits. Word 15 of the copy holds the tag.
  task automatic spoil_copy(input int stream, input int word, input int bits);
    int first;
    int second;
    first  = $urandom_range(CodeW - 1);
    second = (first + 1 + $urandom_range(CodeW - 2)) % CodeW;
    u_subst.u_copy.u_copy_ram.flip_bit(stream * 4 + word / 4, (word % 4) * CodeW + first);
    if (bits > 1) begin
      u_subst.u_copy.u_copy_ram.flip_bit(stream * 4 + word / 4, (word % 4) * CodeW + second);
    end
  endtask

  // One real-time job of a close with a present record, clean or poisoned,
  // whose anchor is its stream's copy. A poisoned record without a copy, or
  // whose copy was spoiled, gets the no-data code.
  task automatic run_rt(input int stream, input logic first, input logic poison,
                        input bpdc_slot_t slot, input int gap_pct, input logic spoiled = 1'b0);
    bpdc_job_t   j;
    record_t     rec;
    record_t     anchor;
    shape_t      s;
    bpdc_subst_e code;
    longint      unused;
    s              = random_shape();
    j              = random_job(1'b1, 1'b0);
    j.settled      = 1'b0;
    j.stream       = StreamW'(stream);
    j.first        = first;
    j.slot         = slot;
    j.anchor_valid = copy_valid[stream];
    j.anchor       = copy_index[stream];
    make_record(rec, j, 64'd1_500, s.freq_a, s.count, s.style_a);
    if (!poison) begin
      code = SUBST_NONE;
      expect_output(j, code, rec, rec, s);
      copy_note(j, rec);
    end else if (j.anchor_valid && !spoiled) begin
      anchor = copy_record[stream];
      code   = span_ok({slot.sec, 32'(slot.ns)}, anchor[1], unused) ? SUBST_EXTRAP : SUBST_HELD;
      expect_output(j, code, anchor, anchor, s);
    end else begin
      code = SUBST_NODATA;
      expect_output(j, code, rec, rec, s);
    end
    expect_completion(j, !poison);
    if (code != SUBST_NONE) code_expected[code_slot(code)]++;
    send_record(j, RSRC_RECORD, rec, poison, 1'b1, gap_pct, 1'b1, 1'b0);
    // Later jobs of the stream wait for a clean record, as after a restart
    if (spoiled) copy_valid[stream] = 1'b0;
  endtask

  // Slot of close n of a run, 10 us apart
  function automatic bpdc_slot_t close_slot(input bpdc_slot_t base, input int n);
    bpdc_slot_t slot;
    longint     t;
    t          = longint'(base.ns) + 64'd10_000 * longint'(n);
    slot.sec   = base.sec + 32'(t / 64'd1_000_000_000);
    slot.ns    = NsW'(t % 64'd1_000_000_000);
    slot.index = base.index + 16'(n);
    return slot;
  endfunction

  function automatic bpdc_slot_t random_slot();
    bpdc_slot_t slot;
    slot.sec   = $urandom_range(32'hffff_fff0, 16);
    slot.ns    = NsW'($urandom_range(999_999_999));
    slot.index = 16'($urandom);
    return slot;
  endfunction

  task automatic run_job(input kind_e kind, input int gap_pct);
    bpdc_job_t j;
    j = random_job(1'b0, 1'b0);
    run_shaped(kind, j, random_shape(), gap_pct);
  endtask

  task automatic check_codes();
    for (int c = 0; c < 4; c++) begin
      if (code_events[c] != code_expected[c]) begin
        error($sformatf("code counter %0d counted %0d, want %0d", c, code_events[c],
                        code_expected[c]));
      end
    end
    if (copy_events[0] != copy_expected[0] || copy_events[1] != copy_expected[1]) begin
      error($sformatf("copy words counted %0d corrected and %0d uncorrectable, want %0d and %0d",
                      copy_events[0], copy_events[1], copy_expected[0], copy_expected[1]));
    end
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

        // The aligner sends each settled segment's size ahead of its jobs
        if (settled) begin
          @(negedge clk);
          cut_valid   = 1'b1;
          cut_records = RecCountW'(fit);
          @(negedge clk);
          cut_valid = 1'b0;
        end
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

  task automatic check_latency(input string what, input logic settled);
    int want;
    want = settled ? SettledLatency : RealTimeLatency;
    if (latencies.size() == 0) begin
      error($sformatf("%s: no latency measured", what));
    end
    while (latencies.size() != 0) begin
      int   got;
      logic kind;
      got  = latencies.pop_front();
      kind = latency_kinds.pop_front();
      if (kind != settled || got != want) begin
        error($sformatf("%s: latency %0d (settled %0d), want %0d", what, got, kind, want));
      end
    end
  endtask

  task automatic one_latency(input kind_e kind, input logic settled, input logic hold);
    bpdc_job_t j;
    shape_t    s;
    j         = random_job(1'b0, 1'b0);
    j.settled = settled;
    s         = random_shape();
    s.hold    = hold;
    latencies.delete();
    latency_kinds.delete();
    job_ends.delete();
    run_shaped(kind, j, s, 0);
    wait_drained();
    check_latency(kind.name(), j.settled);
  endtask

  initial begin
    int          frames;
    int          mtus        [5];
    int          beats_before;
    int          taken_before;
    kind_e       kind;
    bpdc_job_t   job;
    shape_t      shape;

    rst_n = 1'b0;
    copies_clear();
    passed = 0;
    failed = 0;
    case_errors = 0;
    cycle = 0;
    segment_events = 0;
    seg_beats = 0;
    model_segments = 0;
    model_drops = 0;
    drop_events = 0;
    words_taken = 0;
    worst_error = 0;
    approx_words = 0;
    wrap_words = 0;
    for (int c = 0; c < 4; c++) begin
      code_events[c]   = 0;
      code_expected[c] = 0;
    end
    copy_events   = '{0, 0};
    copy_expected = '{0, 0};
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // -------------------------------------------------------------------------
    // Every kind, with late and off-nominal set and fields at their ends
    // -------------------------------------------------------------------------

    for (int k = 0; k < NumKinds; k++) begin
      job          = random_job(1'b0, 1'b0);
      job.late     = 1'b1;
      job.offnom   = 1'b1;
      job.stream   = StreamW'(NUM_STREAMS - 1);
      job.slot.sec = 32'hFFFF_FFFF;
      job.slot.ns  = NsW'(999_999_999);
      shape        = random_shape();
      shape.hold   = 1'b0;
      run_shaped(kind_e'(k), job, shape, 0);
    end
    wait_drained();
    check_codes();
    finish_case("codes_per_case");

    // -------------------------------------------------------------------------
    // Fixed latency of each job kind
    // -------------------------------------------------------------------------

    for (int k = 0; k < FirstGapKind; k++) begin
      one_latency(kind_e'(k), 1'b0, 1'b0);
      one_latency(kind_e'(k), 1'b1, 1'b0);
    end
    one_latency(KIND_MISSING_ANCHOR, 1'b0, 1'b1);
    for (int k = FirstGapKind; k < NumKinds; k++) begin
      one_latency(kind_e'(k), 1'b1, 1'b0);
    end
    finish_case("fixed_latency");

    // -------------------------------------------------------------------------
    // Back-to-back jobs keep one word per cycle and one latency
    // -------------------------------------------------------------------------

    latencies.delete();
    latency_kinds.delete();
    job_ends.delete();
    for (int n = 0; n < 40; n++) begin
      job         = random_job(1'b0, 1'b0);
      job.settled = 1'b0;
      shape       = random_shape();
      shape.hold  = 1'b0;
      run_shaped((n % 2 == 0) ? KIND_PRESENT : KIND_MISSING_ANCHOR, job, shape, 0);
    end
    wait_drained();
    check_latency("back_to_back", 1'b0);
    finish_case("back_to_back");

    // -------------------------------------------------------------------------
    // Anchor copies
    // -------------------------------------------------------------------------

    // Poisoned records at every position of a close, replaced from their
    // streams' copies with the latency of a clean record. Streams 0 to 3
    // leave after close 0, so streams 4 to 7 join the lead in close 1 and
    // stream 8, read at position 4 there, leads close 2. Stream 12 has no
    // copy.
    for (int pass = 0; pass < 2; pass++) begin
      bpdc_slot_t base;
      int         gap;
      base = random_slot();
      gap  = (pass == 0) ? 0 : 30;
      latencies.delete();
      latency_kinds.delete();
      job_ends.delete();
      for (int n = 0; n < 10; n++) run_rt(n, n == 0, 1'b0, close_slot(base, 0), gap);
      for (int n = 4; n < 10; n++) run_rt(n, n == 4, n != 8, close_slot(base, 1), gap);
      run_rt(4, 1'b1, 1'b1, close_slot(base, 2), gap);
      run_rt(8, 1'b0, 1'b1, close_slot(base, 2), gap);
      run_rt(9, 1'b0, 1'b1, close_slot(base, 2), gap);
      run_rt(12, 1'b0, 1'b1, close_slot(base, 2), gap);
      for (int n = 0; n < 10; n++) run_rt(n, n == 0, 1'b1, close_slot(base, 3), gap);
      wait_drained();
      check_latency("copy_positions", 1'b0);
    end
    check_codes();
    finish_case("copy_positions");

    // Jobs of one stream back to back, each poisoned record right behind the
    // clean record that wrote its copy. The second pass starts a cycle
    // later, so the last words meet the other turn of the copy RAM.
    for (int pass = 0; pass < 2; pass++) begin
      bpdc_slot_t base;
      logic       pattern[8];
      base    = random_slot();
      pattern = '{1'b0, 1'b1, 1'b0, 1'b1, 1'b0, 1'b0, 1'b1, 1'b1};
      latencies.delete();
      latency_kinds.delete();
      job_ends.delete();
      repeat (pass) @(negedge clk);
      for (int n = 0; n < 8; n++) run_rt(5, 1'b1, pattern[n], close_slot(base, n), 0);
      wait_drained();
      check_latency("copy_back_to_back", 1'b0);
    end
    check_codes();
    finish_case("copy_back_to_back");

    // One corrected bit in a word of the copy is taken as clean. Two in one
    // word give the outcome of a poisoned anchor, on every word of the copy
    // including the tag. Each counts once for the poisoned record that uses
    // the copy, and not for the clean record that reads it next.
    begin
      bpdc_slot_t base;
      base = random_slot();
      for (int w = 0; w < RecordWords; w++) begin
        run_rt(7, 1'b1, 1'b0, close_slot(base, 3 * w), 0);
        repeat (12) @(negedge clk);
        spoil_copy(7, w, 1);
        run_rt(7, 1'b1, 1'b1, close_slot(base, 3 * w + 1), 0);
        copy_expected[0]++;
        run_rt(7, 1'b1, 1'b0, close_slot(base, 3 * w + 2), 0);
        repeat (12) @(negedge clk);
        spoil_copy(7, w, 2);
        run_rt(7, 1'b1, 1'b1, close_slot(base, 3 * w + 2), 0, 1'b1);
        copy_expected[1]++;
      end
      wait_drained();

      // Every word of three copies in error, used back to back: sixteen
      // corrected words twice in a row, then sixteen uncorrectable ones,
      // so the events of one job still wait when the next job adds its own
      run_rt(7, 1'b1, 1'b0, close_slot(base, 60), 0);
      run_rt(9, 1'b0, 1'b0, close_slot(base, 60), 0);
      run_rt(10, 1'b0, 1'b0, close_slot(base, 60), 0);
      repeat (12) @(negedge clk);
      for (int w = 0; w < RecordWords; w++) begin
        spoil_copy(7, w, 1);
        spoil_copy(10, w, 1);
        spoil_copy(9, w, 2);
      end
      run_rt(7, 1'b1, 1'b1, close_slot(base, 61), 0);
      run_rt(10, 1'b0, 1'b1, close_slot(base, 61), 0);
      run_rt(9, 1'b0, 1'b1, close_slot(base, 61), 0, 1'b1);
      copy_expected[0] += 2 * RecordWords;
      copy_expected[1] += RecordWords;

      // Single and double errors in words of one copy
      run_rt(9, 1'b1, 1'b0, close_slot(base, 62), 0);
      repeat (12) @(negedge clk);
      spoil_copy(9, 0, 1);
      spoil_copy(9, 6, 1);
      spoil_copy(9, 15, 1);
      spoil_copy(9, 2, 2);
      spoil_copy(9, 11, 2);
      run_rt(9, 1'b1, 1'b1, close_slot(base, 63), 0, 1'b1);
      copy_expected[0] += 3;
      copy_expected[1] += 2;
      wait_drained();

      // A copy tagged with another record is not used either. The aligner's
      // rules never leave one, so the check of the tag is held off here.
      run_rt(7, 1'b1, 1'b0, close_slot(base, 50), 0);
      do run_rt(9, 1'b0, 1'b0, close_slot(base, 50), 0); while (copy_index[9] == copy_index[7]);
      repeat (12) @(negedge clk);
      u_subst.u_copy.u_copy_ram.mem_q[7*4+3] = u_subst.u_copy.u_copy_ram.mem_q[9*4+3];
      $assertoff(0, u_subst.u_copy.a_copy_tag);
      run_rt(7, 1'b1, 1'b1, close_slot(base, 51), 0, 1'b1);
      wait_drained();
      $asserton(0, u_subst.u_copy.a_copy_tag);
    end
    check_codes();
    finish_case("copy_uncorrectable");

    // Real-time jobs right behind settled ones wait and keep job order
    for (int n = 0; n < 30; n++) begin
      job         = random_job(1'b0, 1'b0);
      job.settled = (n % 3 != 2);
      run_shaped(job.settled ? KIND_GAP : KIND_MISSING_ANCHOR, job, random_shape(), 0);
    end
    wait_drained();
    finish_case("settled_then_real_time");

    // -------------------------------------------------------------------------
    // Hold mode toggled between jobs
    // -------------------------------------------------------------------------

    for (int n = 0; n < 24; n++) begin
      job         = random_job(1'b0, 1'b0);
      job.settled = 1'($urandom);
      shape       = random_shape();
      shape.hold  = (n % 2 == 1);
      run_shaped((n % 4 < 2) ? KIND_MISSING_ANCHOR : KIND_GAP, job, shape, 0);
    end
    wait_drained();
    check_codes();
    finish_case("hold_mode_toggle");

    // -------------------------------------------------------------------------
    // Limits of the anchor age and of the gap
    // -------------------------------------------------------------------------

    begin
      longint ages[7];
      ages = '{0, 1, 999_999_999, (64'd1 << 30) - 1, 64'd1 << 30, -1, 64'd3_000_000_000};
      foreach (ages[a]) begin
        job          = random_job(1'b0, 1'b0);
        job.settled  = 1'($urandom);
        shape        = random_shape();
        shape.hold   = 1'b0;
        shape.dt     = ages[a];
        shape.freq_a = random_freq();
        run_shaped(KIND_MISSING_ANCHOR, job, shape, 0);
      end
    end
    for (int g = 0; g < 12; g++) begin
      job           = random_job(1'b0, 1'b0);
      shape         = random_shape();
      shape.hold    = 1'b0;
      shape.gap_len = (g < 4) ? 2 : (g < 8) ? 9 : g;
      shape.gap_pos = (g < 4) ? 1 : (g < 8) ? (g - 3) : (g - 8);
      shape.dt      = longint'(shape.gap_pos) * 100_000_000;
      shape.span    = longint'(shape.gap_len) * 100_000_000;
      if (g == 11) shape.span = 64'd1 << 30;
      run_shaped(KIND_GAP, job, shape, 0);
    end
    wait_drained();
    check_codes();
    finish_case("age_and_gap_limits");

    // -------------------------------------------------------------------------
    // Accuracy at the arithmetic edges and over random phasors
    // -------------------------------------------------------------------------

    for (int n = 0; n < 7 * 8; n++) begin
      job           = random_job(1'b0, 1'b0);
      job.settled   = (n % 2 == 0);
      shape         = random_shape();
      shape.hold    = 1'b0;
      shape.count   = 12;
      shape.style_a = style_e'(n % 7);
      shape.style_b = style_e'((n / 7) % 7);
      unique case (n % 4)
        0: shape.freq_a = 0;
        1: shape.freq_a = -$urandom_range(5_000_000);
        2: shape.freq_a = 32'h8000_0000;
        default: shape.freq_a = 32'h7fff_ffff;
      endcase
      shape.freq_b = (n % 3 == 0) ? shape.freq_a : random_freq();
      if (n % 5 == 0) begin
        shape.gap_len = 9;
        shape.gap_pos = 8;
        shape.dt      = 64'd800_000_000;
        shape.span    = 64'd900_000_000;
      end
      if (!job.settled && n % 3 == 0) shape.dt = 64'd999_999_999;
      run_shaped(job.settled ? KIND_GAP : KIND_MISSING_ANCHOR, job, shape, 0);
    end
    for (int n = 0; n < 400; n++) begin
      job         = random_job(1'b0, 1'b0);
      job.settled = 1'($urandom);
      shape       = random_shape();
      shape.hold  = 1'b0;
      run_shaped(job.settled ? KIND_GAP : KIND_MISSING_ANCHOR, job, shape, 0);
    end
    wait_drained();
    $display("worst phasor error %0d LSB over %0d substituted phasor words", worst_error,
             approx_words);
    $display("%0d interpolated words within 2^-20 turn of the wrap compared by magnitude",
             wrap_words);
    finish_case("accuracy");

    // -------------------------------------------------------------------------
    // Random kinds with backpressure and gaps
    // -------------------------------------------------------------------------

    sub_ready_pct = 60;
    anc_ready_pct = 40;
    for (int n = 0; n < 300; n++) begin
      kind = kind_e'($urandom_range(NumKinds - 1));
      run_job(kind, 20);
    end
    wait_drained();
    sub_ready_pct = 100;
    anc_ready_pct = 100;
    check_codes();
    finish_case("random_backpressure");

    // -------------------------------------------------------------------------
    // Completions waiting: the third job's last word waits for room
    // -------------------------------------------------------------------------

    anc_ready_pct = 0;
    @(negedge clk);
    taken_before = words_taken;
    fork
      begin
        for (int n = 0; n < 3; n++) run_job(KIND_PRESENT, 0);
      end
      begin
        repeat (120) @(negedge clk);
        if (words_taken - taken_before != 3 * RecordWords - 1) begin
          error($sformatf("%0d words taken with both completions waiting, want %0d",
                          words_taken - taken_before, 3 * RecordWords - 1));
        end
        if (rd_ready || !rd_valid || rd.word != WordIdxW'(RecordWords - 1)) begin
          error("last word of the third job not held");
        end
        anc_ready_pct = 100;
      end
    join
    wait_drained();
    finish_case("completions_full");

    // -------------------------------------------------------------------------
    // Output stalled: the output queue and both job buffers fill
    // -------------------------------------------------------------------------

    sub_ready_pct = 0;
    @(negedge clk);
    taken_before = words_taken;
    fork
      begin
        for (int n = 0; n < OutDepth / RecordWords + 3; n++) begin
          job         = random_job(1'b0, 1'b0);
          job.settled = 1'b0;
          run_shaped(KIND_MISSING_ANCHOR, job, random_shape(), 0);
        end
      end
      begin
        repeat (400) @(negedge clk);
        if (words_taken - taken_before != (OutDepth / RecordWords + 2) * RecordWords) begin
          error($sformatf("%0d words taken with the output stalled, want %0d",
                          words_taken - taken_before,
                          (OutDepth / RecordWords + 2) * RecordWords));
        end
        sub_ready_pct = 100;
      end
    join
    wait_drained();
    check_codes();
    finish_case("output_stalled");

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
    // Settled segments are paced by the aligner alone
    // -------------------------------------------------------------------------

    // The builder takes a settled segment whatever the slack, because a
    // hold there could push it past the deadline that the aligner's bound
    // counted it against
    cfg_out.mtu        = MtuW'(1500);
    cfg_slot.period_ns = NsW'(1_000_000);
    rt_slack_ns        = 24'd10;
    beats_before       = seg_beats;
    repeat (4) @(negedge clk);
    send_frame(25, 1'b1, 0, 0);
    wait_drained();
    if (seg_beats != beats_before + 25 * RecordWords) begin
      error($sformatf(
            "%0d settled beats sent at a slack of 10 ns, want %0d", seg_beats - beats_before,
            25 * RecordWords
            ));
    end
    // A real-time frame never waits for the slack either. A slack of zero
    // would cut it as late, so the slack stays just above.
    rt_slack_ns = 24'd1;
    send_frame(12, 1'b0, 0, 0);
    wait_drained();
    rt_slack_ns = 24'hFF_FFFF;
    finish_case("settled_pace");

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
        for (int n = 0; n < 6; n++) run_job(kind_e'($urandom_range(NumKinds - 1)), 10);
      end
      send_frame(40, 1'b0, 10, 0);
      repeat (90) @(negedge clk);
    join_any
    disable fork;
    rst_n    = 1'b0;
    rd_valid = 1'b0;
    ob_valid = 1'b0;
    copies_clear();
    repeat (3) @(negedge clk);
    expect_sub.delete();
    expect_anc.delete();
    expect_seg.delete();
    job_ends.delete();
    rst_n = 1'b1;
    if (!rd_ready || !ob_ready) error("not ready in the first cycle after reset");
    fork
      run_job(KIND_POISON_ANCHOR, 0);
      send_frame(12, 1'b0, 0, 0);
    join
    run_job(KIND_GAP, 0);
    wait_drained();
    sub_ready_pct = 100;
    finish_case("reset_mid_traffic");

    // Reset inside a job, and the next job's first word in the first cycle
    fork
      run_job(KIND_POISON_GAP, 0);
      repeat (20) @(negedge clk);
    join_any
    disable fork;
    rst_n    = 1'b0;
    rd_valid = 1'b0;
    copies_clear();
    expect_sub.delete();
    expect_anc.delete();
    job_ends.delete();
    @(negedge clk);
    rst_n = 1'b1;
    fork
      run_job(KIND_MISSING_ANCHOR, 0);
      begin
        #0.5;
        if (!rd_ready) error("not ready in the first cycle after reset");
      end
    join
    run_job(KIND_PRESENT, 0);
    wait_drained();
    finish_case("reset_inside_job");

    // Reset while a copy is written and while one is read. The copy of a
    // stream is used again once a clean record after the reset has written
    // it.
    begin
      bpdc_slot_t base;
      base = random_slot();
      run_rt(3, 1'b1, 1'b0, close_slot(base, 0), 0);
      repeat (3) @(negedge clk);
      rst_n    = 1'b0;
      copies_clear();
      @(negedge clk);
      rst_n = 1'b1;
      expect_sub.delete();
      expect_anc.delete();
      job_ends.delete();
      run_rt(3, 1'b1, 1'b1, close_slot(base, 1), 0);
      run_rt(3, 1'b1, 1'b0, close_slot(base, 2), 0);
      fork
        run_rt(3, 1'b1, 1'b1, close_slot(base, 3), 0);
        repeat (6) @(negedge clk);
      join_any
      disable fork;
      rst_n    = 1'b0;
      rd_valid = 1'b0;
      copies_clear();
      @(negedge clk);
      rst_n = 1'b1;
      expect_sub.delete();
      expect_anc.delete();
      job_ends.delete();
      run_rt(3, 1'b1, 1'b0, close_slot(base, 4), 0);
      run_rt(3, 1'b1, 1'b1, close_slot(base, 5), 0);
      wait_drained();
    end
    finish_case("copy_reset");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "substitution test failed");
    $finish;
  end

endmodule
