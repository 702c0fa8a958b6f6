// =============================================================================
// bpdc_subst_accuracy_tb.sv : substitution accuracy against generated cases
// =============================================================================

`timescale 1ns / 1ps

module bpdc_subst_accuracy_tb
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_PHASORS = 12
);

  // 2^-20 of full scale
  localparam longint Tolerance = 2048;
  localparam int unsigned DrainCycles = 20_000;
  localparam int unsigned FullRateCycles = 1024;
  localparam int unsigned ResetWord = 5;

  // ===========================================================================
  // Clock, reset and DUT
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
  logic             [NumCnt-1:0] cnt_evt;
  logic             [NumIrq-1:0] irq_evt;

  bpdc_subst #(
      .NUM_PHASORS(NUM_PHASORS)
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
      .cnt_evt_o  (cnt_evt),
      .irq_evt_o  (irq_evt)
  );

  // ===========================================================================
  // Cases
  // ===========================================================================

  // Words compared exactly, phasors within the tolerance, and phasors at a
  // wrap tie whose magnitude alone is held to it
  typedef enum int {
    KIND_EXACT,
    KIND_PHASOR,
    KIND_MAGNITUDE
  } kind_e;

  typedef struct {
    string       name;
    logic        hold;
    bpdc_job_t   job;
    int          first_read;
    int          reads;
    logic [63:0] expected[RecordWords];
    kind_e       kind[RecordWords];
    bpdc_subst_e code;
    logic        clean;
    // Words of the stream's anchor copy, written before the job
    logic        preload;
    logic        preload_poison;
    logic [63:0] copy[RecordWords];
  } case_t;

  case_t        cases      [$];
  bpdc_rec_rd_t reads      [$];
  int           case_errors[$];
  bit           dropped    [$];

  task automatic load(input string path);
    int                  fd;
    string               line;
    string               tag;
    string               name;
    int                  count;
    int                  values  [19];
    int                  src;
    int                  word;
    int                  poison;
    int                  last;
    int                  kind;
    int                  code;
    int                  clean;
    logic         [63:0] data;
    case_t               current;
    case_t               empty;
    bpdc_rec_rd_t        read;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open case file %s", path);
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      void'($sscanf(line, "%s", tag));
      case (tag)
        "job": begin
          count = $sscanf(
              line,
              "%s %s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
              tag,
              name,
              values[0],
              values[1],
              values[2],
              values[3],
              values[4],
              values[5],
              values[6],
              values[7],
              values[8],
              values[9],
              values[10],
              values[11],
              values[12],
              values[13],
              values[14],
              values[15],
              values[16],
              values[17],
              values[18]
          );
          if (count != 21) $fatal(1, "malformed job line: %s", line);
          current                   = empty;
          current.name              = name;
          current.hold              = values[0][0];
          current.job               = '0;
          current.job.settled       = values[1][0];
          current.job.slot.sec      = 32'(unsigned'(values[2]));
          current.job.slot.ns       = NsW'(values[3]);
          current.job.slot.index    = 16'(values[4]);
          current.job.stream        = StreamW'(values[5]);
          current.job.present       = values[6][0];
          current.job.index         = RecordW'(values[7]);
          current.job.late          = values[8][0];
          current.job.offnom        = values[9][0];
          current.job.anchor_valid  = values[10][0];
          current.job.anchor        = RecordW'(values[11]);
          current.job.first         = values[12][0];
          current.job.last          = values[13][0];
          current.job.frame_records = (StreamW + 1)'(values[14]);
          current.job.next_valid    = values[15][0];
          current.job.next_index    = RecordW'(values[16]);
          current.job.gap_pos       = GapW'(values[17]);
          current.job.gap_len       = GapW'(values[18]);
          current.first_read        = reads.size();
          current.reads             = 0;
        end

        "rd": begin
          if ($sscanf(line, "%s %d %d %d %d %h", tag, src, word, poison, last, data) != 6) begin
            $fatal(1, "malformed rd line: %s", line);
          end
          read          = '0;
          read.data     = data;
          read.word     = WordIdxW'(word);
          read.src      = bpdc_rsrc_e'(src);
          read.poison   = poison[0];
          read.job_last = last[0];
          read.job      = current.job;
          reads.push_back(read);
          current.reads++;
        end

        "out": begin
          if ($sscanf(line, "%s %d %d %h", tag, word, kind, data) != 4) begin
            $fatal(1, "malformed out line: %s", line);
          end
          current.expected[word] = data;
          current.kind[word]     = kind_e'(kind);
        end

        "end": begin
          if ($sscanf(line, "%s %d %d", tag, code, clean) != 3) begin
            $fatal(1, "malformed end line: %s", line);
          end
          current.code  = bpdc_subst_e'(code);
          current.clean = clean[0];
          cases.push_back(current);
          case_errors.push_back(0);
          dropped.push_back(1'b0);
        end

        default: $fatal(1, "unknown line: %s", line);
      endcase
    end
    $fclose(fd);
  endtask

  // The store reads only the record of a real-time job with a present record
  // and an anchor, and the unit takes the anchor from the stream's copy. The
  // anchor words of such a case become the copy, written into the copy RAM
  // before the job, and the record ends the job, clean or poisoned.
  task automatic copy_anchors();
    bpdc_rec_rd_t kept[$];
    int           first;
    for (int i = 0; i < cases.size(); i++) begin
      first = kept.size();
      cases[i].preload = !cases[i].job.settled && cases[i].job.present
                      && cases[i].job.anchor_valid;
      cases[i].preload_poison = 1'b0;
      for (int r = 0; r < cases[i].reads; r++) begin
        bpdc_rec_rd_t read;
        read = reads[cases[i].first_read+r];
        if (cases[i].preload && read.src == RSRC_RECORD) begin
          cases[i].copy[read.word] = read.data;
        end
      end
      for (int r = 0; r < cases[i].reads; r++) begin
        bpdc_rec_rd_t read;
        read = reads[cases[i].first_read+r];
        if (cases[i].preload && read.src == RSRC_ANCHOR) begin
          cases[i].copy[read.word] = read.data;
          if (read.poison) cases[i].preload_poison = 1'b1;
        end
      end
      for (int r = 0; r < cases[i].reads; r++) begin
        bpdc_rec_rd_t read;
        read = reads[cases[i].first_read+r];
        if (cases[i].preload && read.src == RSRC_RECORD && read.word == WordIdxW'(RecordWords - 1))
        begin
          read.job_last = 1'b1;
          kept.push_back(read);
          break;
        end
        kept.push_back(read);
      end
      cases[i].first_read = first;
      cases[i].reads      = kept.size() - first;
    end
    reads = kept;
  endtask

  // Hsiao code of each word of a copy row, from the unit's own encoder
  logic [DataW-1:0] encode_data[4];
  logic [CodeW-1:0] encode_code[4];

  for (genvar lane = 0; lane < 4; lane++) begin : g_encode
    bpdc_secded_enc u_enc (
        .data_i(encode_data[lane]),
        .code_o(encode_code[lane])
    );
  end

  // The copy of a case's stream, with the job's anchor as the tag in word
  // 15. A poisoned anchor gets two inverted bits in word 5.
  task automatic write_copy(input case_t job_case);
    logic [4*CodeW-1:0] row;
    int                 stream;
    stream = int'(job_case.job.stream);
    // A clean real-time record of the last job may still be written
    while (u_subst.u_copy.write_busy_q) @(negedge clk);
    @(negedge clk);
    for (int r = 0; r < 4; r++) begin
      for (int lane = 0; lane < 4; lane++) begin
        encode_data[lane] = (4 * r + lane == RecordWords - 1) ? DataW'(job_case.job.anchor)
                          : job_case.copy[4*r+lane];
      end
      #0.01;
      for (int lane = 0; lane < 4; lane++) row[lane*CodeW+:CodeW] = encode_code[lane];
      if (r == 1 && job_case.preload_poison) row[CodeW+:2] ^= 2'b11;
      u_subst.u_copy.u_copy_ram.mem_q[4*stream+r] = row;
    end
  endtask

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  int cycle;
  int max_cycles = 100_000;
  int out_case;
  int out_word;
  int anc_case;
  int issued;
  longint worst[bpdc_subst_e];
  string worst_case[bpdc_subst_e];
  int components[bpdc_subst_e];
  int code_events[bpdc_subst_e];
  int code_expected[bpdc_subst_e];
  int stray_errors;
  int rt_stalls;
  int reset_job = -1;
  int tie_components;
  longint tie_worst;
  int rt_words;

  bpdc_subst_e counted[4] = '{SUBST_HELD, SUBST_EXTRAP, SUBST_INTERP, SUBST_NODATA};

  // Backpressure schedule, changed every 1,024 cycles
  int sub_ready_pct = 100;
  int anc_ready_pct = 100;
  int rd_gap_pct = 0;

  function automatic logic chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic case_error(input int index, input string text);
    if (case_errors[index] < 4) $display("ERROR @%0d %s: %s", cycle, cases[index].name, text);
    case_errors[index]++;
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > max_cycles) begin
      $display("ERROR: watchdog at cycle %0d, %0d of %0d jobs out", cycle, out_case, cases.size());
      $display("0 passed, %0d failed", cases.size());
      $fatal(1, "watchdog");
    end
    if (cycle % FullRateCycles == 0) begin
      case ($urandom % 6)
        0, 1: sub_ready_pct = 100;
        2: sub_ready_pct = 50;
        3: sub_ready_pct = 90;
        4: sub_ready_pct = 10;
        default: sub_ready_pct = 0;
      endcase
      anc_ready_pct = ($urandom % 3 == 0) ? 40 : 100;
      rd_gap_pct    = ($urandom % 2 == 0) ? 0 : 30;
    end
  end

  always @(negedge clk) begin
    sub_ready <= chance(sub_ready_pct);
    anc_ready <= chance(anc_ready_pct);
  end

  // ===========================================================================
  // Output check
  // ===========================================================================

  function automatic real magnitude(input logic [63:0] data);
    real re;
    real im;
    re = real'(signed'(data[63:32]));
    im = real'(signed'(data[31:0]));
    return $sqrt(re * re + im * im);
  endfunction

  function automatic longint distance(input logic signed [31:0] observed,
                                      input logic signed [31:0] expected);
    longint difference;
    difference = longint'(observed) - longint'(expected);
    return difference < 0 ? -difference : difference;
  endfunction

  always @(posedge clk) begin
    case_t         want;
    logic   [63:0] expected;
    longint        error_re;
    longint        error_im;
    if (rst_n && sub_valid && sub_ready) begin
      if (out_case >= issued) begin
        $display("ERROR @%0d: output word %0d with no job outstanding", cycle, sub.word);
        stray_errors++;
      end else begin
        want     = cases[out_case];
        expected = want.expected[out_word];
        if (sub.word != WordIdxW'(out_word)) begin
          case_error(out_case, $sformatf("word index %0d, expected %0d", sub.word, out_word));
        end
        if (sub.job !== want.job) begin
          case_error(out_case, $sformatf("word %0d carries another job", out_word));
        end
        if (want.kind[out_word] == KIND_MAGNITUDE) begin
          error_re = longint'($rtoi($abs(magnitude(sub.data) - magnitude(expected)) + 0.5));
          tie_components++;
          if (error_re > tie_worst) tie_worst = error_re;
          if (error_re > Tolerance) begin
            case_error(out_case, $sformatf(
                       "word %0d phasor %h at a wrap tie, model %h, magnitude error %0d LSB",
                       out_word,
                       sub.data,
                       expected,
                       error_re
                       ));
          end
        end else if (want.kind[out_word] == KIND_PHASOR) begin
          error_re = distance(sub.data[63:32], expected[63:32]);
          error_im = distance(sub.data[31:0], expected[31:0]);
          components[want.code] += 2;
          if (error_re > worst[want.code] || error_im > worst[want.code]) begin
            worst[want.code]      = error_re > error_im ? error_re : error_im;
            worst_case[want.code] = $sformatf("%s word %0d", want.name, out_word);
          end
          if (error_re > Tolerance || error_im > Tolerance) begin
            case_error(out_case, $sformatf(
                       "word %0d phasor %h, model %h, error %0d and %0d LSB",
                       out_word,
                       sub.data,
                       expected,
                       error_re,
                       error_im
                       ));
          end
        end else if (sub.data !== expected) begin
          case_error(out_case, $sformatf("word %0d data %h, model %h", out_word, sub.data, expected
                     ));
        end
        if (out_word == RecordWords - 1) begin
          out_word = 0;
          out_case++;
        end else begin
          out_word++;
        end
      end
    end
  end

  always @(posedge clk) begin
    case_t want;
    if (rst_n && anc_valid && anc_ready) begin
      if (anc_case >= issued) begin
        $display("ERROR @%0d: completion with no job outstanding", cycle);
        stray_errors++;
      end else begin
        want = cases[anc_case];
        if (anc.settled !== want.job.settled || anc.stream !== want.job.stream ||
            anc.present !== want.job.present || anc.index !== want.job.index ||
            anc.clean !== want.clean) begin
          case_error(anc_case, $sformatf(
                     "completion settled %0d stream %0d present %0d index %0d clean %0d",
                     anc.settled,
                     anc.stream,
                     anc.present,
                     anc.index,
                     anc.clean
                     ));
        end
        anc_case++;
      end
    end
  end

  // The first window runs at full rate and holds only real-time jobs, which
  // must then take a word every cycle
  always @(posedge clk) begin
    if (rst_n && cycle < FullRateCycles && rd_valid && !rd.job.settled) begin
      if (rd_ready) rt_words++;
      else rt_stalls++;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (cnt_evt[CNT_SB_HELD]) code_events[SUBST_HELD]++;
      if (cnt_evt[CNT_SB_EXTRAP]) code_events[SUBST_EXTRAP]++;
      if (cnt_evt[CNT_SB_INTERP]) code_events[SUBST_INTERP]++;
      if (cnt_evt[CNT_SB_NODATA]) code_events[SUBST_NODATA]++;
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic drive_case(input int index);
    case_t job_case;
    job_case = cases[index];
    if (job_case.preload) write_copy(job_case);
    for (int r = 0; r < job_case.reads; r++) begin
      while (chance(
          rd_gap_pct
      )) begin
        rd_valid = 1'b0;
        @(negedge clk);
      end
      if (r == 0) begin
        cfg_glb.hold_mode = job_case.hold;
        issued++;
      end
      rd_valid = 1'b1;
      rd       = reads[job_case.first_read+r];
      do @(posedge clk); while (!rd_ready);
      @(negedge clk);
      rd_valid = 1'b0;

      // Hold mode counts only at the first word, so it is scrambled after it
      if (r == 0) cfg_glb.hold_mode = 1'($urandom);

      if (index == reset_job && r == ResetWord) begin
        reset_in_flight(index);
        return;
      end
    end
  endtask

  // A reset in the middle of a job drops it and every job not yet out. Their
  // counter pulses have been given, except the cut job's own.
  task automatic reset_in_flight(input int index);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    for (int k = out_case; k < issued; k++) dropped[k] = 1'b1;
    for (int k = anc_case; k < issued; k++) dropped[k] = 1'b1;
    $display("reset at cycle %0d in job %0d drops jobs %0d to %0d", cycle, index,
             anc_case < out_case ? anc_case : out_case, issued - 1);
    code_expected[cases[index].code]--;
    out_case = issued;
    out_word = 0;
    anc_case = issued;
    rst_n    = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    string       path;
    int          passed;
    int          failed;
    int          guard;
    bpdc_subst_e code;

    rst_n = 1'b0;
    path  = "subst_accuracy.txt";
    void'($value$plusargs("cases=%s", path));
    load(path);
    copy_anchors();
    max_cycles = 100 * reads.size() + 100_000;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("reset_job=%d", reset_job));
    $display("%0d jobs, %0d words from %s", cases.size(), reads.size(), path);
    foreach (cases[i]) code_expected[cases[i].code]++;
    worst[SUBST_EXTRAP]      = 0;
    worst[SUBST_INTERP]      = 0;
    worst_case[SUBST_EXTRAP] = "no case";
    worst_case[SUBST_INTERP] = "no case";
    components[SUBST_EXTRAP] = 0;
    components[SUBST_INTERP] = 0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    foreach (cases[i]) drive_case(i);

    guard = 0;
    while ((out_case < cases.size() || anc_case < cases.size()) && guard < DrainCycles) begin
      @(negedge clk);
      guard++;
    end
    repeat (20) @(negedge clk);

    // Counters
    foreach (counted[k]) begin
      code = counted[k];
      if (code_events[code] != code_expected[code]) begin
        $display("ERROR: %0d counter pulses of code %s, %0d jobs", code_events[code], code.name(),
                 code_expected[code]);
        stray_errors++;
      end
    end

    $display("full-rate window: %0d real-time words taken, %0d cycles held back", rt_words,
             rt_stalls);
    if (rt_stalls != 0) begin
      $display("ERROR: real-time words held back %0d cycles at full rate", rt_stalls);
      stray_errors++;
    end

    // Results
    foreach (cases[i]) begin
      if (dropped[i]) continue;
      if (i >= out_case || i >= anc_case) case_errors[i]++;
      if (case_errors[i] == 0) passed++;
      else failed++;
    end
    if (out_case < cases.size()) begin
      $display("ERROR: %0d of %0d jobs had no output", cases.size() - out_case, cases.size());
    end
    foreach (worst[c]) begin
      code = c;
      $display("worst phasor error, code %s: %0d LSB over %0d components (limit %0d) in %s",
               code.name(), worst[c], components[c], Tolerance, worst_case[c]);
    end
    if (tie_components != 0) begin
      $display("worst magnitude error at a wrap tie: %0d LSB over %0d phasors (limit %0d)",
               tie_worst, tie_components, Tolerance);
    end
    if (stray_errors != 0) failed++;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("substitution accuracy failed");
    $finish;
  end

endmodule
