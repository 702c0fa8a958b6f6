// =============================================================================
// bpdc_subst.sv : substitution datapath
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_subst
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_PHASORS = 12
) (
    input logic          clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic          rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    // Hold mode picks hold over extrapolation, and hold is the only method built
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

    output logic [NumCnt-1:0] cnt_evt_o
);

  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCntW = $clog2(OutDepth + 1);
  localparam int unsigned BufAddrW = WordIdxW + 1;
  localparam logic [WordIdxW-1:0] LastWord = WordIdxW'(RecordWords - 1);

  if (NUM_PHASORS < 4 || NUM_PHASORS > MaxPhasors) begin : g_bad_phasors
    $error("NUM_PHASORS out of range");
  end

  typedef struct packed {
    logic        slot;
    bpdc_subst_e code;
    bpdc_job_t   job;
  } desc_t;

  // ===========================================================================
  // Capture
  // ===========================================================================

  // Two record slots. The store's words fill one while the other is sent. A
  // poisoned present record is overwritten in place by the anchor that
  // follows it in the same job.
  logic             [1:0] busy_q;
  logic                   slot_in_q;
  logic                   reread_q;
  logic                   anc_full;
  logic                   anc_empty;
  logic                   desc_full;
  logic                   desc_empty;
  logic                   rd_take;
  logic                   record_end;
  logic                   job_end;
  bpdc_subst_e            code;
  logic                   clean;
  desc_t                  desc_in;
  bpdc_anchor_upd_t       anc_in;
  logic                   held_q;
  logic                   nodata_q;

  assign rd_ready_o = !busy_q[slot_in_q] && (!rd_i.job_last || (!anc_full && !desc_full));
  assign rd_take    = rd_valid_i && rd_ready_o;
  assign record_end = rd_take && (rd_i.word == LastWord);
  assign job_end    = record_end && rd_i.job_last;

  always_comb begin
    if (rd_i.poison || rd_i.src == RSRC_NONE) begin
      code = SUBST_NODATA;
    end else if (rd_i.src == RSRC_ANCHOR) begin
      code = SUBST_HELD;
    end else begin
      code = SUBST_NONE;
    end
  end

  assign clean = rd_i.job.present && !reread_q && (rd_i.src == RSRC_RECORD) && !rd_i.poison;

  always_comb begin
    desc_in.slot = slot_in_q;
    desc_in.code = code;
    desc_in.job = rd_i.job;

    anc_in.settled = rd_i.job.settled;
    anc_in.stream = rd_i.job.stream;
    anc_in.present = rd_i.job.present;
    anc_in.index = rd_i.job.index;
    anc_in.clean = clean;
  end

  // ===========================================================================
  // Record buffer
  // ===========================================================================

  logic                buf_re;
  logic [BufAddrW-1:0] buf_raddr;
  logic [   DataW-1:0] buf_rdata;

  bpdc_ram_1r1w #(
      .DEPTH(2 * RecordWords),
      .WIDTH(DataW)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (rd_take),
      .waddr_i({slot_in_q, rd_i.word}),
      .wdata_i(rd_i.data),
      .re_i   (buf_re),
      .raddr_i(buf_raddr),
      .rdata_o(buf_rdata)
  );

  // ===========================================================================
  // Completed jobs
  // ===========================================================================

  desc_t desc;
  logic desc_pop;
  // Both queues are read through full_o and empty_o
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] desc_count;
  logic [1:0] anc_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bpdc_fifo_sync #(
      .WIDTH($bits(desc_t)),
      .DEPTH(2)
  ) u_desc_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (job_end),
      .wdata_i(desc_in),
      .full_o (desc_full),
      .pop_i  (desc_pop),
      .rdata_o(desc),
      .empty_o(desc_empty),
      .count_o(desc_count)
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

  logic           [WordIdxW-1:0] out_word_q;
  logic                          stage_valid_q;
  bpdc_subst_e                   stage_code_q;
  logic           [WordIdxW-1:0] stage_word_q;
  bpdc_job_t                     stage_job_q;
  logic                          fill_valid;
  bpdc_sub_word_t                fill_word;
  logic           [ OutCntW-1:0] out_count;
  logic                          out_full;
  logic                          out_empty;

  // Words in the read and fill stages hold places in the output queue, so
  // the queue never refuses a push.
  assign buf_re = !desc_empty && (32'(out_count) + 32'(stage_valid_q) + 32'(fill_valid) < OutDepth);
  assign buf_raddr = {desc.slot, out_word_q};
  assign desc_pop = buf_re && (out_word_q == LastWord);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      busy_q        <= '0;
      slot_in_q     <= 1'b0;
      reread_q      <= 1'b0;
      out_word_q    <= '0;
      stage_valid_q <= 1'b0;
      held_q        <= 1'b0;
      nodata_q      <= 1'b0;
    end else begin
      if (job_end) begin
        busy_q[slot_in_q] <= 1'b1;
        slot_in_q         <= !slot_in_q;
      end
      if (desc_pop) begin
        busy_q[desc.slot] <= 1'b0;
      end

      if (job_end) begin
        reread_q <= 1'b0;
      end else if (record_end) begin
        reread_q <= 1'b1;
      end

      if (buf_re) begin
        out_word_q <= out_word_q + WordIdxW'(1);
      end
      stage_valid_q <= buf_re;

      held_q <= job_end && (code == SUBST_HELD);
      nodata_q <= job_end && (code == SUBST_NODATA);
    end
  end

  always_ff @(posedge clk_i) begin
    if (buf_re) begin
      stage_code_q <= desc.code;
      stage_word_q <= out_word_q;
      stage_job_q  <= desc.job;
    end
  end

  // Extrapolation and interpolation will join here as longer fill pipelines.
  // The output queue credit above must then count each of their stages.
  bpdc_subst_fill u_fill (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .valid_i(stage_valid_q),
      .code_i (stage_code_q),
      .word_i (stage_word_q),
      .data_i (buf_rdata),
      .job_i  (stage_job_q),
      .valid_o(fill_valid),
      .word_o (fill_word)
  );

  bpdc_fifo_sync #(
      .WIDTH($bits(bpdc_sub_word_t)),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (fill_valid),
      .wdata_i(fill_word),
      .full_o (out_full),
      .pop_i  (sub_valid_o && sub_ready_i),
      .rdata_o(sub_o),
      .empty_o(out_empty),
      .count_o(out_count)
  );

  assign sub_valid_o = !out_empty;

  always_comb begin
    cnt_evt_o                = '0;
    cnt_evt_o[CNT_SB_HELD]   = held_q;
    cnt_evt_o[CNT_SB_NODATA] = nodata_q;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_HANDSHAKE(a_sub_hs, sub_valid_o, sub_ready_i, sub_o, clk_i, rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_anc_hs, anc_valid_o, anc_ready_i, anc_o, clk_i, rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_rd_hs, rd_valid_i, rd_ready_o, rd_i, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_out_room, fill_valid, out_full, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_desc_room, job_end, desc_full, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_anc_room, job_end, anc_full, clk_i, rst_n_i)
  `BPDC_ASSERT(a_desc_slot_busy, desc_empty || busy_q[desc.slot], clk_i, rst_n_i)
  `BPDC_ASSERT(a_job_last_on_end, !(rd_take && rd_i.job_last) || rd_i.word == LastWord, clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_reread_is_anchor, !(rd_take && reread_q) || rd_i.src == RSRC_ANCHOR, clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_rd_known, !rd_valid_i || !$isunknown(rd_i), clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_valid_known, {sub_valid_o, anc_valid_o, rd_ready_o}, clk_i, rst_n_i)
  `BPDC_COVER(c_reread, job_end && reread_q, clk_i, rst_n_i)
  `BPDC_COVER(c_both_busy, busy_q == 2'b11, clk_i, rst_n_i)

endmodule
