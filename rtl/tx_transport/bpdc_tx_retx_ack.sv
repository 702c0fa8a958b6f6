// =============================================================================
// bpdc_tx_retx_ack.sv : ack and NAK spans onto table groups
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_tx_retx_ack
  import bpdc_pkg::*;
#(
    parameter  int unsigned TX_ENTRIES = 1024,
    localparam int unsigned SlotW      = $clog2(TX_ENTRIES),
    localparam int unsigned GroupBits  = 64,
    localparam int unsigned Groups     = TX_ENTRIES / GroupBits,
    localparam int unsigned GroupW     = $clog2(Groups)
) (
    input logic clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n_i,
    /* verilator lint_on SYNCASYNCNET */

    // Accepted control packets of this destination
    input  logic       pkt_valid_i,
    // Only the type, tail flag and ack fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  bpdc_thdr_t pkt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       pkt_drop_o,

    // Epoch mapping and pointers
    input logic [31:0] epoch_i,
    input logic [31:0] epoch_old_i,
    input logic        old_live_i,
    input logic [31:0] base_cur_i,
    input logic [31:0] base_old_i,
    input logic [31:0] boundary_i,
    input logic [31:0] tail_i,
    input logic [31:0] send_i,

    // One group per cycle
    output logic                 op_valid_o,
    output logic                 op_resend_o,
    output logic [   GroupW-1:0] op_group_o,
    output logic [GroupBits-1:0] op_mask_o,
    output logic                 busy_o
);

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned NumSpans = NumRanges + 1;
  localparam int unsigned OffW = SlotW + 1;
  localparam int unsigned ReachW = 9;

  if (TX_ENTRIES < 2 * GroupBits || (1 << SlotW) != TX_ENTRIES) begin : g_bad_entries
    $error("TX_ENTRIES must be a power of two of at least 128");
  end

  // ===========================================================================
  // Packet queue
  // ===========================================================================

  typedef struct packed {
    logic                        nak;
    logic                        tail;
    logic [31:0]                 ack_epoch;
    logic [31:0]                 ack_high;
    bpdc_range_t [NumRanges-1:0] ranges;
  } ack_pkt_t;

  ack_pkt_t pkt_in;
  ack_pkt_t head;
  // The epoch of the registered packet is compared at the pop already
  /* verilator lint_off UNUSEDSIGNAL */
  ack_pkt_t pkt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     queue_full;
  logic     queue_empty;
  logic     pop;

  assign pkt_in = '{
          nak: (pkt_i.ptype == PTYPE_NAK),
          tail: pkt_i.flags.tail,
          ack_epoch: pkt_i.ack_epoch,
          ack_high: pkt_i.ack_high,
          ranges: pkt_i.ranges
      };

  // A packet that finds the queue full is dropped, never pushed
  bpdc_fifo_sync #(
      .WIDTH($bits(ack_pkt_t)),
      .DEPTH(QueueDepth)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (pkt_valid_i && !queue_full),
      .wdata_i(pkt_in),
      .full_o (queue_full),
      .pop_i  (pop),
      .rdata_o(head),
      .empty_o(queue_empty),
      // Occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign pkt_drop_o = pkt_valid_i && queue_full;

  // ===========================================================================
  // Stage A: spans in sequences, tail snapshot
  // ===========================================================================

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_LOAD,
    ST_SHIFT,
    ST_SPANS,
    ST_OFFSET,
    ST_CLIP,
    ST_WALK
  } state_e;

  state_e                      state_q;
  logic   [NumSpans-1:0]       span_on_q;
  logic   [NumSpans-1:0][31:0] span_lo_q;
  logic   [NumSpans-1:0][31:0] span_hi_q;
  logic   [        31:0]       base_q;
  logic   [        31:0]       tail_q;
  logic   [        31:0]       shift_q;
  logic                        shift_carry_q;
  logic                        map_cur_q;
  logic                        map_old_q;
  logic   [    OffW-1:0]       limit_q;
  logic   [    OffW-1:0]       start_q;
  logic   [   SlotW-1:0]       tail_slot_q;
  logic                        resend_q;
  logic                        map_cur;
  logic                        map_old;
  logic   [NumSpans-1:0]       span_on;
  logic   [NumSpans-1:0][31:0] span_lo;
  logic   [NumSpans-1:0][31:0] span_hi;

  assign pop = (state_q == ST_IDLE) && !queue_empty;

  logic [ReachW-1:0] reach_q[NumRanges];

  // The queue's read mux and the epoch compares are registered before the
  // span arithmetic
  always_ff @(posedge clk_i) begin
    if (pop) begin
      pkt       <= head;
      map_cur_q <= (head.ack_epoch == epoch_i);
      map_old_q <= (head.ack_epoch != epoch_i) && old_live_i && (head.ack_epoch == epoch_old_i);
      for (int r = 0; r < NumRanges; r++) begin
        reach_q[r] <= ReachW'(head.ranges[r].offset) + ReachW'(head.ranges[r].length) - ReachW'(1);
      end
    end
  end

  assign map_cur = map_cur_q;
  assign map_old = map_old_q;

  // Span 0 is the high sequence of an ack, or everything after it for a NAK
  // with the tail flag. A range covers high - offset - length + 1 up to
  // high - offset. The reach offset + length - 1 is summed at the pop, so
  // that each bound here is one subtraction.
  always_comb begin
    span_on[0] = (map_cur || map_old) && (!pkt.nak || pkt.tail);
    span_lo[0] = pkt.ack_high + 32'(pkt.nak);
    span_hi[0] = pkt.ack_high + (pkt.nak ? 32'(TX_ENTRIES) : 32'd0);
    for (int r = 0; r < NumRanges; r++) begin
      span_on[r+1] = (map_cur || map_old) && (pkt.ranges[r].length != 8'd0);
      span_lo[r+1] = pkt.ack_high - 32'(reach_q[r]);
      span_hi[r+1] = pkt.ack_high - 32'(pkt.ranges[r].offset);
    end
  end

  // The entries that a packet may touch start at the tail, or at the epoch
  // boundary for the current epoch while old-epoch entries remain, and end at
  // send, or at the boundary for the old epoch. A sequence of one epoch thus
  // never lands on an entry of the other.
  logic [OffW-1:0] send_off;
  logic [OffW-1:0] boundary_off;
  logic [OffW-1:0] start;
  logic [OffW-1:0] limit;

  assign send_off     = OffW'(send_i - tail_i);
  assign boundary_off = OffW'(boundary_i - tail_i);
  assign start        = (map_cur && old_live_i) ? boundary_off : '0;

  always_comb begin
    limit = send_off;
    if (map_old) begin
      if (!old_live_i) begin
        limit = '0;
      end else if (boundary_off < send_off) begin
        limit = boundary_off;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ST_LOAD) begin
      resend_q    <= pkt.nak;
      tail_slot_q <= tail_i[SlotW-1:0];
      limit_q     <= limit;
      start_q     <= start;
      base_q      <= map_cur ? base_cur_i : base_old_i;
      tail_q      <= tail_i;
      span_on_q   <= span_on;
      span_lo_q   <= span_lo;
      span_hi_q   <= span_hi;
    end
  end

  // ===========================================================================
  // Stage B: offsets from the tail snapshot
  // ===========================================================================

  // The shift and the offsets are 32-bit serial sums. Each is formed in two
  // 16-bit halves on consecutive cycles with the carry registered between,
  // because synthesis built each whole sum as one carry chain that missed the
  // clock.
  logic [NumSpans-1:0][31:0] off_lo_q;
  logic [NumSpans-1:0][31:0] off_hi_q;
  logic [NumSpans-1:0]       off_lo_carry_q;
  logic [NumSpans-1:0]       off_hi_carry_q;
  logic [NumSpans-1:0]       off_on_q;

  always_ff @(posedge clk_i) begin
    if (state_q == ST_SHIFT) begin
      {shift_carry_q, shift_q[15:0]} <= {1'b0, base_q[15:0]} + {1'b0, ~tail_q[15:0]} + 17'd1;
    end
    if (state_q == ST_SPANS) begin
      shift_q[31:16] <= base_q[31:16] + ~tail_q[31:16] + 16'(shift_carry_q);
      for (int s = 0; s < NumSpans; s++) begin
        {off_lo_carry_q[s], off_lo_q[s][15:0]} <= {1'b0, span_lo_q[s][15:0]}
                                                + {1'b0, shift_q[15:0]};
        {off_hi_carry_q[s], off_hi_q[s][15:0]} <= {1'b0, span_hi_q[s][15:0]}
                                                + {1'b0, shift_q[15:0]};
      end
    end
    if (state_q == ST_OFFSET) begin
      for (int s = 0; s < NumSpans; s++) begin
        off_lo_q[s][31:16] <= span_lo_q[s][31:16] + shift_q[31:16] + 16'(off_lo_carry_q[s]);
        off_hi_q[s][31:16] <= span_hi_q[s][31:16] + shift_q[31:16] + 16'(off_hi_carry_q[s]);
        off_on_q[s]        <= span_on_q[s];
      end
    end
  end

  // ===========================================================================
  // Stage C: clip to the sent entries and turn into slots
  // ===========================================================================

  // Offsets are serial distances from the tail. A span whose upper end lies
  // below the first entry of its epoch or whose lower end lies at or past the
  // end of its epoch's entries touches nothing.
  logic [NumSpans-1:0]           clip_on;
  logic [NumSpans-1:0][OffW-1:0] clip_lo;
  logic [NumSpans-1:0][OffW-1:0] clip_hi;
  logic [NumSpans-1:0]           lo_below;
  logic [NumSpans-1:0]           hi_below;
  logic [NumSpans-1:0]           lo_past;
  logic [NumSpans-1:0]           hi_past;

  always_comb begin
    for (int s = 0; s < NumSpans; s++) begin
      lo_below[s] = off_lo_q[s][31] || (off_lo_q[s] < 32'(start_q));
      hi_below[s] = off_hi_q[s][31] || (off_hi_q[s] < 32'(start_q));
      lo_past[s] = !lo_below[s] && (off_lo_q[s] >= 32'(limit_q));
      hi_past[s] = !hi_below[s] && (off_hi_q[s] >= 32'(limit_q));
      clip_on[s]  = off_on_q[s] && !hi_below[s] && !lo_past[s] && (limit_q > start_q)
                  && (lo_below[s] || (off_lo_q[s] <= off_hi_q[s]));
      clip_lo[s] = lo_below[s] ? start_q : OffW'(off_lo_q[s]);
      clip_hi[s] = hi_past[s] ? limit_q - OffW'(1) : OffW'(off_hi_q[s]);
    end
  end

  logic [NumSpans-1:0]             walk_on_q;
  logic [NumSpans-1:0][ SlotW-1:0] walk_lo_q;
  logic [NumSpans-1:0][ SlotW-1:0] walk_hi_q;
  logic [NumSpans-1:0]             walk_wrap_q;
  logic [NumSpans-1:0][  GroupW:0] walk_count_q;
  logic [NumSpans-1:0][ SlotW-1:0] lo_slot;
  logic [NumSpans-1:0][ SlotW-1:0] hi_slot;
  logic [NumSpans-1:0][GroupW-1:0] lo_group;
  logic [NumSpans-1:0][GroupW-1:0] hi_group;
  logic [NumSpans-1:0][  GroupW:0] group_count;

  // A span that wraps into its own first group visits it twice
  always_comb begin
    for (int s = 0; s < NumSpans; s++) begin
      lo_slot[s]  = tail_slot_q + SlotW'(clip_lo[s]);
      hi_slot[s]  = tail_slot_q + SlotW'(clip_hi[s]);
      lo_group[s] = lo_slot[s][SlotW-1-:GroupW];
      hi_group[s] = hi_slot[s][SlotW-1-:GroupW];
      if (lo_group[s] == hi_group[s] && lo_slot[s] > hi_slot[s]) begin
        group_count[s] = (GroupW + 1)'(Groups + 1);
      end else begin
        group_count[s] = {1'b0, hi_group[s] - lo_group[s]} + (GroupW + 1)'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ST_CLIP) begin
      walk_on_q    <= clip_on;
      walk_lo_q    <= lo_slot;
      walk_hi_q    <= hi_slot;
      walk_count_q <= group_count;
      for (int s = 0; s < NumSpans; s++) begin
        walk_wrap_q[s] <= (lo_slot[s] > hi_slot[s]);
      end
    end
  end

  // ===========================================================================
  // Stage D: walk the groups of each span
  // ===========================================================================

  logic [$clog2(NumSpans)-1:0] span_q;
  logic [          GroupW-1:0] group_q;
  logic [            GroupW:0] left_q;
  logic                        span_first;
  logic                        span_done;
  logic                        last_span;
  logic [          GroupW-1:0] cur_group;
  logic [       GroupBits-1:0] ge_lo;
  logic [       GroupBits-1:0] le_hi;

  assign span_first = (left_q == '0);
  assign cur_group  = span_first ? walk_lo_q[span_q][SlotW-1-:GroupW] : group_q;
  assign last_span  = (32'(span_q) == NumSpans - 1);

  // Mask of the slots of the current group that lie inside the span
  function automatic logic [GroupBits-1:0] ge_mask(input logic [GroupW-1:0] group,
                                                   input logic [SlotW-1:0] slot);
    logic [GroupW-1:0] slot_group;
    slot_group = slot[SlotW-1-:GroupW];
    if (slot_group < group) begin
      return '1;
    end else if (slot_group > group) begin
      return '0;
    end else begin
      return ~((GroupBits'(1) << slot[5:0]) - GroupBits'(1));
    end
  endfunction

  function automatic logic [GroupBits-1:0] le_mask(input logic [GroupW-1:0] group,
                                                   input logic [SlotW-1:0] slot);
    logic [GroupW-1:0] slot_group;
    slot_group = slot[SlotW-1-:GroupW];
    if (slot_group > group) begin
      return '1;
    end else if (slot_group < group) begin
      return '0;
    end else begin
      return {GroupBits{1'b1}} >> (6'd63 - slot[5:0]);
    end
  endfunction

  assign ge_lo     = ge_mask(cur_group, walk_lo_q[span_q]);
  assign le_hi     = le_mask(cur_group, walk_hi_q[span_q]);
  assign span_done = !walk_on_q[span_q] || (left_q == walk_count_q[span_q] - (GroupW + 1)'(1));

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q <= ST_IDLE;
      span_q  <= '0;
      group_q <= '0;
      left_q  <= '0;
    end else begin
      case (state_q)
        ST_IDLE:   if (pop) state_q <= ST_LOAD;
        ST_LOAD:   state_q <= ST_SHIFT;
        ST_SHIFT:  state_q <= ST_SPANS;
        ST_SPANS:  state_q <= ST_OFFSET;
        ST_OFFSET: state_q <= ST_CLIP;
        ST_CLIP: begin
          state_q <= ST_WALK;
          span_q  <= '0;
          left_q  <= '0;
        end
        default: begin
          if (span_done) begin
            left_q <= '0;
            if (last_span) begin
              state_q <= ST_IDLE;
            end else begin
              span_q <= span_q + 1'b1;
            end
          end else begin
            left_q  <= left_q + 1'b1;
            group_q <= cur_group + 1'b1;
          end
        end
      endcase
    end
  end

  assign op_valid_o  = (state_q == ST_WALK) && walk_on_q[span_q];
  assign op_resend_o = resend_q;
  assign op_group_o  = cur_group;
  assign op_mask_o   = walk_wrap_q[span_q] ? (ge_lo | le_hi) : (ge_lo & le_hi);
  assign busy_o      = (state_q != ST_IDLE) || !queue_empty;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_op_known, op_valid_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_mask_nonzero, !op_valid_o || (op_mask_o != '0), clk_i, rst_n_i)
  `BPDC_COVER(c_queue_full, queue_full, clk_i, rst_n_i)
  `BPDC_COVER(c_wrap_span, op_valid_o && walk_wrap_q[span_q], clk_i, rst_n_i)

endmodule
