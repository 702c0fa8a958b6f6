// =============================================================================
// bpdc_subst_reread_fv.sv : substitution read source proof wrapper
// =============================================================================

module bpdc_subst_reread_fv
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_PHASORS = 4
) (
    input logic          clk_i,
    input logic          rst_n_i,
    input bpdc_cfg_glb_t cfg_glb_i,
    input logic          rd_valid_i,
    input bpdc_rec_rd_t  rd_i,
    input logic          sub_ready_i,
    input logic          anc_ready_i
);

  `include "bpdc_subst_inst.svh"

  // ===========================================================================
  // Property
  // ===========================================================================

  always_comb begin
    if (started_q) begin
      a_no_reread :
      assert (!(u_dut.job_end && (rd_i.src == RSRC_ANCHOR) && (u_dut.last_src_q == RSRC_RECORD)));
    end
  end

  // ===========================================================================
  // Covers
  // ===========================================================================

  always_comb begin
    if (started_q) begin
      c_anchor_end : cover (u_dut.job_end && (rd_i.src == RSRC_ANCHOR));
      c_anchor_after_record :
      cover (take && (rd_i.src == RSRC_ANCHOR) && (u_dut.last_src_q == RSRC_RECORD));
    end
  end

endmodule
