// =============================================================================
// bpdc_subst.sv : substitution datapath
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_subst
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 512,
    parameter int unsigned NUM_PHASORS = 12
) (
    input logic          clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic          rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    // Only hold_mode is read
    /* verilator lint_off UNUSEDSIGNAL */
    input bpdc_cfg_glb_t cfg_glb_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Record words from the store
    input  logic         rd_valid_i,
    output logic         rd_ready_o,
    input  bpdc_rec_rd_t rd_i,

    // Output records
    output logic           sub_valid_o,
    input  logic           sub_ready_i,
    output bpdc_sub_word_t sub_o,

    // Job completions to the aligner
    output logic             anc_valid_o,
    input  logic             anc_ready_i,
    output bpdc_anchor_upd_t anc_o,

    output logic [NumCnt-1:0] cnt_evt_o,
    output logic [NumIrq-1:0] irq_evt_o
);

  localparam int unsigned Iters = 24;
  localparam int unsigned CordicW = 38;
  localparam int unsigned CordicFrac = 4;
  localparam int unsigned VectorLatency = Iters + 4;
  localparam int unsigned InterpLatency = 7;
  localparam int unsigned FrontLatency = VectorLatency + InterpLatency;
  localparam int unsigned DrainW = $clog2(FrontLatency + 1);
  localparam int unsigned OutDepth = 64;
  localparam int unsigned OutCntW = $clog2(OutDepth + 1);
  localparam int unsigned JobQueueDepth = 8;
  localparam int unsigned JobCreditW = $clog2(JobQueueDepth + 1);
  // Most records that the words of the pipeline and the output queue can
  // belong to, counting a part-emitted record and a part-sent one
  localparam int unsigned JobSpan = (OutDepth + 2 * (RecordWords - 1)) / RecordWords;
  localparam int unsigned BufAddrW = WordIdxW + 1;
  localparam logic [WordIdxW-1:0] LastWord = WordIdxW'(RecordWords - 1);
  localparam logic [WordIdxW-1:0] FirstPhasor = WordIdxW'(RecWordPh0);

  if (NUM_PHASORS < 4 || NUM_PHASORS > MaxPhasors) begin : g_bad_phasors
    $error("NUM_PHASORS out of range");
  end

  typedef struct packed {
    logic        slot;
    bpdc_subst_e code;
    logic        from_copy;
    bpdc_job_t   job;
  } desc_t;

  // ===========================================================================
  // Capture
  // ===========================================================================

  // Two job buffers. The record or anchor goes into buffer A, the later end
  // into buffer B. A poisoned record is overwritten in place by its anchor.
  logic             [1:0] busy_q;
  logic                   slot_in_q;
  logic                   first_q;
  logic                   hold_q;
  logic                   hold_job;
  logic                   anchor_clean_q;
  logic                   record_clean_q;
  logic                   theta_ok_q;
  logic                   span_ok_q;
  bpdc_rsrc_e             last_src_q;
  logic                   anc_full;
  logic                   anc_empty;
  logic                   job_full;
  logic                   job_empty;
  logic                   rd_take;
  logic                   job_end;
  bpdc_subst_e            code;
  logic                   record_ok;
  logic                   anchor_ok;
  logic                   next_ok;
  logic                   gap_ok;
  desc_t                  desc_in;
  bpdc_anchor_upd_t       anc_in;
  logic             [3:0] code_evt_q;
  logic                   theta_span;
  logic                   rot_span;
  logic                   span_ok;
  logic                   copy_used;
  logic                   copy_ok;

  assign rd_ready_o = !busy_q[slot_in_q] && (!rd_i.job_last || (!anc_full && !job_full));
  assign rd_take = rd_valid_i && rd_ready_o;
  assign job_end = rd_take && rd_i.job_last;
  assign hold_job = first_q ? cfg_glb_i.hold_mode : hold_q;

  // The code is decided at the job's last word, whose poison bit ends the
  // last record of the job. A real-time job that ends at its record takes
  // its anchor from the stream's copy.
  assign copy_used = (rd_i.src == RSRC_RECORD) && !rd_i.job.settled && rd_i.job.anchor_valid;
  assign record_ok = ((rd_i.src == RSRC_RECORD) && !rd_i.poison) || record_clean_q;
  assign anchor_ok = (rd_i.src == RSRC_ANCHOR) ? !rd_i.poison
                   : (anchor_clean_q || (copy_used && copy_ok));
  assign next_ok = (rd_i.src == RSRC_NEXT) && !rd_i.poison;
  assign gap_ok    = rd_i.job.next_valid && (rd_i.job.gap_len >= GapW'(2))
                  && (rd_i.job.gap_len <= GapW'(MaxGap)) && (rd_i.job.gap_pos != '0)
                  && (rd_i.job.gap_pos < rd_i.job.gap_len);

  always_comb begin
    if (record_ok) begin
      code = SUBST_NONE;
    end else if (rd_i.job.settled && anchor_ok && next_ok && gap_ok && span_ok_q) begin
      code = SUBST_INTERP;
    end else if (anchor_ok && (hold_job || !theta_ok_q)) begin
      code = SUBST_HELD;
    end else if (anchor_ok) begin
      code = SUBST_EXTRAP;
    end else begin
      code = SUBST_NODATA;
    end
  end

  always_comb begin
    desc_in.slot = slot_in_q;
    desc_in.code = code;
    desc_in.from_copy = copy_used && !record_ok;
    desc_in.job = rd_i.job;

    anc_in.settled = rd_i.job.settled;
    anc_in.stream = rd_i.job.stream;
    anc_in.present = rd_i.job.present;
    anc_in.index = rd_i.job.index;
    anc_in.clean = rd_i.job.present && record_ok;
  end

  // ===========================================================================
  // Job buffers
  // ===========================================================================

  logic                buf_re;
  logic [BufAddrW-1:0] buf_raddr;
  logic [   DataW-1:0] buf_a_rdata;
  logic [   DataW-1:0] buf_b_rdata;

  bpdc_ram_1r1w #(
      .DEPTH(2 * RecordWords),
      .WIDTH(DataW)
  ) u_buffer_a (
      .clk_i  (clk_i),
      .we_i   (rd_take && rd_i.src != RSRC_NEXT && !record_clean_q),
      .waddr_i({slot_in_q, rd_i.word}),
      .wdata_i(rd_i.data),
      .re_i   (buf_re),
      .raddr_i(buf_raddr),
      .rdata_o(buf_a_rdata)
  );

  bpdc_ram_1r1w #(
      .DEPTH(2 * RecordWords),
      .WIDTH(DataW)
  ) u_buffer_b (
      .clk_i  (clk_i),
      .we_i   (rd_take && rd_i.src == RSRC_NEXT),
      .waddr_i({slot_in_q, rd_i.word}),
      .wdata_i(rd_i.data),
      .re_i   (buf_re),
      .raddr_i(buf_raddr),
      .rdata_o(buf_b_rdata)
  );

  // ===========================================================================
  // Completed jobs and completions
  // ===========================================================================

  desc_t desc;
  logic desc_pop;
  // Both queues are read through full_o and empty_o
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] job_count;
  logic [1:0] anc_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bpdc_fifo_sync #(
      .WIDTH($bits(desc_t)),
      .DEPTH(2)
  ) u_job_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (job_end),
      .wdata_i(desc_in),
      .full_o (job_full),
      .pop_i  (desc_pop),
      .rdata_o(desc),
      .empty_o(job_empty),
      .count_o(job_count)
  );

  bpdc_fifo_sync #(
      .WIDTH($bits(bpdc_anchor_upd_t)),
      .DEPTH(2)
  ) u_anc_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (job_end),
      .wdata_i(anc_in),
      .full_o (anc_full),
      .pop_i  (anc_valid_o && anc_ready_i),
      .rdata_o(anc_o),
      .empty_o(anc_empty),
      .count_o(anc_count)
  );

  assign anc_valid_o = !anc_empty;

  // ===========================================================================
  // Emit
  // ===========================================================================

  // A word enters the pipeline only if the output queue will have its place,
  // because the pipeline never stalls. A real-time job waits until the last
  // settled word is past the settled front end, so the two never meet.
  logic [  WordIdxW-1:0] emit_word_q;
  logic [    DrainW-1:0] drain_q;
  logic [     OutCntW:0] in_flight_q;
  logic [   OutCntW-1:0] out_count;
  logic                  out_push;
  logic [JobCreditW-1:0] job_credit_q;
  logic                  job_credit_ok;
  logic                  job_take;
  logic                  job_return;
  logic                  context_push;
  logic                  emit;

  // A record's job takes a credit with its word 0 and returns it when the
  // record's last word leaves on sub_o, so the job queue of the output stage
  // never holds more jobs than it has places
  assign job_credit_ok = (job_credit_q != '0) || (emit_word_q != '0);
  assign job_take = emit && (emit_word_q == '0);
  assign job_return = sub_valid_o && sub_ready_i && (sub_o.word == LastWord);

  assign emit = !job_empty && ((32'(in_flight_q) + 32'(out_count)) < OutDepth)
             && (desc.job.settled || drain_q == '0) && job_credit_ok;
  assign buf_re = emit;
  assign buf_raddr = {desc.slot, emit_word_q};
  assign desc_pop = emit && (emit_word_q == LastWord);
  assign context_push = emit && desc.job.settled && (emit_word_q == FirstPhasor);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      busy_q         <= '0;
      slot_in_q      <= 1'b0;
      first_q        <= 1'b1;
      hold_q         <= 1'b0;
      anchor_clean_q <= 1'b0;
      record_clean_q <= 1'b0;
      theta_ok_q     <= 1'b0;
      span_ok_q      <= 1'b0;
      last_src_q     <= RSRC_NONE;
      emit_word_q    <= '0;
      job_credit_q   <= JobCreditW'(JobQueueDepth);
      drain_q        <= '0;
      in_flight_q    <= '0;
      code_evt_q     <= '0;
    end else begin
      if (job_end) begin
        busy_q[slot_in_q] <= 1'b1;
        slot_in_q         <= !slot_in_q;
      end
      if (desc_pop) begin
        busy_q[desc.slot] <= 1'b0;
      end

      if (rd_take) begin
        first_q    <= rd_i.job_last;
        last_src_q <= rd_i.src;
        if (first_q) begin
          hold_q <= cfg_glb_i.hold_mode;
        end
      end

      if (job_end) begin
        anchor_clean_q <= 1'b0;
        record_clean_q <= 1'b0;
        theta_ok_q     <= 1'b0;
        span_ok_q      <= 1'b0;
      end else begin
        // Records that follow a clean record are taken and ignored
        if (rd_take && rd_i.src == RSRC_RECORD && rd_i.word == LastWord) begin
          record_clean_q <= !rd_i.poison;
        end
        if (rd_take && rd_i.src == RSRC_ANCHOR && rd_i.word == LastWord) begin
          anchor_clean_q <= !rd_i.poison;
        end
        if (theta_span) begin
          theta_ok_q <= span_ok;
        end
        if (rot_span) begin
          span_ok_q <= span_ok;
        end
      end

      if (emit) begin
        emit_word_q <= emit_word_q + WordIdxW'(1);
      end
      job_credit_q <= job_credit_q - JobCreditW'(job_take) + JobCreditW'(job_return);
      if (emit && desc.job.settled) begin
        drain_q <= DrainW'(FrontLatency);
      end else if (drain_q != '0) begin
        drain_q <= drain_q - DrainW'(1);
      end
      in_flight_q <= in_flight_q + (OutCntW + 1)'(emit) - (OutCntW + 1)'(out_push);

      code_evt_q  <= '0;
      if (job_end) begin
        unique case (code)
          SUBST_HELD: code_evt_q[0] <= 1'b1;
          SUBST_EXTRAP: code_evt_q[1] <= 1'b1;
          SUBST_INTERP: code_evt_q[2] <= 1'b1;
          SUBST_NODATA: code_evt_q[3] <= 1'b1;
          default: ;
        endcase
      end
    end
  end

  // ===========================================================================
  // Real-time anchors
  // ===========================================================================

  logic                       copy_angle;
  bpdc_rec_time_t             copy_time;
  logic signed    [     31:0] copy_freq;
  bpdc_rec_time_t             copy_slot;
  logic           [DataW-1:0] copy_data;
  logic                       copy_corrected;
  logic                       copy_uncorrectable;

  bpdc_subst_copy #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_copy (
      .clk_i          (clk_i),
      .rst_n_i        (rst_n_i),
      .take_i         (rd_take),
      .first_i        (first_q),
      .slot_i         (slot_in_q),
      .rd_i           (rd_i),
      .clean_i        (record_ok),
      .angle_valid_o  (copy_angle),
      .anchor_time_o  (copy_time),
      .anchor_freq_o  (copy_freq),
      .slot_time_o    (copy_slot),
      .copy_ok_o      (copy_ok),
      .used_i         (job_end && desc_in.from_copy),
      .corrected_o    (copy_corrected),
      .uncorrectable_o(copy_uncorrectable),
      .emit_i         (buf_re),
      .emit_slot_i    (desc.slot),
      .emit_word_i    (emit_word_q),
      .anchor_o       (copy_data)
  );

  // ===========================================================================
  // Angle products
  // ===========================================================================

  logic [31:0] theta;
  logic [31:0] rot;
  logic [31:0] weighted_rot;

  bpdc_subst_issue u_issue (
      .clk_i         (clk_i),
      .rst_n_i       (rst_n_i),
      .take_i        (rd_take),
      .rd_i          (rd_i),
      .slot_i        (slot_in_q),
      .copy_valid_i  (copy_angle),
      .copy_time_i   (copy_time),
      .copy_freq_i   (copy_freq),
      .copy_slot_i   (copy_slot),
      .theta_span_o  (theta_span),
      .rot_span_o    (rot_span),
      .span_ok_o     (span_ok),
      .read_slot_i   (desc.slot),
      .first_phasor_i(emit && emit_word_q == FirstPhasor),
      .theta_o       (theta),
      .rot_o         (rot),
      .weighted_rot_o(weighted_rot)
  );

  // ===========================================================================
  // Word rewrite
  // ===========================================================================

  logic                       emit_valid_q;
  logic                       emit_copy_q;
  logic        [   DataW-1:0] emit_data_a;
  bpdc_subst_e                emit_code_q;
  logic        [WordIdxW-1:0] emit_index_q;
  bpdc_job_t                  emit_job_q;
  logic        [        31:0] emit_theta_q;
  logic                       entry_valid;
  logic                       entry_settled;
  logic                       entry_compute;
  logic        [WordIdxW-1:0] entry_word;
  logic        [   DataW-1:0] entry_data;
  logic        [   DataW-1:0] entry_data_b;
  logic        [        31:0] entry_theta;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      emit_valid_q <= 1'b0;
    end else begin
      emit_valid_q <= emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      emit_copy_q  <= desc.from_copy;
      emit_code_q  <= desc.code;
      emit_index_q <= emit_word_q;
      emit_job_q   <= desc.job;
      emit_theta_q <= theta;
    end
  end

  assign emit_data_a = emit_copy_q ? copy_data : buf_a_rdata;

  bpdc_subst_fill #(
      .NUM_PHASORS(NUM_PHASORS)
  ) u_fill (
      .clk_i    (clk_i),
      .rst_n_i  (rst_n_i),
      .valid_i  (emit_valid_q),
      .code_i   (emit_code_q),
      .word_i   (emit_index_q),
      .job_i    (emit_job_q),
      .theta_i  (emit_theta_q),
      .data_a_i (emit_data_a),
      .data_b_i (buf_b_rdata),
      .valid_o  (entry_valid),
      .settled_o(entry_settled),
      .compute_o(entry_compute),
      .word_o   (entry_word),
      .data_o   (entry_data),
      .data_b_o (entry_data_b),
      .theta_o  (entry_theta)
  );

  // ===========================================================================
  // Settled front end
  // ===========================================================================

  logic                       front_valid;
  logic                       front_bypass;
  logic        [   DataW-1:0] front_data;
  logic signed [ CordicW-1:0] front_mag;
  logic        [        31:0] front_angle;
  logic        [WordIdxW-1:0] front_word;

  bpdc_subst_front #(
      .ITERS(Iters),
      .WIDTH(CordicW),
      .FRAC (CordicFrac)
  ) u_front (
      .clk_i         (clk_i),
      .rst_n_i       (rst_n_i),
      .valid_i       (entry_valid && entry_settled),
      .compute_i     (entry_compute),
      .word_i        (entry_word),
      .data_i        (entry_data),
      .data_b_i      (entry_data_b),
      .push_i        (context_push),
      .interp_i      (desc.code == SUBST_INTERP),
      .gap_len_i     (desc.job.gap_len),
      .gap_pos_i     (desc.job.gap_pos),
      .theta_i       (theta),
      .rot_i         (rot),
      .weighted_rot_i(weighted_rot),
      .valid_o       (front_valid),
      .bypass_o      (front_bypass),
      .data_o        (front_data),
      .mag_o         (front_mag),
      .angle_o       (front_angle),
      .word_o        (front_word)
  );

  // ===========================================================================
  // Rotation and output
  // ===========================================================================

  bpdc_subst_out #(
      .ITERS    (Iters),
      .WIDTH    (CordicW),
      .FRAC     (CordicFrac),
      .OUT_DEPTH(OutDepth),
      .JOB_DEPTH(JobQueueDepth)
  ) u_out (
      .clk_i          (clk_i),
      .rst_n_i        (rst_n_i),
      .front_valid_i  (front_valid),
      .front_bypass_i (front_bypass),
      .front_data_i   (front_data),
      .front_mag_i    (front_mag),
      .front_angle_i  (front_angle),
      .front_word_i   (front_word),
      .entry_valid_i  (entry_valid),
      .entry_settled_i(entry_settled),
      .entry_compute_i(entry_compute),
      .entry_word_i   (entry_word),
      .entry_data_i   (entry_data),
      .entry_theta_i  (entry_theta),
      .job_push_i     (job_take),
      .job_i          (desc.job),
      .out_push_o     (out_push),
      .out_count_o    (out_count),
      .sub_valid_o    (sub_valid_o),
      .sub_ready_i    (sub_ready_i),
      .sub_o          (sub_o)
  );

  always_comb begin
    cnt_evt_o                   = '0;
    cnt_evt_o[CNT_SB_HELD]      = code_evt_q[0];
    cnt_evt_o[CNT_SB_EXTRAP]    = code_evt_q[1];
    cnt_evt_o[CNT_SB_INTERP]    = code_evt_q[2];
    cnt_evt_o[CNT_SB_NODATA]    = code_evt_q[3];
    cnt_evt_o[CNT_SB_CORRECTED] = copy_corrected;
    cnt_evt_o[CNT_SB_POISON]    = copy_uncorrectable;

    irq_evt_o                   = '0;
    irq_evt_o[IRQ_POISON]       = copy_uncorrectable;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_HANDSHAKE(a_anc_hs, anc_valid_o, anc_ready_i, anc_o, clk_i, rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_rd_hs, rd_valid_i, rd_ready_o, rd_i, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_job_room, job_end, job_full, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_anc_room, job_end, anc_full, clk_i, rst_n_i)
  // Each record in flight holds 16 of the words counted against the output
  // queue, less the words it has not emitted yet or has already sent, which
  // bounds the jobs in flight by JobSpan
  `BPDC_ASSERT(
      a_job_words,
      32'(RecordWords) * (JobQueueDepth - 32'(job_credit_q)) == 32'(in_flight_q) + 32'(out_count) + 32'(sub_o.word) + 32'(RecordWords) * 32'(emit_word_q != '0) - 32'(emit_word_q),
      clk_i, rst_n_i)
  `BPDC_ASSERT(a_job_span, JobQueueDepth - 32'(job_credit_q) <= JobSpan, clk_i, rst_n_i)
  `BPDC_ASSERT(a_job_return, job_return |-> 32'(job_credit_q) < JobQueueDepth, clk_i, rst_n_i)
  `BPDC_ASSERT(a_desc_slot_busy, job_empty || busy_q[desc.slot], clk_i, rst_n_i)
  `BPDC_ASSERT(a_job_last_on_end, !(rd_take && rd_i.job_last) || rd_i.word == LastWord, clk_i,
               rst_n_i)
  `BPDC_ASSERT(
      a_source_order,
      !rd_take || first_q || rd_i.word != '0 || (rd_i.src == RSRC_ANCHOR && last_src_q == RSRC_RECORD) || (rd_i.src == RSRC_NEXT && last_src_q != RSRC_NEXT),
      clk_i, rst_n_i)
  `BPDC_ASSERT(a_source_steady, !rd_take || rd_i.word == '0 || rd_i.src == last_src_q, clk_i,
               rst_n_i)
  // A real-time job with a present record and an anchor ends at its record,
  // clean or poisoned, because a poisoned one is replaced from the copy
  `BPDC_ASSERT(
      a_copy_job_ends,
      !(rd_take && !rd_i.job.settled && rd_i.job.present && rd_i.job.anchor_valid) || (rd_i.src == RSRC_RECORD && (rd_i.word != LastWord || rd_i.job_last)),
      clk_i, rst_n_i)
  `BPDC_ASSERT(a_rd_known, !rd_valid_i || !$isunknown(rd_i), clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_valid_known, {sub_valid_o, anc_valid_o, rd_ready_o}, clk_i, rst_n_i)
  `BPDC_ASSERT(a_no_reread, !(job_end && rd_i.src == RSRC_ANCHOR && last_src_q == RSRC_RECORD),
               clk_i, rst_n_i)
  `BPDC_COVER(c_copy_used, job_end && desc_in.from_copy && code != SUBST_NODATA, clk_i, rst_n_i)
  `BPDC_COVER(c_interp, job_end && code == SUBST_INTERP, clk_i, rst_n_i)
  `BPDC_COVER(c_both_busy, busy_q == 2'b11, clk_i, rst_n_i)
  `BPDC_COVER(c_drain_wait, !job_empty && !desc.job.settled && drain_q != '0, clk_i, rst_n_i)

endmodule
