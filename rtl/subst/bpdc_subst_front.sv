// =============================================================================
// bpdc_subst_front.sv : polar form and interpolation of settled words
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_subst_front
  import bpdc_pkg::*;
#(
    parameter int unsigned ITERS = 24,
    parameter int unsigned WIDTH = 38,
    parameter int unsigned FRAC  = 4
) (
    input logic clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n_i,
    /* verilator lint_on SYNCASYNCNET */

    // Settled words, the anchor's in data_i and the later end's in data_b_i
    input logic                valid_i,
    input logic                compute_i,
    input logic [WordIdxW-1:0] word_i,
    input logic [   DataW-1:0] data_i,
    input logic [   DataW-1:0] data_b_i,

    // Job context, pushed when the job's first phasor enters
    input logic            push_i,
    input logic            interp_i,
    input logic [GapW-1:0] gap_len_i,
    input logic [GapW-1:0] gap_pos_i,
    input logic [    31:0] theta_i,
    input logic [    31:0] rot_i,
    input logic [    31:0] weighted_rot_i,

    output logic                       valid_o,
    output logic                       bypass_o,
    output logic        [   DataW-1:0] data_o,
    output logic signed [   WIDTH-1:0] mag_o,
    output logic        [        31:0] angle_o,
    output logic        [WordIdxW-1:0] word_o
);

  localparam int unsigned ContextDepth = 4;
  localparam logic [WordIdxW-1:0] LastWord = WordIdxW'(RecordWords - 1);

  typedef struct packed {
    logic        interp;
    logic [31:0] weight;
    logic [31:0] theta;
    logic [31:0] rot;
    logic [31:0] weighted_rot;
  } context_t;

  // j / n as a 32-bit fraction, rounded
  function automatic logic [31:0] weight_of(input logic [GapW-1:0] gap_len,
                                            input logic [GapW-1:0] gap_pos);
    unique case ({
      gap_len, gap_pos
    })
      {4'd2, 4'd1} : return 32'h80000000;
      {4'd3, 4'd1} : return 32'h55555555;
      {4'd3, 4'd2} : return 32'haaaaaaab;
      {4'd4, 4'd1} : return 32'h40000000;
      {4'd4, 4'd2} : return 32'h80000000;
      {4'd4, 4'd3} : return 32'hc0000000;
      {4'd5, 4'd1} : return 32'h33333333;
      {4'd5, 4'd2} : return 32'h66666666;
      {4'd5, 4'd3} : return 32'h9999999a;
      {4'd5, 4'd4} : return 32'hcccccccd;
      {4'd6, 4'd1} : return 32'h2aaaaaab;
      {4'd6, 4'd2} : return 32'h55555555;
      {4'd6, 4'd3} : return 32'h80000000;
      {4'd6, 4'd4} : return 32'haaaaaaab;
      {4'd6, 4'd5} : return 32'hd5555555;
      {4'd7, 4'd1} : return 32'h24924925;
      {4'd7, 4'd2} : return 32'h49249249;
      {4'd7, 4'd3} : return 32'h6db6db6e;
      {4'd7, 4'd4} : return 32'h92492492;
      {4'd7, 4'd5} : return 32'hb6db6db7;
      {4'd7, 4'd6} : return 32'hdb6db6db;
      {4'd8, 4'd1} : return 32'h20000000;
      {4'd8, 4'd2} : return 32'h40000000;
      {4'd8, 4'd3} : return 32'h60000000;
      {4'd8, 4'd4} : return 32'h80000000;
      {4'd8, 4'd5} : return 32'ha0000000;
      {4'd8, 4'd6} : return 32'hc0000000;
      {4'd8, 4'd7} : return 32'he0000000;
      {4'd9, 4'd1} : return 32'h1c71c71c;
      {4'd9, 4'd2} : return 32'h38e38e39;
      {4'd9, 4'd3} : return 32'h55555555;
      {4'd9, 4'd4} : return 32'h71c71c72;
      {4'd9, 4'd5} : return 32'h8e38e38e;
      {4'd9, 4'd6} : return 32'haaaaaaab;
      {4'd9, 4'd7} : return 32'hc71c71c7;
      {4'd9, 4'd8} : return 32'he38e38e4;
      default: return '0;
    endcase
  endfunction

  // ===========================================================================
  // Polar form of both ends
  // ===========================================================================

  logic                       vec_a_valid;
  logic                       vec_a_bypass;
  logic        [   DataW-1:0] vec_a_data;
  logic signed [   WIDTH-1:0] vec_a_mag;
  logic        [        31:0] vec_a_angle;
  logic        [WordIdxW-1:0] vec_a_word;
  // Only the magnitude and angle of the later end are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       vec_b_valid;
  logic                       vec_b_bypass;
  logic        [   DataW-1:0] vec_b_data;
  logic        [WordIdxW-1:0] vec_b_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [   WIDTH-1:0] vec_b_mag;
  logic        [        31:0] vec_b_angle;

  bpdc_subst_vector #(
      .ITERS (ITERS),
      .WIDTH (WIDTH),
      .FRAC  (FRAC),
      .SIDE_W(WordIdxW)
  ) u_vector_a (
      .clk_i      (clk_i),
      .rst_n_i    (rst_n_i),
      .valid_i    (valid_i),
      .bypass_i   (!compute_i),
      .data_i     (data_i),
      .side_i     (word_i),
      .valid_o    (vec_a_valid),
      .bypass_o   (vec_a_bypass),
      .data_o     (vec_a_data),
      .magnitude_o(vec_a_mag),
      .angle_o    (vec_a_angle),
      .side_o     (vec_a_word)
  );

  bpdc_subst_vector #(
      .ITERS (ITERS),
      .WIDTH (WIDTH),
      .FRAC  (FRAC),
      .SIDE_W(WordIdxW)
  ) u_vector_b (
      .clk_i      (clk_i),
      .rst_n_i    (rst_n_i),
      .valid_i    (valid_i),
      .bypass_i   (!compute_i),
      .data_i     (data_b_i),
      .side_i     (word_i),
      .valid_o    (vec_b_valid),
      .bypass_o   (vec_b_bypass),
      .data_o     (vec_b_data),
      .magnitude_o(vec_b_mag),
      .angle_o    (vec_b_angle),
      .side_o     (vec_b_word)
  );

  // ===========================================================================
  // Job context
  // ===========================================================================

  // The context is read while the job's words leave the vectoring CORDICs and
  // popped with its word 15. Its head is held in a register, so the
  // interpolation starts from a flop.
  context_t context_in;
  context_t job_context;
  logic     context_full;
  logic     context_empty;
  logic     context_pop;

  always_comb begin
    context_in.interp       = interp_i;
    context_in.weight       = weight_of(gap_len_i, gap_pos_i);
    context_in.theta        = theta_i;
    context_in.rot          = rot_i;
    context_in.weighted_rot = weighted_rot_i;
  end

  bpdc_fifo_sync #(
      .WIDTH ($bits(context_t)),
      .DEPTH (ContextDepth),
      .HEAD_Q(1'b1)
  ) u_context_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (push_i),
      .wdata_i(context_in),
      .full_o (context_full),
      .pop_i  (context_pop),
      .rdata_o(job_context),
      .empty_o(context_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign context_pop = vec_a_valid && (vec_a_word == LastWord);

  // ===========================================================================
  // Interpolation
  // ===========================================================================

  bpdc_subst_interp #(
      .WIDTH (WIDTH),
      .SIDE_W(WordIdxW)
  ) u_interp (
      .clk_i         (clk_i),
      .rst_n_i       (rst_n_i),
      .valid_i       (vec_a_valid),
      .bypass_i      (vec_a_bypass),
      .data_i        (vec_a_data),
      .mag_a_i       (vec_a_mag),
      .angle_a_i     (vec_a_angle),
      .mag_b_i       (vec_b_mag),
      .angle_b_i     (vec_b_angle),
      .side_i        (vec_a_word),
      .interp_i      (job_context.interp),
      .weight_i      (job_context.weight),
      .theta_i       (job_context.theta),
      .rot_i         (job_context.rot),
      .weighted_rot_i(job_context.weighted_rot),
      .valid_o       (valid_o),
      .bypass_o      (bypass_o),
      .data_o        (data_o),
      .mag_o         (mag_o),
      .angle_o       (angle_o),
      .side_o        (word_o)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_NO_OVERFLOW(a_context_room, push_i, context_full, clk_i, rst_n_i)
  `BPDC_ASSERT(a_context_ready, !vec_a_valid || vec_a_bypass || !context_empty, clk_i, rst_n_i)
  `BPDC_ASSERT(a_ends_together, vec_a_valid == vec_b_valid, clk_i, rst_n_i)

endmodule
