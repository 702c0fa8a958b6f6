// =============================================================================
// bpdc_tx_sealbuf.sv : sealed real-time packets awaiting the wire
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_tx_sealbuf
  import bpdc_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    input logic rt_deadline_i,
    input logic rt_due_i,

    // Slot allocation by the sealer
    input  logic             alloc_i,
    input  logic [DestW-1:0] alloc_dest_i,
    input  logic             alloc_lead_i,
    input  logic             alloc_last_copy_i,
    input  logic             alloc_stale_i,
    output logic             slot_free_o,

    // Sealed words from the crypto unit
    input  logic            seal_out_valid_i,
    output logic            seal_out_ready_o,
    input  bpdc_seal_beat_t seal_out_beat_i,
    input  logic            seal_out_fail_i,

    // Oldest sealed packet
    output logic             head_ready_o,
    output logic             head_slot_o,
    output logic [DestW-1:0] head_dest_o,
    output logic             head_lead_o,
    output logic             head_last_copy_o,
    output logic [     11:0] head_words_o,
    // The head's sum is head_sum_new_o when head_sum_pick_new_o is set, and
    // head_sum_held_o otherwise
    output logic [     31:0] head_sum_new_o,
    output logic [     31:0] head_sum_held_o,
    output logic             head_sum_pick_new_o,
    input  logic             take_i,

    // Words of the packet being framed
    output logic             pay_valid_o,
    input  logic             pay_ready_i,
    output logic [DataW-1:0] pay_data_o,
    output logic             pay_last_o,

    output logic [1:0] drop_o
);

  localparam int unsigned NumSlots = 2;
  localparam int unsigned SlotWords = 1152;
  localparam int unsigned RamDepth = NumSlots * SlotWords;
  localparam int unsigned RamAddrW = $clog2(RamDepth);

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_SEAL,
    SLOT_READY,
    SLOT_SEND
  } slot_state_e;

  function automatic logic [RamAddrW-1:0] slot_base(input logic slot);
    return slot ? RamAddrW'(SlotWords) : '0;
  endfunction

  // ===========================================================================
  // Liveness
  // ===========================================================================

  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Sealed words in
  // ===========================================================================

  logic                out_fire;
  logic [        11:0] word_index;
  logic [        11:0] write_index_q;
  logic                fill_slot_q;
  logic                sum_slot_q;
  logic                sum_valid;
  logic [        31:0] sum;
  logic [RamAddrW-1:0] waddr;

  assign seal_out_ready_o = alive_q;
  assign out_fire         = seal_out_valid_i && seal_out_ready_o;
  assign word_index       = seal_out_beat_i.sop ? 12'd0 : write_index_q;
  assign waddr            = slot_base(fill_slot_q) + RamAddrW'(word_index);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      write_index_q <= '0;
      fill_slot_q   <= 1'b0;
      sum_slot_q    <= 1'b0;
    end else if (out_fire) begin
      write_index_q <= word_index + 12'd1;
      if (seal_out_beat_i.eop) begin
        fill_slot_q <= !fill_slot_q;
        sum_slot_q  <= fill_slot_q;
      end
    end
  end

  bpdc_tx_csum_acc u_csum (
      .clk_i      (clk_i),
      .rst_n_i    (rst_n_i),
      .valid_i    (out_fire),
      .first_i    (seal_out_beat_i.sop),
      .last_i     (seal_out_beat_i.eop),
      .data_i     (seal_out_beat_i.data),
      .sum_valid_o(sum_valid),
      .sum_o      (sum)
  );

  // ===========================================================================
  // Slot state
  // ===========================================================================

  slot_state_e [NumSlots-1:0]            state_q;
  slot_state_e [NumSlots-1:0]            state_d;
  logic        [NumSlots-1:0]            stale_q;
  logic        [NumSlots-1:0]            stale_d;
  logic        [NumSlots-1:0]            failed_q;
  logic        [NumSlots-1:0][DestW-1:0] dest_q;
  logic        [NumSlots-1:0]            lead_q;
  logic        [NumSlots-1:0]            lead_d;
  logic        [NumSlots-1:0]            last_copy_q;
  logic        [NumSlots-1:0][     11:0] words_q;
  logic        [NumSlots-1:0][     31:0] sum_q;
  logic                                  alloc_slot_q;
  logic                                  head_q;
  logic                                  head_d;
  logic                                  pay_done;
  logic        [         1:0]            drop_sealed;
  logic        [         1:0]            drop_deadline;

  always_comb begin
    lead_d = lead_q;
    if (alloc_i) begin
      lead_d[alloc_slot_q] = alloc_lead_i;
    end
  end

  always_comb begin
    state_d       = state_q;
    stale_d       = stale_q;
    drop_sealed   = 2'd0;
    drop_deadline = 2'd0;

    if (alloc_i) begin
      state_d[alloc_slot_q] = SLOT_SEAL;
      stale_d[alloc_slot_q] = alloc_stale_i;
    end
    if (pay_done) begin
      state_d[head_q] = SLOT_FREE;
    end
    // A packet the crypto unit could not seal is freed without a drop count,
    // because the crypto unit counts it
    if (sum_valid) begin
      if (failed_q[sum_slot_q]) begin
        state_d[sum_slot_q] = SLOT_FREE;
      end else if (stale_d[sum_slot_q]) begin
        state_d[sum_slot_q] = SLOT_FREE;
        drop_sealed         = 2'd1;
      end else begin
        state_d[sum_slot_q] = SLOT_READY;
      end
    end
    if (take_i) begin
      state_d[head_q] = SLOT_SEND;
    end

    // Real-time deadline, and copies other than leads while it is due
    if (rt_deadline_i || rt_due_i) begin
      for (int s = 0; s < NumSlots; s++) begin
        if (!rt_deadline_i && lead_d[s]) begin
          continue;
        end else if (state_d[s] == SLOT_READY) begin
          state_d[s]    = SLOT_FREE;
          drop_deadline = drop_deadline + 2'd1;
        end else if (state_d[s] == SLOT_SEAL) begin
          stale_d[s] = 1'b1;
        end
      end
    end
  end

  // Follow the slots in the order they were allocated
  always_comb begin
    head_d = head_q;
    if (state_d[head_q] == SLOT_FREE && state_d[!head_q] != SLOT_FREE) begin
      head_d = !head_q;
    end else if (state_d == {SLOT_FREE, SLOT_FREE}) begin
      head_d = alloc_i ? !alloc_slot_q : alloc_slot_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q      <= {SLOT_FREE, SLOT_FREE};
      stale_q      <= '0;
      failed_q     <= '0;
      alloc_slot_q <= 1'b0;
      head_q       <= 1'b0;
    end else begin
      state_q <= state_d;
      stale_q <= stale_d;
      head_q  <= head_d;
      if (alloc_i) begin
        alloc_slot_q <= !alloc_slot_q;
        failed_q[alloc_slot_q] <= 1'b0;
      end
      if (out_fire && seal_out_beat_i.eop && seal_out_fail_i) begin
        failed_q[fill_slot_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      dest_q[alloc_slot_q]      <= alloc_dest_i;
      lead_q[alloc_slot_q]      <= alloc_lead_i;
      last_copy_q[alloc_slot_q] <= alloc_last_copy_i;
    end
    if (out_fire && seal_out_beat_i.eop) begin
      words_q[fill_slot_q] <= word_index + 12'd1;
    end
    if (sum_valid) begin
      sum_q[sum_slot_q] <= sum;
    end
  end

  // The head is offered in the cycle its sum lands, one cycle before the
  // slot state shows it
  logic sum_at_head;

  assign sum_at_head = sum_valid && (sum_slot_q == head_q) && !stale_q[head_q] && !failed_q[head_q];

  assign slot_free_o = alive_q && (state_q[alloc_slot_q] == SLOT_FREE);
  assign head_ready_o = (state_q[head_q] == SLOT_READY) || sum_at_head;
  assign head_slot_o = head_q;
  assign head_dest_o = dest_q[head_q];
  assign head_lead_o = lead_q[head_q];
  assign head_last_copy_o = last_copy_q[head_q];
  assign head_words_o = words_q[head_q];
  assign head_sum_new_o = sum;
  assign head_sum_held_o = sum_q[head_q];
  assign head_sum_pick_new_o = sum_at_head;
  assign drop_o = drop_sealed + drop_deadline;

  // ===========================================================================
  // Sealed packet RAM
  // ===========================================================================

  logic                re;
  logic [RamAddrW-1:0] raddr;
  logic [   DataW-1:0] rdata;
  logic                reader_idle;

  bpdc_ram_1r1w #(
      .DEPTH(RamDepth),
      .WIDTH(DataW)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (out_fire),
      .waddr_i(waddr),
      .wdata_i(seal_out_beat_i.data),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  bpdc_tx_reader #(
      .DEPTH(RamDepth)
  ) u_reader (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .start_i(take_i),
      .base_i (slot_base(head_q)),
      .words_i(words_q[head_q]),
      .avail_i('1),
      .idle_o (reader_idle),
      .re_o   (re),
      .raddr_o(raddr),
      .rdata_i(rdata),
      .valid_o(pay_valid_o),
      .ready_i(pay_ready_i),
      .data_o (pay_data_o),
      .last_o (pay_last_o)
  );

  assign pay_done = pay_valid_o && pay_ready_i && pay_last_o;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_ready_known, seal_out_ready_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_alloc_free, !alloc_i || slot_free_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_take_ready, !take_i || head_ready_o && reader_idle, clk_i, rst_n_i)
  `BPDC_ASSERT(a_take_not_deadline, !take_i || !rt_deadline_i, clk_i, rst_n_i)
  `BPDC_ASSERT(a_fill_sealing, !out_fire || state_q[fill_slot_q] == SLOT_SEAL, clk_i, rst_n_i)
  `BPDC_ASSERT(a_aad_header, !out_fire || !seal_out_beat_i.aad || word_index < 12'(ThdrWords),
               clk_i, rst_n_i)
  `BPDC_ASSERT(a_fill_room, !out_fire || word_index < 12'(SlotWords), clk_i, rst_n_i)
  `BPDC_ASSERT(a_pay_sending, !pay_valid_o || state_q[head_q] == SLOT_SEND, clk_i, rst_n_i)
  `BPDC_COVER(c_drop_sealing, rt_deadline_i && state_q != {SLOT_FREE, SLOT_FREE}, clk_i, rst_n_i)

endmodule
