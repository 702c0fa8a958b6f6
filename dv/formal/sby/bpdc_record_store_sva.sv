// =============================================================================
// bpdc_record_store_sva.sv : record ownership, bound for simulation
// =============================================================================

module bpdc_record_store_sva
  import bpdc_pkg::*;
#(
    parameter  int unsigned NUM_RECORDS = 16384,
    localparam int unsigned IdxW        = $clog2(NUM_RECORDS),
    localparam int unsigned CountW      = $clog2(NUM_RECORDS + 1)
) (
    input logic                 clk_i,
    input logic                 rst_n_i,
    input logic                 resv_valid_i,
    input logic [RecCountW-1:0] resv_count_i,
    input logic                 resv_ok_o,
    input logic                 pop_i,
    input logic [IdxW-1:0]      pop_index_o,
    input logic                 ref_valid_i,
    input logic                 ref_ready_o,
    input bpdc_ref_op_t         ref_i,
    // Free list and count pipeline
    input logic                 init_busy_q,
    input logic [IdxW-1:0]      init_index_q,
    input logic [IdxW-1:0]      head_q,
    input logic [IdxW-1:0]      tail_q,
    input logic [CountW-1:0]    free_count_q,
    input logic [CountW-1:0]    avail_now,
    input logic                 release_push,
    input logic                 op_valid_q,
    input logic [IdxW-1:0]      op_index_q,
    input logic signed [4:0]    sum
);

  logic [31:0]            reserved_q;
  logic [31:0]            held_total_q;
  logic                   popped_q;
  logic [NUM_RECORDS-1:0] held_q;
  logic [3:0]             count_q [NUM_RECORDS];

  logic                   resv_take;
  logic                   ref_take;
  logic [IdxW-1:0]        ref_index;
  logic signed [5:0]      next_count;
  logic                   release_now;

  assign resv_take   = resv_valid_i && resv_ok_o;
  assign ref_take    = ref_valid_i && ref_ready_o;
  assign ref_index   = ref_i.index[IdxW-1:0];
  assign next_count  = $signed({2'b00, count_q[ref_index]}) + $signed({{3{ref_i.delta[2]}}, ref_i.delta});
  assign release_now = ref_take && next_count == 0;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      reserved_q   <= '0;
      held_total_q <= '0;
      popped_q     <= 1'b0;
      held_q       <= '0;
    end else begin
      reserved_q   <= reserved_q + (resv_take ? 32'(resv_count_i) : 0) - 32'(pop_i);
      held_total_q <= held_total_q + 32'(popped_q) - 32'(release_now);
      popped_q     <= pop_i;
      if (popped_q) begin
        held_q[pop_index_o]  <= 1'b1;
        count_q[pop_index_o] <= 4'd1;
      end
      if (ref_take) begin
        count_q[ref_index] <= next_count[3:0];
        if (release_now) begin
          held_q[ref_index] <= 1'b0;
        end
      end
    end
  end

  a_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) !popped_q || !held_q[pop_index_o])
  else $error("%m: a_exclusive");

  a_reserve_covered :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   !resv_take || NUM_RECORDS - held_total_q >= reserved_q + 32'(resv_count_i))
  else $error("%m: a_reserve_covered");

  // ===========================================================================
  // Invariants of the induction proof
  // ===========================================================================

  logic [31:0] tail_expected;
  logic [31:0] not_held;
  logic [31:0] accounted;

  assign tail_expected = (32'(head_q) + 32'(free_count_q) >= NUM_RECORDS)
                         ? 32'(head_q) + 32'(free_count_q) - NUM_RECORDS
                         : 32'(head_q) + 32'(free_count_q);
  assign not_held      = NUM_RECORDS - held_total_q;
  assign accounted     = 32'(free_count_q) + 32'(popped_q) + 32'(release_push)
                         + (init_busy_q ? NUM_RECORDS - 32'(init_index_q) : 0);

  a_list_span :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   32'(tail_q) == tail_expected && 32'(free_count_q) <= NUM_RECORDS)
  else $error("%m: a_list_span");

  a_avail_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   32'(avail_now) + reserved_q == 32'(free_count_q))
  else $error("%m: a_avail_reserved");

  a_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) not_held == accounted)
  else $error("%m: a_conserved");

  a_count_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   !op_valid_q || (sum == $signed({1'b0, count_q[op_index_q]})
                                   && held_q[op_index_q] == (sum != 0)))
  else $error("%m: a_count_agrees");

endmodule

bind bpdc_record_store_free bpdc_record_store_sva #(
    .NUM_RECORDS(NUM_RECORDS)
) u_ownership_sva (
    .clk_i       (clk_i),
    .rst_n_i     (rst_n_i),
    .resv_valid_i(resv_valid_i),
    .resv_count_i(resv_count_i),
    .resv_ok_o   (resv_ok_o),
    .pop_i       (pop_i),
    .pop_index_o (pop_index_o),
    .ref_valid_i (ref_valid_i),
    .ref_ready_o (ref_ready_o),
    .ref_i       (ref_i),
    .init_busy_q (init_busy_q),
    .init_index_q(init_index_q),
    .head_q      (head_q),
    .tail_q      (tail_q),
    .free_count_q(free_count_q),
    .avail_now   (avail_now),
    .release_push(release_push),
    .op_valid_q  (op_valid_q),
    .op_index_q  (op_index_q),
    .sum         (sum)
);
