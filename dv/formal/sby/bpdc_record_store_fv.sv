// =============================================================================
// bpdc_record_store_fv.sv : record ownership proof wrapper, free list
// =============================================================================

module bpdc_record_store_fv
  import bpdc_pkg::*;
#(
    parameter  int unsigned NUM_RECORDS = 16,
    localparam int unsigned IdxW        = $clog2(NUM_RECORDS)
) (
    input logic                 clk_i,
    input logic                 rst_n_i,
    input logic                 resv_valid_i,
    input logic [RecCountW-1:0] resv_count_i,
    input logic                 pop_i,
    input logic                 ref_valid_i,
    input bpdc_ref_op_t         ref_i
);

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic            init_done;
  logic            resv_ok;
  logic [IdxW-1:0] pop_index;
  logic            ref_ready;

  bpdc_record_store_free #(
      .NUM_RECORDS(NUM_RECORDS)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_n_i     (rst_n_i),
      .init_done_o (init_done),
      .resv_valid_i(resv_valid_i),
      .resv_count_i(resv_count_i),
      .resv_ok_o   (resv_ok),
      .pop_i       (pop_i),
      .pop_index_o (pop_index),
      .ref_valid_i (ref_valid_i),
      .ref_ready_o (ref_ready),
      .ref_i       (ref_i)
  );

  // ===========================================================================
  // Reference model of ownership
  // ===========================================================================

  logic             started_q = 1'b0;
  logic [7:0]       reserved_q;
  logic             popped_q;
  logic [NUM_RECORDS-1:0] held_q;
  logic [NUM_RECORDS-1:0][3:0] count_q;

  logic             resv_take;
  logic             ref_take;
  logic [IdxW-1:0]  ref_index;
  logic signed [5:0] next_count;
  logic [7:0]       free_now;

  assign resv_take  = resv_valid_i && resv_ok;
  assign ref_take   = ref_valid_i && ref_ready;
  assign ref_index  = ref_i.index[IdxW-1:0];
  assign next_count = $signed({2'b00, count_q[ref_index]}) + $signed({{3{ref_i.delta[2]}}, ref_i.delta});

  always_comb begin
    free_now = 8'(NUM_RECORDS);
    for (int r = 0; r < NUM_RECORDS; r++) begin
      free_now = free_now - 8'(held_q[r]);
    end
  end

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      reserved_q <= '0;
      popped_q   <= 1'b0;
      held_q     <= '0;
      count_q    <= '0;
    end else begin
      reserved_q <= reserved_q + (resv_take ? 8'(resv_count_i) : 8'd0) - 8'(pop_i);
      popped_q   <= pop_i;
      if (popped_q) begin
        held_q[pop_index]  <= 1'b1;
        count_q[pop_index] <= 4'd1;
      end
      if (ref_take) begin
        count_q[ref_index] <= next_count[3:0];
        if (next_count == 0) begin
          held_q[ref_index] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  // One reset at the start. Records leave the list only against a
  // reservation, and updates name held records, keep counts within 0 to 7
  // and never meet the allocation of their own record.
  always_comb begin
    assume (rst_n_i == started_q);
    if (resv_valid_i) begin
      assume (resv_count_i != '0 && 32'(resv_count_i) <= NUM_RECORDS);
    end
    if (pop_i) begin
      assume (reserved_q != '0 && !popped_q);
    end
    if (ref_valid_i) begin
      assume (32'(ref_i.index) < NUM_RECORDS);
      assume (held_q[ref_index]);
      assume (!(popped_q && pop_index == ref_index));
      assume (ref_i.delta == 3'b111 || ref_i.delta == 3'd1 || ref_i.delta == 3'd2);
      assume (next_count >= 0 && next_count <= 7);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_n_i) begin
      a_exclusive : assert (!popped_q || !held_q[pop_index]);
      a_reserve_covered : assert (!resv_take || 32'(free_now) >= 32'(reserved_q) + 32'(resv_count_i));
    end
  end

  // The bounded proof is not empty only if these fit in it. A released
  // record returns to the tail of the list, so its reuse needs sixteen
  // allocations and lies beyond the proof's depth.
  always_comb begin
    if (rst_n_i) begin
      c_pop_while_held : cover (popped_q && held_q != '0);
      c_reserve_while_held : cover (resv_take && held_q != '0 && reserved_q != '0);
      c_release : cover (ref_take && next_count == 0);
    end
  end

endmodule
