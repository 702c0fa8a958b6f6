// =============================================================================
// bpdc_subst_fill.sv : per-word rewrite of output records
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_subst_fill
  import bpdc_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n_i,
    /* verilator lint_on SYNCASYNCNET */

    input logic                       valid_i,
    input bpdc_subst_e                code_i,
    input logic        [WordIdxW-1:0] word_i,
    input logic        [   DataW-1:0] data_i,
    input bpdc_job_t                  job_i,

    output logic           valid_o,
    output bpdc_sub_word_t word_o
);

  // ===========================================================================
  // Rewrite
  // ===========================================================================

  bpdc_rec_head_t head_in;
  bpdc_rec_head_t head_out;
  bpdc_rec_time_t slot_time;
  logic [DataW-1:0] data_out;

  assign head_in       = data_i;
  assign slot_time.sec = job_i.slot.sec;
  assign slot_time.ns  = 32'(job_i.slot.ns);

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
    if (word_i == WordIdxW'(RecWordHead)) begin
      data_out = head_out;
    end else if (word_i == WordIdxW'(RecWordTime) && code_i != SUBST_NONE) begin
      data_out = slot_time;
    end else if (code_i == SUBST_NODATA) begin
      data_out = '0;
    end else begin
      data_out = data_i;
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
    if (valid_i) begin
      word_o.data <= data_out;
      word_o.word <= word_i;
      word_o.job  <= job_i;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT(a_code_legal, !valid_i || code_i inside {SUBST_NONE, SUBST_HELD, SUBST_NODATA},
               clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_valid_known, valid_o, clk_i, rst_n_i)

endmodule
