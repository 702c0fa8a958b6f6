// =============================================================================
// bpdc_record_store_sva.sv : record ownership, bound for simulation
// =============================================================================

module bpdc_record_store_sva
  import bpdc_pkg::*;
#(
    parameter  int unsigned NUM_RECORDS = 16384,
    localparam int unsigned IdxW        = $clog2(NUM_RECORDS)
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
    input bpdc_ref_op_t         ref_i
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
    .ref_i       (ref_i)
);
