// =============================================================================
// bpdc_subst_fill.sv : per-word rewrite of output records
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_subst_fill
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_PHASORS = 12
) (
    input logic clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n_i,
    /* verilator lint_on SYNCASYNCNET */

    input logic                       valid_i,
    input bpdc_subst_e                code_i,
    input logic        [WordIdxW-1:0] word_i,
    // Only the slot time, stream and flags of the job are read
    /* verilator lint_off UNUSEDSIGNAL */
    input bpdc_job_t                  job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [        31:0] theta_i,
    // Record or anchor, and the later end. The later end is passed only for
    // interpolation, because its buffer can hold a record of an older job.
    input logic        [   DataW-1:0] data_a_i,
    input logic        [   DataW-1:0] data_b_i,

    // compute_o marks a phasor to be made from data_o (and data_b_o); every
    // other word leaves as data_o
    output logic                valid_o,
    output logic                settled_o,
    output logic                compute_o,
    output logic [WordIdxW-1:0] word_o,
    output logic [   DataW-1:0] data_o,
    output logic [   DataW-1:0] data_b_o,
    output logic [        31:0] theta_o
);

  localparam int unsigned CountW = 8;
  localparam logic [WordIdxW-1:0] FirstPhasor = WordIdxW'(RecWordPh0);
  localparam logic [WordIdxW-1:0] LastPhasor = WordIdxW'(RecWordPh0 + MaxPhasors - 1);

  // ===========================================================================
  // Phasor limit of the anchor
  // ===========================================================================

  bpdc_rec_head_t              head_in;
  logic           [CountW-1:0] limit;
  logic           [CountW-1:0] limit_q;

  assign head_in = data_a_i;

  always_comb begin
    limit = head_in.phasors;
    if (limit > CountW'(NUM_PHASORS)) begin
      limit = CountW'(NUM_PHASORS);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      limit_q <= '0;
    end else if (valid_i && word_i == WordIdxW'(RecWordHead)) begin
      limit_q <= limit;
    end
  end

  // ===========================================================================
  // Rewrite
  // ===========================================================================

  bpdc_rec_head_t             head_out;
  bpdc_rec_time_t             slot_time;
  logic                       phasor;
  logic                       in_count;
  logic                       compute;
  logic           [DataW-1:0] data_out;

  assign slot_time.sec = job_i.slot.sec;
  assign slot_time.ns  = 32'(job_i.slot.ns);
  assign phasor        = (word_i >= FirstPhasor) && (word_i <= LastPhasor);
  assign in_count      = CountW'(word_i - FirstPhasor) < limit_q;
  assign compute       = phasor && in_count && (code_i inside {SUBST_EXTRAP, SUBST_INTERP});

  always_comb begin
    head_out                = head_in;
    head_out.flags.code     = code_i;
    head_out.flags.late     = 1'b0;
    head_out.flags.offnom   = 1'b0;
    head_out.flags.reserved = '0;
    head_out.stream         = 16'(job_i.stream);

    unique case (code_i)
      SUBST_NONE: begin
        head_out.flags.late   = job_i.late;
        head_out.flags.offnom = job_i.offnom;
      end
      SUBST_NODATA: begin
        head_out.station = '0;
        head_out.status  = '0;
        head_out.phasors = '0;
      end
      default: ;
    endcase
  end

  always_comb begin
    data_out = '0;
    if (word_i == WordIdxW'(RecWordHead)) begin
      data_out = head_out;
    end else if (code_i == SUBST_NONE) begin
      data_out = data_a_i;
    end else if (word_i == WordIdxW'(RecWordTime)) begin
      data_out = slot_time;
    end else if (code_i == SUBST_NODATA || word_i == WordIdxW'(RecWordSpare)) begin
      data_out = '0;
    end else if (word_i == WordIdxW'(RecWordFreq) || (phasor && in_count)) begin
      data_out = data_a_i;
    end
  end

  // ===========================================================================
  // Output stage
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    settled_o <= job_i.settled;
    compute_o <= compute;
    word_o    <= word_i;
    data_o    <= data_out;
    data_b_o  <= (code_i == SUBST_INTERP) ? data_b_i : '0;
    theta_o   <= theta_i;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT(
      a_code_legal,
      !valid_i || code_i inside {SUBST_NONE, SUBST_HELD, SUBST_EXTRAP, SUBST_INTERP, SUBST_NODATA},
      clk_i, rst_n_i)
  `BPDC_ASSERT(a_interp_settled, !valid_i || code_i != SUBST_INTERP || job_i.settled, clk_i,
               rst_n_i)
  `BPDC_ASSERT_KNOWN(a_valid_known, valid_o, clk_i, rst_n_i)

endmodule
