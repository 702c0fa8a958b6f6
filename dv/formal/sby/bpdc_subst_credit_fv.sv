// =============================================================================
// bpdc_subst_credit_fv.sv : substitution job credit bound proof wrapper
// =============================================================================

module bpdc_subst_credit_fv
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
  // Words in flight
  // ===========================================================================

  localparam int unsigned Iters = 24;
  localparam int unsigned MulLatency = 5;
  localparam int unsigned OutDepth = 64;
  localparam int unsigned JobQueueDepth = 8;
  localparam int unsigned JobSpan = (OutDepth + 2 * (RecordWords - 1)) / RecordWords;

  // Valid flags from the emit register to the output queue's push, each
  // holding one word that in_flight_q counts
  logic [31:0] stages;

  always_comb begin
    stages = 32'(u_dut.emit_valid_q) + 32'(u_dut.entry_valid);
    stages += 32'(u_dut.u_front.u_vector_a.valid_n1_q) + 32'(u_dut.u_front.u_vector_a.valid_n2_q)
        + 32'(u_dut.u_front.u_vector_a.valid_h_q) + 32'(u_dut.u_front.u_vector_a.valid_o);
    for (int i = 1; i <= Iters; i++) begin
      stages += 32'(u_dut.u_front.u_vector_a.stage_valid[i]);
    end
    stages += 32'(u_dut.u_front.u_interp.valid_q) + 32'(u_dut.u_front.u_interp.valid_o);
    for (int i = 1; i <= MulLatency; i++) begin
      stages += 32'(u_dut.u_front.u_interp.valid_d[i]);
    end
    for (int i = 1; i <= MulLatency; i++) begin
      stages += 32'(u_dut.u_out.u_back.valid_d[i]);
    end
    stages += 32'(u_dut.u_out.u_back.u_rotate.valid_q) + 32'(u_dut.u_out.out_push_o);
    for (int i = 1; i <= Iters; i++) begin
      stages += 32'(u_dut.u_out.u_back.u_rotate.stage_valid[i]);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // The bound: the words of the pipeline, the output queue and a part-sent
  // and part-emitted record account for every credit taken, so at most
  // JobSpan credits are out and the gate never closes
  always_comb begin
    if (started_q) begin
      a_job_words :
      assert (32'(RecordWords) * (JobQueueDepth - 32'(u_dut.job_credit_q)) == 32'(u_dut.in_flight_q)
          + 32'(u_dut.out_count) + 32'(sub.word) + 32'(RecordWords) * 32'(u_dut.emit_word_q != '0)
          - 32'(u_dut.emit_word_q));
      a_job_span : assert (JobQueueDepth - 32'(u_dut.job_credit_q) <= JobSpan);
      a_credit_idle : assert (u_dut.job_credit_ok);
    end
  end

  // Helpers: the output queue's room, and no word in flight without a count
  always_comb begin
    if (started_q) begin
      a_words_room : assert (32'(u_dut.in_flight_q) + 32'(u_dut.out_count) <= OutDepth);
      a_in_flight : assert (32'(u_dut.in_flight_q) >= stages);
    end
  end

  // ===========================================================================
  // Covers
  // ===========================================================================

  always_comb begin
    if (started_q) begin
      c_one_job : cover (32'(u_dut.job_credit_q) == JobQueueDepth - 1);
      c_two_jobs : cover (32'(u_dut.job_credit_q) == JobQueueDepth - 2);
    end
  end

endmodule
