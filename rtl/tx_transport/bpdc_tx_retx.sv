// =============================================================================
// bpdc_tx_retx.sv : retransmit buffer of one destination
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_tx_retx
  import bpdc_pkg::*;
#(
    parameter  int unsigned RETX_BYTES   = 524288,
    parameter  int unsigned TX_ENTRIES   = 1024,
    parameter  int unsigned READ_LATENCY = 1,
    localparam int unsigned FrameWordW   = 11,
    localparam int unsigned FrameBytesW  = 14
) (
    input logic                   clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic                   rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    input logic                   active_i,
    input logic [           15:0] send_window_i,
    input logic [TimerDelayW-1:0] retx_timeout_i,
    input logic [            7:0] giveup_i,
    input logic [           31:0] epoch_i,
    input logic                   epoch_wr_i,

    // Allocation at the settled grant
    output logic room_o,
    output logic busy_o,
    input  logic alloc_i,
    input  logic skip_i,

    // Frame words and commit of the filling entry
    input logic                   app_valid_i,
    input logic [ FrameWordW-1:0] app_word_i,
    input logic [      DataW-1:0] app_data_i,
    input logic                   done_valid_i,
    input logic [FrameBytesW-1:0] done_bytes_i,
    input logic                   done_cancel_i,

    // Accepted acks and NAKs
    input  logic       ctl_valid_i,
    input  bpdc_thdr_t ctl_hdr_i,
    output logic       ctl_drop_o,

    // Retransmit timer
    output logic                   arm_valid_o,
    output logic                   arm_cancel_o,
    output logic [TimerDelayW-1:0] arm_delay_o,
    input  logic                   arm_ready_i,
    input  logic                   exp_i,

    // Offers, class 0 resend and class 1 first send
    output logic [1:0]                  offer_valid_o,
    output logic [1:0][FrameBytesW-1:0] offer_bytes_o,
    input  logic [1:0]                  take_i,

    // Frame words of the taken entry
    output logic             rd_active_o,
    output logic             rd_valid_o,
    output logic [DataW-1:0] rd_data_o,
    output logic [KeepW-1:0] rd_keep_o,
    output logic             rd_last_o,
    output logic             rd_cut_o,
    input  logic             rd_ready_i,

    output logic abandon_o,
    output logic giveup_o,
    output logic cut_o
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned RingWords = RETX_BYTES / 32;
  localparam int unsigned RingAddrW = $clog2(RingWords);
  localparam int unsigned SlotW = $clog2(TX_ENTRIES);
  localparam int unsigned CountW = SlotW + 1;
  localparam int unsigned GroupBits = 64;
  localparam int unsigned Groups = TX_ENTRIES / GroupBits;
  localparam int unsigned GroupW = $clog2(Groups);
  localparam int unsigned MaxFrameWords = 1127;
  localparam int unsigned FrameSlotW = FrameWordW - 2;
  localparam int unsigned MaxFrameSlots = 282;

  if ((1 << RingAddrW) != RingWords || RingWords < 2048 || RingWords > 16384) begin : g_bad_ring
    $error("RETX_BYTES must be a power of two from 65536 to 524288");
  end

  typedef struct packed {
    logic [RingAddrW-1:0]   base;
    logic [FrameBytesW-1:0] bytes;
  } desc_t;

  typedef struct packed {
    logic [FrameSlotW-1:0] slots;
    logic [FrameWordW-1:0] words;
    logic [KeepW-1:0]      keep;
  } frame_len_t;

  // Entry numbers and byte counts are wider than the fields they index
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SlotW-1:0] slot_of(input logic [31:0] entry);
    return entry[SlotW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Ring words of a frame, which starts on a ring word
  function automatic logic [RingAddrW-1:0] slots_of(input logic [FrameBytesW-1:0] bytes);
    return RingAddrW'((bytes + FrameBytesW'(31)) >> 5);
  endfunction

  // Read counts of a frame, taken from its byte count when an offer loads
  function automatic frame_len_t len_of(input logic [FrameBytesW-1:0] bytes);
    frame_len_t len;
    len.slots = FrameSlotW'(slots_of(bytes));
    len.words = FrameWordW'((bytes + FrameBytesW'(7)) >> 3);
    len.keep  = (bytes[2:0] == 3'd0) ? 8'hFF : ((8'd1 << bytes[2:0]) - 8'd1);
    return len;
  endfunction

  // ===========================================================================
  // Pointers
  // ===========================================================================

  logic [          31:0] head_q;
  logic [          31:0] head_next_q;
  logic [          31:0] head_last_q;
  logic [          31:0] send_q;
  logic [          31:0] tail_q;
  logic [          31:0] drop;
  logic                  filling_q;
  logic [ RingAddrW-1:0] fill_base_q;
  logic [ RingAddrW-1:0] ring_head_q;
  logic [ RingAddrW-1:0] ring_tail;
  logic [    CountW-1:0] used;
  logic                  reading;
  logic                  flushing;
  logic                  taken;
  logic [    CountW-1:0] in_flight;
  logic [   RingAddrW:0] ring_free;
  logic                  empty;
  logic [TX_ENTRIES-1:0] live_q;
  logic [TX_ENTRIES-1:0] sent_q;
  logic [TX_ENTRIES-1:0] resend;
  logic                  tail_move;

  assign used      = CountW'(head_q - tail_q);
  assign in_flight = CountW'(send_q - tail_q);
  assign empty     = (head_q == tail_q);

  // An allocation or a skip takes the entry at the head
  assign taken     = alloc_i || skip_i;

  // A read does not hold ring words. An append that reaches words a read has
  // still to fetch cuts that read instead, so the builder never waits.
  assign ring_free = empty ? (RingAddrW + 1)'(RingWords) : {1'b0, ring_tail - ring_head_q};

  // An allocation counts descriptors from the tail of READ_LATENCY - 1 cycles
  // ago. A resend read of a slot's previous entry can be issued up to a cycle
  // after that entry is freed, and it must have landed before the slot is
  // allocated again.
  localparam int unsigned TailLag = READ_LATENCY - 1;

  logic [CountW-1:0] tail_seen;
  logic [CountW-1:0] used_seen;

  if (TailLag == 0) begin : g_tail_now
    assign tail_seen = CountW'(tail_q);
  end else begin : g_tail_lag
    logic [CountW-1:0] tail_lag_q[TailLag];

    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        for (int i = 0; i < TailLag; i++) tail_lag_q[i] <= '0;
      end else begin
        tail_lag_q[0] <= CountW'(tail_q);
        for (int i = 1; i < TailLag; i++) tail_lag_q[i] <= tail_lag_q[i-1];
      end
    end

    assign tail_seen = tail_lag_q[TailLag-1];
  end

  assign used_seen = CountW'(head_q) - tail_seen;

  // Room and busy are registered to keep the pointers off the grant. A value
  // one cycle old is safe: an allocation and a commit set busy in the cycle
  // they happen, and room only grows between them while the walk and the
  // tail run.
  logic desc_free;
  logic ring_room;
  logic room;
  logic busy;
  logic hold;
  logic room_q;
  logic busy_q;

  assign desc_free = (32'(used_seen) < TX_ENTRIES);
  assign ring_room = (32'(ring_free) >= MaxFrameSlots);
  assign room      = !filling_q && desc_free && ring_room;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      room_q <= 1'b0;
      busy_q <= 1'b1;
    end else begin
      room_q <= room && !taken;
      busy_q <= busy || taken || done_valid_i;
    end
  end

  // Room wait after the writes
  //
  // The abandon rule and the tail run beside the grant. A grant waits for
  // ring room at most RoomWait cycles after the writes of the previous
  // commit and is skipped after that, so no walk of the rule or of the tail
  // holds it longer. The abandon rule keeps a second maximum frame in
  // reserve, so the room is normally there at once. A skip takes an entry,
  // so a grant always waits for a free descriptor, which the walk frees
  // while the previous entry fills.
  localparam int unsigned RoomWait = 7;
  localparam int unsigned RoomWaitW = $clog2(RoomWait + 1);

  logic [RoomWaitW-1:0] room_wait_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      room_wait_q <= '0;
    end else if (hold || taken) begin
      room_wait_q <= '0;
    end else if (!ring_room && (32'(room_wait_q) != RoomWait)) begin
      room_wait_q <= room_wait_q + RoomWaitW'(1);
    end
  end

  assign room_o = room_q;
  assign busy_o = busy_q;

  // ===========================================================================
  // Epochs
  // ===========================================================================

  logic [31:0] epoch_old;
  logic [31:0] boundary;
  logic [31:0] offset_cur;
  logic [31:0] offset_old;
  logic [31:0] force_until;
  logic        old_live;
  logic        gate;

  bpdc_tx_retx_epoch u_epoch (
      .clk_i        (clk_i),
      .rst_n_i      (rst_n_i),
      .epoch_i      (epoch_i),
      .epoch_wr_i   (epoch_wr_i),
      .head_i       (head_q),
      .send_i       (send_q),
      .tail_i       (tail_q),
      .epoch_old_o  (epoch_old),
      .boundary_o   (boundary),
      .offset_cur_o (offset_cur),
      .offset_old_o (offset_old),
      .force_until_o(force_until),
      .old_live_o   (old_live),
      .gate_o       (gate)
  );

  // ===========================================================================
  // Descriptor RAMs
  // ===========================================================================

  // The descriptor RAM is written at the commit and serves the offers. The
  // first ring word of each entry has its own RAM in the walk below.
  logic desc_we;
  logic desc_re;
  logic [SlotW-1:0] desc_raddr;
  desc_t desc_rdata;
  desc_t desc_wdata;

  assign desc_we    = done_valid_i && !done_cancel_i;
  assign desc_wdata = '{base: fill_base_q, bytes: done_bytes_i};

  bpdc_ram_1r1w #(
      .DEPTH       (TX_ENTRIES),
      .WIDTH       ($bits(desc_t)),
      .READ_LATENCY(READ_LATENCY)
  ) u_desc_ram (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .we_i   (desc_we),
      .waddr_i(slot_of(head_q - 32'd1)),
      .wdata_i(desc_wdata),
      .re_i   (desc_re),
      .raddr_i(desc_raddr),
      .rdata_o(desc_rdata)
  );

  // ===========================================================================
  // Ring tail and abandon rule
  // ===========================================================================

  logic walk_busy;
  logic walk_abandon;

  bpdc_tx_retx_walk #(
      .RETX_BYTES  (RETX_BYTES),
      .TX_ENTRIES  (TX_ENTRIES),
      .READ_LATENCY(READ_LATENCY)
  ) u_walk (
      .clk_i        (clk_i),
      .rst_n_i      (rst_n_i),
      .alloc_i      (taken),
      .done_valid_i (done_valid_i),
      .epoch_wr_i   (epoch_wr_i),
      .head_i       (head_q),
      .head_last_i  (head_last_q),
      .tail_i       (tail_q),
      .tail_move_i  (tail_move),
      .filling_i    (filling_q),
      .ring_head_i  (ring_head_q),
      .force_until_i(force_until),
      .drop_live_i  (live_q[slot_of(drop)]),
      .drop_o       (drop),
      .ring_tail_o  (ring_tail),
      .busy_o       (walk_busy),
      .abandon_o    (walk_abandon)
  );

  // ===========================================================================
  // Resend flags and search
  // ===========================================================================

  logic [TX_ENTRIES-1:0] resend_mark;
  logic [TX_ENTRIES-1:0] resend_clear;
  logic                  cand_slot_found;
  logic [     SlotW-1:0] cand_slot;

  bpdc_tx_retx_search #(
      .TX_ENTRIES(TX_ENTRIES)
  ) u_search (
      .clk_i      (clk_i),
      .rst_n_i    (rst_n_i),
      .mark_i     (resend_mark),
      .clear_i    (resend_clear),
      .tail_slot_i(slot_of(tail_q)),
      .tail_move_i(tail_move),
      .resend_o   (resend),
      .found_o    (cand_slot_found),
      .slot_o     (cand_slot)
  );

  // ===========================================================================
  // Offers
  // ===========================================================================

  // The descriptor port alternates between the resend candidate and the
  // first-send candidate. Each offer is checked against the flags of the
  // cycle in which it is taken.
  logic                          turn_q;
  logic       [READ_LATENCY-1:0] desc_pipe_q;
  logic       [READ_LATENCY-1:0] desc_kind_q;
  logic       [       SlotW-1:0] desc_slot_pipe_q [READ_LATENCY];
  logic       [            31:0] desc_entry_pipe_q[READ_LATENCY];
  logic                          first_ready;
  logic       [       SlotW-1:0] alloc_slot;
  logic                          rs_load;
  logic                          rs_stale;
  logic                          rs_valid_q;
  logic       [       SlotW-1:0] rs_slot_q;
  desc_t                         rs_desc_q;
  frame_len_t                    rs_len_q;
  logic                          fs_valid_q;
  logic       [            31:0] fs_entry_q;
  desc_t                         fs_desc_q;
  frame_len_t                    fs_len_q;
  logic       [        CountW:0] window_q;
  logic                          window_open;
  logic       [       SlotW-1:0] read_slot_q;
  logic                          take_rs;
  logic                          take_fs;
  logic                          skip_send;

  // The newest entry is sendable once its held ring words are written
  assign first_ready = (send_q != head_q) && !((filling_q || flushing) && (send_q == head_last_q));
  assign desc_re = turn_q ? first_ready : cand_slot_found;
  assign desc_raddr = turn_q ? slot_of(send_q) : cand_slot;

  // The limit is registered, so the window register stays off the offer path
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      window_q <= '0;
    end else begin
      window_q <= (32'(send_window_i) > TX_ENTRIES) ? (CountW + 1)'(TX_ENTRIES)
                                                    : (CountW + 1)'(send_window_i);
    end
  end

  assign window_open = ({1'b0, in_flight} < window_q);

  // A slot changes occupant only when it is allocated, so a held resend
  // descriptor of that slot is dropped there. Kept, it would pass the flag
  // check as soon as the new occupant is marked. A read still in the RAM
  // pipeline never meets the allocation of its slot, because room counts
  // the descriptors from a tail that lags by the read.
  assign alloc_slot = slot_of(head_q);
  assign rs_load    = desc_pipe_q[READ_LATENCY-1] && !desc_kind_q[READ_LATENCY-1];
  assign rs_stale   = taken && rs_valid_q && (alloc_slot == rs_slot_q);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      turn_q      <= 1'b0;
      desc_pipe_q <= '0;
      desc_kind_q <= '0;
      rs_valid_q  <= 1'b0;
      fs_valid_q  <= 1'b0;
    end else begin
      turn_q      <= !turn_q;
      desc_pipe_q <= READ_LATENCY'({desc_pipe_q, desc_re});
      desc_kind_q <= READ_LATENCY'({desc_kind_q, turn_q});
      if (rs_load) begin
        rs_valid_q <= 1'b1;
      end else if (take_rs || rs_stale) begin
        rs_valid_q <= 1'b0;
      end
      if (desc_pipe_q[READ_LATENCY-1] && desc_kind_q[READ_LATENCY-1]) begin
        fs_valid_q <= 1'b1;
      end else if (take_fs) begin
        fs_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    desc_slot_pipe_q[0]  <= desc_raddr;
    desc_entry_pipe_q[0] <= send_q;
    for (int i = 1; i < READ_LATENCY; i++) begin
      desc_slot_pipe_q[i]  <= desc_slot_pipe_q[i-1];
      desc_entry_pipe_q[i] <= desc_entry_pipe_q[i-1];
    end
    if (rs_load) begin
      rs_slot_q <= desc_slot_pipe_q[READ_LATENCY-1];
      rs_desc_q <= desc_rdata;
      rs_len_q  <= len_of(desc_rdata.bytes);
    end
    if (desc_pipe_q[READ_LATENCY-1] && desc_kind_q[READ_LATENCY-1]) begin
      fs_entry_q <= desc_entry_pipe_q[READ_LATENCY-1];
      fs_desc_q  <= desc_rdata;
      fs_len_q   <= len_of(desc_rdata.bytes);
    end
  end

  assign offer_valid_o[0] = active_i && !reading && rs_valid_q && resend[rs_slot_q]
                          && live_q[rs_slot_q] && sent_q[rs_slot_q];
  assign offer_valid_o[1] = active_i && !reading && fs_valid_q && (fs_entry_q == send_q)
                          && first_ready && live_q[slot_of(
      send_q
  )] && window_open && !gate;
  assign offer_bytes_o[0] = rs_desc_q.bytes;
  assign offer_bytes_o[1] = fs_desc_q.bytes;
  assign take_rs = take_i[0] && offer_valid_o[0];
  assign take_fs = take_i[1] && offer_valid_o[1];

  // An entry at send that was freed before its first send is passed over
  assign skip_send = first_ready && !live_q[slot_of(send_q)];

  // ===========================================================================
  // Ring and frame reads
  // ===========================================================================

  desc_t      take_desc;
  frame_len_t take_len;
  logic       take;

  assign take_desc = take_rs ? rs_desc_q : fs_desc_q;
  assign take_len  = take_rs ? rs_len_q : fs_len_q;
  assign take      = take_rs || take_fs;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      read_slot_q <= '0;
    end else if (take) begin
      read_slot_q <= take_rs ? rs_slot_q : slot_of(send_q);
    end
  end

  bpdc_tx_retx_read #(
      .RING_WORDS  (RingWords),
      .READ_LATENCY(READ_LATENCY)
  ) u_read (
      .clk_i        (clk_i),
      .rst_n_i      (rst_n_i),
      .app_valid_i  (app_valid_i),
      .app_word_i   (app_word_i),
      .app_data_i   (app_data_i),
      .fill_base_i  (fill_base_q),
      .done_valid_i (done_valid_i),
      .done_cancel_i(done_cancel_i),
      .flushing_o   (flushing),
      .start_i      (take),
      .start_base_i (take_desc.base),
      .start_bytes_i(take_desc.bytes),
      .start_slots_i(take_len.slots),
      .start_words_i(take_len.words),
      .start_keep_i (take_len.keep),
      .reading_o    (reading),
      .cut_o        (cut_o),
      .rd_valid_o   (rd_valid_o),
      .rd_data_o    (rd_data_o),
      .rd_keep_o    (rd_keep_o),
      .rd_last_o    (rd_last_o),
      .rd_cut_o     (rd_cut_o),
      .rd_ready_i   (rd_ready_i)
  );

  assign rd_active_o = reading;

  // ===========================================================================
  // Ack engine
  // ===========================================================================

  logic                 op_valid;
  logic                 op_resend;
  logic [   GroupW-1:0] op_group;
  logic [GroupBits-1:0] op_mask;

  bpdc_tx_retx_ack #(
      .TX_ENTRIES(TX_ENTRIES)
  ) u_ack (
      .clk_i      (clk_i),
      .rst_n_i    (rst_n_i),
      .pkt_valid_i(ctl_valid_i),
      .pkt_i      (ctl_hdr_i),
      .pkt_drop_o (ctl_drop_o),
      .epoch_i    (epoch_i),
      .epoch_old_i(epoch_old),
      .old_live_i (old_live),
      .base_cur_i (offset_cur),
      .base_old_i (offset_old),
      .boundary_i (boundary),
      .tail_i     (tail_q),
      .send_i     (send_q),
      .op_valid_o (op_valid),
      .op_resend_o(op_resend),
      .op_group_o (op_group),
      .op_mask_o  (op_mask),
      // Busy is for the checks of the unit testbench
      /* verilator lint_off PINCONNECTEMPTY */
      .busy_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ===========================================================================
  // Retransmit timer
  // ===========================================================================

  logic tail_live;
  logic tail_sent;
  logic outstanding;
  logic exp_resend;
  logic exp_giveup;

  assign tail_live   = live_q[slot_of(tail_q)];
  assign tail_sent   = sent_q[slot_of(tail_q)];
  assign outstanding = (tail_q != send_q);

  bpdc_tx_retx_timer u_timer (
      .clk_i         (clk_i),
      .rst_n_i       (rst_n_i),
      .active_i      (active_i),
      .retx_timeout_i(retx_timeout_i),
      .giveup_i      (giveup_i),
      .tail_live_i   (tail_live),
      .tail_sent_i   (tail_sent),
      .tail_move_i   (tail_move),
      .outstanding_i (outstanding),
      .arm_valid_o   (arm_valid_o),
      .arm_cancel_o  (arm_cancel_o),
      .arm_delay_o   (arm_delay_o),
      .arm_ready_i   (arm_ready_i),
      .exp_i         (exp_i),
      .resend_o      (exp_resend),
      .giveup_o      (exp_giveup)
  );

  // ===========================================================================
  // Entry flags and pointers
  // ===========================================================================

  logic [TX_ENTRIES-1:0] op_bits;
  logic [TX_ENTRIES-1:0] free_bits;
  logic [TX_ENTRIES-1:0] mark_bits;
  logic [TX_ENTRIES-1:0] alloc_bit;
  logic [TX_ENTRIES-1:0] hole_bit;
  logic [TX_ENTRIES-1:0] take_bit;
  logic                  cancel;

  assign cancel = done_valid_i && done_cancel_i;

  always_comb begin
    op_bits = '0;
    for (int g = 0; g < Groups; g++) begin
      if (op_valid && (op_group == GroupW'(g))) begin
        op_bits[g*GroupBits+:GroupBits] = op_mask;
      end
    end

    free_bits = '0;
    if (!op_resend) begin
      free_bits = op_bits & sent_q;
    end
    if (walk_abandon) begin
      free_bits[slot_of(drop)] = 1'b1;
    end
    if (exp_giveup) begin
      free_bits[slot_of(tail_q)] = 1'b1;
    end
    if (cancel) begin
      free_bits[slot_of(head_q-32'd1)] = 1'b1;
    end

    mark_bits = '0;
    if (op_resend) begin
      mark_bits = op_bits;
    end
    if (exp_resend) begin
      mark_bits[slot_of(tail_q)] = 1'b1;
    end

    alloc_bit = '0;
    alloc_bit[slot_of(head_q)] = alloc_i;
    hole_bit = '0;
    hole_bit[slot_of(head_q)] = skip_i;
    take_bit = '0;
    if (take_rs) begin
      take_bit[rs_slot_q] = 1'b1;
    end
    if (take_fs) begin
      take_bit[slot_of(send_q)] = 1'b1;
    end
  end

  // A free wins over a resend request in the same cycle
  assign resend_mark  = mark_bits & live_q & sent_q;
  assign resend_clear = free_bits | take_bit | alloc_bit | hole_bit;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      live_q <= '0;
      sent_q <= '0;
    end else begin
      live_q <= (live_q & ~free_bits) | alloc_bit;
      sent_q <= (sent_q & ~alloc_bit & ~hole_bit) | take_bit;
    end
  end

  // The tail stops at a live entry and at send
  assign tail_move = (tail_q != send_q) && !tail_live;

  // A settled grant waits for the writes of the previous commit and for a
  // descriptor, and for ring room only while the room wait lasts
  assign hold = filling_q || flushing;
  assign busy = hold || !desc_free || (!ring_room && (32'(room_wait_q) != RoomWait));

  // The next head is kept in a register, so the allocation, which comes
  // from the request port in its own cycle, only selects it. The newest
  // entry (head - 1) is kept likewise, to keep a decrement off the send
  // and walk decisions. A skipped
  // sequence takes the next entry too, never live and holding no ring words,
  // so every sequence of an epoch lies a fixed offset from its entry.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      head_q      <= '0;
      head_next_q <= 32'd1;
      head_last_q <= '1;
      send_q      <= '0;
      tail_q      <= '0;
      filling_q   <= 1'b0;
      fill_base_q <= '0;
      ring_head_q <= '0;
    end else begin
      if (taken) begin
        head_q      <= head_next_q;
        head_next_q <= head_next_q + 32'd1;
        head_last_q <= head_q;
      end
      if (alloc_i) begin
        filling_q   <= 1'b1;
        fill_base_q <= ring_head_q;
      end
      if (done_valid_i) begin
        filling_q <= 1'b0;
        if (!done_cancel_i) begin
          ring_head_q <= fill_base_q + slots_of(done_bytes_i);
        end
      end

      if (take_fs || skip_send) begin
        send_q <= send_q + 32'd1;
      end
      if (tail_move) begin
        tail_q <= tail_q + 32'd1;
      end
    end
  end

  assign abandon_o = walk_abandon;
  assign giveup_o  = exp_giveup;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_offer_known, offer_valid_o, clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_room_known, room_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_alloc_room, !alloc_i || room, clk_i, rst_n_i)
  `BPDC_ASSERT(a_skip_no_room, !skip_i || (!room_o && !busy_o && !alloc_i && !epoch_wr_i), clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_skip_descriptor, !skip_i || (32'(used) < TX_ENTRIES), clk_i, rst_n_i)
  `BPDC_ASSERT(a_write_filling, !app_valid_i || filling_q, clk_i, rst_n_i)
  `BPDC_ASSERT(a_write_in_frame, !app_valid_i || (32'(app_word_i) < MaxFrameWords), clk_i, rst_n_i)
  `BPDC_ASSERT(a_done_filling, !done_valid_i || filling_q, clk_i, rst_n_i)
  `BPDC_ASSERT(a_order, (32'(CountW'(send_q - tail_q)) <= 32'(used)) && (32'(used) <= TX_ENTRIES),
               clk_i, rst_n_i)
  `BPDC_ASSERT(a_one_take, !(take_rs && take_fs), clk_i, rst_n_i)
  `BPDC_ASSERT(a_take_offered, (take_i & ~offer_valid_o) == 2'b00, clk_i, rst_n_i)
  `BPDC_ASSERT(a_free_not_sent_after, !(take_rs && free_bits[rs_slot_q]), clk_i, rst_n_i)
  `BPDC_ASSERT(a_send_live, !take_fs || live_q[slot_of(send_q)], clk_i, rst_n_i)
  `BPDC_ASSERT(a_write_in_slots, !app_valid_i || (32'(app_word_i) < 4 * MaxFrameSlots), clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_gate, !take_fs || !gate, clk_i, rst_n_i)
  `BPDC_ASSERT(a_cut_freed, !cut_o || !live_q[read_slot_q], clk_i, rst_n_i)
  `BPDC_ASSERT(a_first_send_written, !take_fs || !(flushing && (send_q == head_q - 32'd1)), clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_head_next, head_next_q == head_q + 32'd1, clk_i, rst_n_i)
  `BPDC_ASSERT(a_head_last, head_last_q == head_q - 32'd1, clk_i, rst_n_i)

  // Descriptor last committed to each slot
`ifndef BPDC_NO_SVA
  desc_t desc_last_q[TX_ENTRIES];

  always_ff @(posedge clk_i) begin
    if (desc_we) begin
      desc_last_q[slot_of(head_q-32'd1)] <= desc_wdata;
    end
  end

  `BPDC_ASSERT(a_resend_desc_current, !take_rs || (rs_desc_q == desc_last_q[rs_slot_q]), clk_i,
               rst_n_i)

  // Resend read in flight whose slot is allocated, from the issue to the load
  logic resend_read_hit;

  always_comb begin
    resend_read_hit = desc_re && !turn_q && (desc_raddr == alloc_slot);
    for (int i = 0; i < READ_LATENCY; i++) begin
      if (desc_pipe_q[i] && !desc_kind_q[i] && (desc_slot_pipe_q[i] == alloc_slot)) begin
        resend_read_hit = 1'b1;
      end
    end
  end

  `BPDC_ASSERT(a_resend_read_current, !(taken && resend_read_hit), clk_i, rst_n_i)
`endif

  // A grant comes by the 13th cycle after a commit: three held-word writes,
  // the registers of room and busy, and the room wait
`ifndef BPDC_NO_SVA
  localparam int unsigned GrantWait = 13;

  logic [3:0] since_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      since_q <= '0;
    end else if (done_valid_i || taken) begin
      since_q <= 4'd1;
    end else if (since_q != 4'hF) begin
      since_q <= since_q + 4'd1;
    end
  end

  `BPDC_ASSERT(a_grant_wait, !busy_q || filling_q || (32'(since_q) < GrantWait), clk_i, rst_n_i)
`endif

  `BPDC_COVER(c_grant_beside_walk, taken && walk_busy, clk_i, rst_n_i)
  `BPDC_COVER(c_grant_beside_tail, taken && tail_move, clk_i, rst_n_i)
  `BPDC_COVER(c_room_wait, !hold && !ring_room && (room_wait_q != '0), clk_i, rst_n_i)
  `BPDC_COVER(c_abandon, walk_abandon, clk_i, rst_n_i)
  `BPDC_COVER(c_giveup, exp_giveup, clk_i, rst_n_i)
  `BPDC_COVER(c_abandon_reading, walk_abandon && reading && read_slot_q == slot_of(drop), clk_i,
              rst_n_i)
  `BPDC_COVER(c_gate, gate && fs_valid_q, clk_i, rst_n_i)
  `BPDC_COVER(c_resend_stale, rs_stale, clk_i, rst_n_i)

endmodule
