// =============================================================================
// bpdc_subst_credit_sva.sv : job credit invariants, bound for simulation
// =============================================================================

module bpdc_subst_credit_sva #(
    parameter int unsigned OUT_DEPTH  = 64,
    parameter int unsigned ITERS      = 24,
    parameter int unsigned MUL_STAGES = 5
) (
    input logic       clk_i,
    input logic       rst_n_i,
    input logic       job_credit_ok,
    input logic       emit_valid_q,
    input logic       entry_valid,
    input logic [7:0] in_flight_q,
    input logic [6:0] out_count
);

  // Valid flags from the emit register to the output queue's push, each
  // holding one word that in_flight_q counts. The names reach into the bound
  // instance by upward search.
  logic [31:0] stages;

  always_comb begin
    stages = 32'(emit_valid_q) + 32'(entry_valid);
    stages += 32'(u_front.u_vector_a.valid_n1_q) + 32'(u_front.u_vector_a.valid_n2_q)
        + 32'(u_front.u_vector_a.valid_h_q) + 32'(u_front.u_vector_a.valid_o);
    for (int i = 1; i <= ITERS; i++) begin
      stages += 32'(u_front.u_vector_a.stage_valid[i]);
    end
    stages += 32'(u_front.u_interp.valid_q) + 32'(u_front.u_interp.valid_o);
    for (int i = 1; i <= MUL_STAGES; i++) begin
      stages += 32'(u_front.u_interp.valid_d[i]);
    end
    for (int i = 1; i <= MUL_STAGES; i++) begin
      stages += 32'(u_out.u_back.valid_d[i]);
    end
    stages += 32'(u_out.u_back.u_rotate.valid_q) + 32'(u_out.out_push_o);
    for (int i = 1; i <= ITERS; i++) begin
      stages += 32'(u_out.u_back.u_rotate.stage_valid[i]);
    end
  end

  a_credit_idle :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) job_credit_ok)
  else $error("%m: a_credit_idle");

  a_words_room :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   32'(in_flight_q) + 32'(out_count) <= OUT_DEPTH)
  else $error("%m: a_words_room");

  a_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) 32'(in_flight_q) >= stages)
  else $error("%m: a_in_flight");

endmodule

bind bpdc_subst bpdc_subst_credit_sva u_credit_sva (
    .clk_i        (clk_i),
    .rst_n_i      (rst_n_i),
    .job_credit_ok(job_credit_ok),
    .emit_valid_q (emit_valid_q),
    .entry_valid  (entry_valid),
    .in_flight_q  (in_flight_q),
    .out_count    (out_count)
);
