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
    input  logic             rd_ready_i,

    output logic abandon_o,
    output logic giveup_o
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned RingWords = RETX_BYTES / 8;
  localparam int unsigned RingAddrW = $clog2(RingWords);
  localparam int unsigned SlotW = $clog2(TX_ENTRIES);
  localparam int unsigned CountW = SlotW + 1;
  localparam int unsigned GroupBits = 64;
  localparam int unsigned Groups = TX_ENTRIES / GroupBits;
  localparam int unsigned GroupW = $clog2(Groups);
  localparam int unsigned MaxFrameWords = 1127;
  localparam int unsigned ReserveWords = 2 * MaxFrameWords;
  localparam int unsigned MaxBackoff = 4;

  if ((1 << RingAddrW) != RingWords || RingWords < 8192 || RingWords > 65536) begin : g_bad_ring
    $error("RETX_BYTES must be a power of two from 65536 to 524288");
  end

  typedef struct packed {
    logic [RingAddrW-1:0]   base;
    logic [FrameBytesW-1:0] bytes;
  } desc_t;

  // Entry numbers and byte counts are wider than the fields they index
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SlotW-1:0] slot_of(input logic [31:0] entry);
    return entry[SlotW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [FrameWordW-1:0] words_of(input logic [FrameBytesW-1:0] bytes);
    return FrameWordW'((bytes + FrameBytesW'(7)) >> 3);
  endfunction

  // ===========================================================================
  // Pointers
  // ===========================================================================

  logic [          31:0] head_q;
  logic [          31:0] send_q;
  logic [          31:0] tail_q;
  logic [          31:0] drop_q;
  logic                  filling_q;
  logic [ RingAddrW-1:0] fill_base_q;
  logic [ RingAddrW-1:0] ring_head_q;
  logic [ RingAddrW-1:0] ring_tail_q;
  logic [    CountW-1:0] used;
  logic                  reading;
  logic [ RingAddrW-1:0] read_base;
  logic [FrameWordW-1:0] read_words;
  logic [    CountW-1:0] in_flight;
  logic [    CountW-1:0] drop_used;
  logic [   RingAddrW:0] ring_free;
  logic                  empty;
  logic [TX_ENTRIES-1:0] live_q;
  logic [TX_ENTRIES-1:0] sent_q;
  logic [TX_ENTRIES-1:0] resend_q;

  assign used      = CountW'(head_q - tail_q);
  assign in_flight = CountW'(send_q - tail_q);
  assign drop_used = CountW'(head_q - drop_q);
  assign empty     = (head_q == tail_q);

  // The ring tail lags the tail by a read, which only understates the room
  // The descriptors of an entry being read may be reused, because the read
  // holds its base and length, but its ring words are kept until the read ends
  logic [RingAddrW:0] tail_free;
  logic [RingAddrW:0] read_free;

  assign tail_free = empty ? (RingAddrW + 1)'(RingWords) : {1'b0, ring_tail_q - ring_head_q};
  assign read_free = (read_base == ring_head_q) ? '0 : {1'b0, read_base - ring_head_q};
  assign ring_free = (reading && read_free < tail_free) ? read_free : tail_free;
  // Room and busy are registered to keep the pointers off the grant. A value
  // one cycle old is safe: an allocation, a commit and the walk each set busy
  // in the cycle they happen, and room only grows between them.
  logic room;
  logic busy;
  logic room_q;
  logic busy_q;

  assign room = !filling_q && (32'(used) < TX_ENTRIES) && (32'(ring_free) >= MaxFrameWords);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      room_q <= 1'b0;
      busy_q <= 1'b1;
    end else begin
      room_q <= room && !alloc_i;
      busy_q <= busy || alloc_i || done_valid_i || epoch_wr_i;
    end
  end

  assign room_o = room_q;
  assign busy_o = busy_q;

  // ===========================================================================
  // Epochs
  // ===========================================================================

  logic [31:0] epoch_seen_q;
  logic [31:0] epoch_old_q;
  logic [31:0] boundary_q;
  logic [31:0] offset_cur_q;
  logic [31:0] offset_old_q;
  logic [31:0] force_until_q;
  logic        old_pend_q;
  logic        old_live;
  logic        gate;

  // Entries before the boundary belong to the old epoch until the tail
  // reaches it. The entry of sequence s is s plus the epoch's offset, which a
  // skipped sequence moves back by one. The old epoch is tracked by a flag
  // rather than by the distance from the tail, because a distance cut to the
  // table's width comes round again once the tail is far past the boundary.
  assign old_live = old_pend_q && (tail_q != boundary_q);
  assign gate     = old_live && (send_q == boundary_q);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      epoch_seen_q  <= '0;
      epoch_old_q   <= '0;
      boundary_q    <= '0;
      offset_cur_q  <= '0;
      offset_old_q  <= '0;
      force_until_q <= '0;
      old_pend_q    <= 1'b0;
    end else begin
      epoch_seen_q <= epoch_i;
      if (epoch_wr_i) begin
        old_pend_q <= 1'b1;
      end else if (tail_q == boundary_q) begin
        old_pend_q <= 1'b0;
      end
      if (epoch_wr_i) begin
        // Entries of the epoch before the old one are abandoned
        if (old_live) begin
          force_until_q <= boundary_q;
        end
        epoch_old_q  <= epoch_seen_q;
        offset_old_q <= offset_cur_q;
        offset_cur_q <= head_q;
        boundary_q   <= head_q;
      end else if (skip_i) begin
        offset_cur_q <= offset_cur_q - 32'd1;
      end
    end
  end

  // ===========================================================================
  // Descriptor RAMs
  // ===========================================================================

  // The base RAM is written at allocation and serves the tail and the abandon
  // rule. The descriptor RAM is written at the commit and serves the offers.
  logic                  base_we;
  logic                  base_re;
  logic  [    SlotW-1:0] base_raddr;
  logic  [RingAddrW-1:0] base_rdata;
  logic                  desc_we;
  logic                  desc_re;
  logic  [    SlotW-1:0] desc_raddr;
  desc_t                 desc_rdata;

  assign base_we = alloc_i;
  desc_t desc_wdata;

  assign desc_we    = done_valid_i && !done_cancel_i;
  assign desc_wdata = '{base: fill_base_q, bytes: done_bytes_i};

  bpdc_ram_1r1w #(
      .DEPTH       (TX_ENTRIES),
      .WIDTH       (RingAddrW),
      .READ_LATENCY(READ_LATENCY)
  ) u_base_ram (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .we_i   (base_we),
      .waddr_i(slot_of(head_q)),
      .wdata_i(ring_head_q),
      .re_i   (base_re),
      .raddr_i(base_raddr),
      .rdata_o(base_rdata)
  );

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
  logic  [            31:0] base_entry_pipe_q[READ_LATENCY];
  logic                     tail_read_due;
  logic                     walk_read;
  logic  [   RingAddrW-1:0] drop_base_q;
  logic                     walk_abandon;
  logic                     walk_more;
  logic  [     RingAddrW:0] drop_free;
  logic                     force_walk;

  assign tail_read_due = !empty && (tail_read_q != tail_q);
  assign walk_read     = (walk_q == WALK_READ);
  assign base_re       = walk_read || tail_read_due;
  assign base_raddr    = walk_read ? slot_of(drop_q) : slot_of(tail_q);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      base_pipe_q <= '0;
      base_walk_q <= '0;
    end else begin
      base_pipe_q <= READ_LATENCY'({base_pipe_q, base_re});
      base_walk_q <= READ_LATENCY'({base_walk_q, walk_read});
    end
  end

  always_ff @(posedge clk_i) begin
    base_entry_pipe_q[0] <= walk_read ? drop_q : tail_q;
    for (int i = 1; i < READ_LATENCY; i++) begin
      base_entry_pipe_q[i] <= base_entry_pipe_q[i-1];
    end
  end

  // ===========================================================================
  // Abandon rule
  // ===========================================================================

  // Room counted as if everything before drop were already reclaimed. A
  // filling entry may still take a whole maximum frame.
  assign drop_free = {1'b0, drop_base_q - (filling_q ? fill_base_q : ring_head_q)};
  assign force_walk = (force_until_q != drop_q) && ((force_until_q - drop_q) <= 32'(TX_ENTRIES));
  assign walk_more  = (drop_q != head_q) && !(filling_q && (drop_q == head_q - 32'd1))
                    && (force_walk || (32'(drop_used) >= TX_ENTRIES)
                        || (32'(drop_free) < (filling_q ? ReserveWords + MaxFrameWords
                                                        : ReserveWords)));
  assign walk_abandon = (walk_q == WALK_DECIDE) && walk_more && live_q[slot_of(drop_q)];

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      walk_q      <= WALK_IDLE;
      walk_req_q  <= 1'b0;
      drop_q      <= '0;
      drop_base_q <= '0;
    end else begin
      if (done_valid_i || epoch_wr_i) begin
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
          if (base_walk_q[READ_LATENCY-1]) begin
            drop_base_q <= base_rdata;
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

      // Drop never falls behind the tail
      if ((tail_q - drop_q) <= 32'(TX_ENTRIES) && (tail_q != drop_q) && walk_q != WALK_DECIDE) begin
        drop_q <= tail_q;
        if (walk_q != WALK_IDLE) begin
          walk_q <= WALK_READ;
        end
      end
    end
  end

  // ===========================================================================
  // Resend search
  // ===========================================================================

  // The tail's own group is searched twice: from the tail up first and below
  // the tail last, so resends leave oldest first.
  logic [   GroupW-1:0] tail_group;
  logic [          5:0] tail_bit;
  logic [GroupBits-1:0] tail_high_mask;
  logic [     Groups:0] group_hit;
  logic [     GroupW:0] pick;
  logic                 pick_found;
  logic                 search_found_q;
  logic [   GroupW-1:0] search_group_q;
  logic [GroupBits-1:0] search_mask_q;
  logic [GroupBits-1:0] search_bits;
  logic [          5:0] search_bit;
  logic                 search_bit_found;
  logic                 cand_slot_found_q;
  logic [    SlotW-1:0] cand_slot_q;

  assign tail_group     = slot_of(tail_q) [SlotW-1-:GroupW];
  assign tail_bit       = slot_of(tail_q) [5:0];
  assign tail_high_mask = ~((GroupBits'(1) << tail_bit) - GroupBits'(1));

  always_comb begin
    group_hit[0] = |(resend_q[tail_group*GroupBits+:GroupBits] & tail_high_mask);
    for (int k = 1; k < Groups; k++) begin
      group_hit[k] = |resend_q[(GroupW'(tail_group+GroupW'(k)))*GroupBits+:GroupBits];
    end
    group_hit[Groups] = |(resend_q[tail_group*GroupBits+:GroupBits] & ~tail_high_mask);
    pick              = '0;
    pick_found        = 1'b0;
    for (int k = Groups; k >= 0; k--) begin
      if (group_hit[k]) begin
        pick       = (GroupW + 1)'(k);
        pick_found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      search_found_q    <= 1'b0;
      search_group_q    <= '0;
      search_mask_q     <= '0;
      cand_slot_found_q <= 1'b0;
      cand_slot_q       <= '0;
    end else begin
      search_found_q <= pick_found;
      search_group_q <= tail_group + GroupW'(pick);
      if (pick == '0) begin
        search_mask_q <= tail_high_mask;
      end else if (32'(pick) == Groups) begin
        search_mask_q <= ~tail_high_mask;
      end else begin
        search_mask_q <= '1;
      end
      cand_slot_found_q <= search_found_q && search_bit_found;
      cand_slot_q       <= {search_group_q, search_bit};
    end
  end

  assign search_bits = resend_q[search_group_q*GroupBits+:GroupBits] & search_mask_q;

  always_comb begin
    search_bit       = '0;
    search_bit_found = 1'b0;
    for (int b = GroupBits - 1; b >= 0; b--) begin
      if (search_bits[b]) begin
        search_bit       = 6'(b);
        search_bit_found = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Offers
  // ===========================================================================

  // The descriptor port alternates between the resend candidate and the
  // first-send candidate. Each offer is checked against the flags of the
  // cycle in which it is taken.
  logic                     turn_q;
  logic  [READ_LATENCY-1:0] desc_pipe_q;
  logic  [READ_LATENCY-1:0] desc_kind_q;
  logic  [READ_LATENCY-1:0] desc_stale_q;
  logic  [       SlotW-1:0] desc_slot_pipe_q [READ_LATENCY];
  logic  [            31:0] desc_entry_pipe_q[READ_LATENCY];
  logic                     first_ready;
  logic  [       SlotW-1:0] alloc_slot;
  logic                     rs_arrive;
  logic                     rs_load;
  logic                     rs_stale;
  logic                     rs_valid_q;
  logic  [       SlotW-1:0] rs_slot_q;
  desc_t                    rs_desc_q;
  logic                     fs_valid_q;
  logic  [            31:0] fs_entry_q;
  desc_t                    fs_desc_q;
  logic  [        CountW:0] window_q;
  logic                     window_open;
  logic  [       SlotW-1:0] read_slot_q;
  logic                     take_rs;
  logic                     take_fs;
  logic                     skip_send;

  assign first_ready = (send_q != head_q) && !(filling_q && (send_q == head_q - 32'd1));
  assign desc_re     = turn_q ? first_ready : cand_slot_found_q;
  assign desc_raddr  = turn_q ? slot_of(send_q) : cand_slot_q;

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

  // A slot changes occupant only when it is allocated, so a resend descriptor
  // of that slot, held or still in the RAM pipeline, is dropped there. Kept,
  // it would pass the flag check as soon as the new occupant is marked.
  assign alloc_slot = slot_of(head_q);
  assign rs_arrive = desc_pipe_q[READ_LATENCY-1] && !desc_kind_q[READ_LATENCY-1];
  assign rs_load    = rs_arrive && !desc_stale_q[READ_LATENCY-1]
                    && !(alloc_i && (alloc_slot == desc_slot_pipe_q[READ_LATENCY-1]));
  assign rs_stale = alloc_i && rs_valid_q && (alloc_slot == rs_slot_q);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      turn_q       <= 1'b0;
      desc_pipe_q  <= '0;
      desc_kind_q  <= '0;
      desc_stale_q <= '0;
      rs_valid_q   <= 1'b0;
      fs_valid_q   <= 1'b0;
    end else begin
      turn_q          <= !turn_q;
      desc_pipe_q     <= READ_LATENCY'({desc_pipe_q, desc_re});
      desc_kind_q     <= READ_LATENCY'({desc_kind_q, turn_q});
      desc_stale_q[0] <= alloc_i && (alloc_slot == desc_raddr);
      for (int i = 1; i < READ_LATENCY; i++) begin
        desc_stale_q[i] <= desc_stale_q[i-1] || (alloc_i && (alloc_slot == desc_slot_pipe_q[i-1]));
      end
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
    end
    if (desc_pipe_q[READ_LATENCY-1] && desc_kind_q[READ_LATENCY-1]) begin
      fs_entry_q <= desc_entry_pipe_q[READ_LATENCY-1];
      fs_desc_q  <= desc_rdata;
    end
  end

  assign offer_valid_o[0] = active_i && !reading && rs_valid_q && resend_q[rs_slot_q]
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

  desc_t take_desc;
  logic  take;

  assign take_desc = take_rs ? rs_desc_q : fs_desc_q;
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
      .start_i      (take),
      .start_base_i (take_desc.base),
      .start_bytes_i(take_desc.bytes),
      .app_valid_i  (app_valid_i),
      .app_addr_i   (fill_base_q + RingAddrW'(app_word_i)),
      .app_data_i   (app_data_i),
      .reading_o    (reading),
      .read_base_o  (read_base),
      .read_words_o (read_words),
      .rd_valid_o   (rd_valid_o),
      .rd_data_o    (rd_data_o),
      .rd_keep_o    (rd_keep_o),
      .rd_last_o    (rd_last_o),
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
      .epoch_old_i(epoch_old_q),
      .old_live_i (old_live),
      .base_cur_i (offset_cur_q),
      .base_old_i (offset_old_q),
      .boundary_i (boundary_q),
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

  logic [                       7:0] tries_q;
  logic [                       2:0] backoff_q;
  logic                              timer_run_q;
  logic                              arm_pend_q;
  logic                              arm_cancel_q;
  logic [           TimerDelayW-1:0] arm_delay_q;
  logic                              tail_live;
  logic                              tail_sent;
  logic                              outstanding;
  logic                              tail_move;
  logic                              progress;
  logic                              exp_take;
  logic                              exp_resend;
  logic                              exp_giveup;
  logic [TimerDelayW+MaxBackoff-1:0] delay_wide;
  logic [           TimerDelayW-1:0] delay;

  assign tail_live = live_q[slot_of(tail_q)];
  assign tail_sent = sent_q[slot_of(tail_q)];
  assign outstanding = (tail_q != send_q);
  assign exp_take = exp_i && !(arm_pend_q && !arm_cancel_q);
  assign exp_resend = exp_take && outstanding && tail_live && tail_sent && (tries_q < giveup_i);
  assign exp_giveup = exp_take && outstanding && tail_live && tail_sent && (tries_q >= giveup_i);
  assign progress = tail_move && sent_q[slot_of(tail_q)];

  assign delay_wide = {{MaxBackoff{1'b0}}, retx_timeout_i} << backoff_q;
  assign delay = (delay_wide[TimerDelayW+:MaxBackoff] != '0) ? '1 : delay_wide[TimerDelayW-1:0];

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      tries_q      <= '0;
      backoff_q    <= '0;
      timer_run_q  <= 1'b0;
      arm_pend_q   <= 1'b0;
      arm_cancel_q <= 1'b0;
      arm_delay_q  <= '0;
    end else begin
      if (arm_pend_q && arm_ready_i) begin
        arm_pend_q <= 1'b0;
      end

      if (exp_take) begin
        timer_run_q <= 1'b0;
      end

      if (progress || exp_giveup) begin
        tries_q   <= '0;
        backoff_q <= '0;
      end else if (exp_resend) begin
        tries_q <= tries_q + 8'd1;
        if (backoff_q < 3'(MaxBackoff)) begin
          backoff_q <= backoff_q + 3'd1;
        end
      end

      // A newer arm replaces one that has not been taken
      if (progress && outstanding && active_i) begin
        arm_pend_q   <= 1'b1;
        arm_cancel_q <= 1'b0;
        arm_delay_q  <= retx_timeout_i;
        timer_run_q  <= 1'b1;
      end else if (active_i && outstanding && !timer_run_q && !exp_take) begin
        arm_pend_q   <= 1'b1;
        arm_cancel_q <= 1'b0;
        arm_delay_q  <= delay;
        timer_run_q  <= 1'b1;
      end else if ((!active_i || !outstanding) && timer_run_q && !exp_take) begin
        arm_pend_q   <= 1'b1;
        arm_cancel_q <= 1'b1;
        arm_delay_q  <= '0;
        timer_run_q  <= 1'b0;
      end
    end
  end

  assign arm_valid_o  = arm_pend_q;
  assign arm_cancel_o = arm_cancel_q;
  assign arm_delay_o  = arm_delay_q;

  // ===========================================================================
  // Entry flags and pointers
  // ===========================================================================

  logic [TX_ENTRIES-1:0] op_bits;
  logic [TX_ENTRIES-1:0] free_bits;
  logic [TX_ENTRIES-1:0] mark_bits;
  logic [TX_ENTRIES-1:0] alloc_bit;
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
      free_bits[slot_of(drop_q)] = 1'b1;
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
    take_bit = '0;
    if (take_rs) begin
      take_bit[rs_slot_q] = 1'b1;
    end
    if (take_fs) begin
      take_bit[slot_of(send_q)] = 1'b1;
    end
  end

  // A free wins over a resend request in the same cycle
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      live_q   <= '0;
      sent_q   <= '0;
      resend_q <= '0;
    end else begin
      live_q <= (live_q & ~free_bits) | alloc_bit;
      sent_q <= (sent_q & ~alloc_bit) | take_bit;
      resend_q <= ((resend_q | (mark_bits & live_q & sent_q)) & ~free_bits & ~take_bit)
                & ~alloc_bit;
    end
  end

  // The tail stops at a live entry and at send
  assign tail_move = (tail_q != send_q) && !tail_live;

  // A settled grant waits while the buffer is still making room after the
  // last commit, so it is skipped only for a read that holds the ring
  assign busy = filling_q || walk_req_q || (walk_q != WALK_IDLE) || tail_move;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      head_q      <= '0;
      send_q      <= '0;
      tail_q      <= '0;
      filling_q   <= 1'b0;
      fill_base_q <= '0;
      ring_head_q <= '0;
      ring_tail_q <= '0;
      tail_read_q <= '0;
    end else begin
      if (alloc_i) begin
        head_q      <= head_q + 32'd1;
        filling_q   <= 1'b1;
        fill_base_q <= ring_head_q;
        if (empty) begin
          ring_tail_q <= ring_head_q;
          tail_read_q <= tail_q;
        end
      end
      if (done_valid_i) begin
        filling_q <= 1'b0;
        if (!done_cancel_i) begin
          ring_head_q <= fill_base_q + RingAddrW'(words_of(done_bytes_i));
        end
      end

      if (take_fs || skip_send) begin
        send_q <= send_q + 32'd1;
      end
      if (tail_move) begin
        tail_q <= tail_q + 32'd1;
      end

      if (base_re && !walk_read) begin
        tail_read_q <= tail_q;
      end
      if (base_pipe_q[READ_LATENCY-1] && !base_walk_q[READ_LATENCY-1] && !(alloc_i && empty)) begin
        ring_tail_q <= base_rdata;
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
  `BPDC_ASSERT(a_write_filling, !app_valid_i || filling_q, clk_i, rst_n_i)
  `BPDC_ASSERT(a_write_in_frame, !app_valid_i || (32'(app_word_i) < MaxFrameWords), clk_i, rst_n_i)
  `BPDC_ASSERT(a_done_filling, !done_valid_i || filling_q, clk_i, rst_n_i)
  `BPDC_ASSERT(a_order, (32'(CountW'(send_q - tail_q)) <= 32'(used)) && (32'(used) <= TX_ENTRIES),
               clk_i, rst_n_i)
  `BPDC_ASSERT(a_one_take, !(take_rs && take_fs), clk_i, rst_n_i)
  `BPDC_ASSERT(a_take_offered, (take_i & ~offer_valid_o) == 2'b00, clk_i, rst_n_i)
  `BPDC_ASSERT(a_free_not_sent_after, !(take_rs && free_bits[rs_slot_q]), clk_i, rst_n_i)
  `BPDC_ASSERT(a_send_live, !take_fs || live_q[slot_of(send_q)], clk_i, rst_n_i)
  `BPDC_ASSERT(
      a_write_not_on_read,
      !(app_valid_i && reading) || (32'(RingAddrW'(fill_base_q + RingAddrW'(app_word_i) - read_base)) >= 32'(read_words)),
      clk_i, rst_n_i)
  `BPDC_ASSERT(a_gate, !take_fs || !gate, clk_i, rst_n_i)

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
`endif

  `BPDC_COVER(c_abandon, walk_abandon, clk_i, rst_n_i)
  `BPDC_COVER(c_giveup, exp_giveup, clk_i, rst_n_i)
  `BPDC_COVER(c_abandon_reading, walk_abandon && reading && read_slot_q == slot_of(drop_q), clk_i,
              rst_n_i)
  `BPDC_COVER(c_gate, gate && fs_valid_q, clk_i, rst_n_i)
  `BPDC_COVER(c_resend_stale, rs_stale, clk_i, rst_n_i)
  `BPDC_COVER(c_resend_read_stale, rs_arrive && !rs_load, clk_i, rst_n_i)

endmodule
