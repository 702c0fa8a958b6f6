// =============================================================================
// bpdc_subst_out.sv : output rotation and record word queue
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_subst_out
  import bpdc_pkg::*;
#(
    parameter  int unsigned ITERS     = 24,
    parameter  int unsigned WIDTH     = 38,
    parameter  int unsigned FRAC      = 4,
    parameter  int unsigned OUT_DEPTH = 64,
    parameter  int unsigned JOB_DEPTH = 8,
    localparam int unsigned OutCntW   = $clog2(OUT_DEPTH + 1)
) (
    input logic clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n_i,
    /* verilator lint_on SYNCASYNCNET */

    // Settled words from the front end, to be rotated with double gain
    input logic                       front_valid_i,
    input logic                       front_bypass_i,
    input logic        [   DataW-1:0] front_data_i,
    input logic signed [   WIDTH-1:0] front_mag_i,
    input logic        [        31:0] front_angle_i,
    input logic        [WordIdxW-1:0] front_word_i,

    // Rewritten words, of which the real-time ones go straight to rotation
    input logic                entry_valid_i,
    input logic                entry_settled_i,
    input logic                entry_compute_i,
    input logic [WordIdxW-1:0] entry_word_i,
    input logic [   DataW-1:0] entry_data_i,
    input logic [        31:0] entry_theta_i,

    // Job of each record, pushed with its word 0
    input logic      job_push_i,
    input bpdc_job_t job_i,

    output logic               out_push_o,
    output logic [OutCntW-1:0] out_count_o,

    output logic           sub_valid_o,
    input  logic           sub_ready_i,
    output bpdc_sub_word_t sub_o
);

  localparam logic [WordIdxW-1:0] LastWord = WordIdxW'(RecordWords - 1);

  // ===========================================================================
  // Rotation
  // ===========================================================================

  logic                       back_valid;
  logic                       back_bypass;
  logic        [   DataW-1:0] back_data;
  logic signed [   WIDTH-1:0] back_x;
  logic signed [   WIDTH-1:0] back_y;
  logic        [        31:0] back_angle;
  logic                       back_double;
  logic        [WordIdxW-1:0] back_word;
  logic        [   DataW-1:0] out_data;
  logic        [WordIdxW-1:0] out_word;
  logic        [WordIdxW-1:0] out_index_q;
  logic                       out_full;
  logic                       out_empty;
  logic                       jobs_empty;
  logic                       jobs_full;
  logic                       sub_take;
  logic                       direct_in;

  assign direct_in = entry_valid_i && !entry_settled_i;

  always_comb begin
    if (front_valid_i) begin
      back_valid  = 1'b1;
      back_bypass = front_bypass_i;
      back_data   = front_data_i;
      back_x      = front_mag_i;
      back_y      = '0;
      back_angle  = front_angle_i;
      back_double = 1'b1;
      back_word   = front_word_i;
    end else begin
      back_valid  = direct_in;
      back_bypass = !entry_compute_i;
      back_data   = entry_data_i;
      back_x      = WIDTH'(signed'(entry_data_i[63:32])) <<< FRAC;
      back_y      = WIDTH'(signed'(entry_data_i[31:0])) <<< FRAC;
      back_angle  = entry_theta_i;
      back_double = 1'b0;
      back_word   = entry_word_i;
    end
  end

  bpdc_subst_back #(
      .ITERS (ITERS),
      .WIDTH (WIDTH),
      .FRAC  (FRAC),
      .SIDE_W(WordIdxW)
  ) u_back (
      .clk_i        (clk_i),
      .rst_n_i      (rst_n_i),
      .valid_i      (back_valid),
      .bypass_i     (back_bypass),
      .data_i       (back_data),
      .x_i          (back_x),
      .y_i          (back_y),
      .angle_i      (back_angle),
      .double_gain_i(back_double),
      .side_i       (back_word),
      .valid_o      (out_push_o),
      .data_o       (out_data),
      .side_o       (out_word)
  );

  // ===========================================================================
  // Output queues
  // ===========================================================================

  bpdc_fifo_sync #(
      .WIDTH(DataW),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (out_push_o),
      .wdata_i(out_data),
      .full_o (out_full),
      .pop_i  (sub_take),
      .rdata_o(sub_o.data),
      .empty_o(out_empty),
      .count_o(out_count_o)
  );

  // Jobs leave the queue below when their word 15 leaves on sub_o. Its head
  // is held in a register, so sub_o.job leaves a flop towards the output
  // builder.
  bpdc_fifo_sync #(
      .WIDTH ($bits(bpdc_job_t)),
      .DEPTH (JOB_DEPTH),
      .HEAD_Q(1'b1)
  ) u_out_jobs (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (job_push_i),
      .wdata_i(job_i),
      .full_o (jobs_full),
      .pop_i  (sub_take && out_index_q == LastWord),
      .rdata_o(sub_o.job),
      .empty_o(jobs_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign sub_valid_o = !out_empty;
  assign sub_take    = sub_valid_o && sub_ready_i;
  assign sub_o.word  = out_index_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      out_index_q <= '0;
    end else if (sub_take) begin
      out_index_q <= out_index_q + WordIdxW'(1);
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  logic out_word_q_valid;
  logic [WordIdxW-1:0] out_word_next_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      out_word_next_q <= '0;
    end else if (out_push_o) begin
      out_word_next_q <= out_word + WordIdxW'(1);
    end
  end

  assign out_word_q_valid = !out_push_o || (out_word == out_word_next_q);

  `BPDC_ASSERT_HANDSHAKE(a_sub_hs, sub_valid_o, sub_ready_i, sub_o, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_out_room, out_push_o, out_full, clk_i, rst_n_i)
  `BPDC_ASSERT(a_back_one_source, !(front_valid_i && direct_in), clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_jobs_room, job_push_i, jobs_full, clk_i, rst_n_i)
  `BPDC_ASSERT(a_jobs_ready, !sub_valid_o || !jobs_empty, clk_i, rst_n_i)
  `BPDC_ASSERT(a_words_in_order, out_word_q_valid, clk_i, rst_n_i)

endmodule
