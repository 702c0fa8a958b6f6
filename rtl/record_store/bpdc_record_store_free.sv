// =============================================================================
// bpdc_record_store_free.sv : free list, reservations and reference counts
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_record_store_free
  import bpdc_pkg::*;
#(
    parameter  int unsigned NUM_RECORDS = 16384,
    localparam int unsigned IdxW        = $clog2(NUM_RECORDS)
) (
    input  logic clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    // Releases of the list pointers, beside the free RAM, and of the counts,
    // beside the reservation port, on the same edge as rst_n_i
    input  logic rst_list_n_i,
    input  logic rst_count_n_i,
    output logic init_done_o,

    // Reservation
    input  logic                 resv_valid_i,
    input  logic [RecCountW-1:0] resv_count_i,
    output logic                 resv_ok_o,

    // Allocation for the write side
    input  logic            pop_i,
    output logic [IdxW-1:0] pop_index_o,

    // Reference count updates
    input  logic         ref_valid_i,
    output logic         ref_ready_o,
    input  bpdc_ref_op_t ref_i
);

  localparam int unsigned CountW = $clog2(NUM_RECORDS + 1);
  localparam int unsigned RefW = 3;
  localparam int unsigned DiffW = ((CountW > RecCountW) ? CountW : RecCountW) + 1;

  function automatic logic [IdxW-1:0] next_index(input logic [IdxW-1:0] index);
    return (32'(index) == NUM_RECORDS - 1) ? '0 : index + IdxW'(1);
  endfunction

  // ===========================================================================
  // Free list
  // ===========================================================================

  logic              init_busy_q;
  logic              init_busy_resv_q;
  logic              init_busy_out_q;
  logic [  IdxW-1:0] init_index_q;
  logic [  IdxW-1:0] head_q;
  logic [  IdxW-1:0] head_next_q;
  logic [  IdxW-1:0] tail_q;
  logic [  IdxW-1:0] tail_next_q;
  logic [CountW-1:0] free_count_q;
  logic [CountW-1:0] avail_q;
  logic [CountW-1:0] avail_up_q;
  logic              pop_q;
  logic              push_q;

  logic              push;
  logic [  IdxW-1:0] push_index;
  logic              release_push;
  logic [  IdxW-1:0] release_index;
  logic              resv_take;
  logic [CountW-1:0] free_up;
  logic [CountW-1:0] free_down;
  logic [CountW-1:0] avail_now;
  logic [CountW-1:0] avail_now_up;
  // The new count reads the low bits of its difference, and the fit checks
  // read the bits above the count
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ DiffW-1:0] avail_diff;
  logic [ DiffW-1:0] fit_diff;
  logic [ DiffW-1:0] fit_up_diff;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              fits;
  logic              fits_up;
  logic              resv_fits;
  logic              init_last;

  assign init_done_o  = !init_busy_out_q;
  // A push is added to the free count one cycle late (push_q), so that a
  // release from the count RAM never reaches the carry chains. avail_now is
  // the count as seen by a reservation, so the late add is not visible.
  assign avail_now    = push_q ? avail_up_q : avail_q;
  assign avail_now_up = push_q ? avail_up_q + CountW'(1) : avail_up_q;

  // A difference fits the count exactly when the request fits. The answer
  // is checked against both counts and selected by push_q last, because it
  // reaches the receive transport within the cycle.
  assign avail_diff   = DiffW'(avail_now) - DiffW'(resv_count_i);
  assign fit_diff     = DiffW'(avail_q) - DiffW'(resv_count_i);
  assign fit_up_diff  = DiffW'(avail_up_q) - DiffW'(resv_count_i);
  assign fits         = (fit_diff[DiffW-1:CountW] == '0);
  assign fits_up      = (fit_up_diff[DiffW-1:CountW] == '0);
  assign resv_fits    = push_q ? fits_up : fits;
  assign resv_ok_o    = !init_busy_q && resv_fits;
  assign resv_take    = resv_valid_i && !init_busy_resv_q && resv_fits;

  assign push         = init_busy_q || release_push;
  assign push_index   = init_busy_q ? init_index_q : release_index;

  bpdc_ram_1r1w #(
      .DEPTH(NUM_RECORDS),
      .WIDTH(IdxW)
  ) u_free_ram (
      .clk_i  (clk_i),
      .we_i   (push),
      .waddr_i(tail_q),
      .wdata_i(push_index),
      .re_i   (pop_i),
      .raddr_i(head_q),
      .rdata_o(pop_index_o)
  );

  // A release comes late in the cycle from the count RAM and a pop from the
  // write port, so both only select between sums formed without them. The
  // next head and tail are kept in registers for the same reason.
  assign free_up   = free_count_q + CountW'(1);
  assign free_down = free_count_q - CountW'(1);

  // Every index is pushed once after reset, so the list needs no initial
  // contents and a reservation waits for the sweep to end.
  assign init_last = (32'(init_index_q) == NUM_RECORDS - 1);

  // The sweep, the list pointers and the counts lie apart on the die, so
  // each group takes its release from a register of its own
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      init_busy_q  <= 1'b1;
      init_index_q <= '0;
      pop_q        <= 1'b0;
    end else begin
      pop_q <= pop_i;
      if (init_busy_q) begin
        init_index_q <= next_index(init_index_q);
        if (init_last) begin
          init_busy_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_list_n_i) begin
    if (!rst_list_n_i) begin
      head_q      <= '0;
      head_next_q <= IdxW'(1);
      tail_q      <= '0;
      tail_next_q <= IdxW'(1);
    end else begin
      if (push) begin
        tail_q      <= tail_next_q;
        tail_next_q <= next_index(tail_next_q);
      end
      if (pop_i) begin
        head_q      <= head_next_q;
        head_next_q <= next_index(head_next_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_count_n_i) begin
    if (!rst_count_n_i) begin
      free_count_q <= '0;
      avail_q      <= '0;
      avail_up_q   <= CountW'(1);
      push_q       <= 1'b0;
    end else begin
      push_q <= push;
      if (push && !pop_i) begin
        free_count_q <= free_up;
      end else if (pop_i && !push) begin
        free_count_q <= free_down;
      end
      avail_q    <= resv_take ? avail_diff[CountW-1:0] : avail_now;
      avail_up_q <= resv_take ? avail_now_up - CountW'(resv_count_i) : avail_now_up;
    end
  end

  // The sweep flag drives the free RAM across its tiles. The count update
  // and the ready outputs read copies of it with few loads each, to keep
  // that spread net out of their cycle. The reservation answer reads the
  // flag itself, because a lightly loaded register straight to that port
  // misses hold at the unit's boundary when the unit is laid out alone. The
  // keep attribute stops synthesis from merging the copies back into
  // init_busy_q.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_count_n_i) begin
    if (!rst_count_n_i) begin
      init_busy_resv_q <= 1'b1;
      init_busy_out_q  <= 1'b1;
    end else begin
      init_busy_resv_q <= init_busy_resv_q && !init_last;
      init_busy_out_q  <= init_busy_out_q && !init_last;
    end
  end

  // ===========================================================================
  // Reference counts
  // ===========================================================================

  logic                   op_valid_q;
  logic        [IdxW-1:0] op_index_q;
  logic        [     2:0] op_delta_q;
  logic                   set_pending_q;
  logic        [IdxW-1:0] set_index_q;
  logic                   last_valid_q;
  logic                   forward_q;
  logic        [IdxW-1:0] last_index_q;
  logic        [RefW-1:0] last_count_q;

  logic                   ref_take;
  logic        [RefW-1:0] ram_count;
  logic        [RefW-1:0] base_count;
  logic signed [RefW+1:0] sum;
  logic                   count_we;
  logic        [IdxW-1:0] count_waddr;
  logic        [RefW-1:0] count_wdata;

  // A new record takes the write port only in a cycle with no update landing,
  // so updates stall for the cycle after it is queued.
  assign ref_ready_o = !init_busy_out_q && !set_pending_q;
  assign ref_take    = ref_valid_i && ref_ready_o;

  bpdc_ram_1r1w #(
      .DEPTH(NUM_RECORDS),
      .WIDTH(RefW)
  ) u_count_ram (
      .clk_i  (clk_i),
      .we_i   (count_we),
      .waddr_i(count_waddr),
      .wdata_i(count_wdata),
      .re_i   (ref_take),
      .raddr_i(ref_i.index[IdxW-1:0]),
      .rdata_o(ram_count)
  );

  // The RAM returns the old count when the previous cycle wrote the same
  // record, so that write is forwarded. The index match is taken a cycle
  // early (forward_q) to keep it off the path into avail_q.
  assign base_count    = forward_q ? last_count_q : ram_count;
  assign sum           = $signed({2'b00, base_count}) + $signed({{2{op_delta_q[2]}}, op_delta_q});

  assign release_push  = op_valid_q && (sum == '0);
  assign release_index = op_index_q;

  always_comb begin
    count_we    = 1'b0;
    count_waddr = op_index_q;
    count_wdata = sum[RefW-1:0];
    if (op_valid_q) begin
      count_we = 1'b1;
    end else if (set_pending_q) begin
      count_we    = 1'b1;
      count_waddr = set_index_q;
      count_wdata = RefW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      op_valid_q    <= 1'b0;
      set_pending_q <= 1'b0;
      last_valid_q  <= 1'b0;
      forward_q     <= 1'b0;
    end else begin
      op_valid_q   <= ref_take;
      last_valid_q <= count_we;
      forward_q    <= ref_take && count_we && (count_waddr == ref_i.index[IdxW-1:0]);

      if (pop_q) begin
        set_pending_q <= 1'b1;
      end else if (!op_valid_q) begin
        set_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ref_take) begin
      op_index_q <= ref_i.index[IdxW-1:0];
      op_delta_q <= ref_i.delta;
    end
    if (pop_q) begin
      set_index_q <= pop_index_o;
    end
    last_index_q <= count_waddr;
    last_count_q <= count_wdata;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT(a_ref_index_range, !ref_take || (32'(ref_i.index) < NUM_RECORDS), clk_i, rst_n_i)
  `BPDC_ASSERT(a_ref_delta_range,
               !ref_take || (ref_i.delta inside {3'b111, 3'b000, 3'b001, 3'b010}), clk_i, rst_n_i)
  `BPDC_ASSERT(a_count_underflow, !op_valid_q || (sum >= 0), clk_i, rst_n_i)
  `BPDC_ASSERT(a_count_overflow, !op_valid_q || (sum <= 7), clk_i, rst_n_i)
  `BPDC_ASSERT(a_pop_reserved, !pop_i || (free_count_q > avail_now), clk_i, rst_n_i)
  `BPDC_ASSERT(a_pop_init, !pop_i || !init_busy_q, clk_i, rst_n_i)
  `BPDC_ASSERT(a_group_released, (rst_list_n_i && rst_count_n_i) || !rst_n_i, clk_i, rst_n_i)
  `BPDC_ASSERT(a_init_copies, {init_busy_resv_q, init_busy_out_q} == {2{init_busy_q}}, clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_push_room, !push || (32'(free_count_q) < NUM_RECORDS), clk_i, rst_n_i)
  `BPDC_ASSERT(a_avail_le_free, avail_now <= free_count_q, clk_i, rst_n_i)
  `BPDC_ASSERT(a_avail_up, avail_up_q == avail_q + CountW'(1), clk_i, rst_n_i)
  `BPDC_ASSERT(a_no_set_collision, !(pop_q && set_pending_q), clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_ref_ready_known, ref_ready_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_resv_ok_known, !resv_valid_i || !$isunknown(resv_ok_o), clk_i, rst_n_i)
  `BPDC_ASSERT(a_ref_known, !ref_valid_i || !$isunknown(ref_i), clk_i, rst_n_i)
  `BPDC_COVER(c_forward, op_valid_q && last_valid_q && last_index_q == op_index_q, clk_i, rst_n_i)
  `BPDC_COVER(c_release, release_push, clk_i, rst_n_i)
  `BPDC_COVER(c_resv_refused, resv_valid_i && !resv_ok_o && !init_busy_q, clk_i, rst_n_i)

endmodule
