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
      .rst_n_i      (rst_n_i),
      .rst_list_n_i (rst_n_i),
      .rst_count_n_i(rst_n_i),
      .init_done_o  (init_done),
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

  // ===========================================================================
  // Invariants for the induction
  // ===========================================================================

  // The free list holds every record that no holder has and that is not on
  // its way in or out, each once, and the count RAM agrees with the model
  // for every held record.
  localparam int unsigned CountW = $clog2(NUM_RECORDS + 1);

  logic [IdxW-1:0]              head;
  logic [IdxW-1:0]              tail;
  logic [CountW-1:0]            free_count;
  logic [CountW-1:0]            avail_now;
  logic                         init_busy;
  logic [IdxW-1:0]              init_index;
  logic                         releasing;
  logic [IdxW-1:0]              release_index;
  logic                         op_valid;
  logic [IdxW-1:0]              op_index;
  logic signed [4:0]            op_sum;
  logic                         set_pending;
  logic [IdxW-1:0]              set_index;
  logic [NUM_RECORDS-1:0]       listed;
  logic [NUM_RECORDS-1:0][IdxW-1:0] entry;
  logic [8:0]                   not_held;
  logic [8:0]                   accounted;

  assign head          = u_dut.head_q;
  assign tail          = u_dut.tail_q;
  assign free_count    = u_dut.free_count_q;
  assign avail_now     = u_dut.avail_now;
  assign init_busy     = u_dut.init_busy_q;
  assign init_index    = u_dut.init_index_q;
  assign releasing     = u_dut.release_push;
  assign release_index = u_dut.release_index;
  assign op_valid      = u_dut.op_valid_q;
  assign op_index      = u_dut.op_index_q;
  assign op_sum        = u_dut.sum;
  assign set_pending   = u_dut.set_pending_q;
  assign set_index     = u_dut.set_index_q;

  always_comb begin
    for (int i = 0; i < NUM_RECORDS; i++) begin
      entry[i]  = u_dut.u_free_ram.mem_q[i];
      listed[i] = 32'(IdxW'(i - 32'(head))) < 32'(free_count);
    end
    not_held  = 9'(free_now);
    accounted = 9'(free_count) + 9'(popped_q) + 9'(releasing)
                + (init_busy ? 9'(NUM_RECORDS) - 9'(init_index) : 9'd0);
  end

  logic pointers_ok;
  logic list_ok;
  logic counts_ok;
  logic init_ok;

  always_comb begin
    pointers_ok = u_dut.head_next_q == head + IdxW'(1)
                  && u_dut.tail_next_q == tail + IdxW'(1)
                  && tail == head + IdxW'(free_count)
                  && 32'(free_count) <= NUM_RECORDS
                  && u_dut.avail_up_q == u_dut.avail_q + CountW'(1)
                  && 9'(avail_now) + 9'(reserved_q) == 9'(free_count);

    list_ok = !(popped_q && releasing && pop_index == release_index);
    for (int i = 0; i < NUM_RECORDS; i++) begin
      if (listed[i]) begin
        if (held_q[entry[i]] || (popped_q && entry[i] == pop_index)
            || (releasing && entry[i] == release_index)) begin
          list_ok = 1'b0;
        end
        for (int j = i + 1; j < NUM_RECORDS; j++) begin
          if (listed[j] && entry[i] == entry[j]) begin
            list_ok = 1'b0;
          end
        end
      end
    end

    counts_ok = !set_pending || (held_q[set_index] && count_q[set_index] == 4'd1
                                 && !(op_valid && op_index == set_index));
    if (op_valid) begin
      if (op_sum != $signed({1'b0, count_q[op_index]})) begin
        counts_ok = 1'b0;
      end
      if (held_q[op_index] == (op_sum == 0)) begin
        counts_ok = 1'b0;
      end
    end
    for (int r = 0; r < NUM_RECORDS; r++) begin
      if (held_q[r]) begin
        if (count_q[r] == 4'd0 || count_q[r] > 4'd7) begin
          counts_ok = 1'b0;
        end
        if (!(set_pending && set_index == IdxW'(r)) && !(op_valid && op_index == IdxW'(r))
            && {1'b0, u_dut.u_count_ram.mem_q[r]} != count_q[r]) begin
          counts_ok = 1'b0;
        end
      end
    end

    init_ok = !init_busy || (held_q == '0 && reserved_q == '0 && !popped_q && !op_valid
                             && !set_pending && head == '0 && tail == init_index
                             && 32'(free_count) == 32'(init_index));
    for (int i = 0; i < NUM_RECORDS; i++) begin
      if (init_busy && i < 32'(init_index) && entry[i] != IdxW'(i)) begin
        init_ok = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n_i) begin
      h_pointers : assert (pointers_ok);
      h_conserved : assert (not_held == accounted);
      h_list : assert (list_ok);
      h_counts : assert (counts_ok);
      h_init : assert (init_ok);
      h_init_copies : assert ({u_dut.init_busy_resv_q, u_dut.init_busy_out_q} == {2{init_busy}});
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
