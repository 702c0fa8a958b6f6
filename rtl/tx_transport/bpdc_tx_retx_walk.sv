// =============================================================================
// bpdc_tx_retx_walk.sv : ring tail reads and the abandon rule
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_tx_retx_walk
  import bpdc_pkg::*;
#(
    parameter  int unsigned RETX_BYTES   = 524288,
    parameter  int unsigned TX_ENTRIES   = 1024,
    parameter  int unsigned READ_LATENCY = 1,
    localparam int unsigned RingAddrW    = $clog2(RETX_BYTES / 32)
) (
    input logic clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n_i,
    /* verilator lint_on SYNCASYNCNET */

    // An entry is allocated, a skipped sequence's own included
    input logic                 alloc_i,
    input logic                 done_valid_i,
    input logic                 epoch_wr_i,
    input logic [         31:0] head_i,
    input logic [         31:0] head_last_i,
    input logic [         31:0] tail_i,
    input logic                 tail_move_i,
    input logic                 filling_i,
    input logic [RingAddrW-1:0] ring_head_i,
    input logic [         31:0] force_until_i,
    input logic                 drop_live_i,

    output logic [         31:0] drop_o,
    output logic [RingAddrW-1:0] ring_tail_o,
    output logic                 busy_o,
    output logic                 abandon_o
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned SlotW = $clog2(TX_ENTRIES);
  localparam int unsigned CountW = SlotW + 1;
  localparam int unsigned MaxFrameSlots = 282;
  localparam int unsigned ReserveSlots = 2 * MaxFrameSlots;

  // Entry numbers are wider than the slots they index
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SlotW-1:0] slot_of(input logic [31:0] entry);
    return entry[SlotW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [31:0] drop_q;
  logic [31:0] gap_q;
  logic        empty;

  assign empty = (head_i == tail_i);

  // ===========================================================================
  // Base RAM
  // ===========================================================================

  // Written at allocation with the entry's first ring word. A skipped
  // sequence's entry holds no words and starts at the ring head.
  logic                 base_re;
  logic [    SlotW-1:0] base_raddr;
  logic [RingAddrW-1:0] base_rdata;

  bpdc_ram_1r1w #(
      .DEPTH       (TX_ENTRIES),
      .WIDTH       (RingAddrW),
      .READ_LATENCY(READ_LATENCY)
  ) u_base_ram (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .we_i   (alloc_i),
      .waddr_i(slot_of(head_i)),
      .wdata_i(ring_head_i),
      .re_i   (base_re),
      .raddr_i(base_raddr),
      .rdata_o(base_rdata)
  );

  // ===========================================================================
  // Base reads for the tail and the abandon rule
  // ===========================================================================

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_READ,
    WALK_WAIT,
    WALK_DECIDE
  } walk_e;

  walk_e                    walk_q;
  logic                     walk_req_q;
  logic  [            31:0] tail_read_q;
  logic  [READ_LATENCY-1:0] base_pipe_q;
  logic  [READ_LATENCY-1:0] base_walk_q;
  logic                     tail_read_due;
  logic                     walk_read;
  logic                     walk_read_newer;
  logic  [   RingAddrW-1:0] ring_tail_q;
  logic  [   RingAddrW-1:0] drop_base_q;
  logic  [   RingAddrW-1:0] drop_low_q;
  logic                     drop_wrap_q;
  logic  [            31:0] force_reach_q;
  logic                     force_wrap_q;
  logic                     walk_abandon;
  logic                     walk_more;
  logic  [      CountW-1:0] drop_used;
  logic                     ring_short;
  logic                     force_walk;

  assign tail_read_due   = !empty && (tail_read_q != tail_i);
  assign walk_read       = (walk_q == WALK_READ);

  // When drop follows the tail during a read, the walk reads again, and the
  // earlier read lands first. Only the newest read is taken, so a decision
  // never pairs drop with the first ring word of an older entry.
  assign walk_read_newer = (base_walk_q & ~(READ_LATENCY'(1) << (READ_LATENCY - 1))) != '0;
  assign base_re         = walk_read || tail_read_due;
  assign base_raddr      = walk_read ? slot_of(drop_q) : slot_of(tail_i);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      base_pipe_q <= '0;
      base_walk_q <= '0;
    end else begin
      base_pipe_q <= READ_LATENCY'({base_pipe_q, base_re});
      base_walk_q <= READ_LATENCY'({base_walk_q, walk_read});
    end
  end

  // The ring tail lags the tail by a read, which only understates the room
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      ring_tail_q <= '0;
      tail_read_q <= '0;
    end else begin
      if (alloc_i && empty) begin
        ring_tail_q <= ring_head_i;
        tail_read_q <= tail_i;
      end
      if (base_re && !walk_read) begin
        tail_read_q <= tail_i;
      end
      if (base_pipe_q[READ_LATENCY-1] && !base_walk_q[READ_LATENCY-1] && !(alloc_i && empty)) begin
        ring_tail_q <= base_rdata;
      end
    end
  end

  // ===========================================================================
  // Abandon rule
  // ===========================================================================

  // Room counted as if everything before drop were already reclaimed. The
  // ring head does not move while an entry fills, so a filling entry counts
  // inside the reserve, and the room of the grant after its commit is kept.
  //
  // The rule is read only in WALK_DECIDE, so both distances are tested as
  // intervals against bounds kept in registers, and no subtraction of a
  // pointer lies ahead of the drop step. The ring is short when the ring head
  // lies within ReserveSlots - 1 words behind the base of drop's entry, and
  // drop is forced when force_until lies in (drop, drop + TX_ENTRIES].
  assign drop_used = CountW'(head_i - drop_q);
  assign ring_short = drop_wrap_q ? ((ring_head_i >= drop_low_q) || (ring_head_i <= drop_base_q))
                                  : ((ring_head_i >= drop_low_q) && (ring_head_i <= drop_base_q));
  assign force_walk = force_wrap_q ? ((force_until_i > drop_q) || (force_until_i <= force_reach_q))
                                   : ((force_until_i > drop_q) && (force_until_i <= force_reach_q));
  assign walk_more  = (drop_q != head_i) && !(filling_i && (drop_q == head_last_i))
                    && (force_walk || (32'(drop_used) >= TX_ENTRIES) || ring_short);
  assign walk_abandon = (walk_q == WALK_DECIDE) && walk_more && drop_live_i;

  // The tail's lead over drop is counted in a register, so that the drop
  // update compares a register instead of a 32-bit difference of the
  // pointers. Both pointers start at 0, the tail moves by one, and drop moves
  // by one or to the tail.
  logic drop_step;
  logic drop_catch;
  logic base_stale;

  assign drop_step = (walk_q == WALK_DECIDE) && walk_more;
  assign drop_catch = (gap_q <= 32'(TX_ENTRIES)) && (gap_q != '0) && (walk_q != WALK_DECIDE);
  assign base_stale = alloc_i && (drop_q == head_i) && ((walk_q == WALK_READ) || (walk_q == WALK_WAIT));

  // The step of drop comes late from the abandon rule. The gap one up and
  // one down are held in registers of their own, so the step only selects
  // among registers and sums of a single register. A shared adder with a
  // late operand would otherwise put a carry chain behind the rule.
  logic [31:0] gap_up_q;
  logic [31:0] gap_down_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      gap_q      <= '0;
      gap_up_q   <= 32'd1;
      gap_down_q <= '1;
    end else if (drop_catch) begin
      gap_q      <= 32'(tail_move_i);
      gap_up_q   <= tail_move_i ? 32'd2 : 32'd1;
      gap_down_q <= tail_move_i ? 32'd0 : '1;
    end else if (tail_move_i && !drop_step) begin
      gap_q      <= gap_up_q;
      gap_up_q   <= gap_up_q + 32'd1;
      gap_down_q <= gap_q;
    end else if (drop_step && !tail_move_i) begin
      gap_q      <= gap_down_q;
      gap_up_q   <= gap_q;
      gap_down_q <= gap_down_q - 32'd1;
    end
  end

  // Drop never moves in the cycle before WALK_DECIDE, so the force bound
  // follows drop a cycle behind
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      force_reach_q <= 32'(TX_ENTRIES);
      force_wrap_q  <= 1'b0;
    end else begin
      {force_wrap_q, force_reach_q} <= {1'b0, drop_q} + 33'(TX_ENTRIES);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      walk_q      <= WALK_IDLE;
      walk_req_q  <= 1'b0;
      drop_q      <= '0;
      drop_base_q <= '0;
      drop_low_q  <= '0;
      drop_wrap_q <= 1'b0;
    end else begin
      // The rule also runs at every allocation, so the descriptor of the
      // next grant is freed while this entry fills
      if (done_valid_i || alloc_i || epoch_wr_i) begin
        walk_req_q <= 1'b1;
      end

      case (walk_q)
        WALK_IDLE: begin
          if (walk_req_q) begin
            walk_req_q <= 1'b0;
            walk_q     <= WALK_READ;
          end
        end
        WALK_READ: walk_q <= WALK_WAIT;
        WALK_WAIT: begin
          if (base_walk_q[READ_LATENCY-1] && !walk_read_newer) begin
            drop_base_q <= base_rdata;
            drop_low_q  <= base_rdata - RingAddrW'(ReserveSlots - 1);
            drop_wrap_q <= base_rdata < RingAddrW'(ReserveSlots - 1);
            walk_q      <= WALK_DECIDE;
          end
        end
        default: begin
          if (walk_more) begin
            drop_q <= drop_q + 32'd1;
            walk_q <= WALK_READ;
          end else begin
            walk_q <= WALK_IDLE;
          end
        end
      endcase

      // A base read of the head's slot is stale once the head is allocated,
      // so it is read again
      if (base_stale) begin
        walk_q <= WALK_READ;
      end

      // Drop never falls behind the tail
      if (drop_catch) begin
        drop_q <= tail_i;
        if (walk_q != WALK_IDLE) begin
          walk_q <= WALK_READ;
        end
      end
    end
  end

  assign drop_o      = drop_q;
  assign ring_tail_o = ring_tail_q;
  assign busy_o      = walk_req_q || (walk_q != WALK_IDLE);
  assign abandon_o   = walk_abandon;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_walk_known, walk_q, clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_drop_known, drop_q, clk_i, rst_n_i)
  `BPDC_ASSERT(a_abandon_decided, !walk_abandon || (walk_q == WALK_DECIDE), clk_i, rst_n_i)
  `BPDC_ASSERT(a_gap, gap_q == tail_i - drop_q, clk_i, rst_n_i)
  `BPDC_ASSERT(a_gap_up, gap_up_q == gap_q + 32'd1, clk_i, rst_n_i)
  `BPDC_ASSERT(a_gap_down, gap_down_q == gap_q - 32'd1, clk_i, rst_n_i)
  `BPDC_ASSERT(a_force_reach, walk_q != WALK_DECIDE || force_reach_q == drop_q + 32'(TX_ENTRIES),
               clk_i, rst_n_i)
  `BPDC_ASSERT(
      a_force_walk,
      walk_q != WALK_DECIDE || force_walk == (force_until_i != drop_q && force_until_i - drop_q <= 32'(TX_ENTRIES)),
      clk_i, rst_n_i)

`ifndef BPDC_NO_SVA
  // Ring room as a distance
  logic [RingAddrW-1:0] ring_gap;

  assign ring_gap = drop_base_q - ring_head_i;

  // The base of an entry never allocated is unknown, and the rule does not
  // read it then
  `BPDC_ASSERT(
      a_ring_short,
      walk_q != WALK_DECIDE || drop_q == head_i || ring_short == (32'(ring_gap) < ReserveSlots),
      clk_i, rst_n_i)

  // Slot of each walk read, so the base taken for a decision is drop's own
  logic [SlotW-1:0] walk_slot_q[READ_LATENCY];

  always_ff @(posedge clk_i) begin
    walk_slot_q[0] <= slot_of(drop_q);
    for (int i = 1; i < READ_LATENCY; i++) begin
      walk_slot_q[i] <= walk_slot_q[i-1];
    end
  end

  logic base_taken;

  assign base_taken = (walk_q == WALK_WAIT) && base_walk_q[READ_LATENCY-1] && !walk_read_newer;

  `BPDC_ASSERT(a_base_of_drop, !base_taken || (walk_slot_q[READ_LATENCY-1] == slot_of(drop_q)),
               clk_i, rst_n_i)
`endif

endmodule
