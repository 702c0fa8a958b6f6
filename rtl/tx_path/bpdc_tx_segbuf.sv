// =============================================================================
// bpdc_tx_segbuf.sv : segment buffers and sealer feed
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_tx_segbuf
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 512
) (
    input logic               clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic               rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    input logic               tx_en_i,
    input logic               clear_en_i,
    input logic [NumDest-1:0] key_phase_i,
    input logic [NumDest-1:0] rt_dest_en_i,
    input logic [NumDest-1:0] st_dest_en_i,
    input logic               rt_deadline_i,
    input logic               rt_due_i,

    // Segments from the output builder
    input  logic           seg_valid_i,
    output logic           seg_ready_o,
    input  bpdc_seg_beat_t seg_beat_i,
    input  bpdc_seg_meta_t seg_meta_i,

    // Sequence allocation
    output logic          seq_req_valid_o,
    output bpdc_seq_req_t seq_req_o,
    input  logic          seq_gnt_i,
    input  bpdc_seq_rsp_t seq_rsp_i,
    input  logic          seq_skip_i,

    // Sealing service
    output logic            seal_in_valid_o,
    input  logic            seal_in_ready_i,
    output bpdc_seal_beat_t seal_in_beat_o,
    output bpdc_seal_ctx_t  seal_in_ctx_o,

    // Sealed packet slots
    input  logic             slot_free_i,
    output logic             alloc_o,
    output logic [DestW-1:0] alloc_dest_o,
    output logic             alloc_lead_o,
    output logic             alloc_last_copy_o,
    output logic             alloc_stale_o,
    output logic             alloc_settled_o,

    // Destination copies dropped at a deadline
    output logic [2:0] drop_o,

    // Every segment taken is sealed for every destination or dropped
    output logic idle_o,

    // A settled segment is sealed for every destination or dropped
    output logic sealed_o,

    // A word of a settled copy enters the sealer, for the checks
    output logic seal_settled_o
);

  localparam int unsigned NumHalves = 2;
  localparam int unsigned HalfWords = 1152;
  localparam int unsigned RamDepth = NumHalves * HalfWords;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned HdrWords = ThdrWords + 2;

  typedef enum logic [1:0] {
    HALF_FREE,
    HALF_FILL,
    HALF_FULL
  } half_state_e;

  typedef enum logic [1:0] {
    SEAL_IDLE,
    SEAL_REQ,
    SEAL_PUSH
  } seal_state_e;

  function automatic logic [1:0] copies(input logic [NumDest-1:0] mask);
    return 2'(mask[0]) + 2'(mask[1]);
  endfunction

  function automatic logic [RamAddrW-1:0] half_base(input logic half);
    return half ? RamAddrW'(HalfWords) : '0;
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
  // Half state
  // ===========================================================================

  half_state_e    [NumHalves-1:0]              state_q;
  half_state_e    [NumHalves-1:0]              state_d;
  logic           [NumHalves-1:0]              stale_q;
  logic           [NumHalves-1:0]              stale_d;
  logic           [NumHalves-1:0]              settled_q;
  logic           [NumHalves-1:0]              settled_d;
  logic           [NumHalves-1:0]              lead_q;
  logic           [NumHalves-1:0]              lead_d;
  logic           [NumHalves-1:0][NumDest-1:0] pending_q;
  logic           [NumHalves-1:0][NumDest-1:0] pending_d;
  bpdc_seg_meta_t [NumHalves-1:0]              meta_q;
  logic                                        write_half_q;
  logic                                        read_half_q;
  logic                                        read_half_d;
  logic           [         11:0]              write_index_q;
  logic                                        seg_fire;
  logic           [ RamAddrW-1:0]              waddr;
  logic           [         11:0]              word_index;
  seal_state_e                                 seal_state_q;
  seal_state_e                                 seal_state_d;
  logic                                        sealing;
  logic                                        push_done;
  logic                                        skip;
  logic                                        copy_done;
  // A segment that arrives with both halves free is taken from the input
  // in its first cycle, before its description is stored
  logic                                        direct;
  logic           [    DestW-1:0]              cur_dest_q;
  logic           [    DestW-1:0]              req_dest;
  logic           [  NumDest-1:0]              remaining;
  logic           [  NumDest-1:0]              seg_dests;
  logic                                        sealing_write_half;
  logic           [          1:0]              drop_write;
  logic           [          2:0]              drop_deadline;
  logic           [          1:0]              drop_seal;

  assign seg_ready_o        = alive_q && (state_q[write_half_q] != HALF_FULL);
  assign seg_fire           = seg_valid_i && seg_ready_o;
  assign word_index         = seg_beat_i.sop ? 12'd0 : write_index_q;
  assign waddr              = half_base(write_half_q) + RamAddrW'(word_index);
  assign sealing            = (seal_state_q != SEAL_IDLE);
  assign remaining          = pending_q[read_half_q] & ~(NumDest'(1) << req_dest);
  assign seg_dests          = seg_meta_i.settled ? st_dest_en_i : rt_dest_en_i;
  assign sealing_write_half = sealing && (read_half_q == write_half_q);

  // A real-time frame whose lead came before the last deadline is late, and
  // its later segments are dropped whole from their first word. The builder
  // may still be finishing that frame after the close of the next slot is
  // taken, when the due rule below no longer holds.
  logic frame_late_q;
  logic seg_late;

  assign seg_late = seg_fire && seg_beat_i.sop && !seg_meta_i.settled && !seg_meta_i.lead
                  && frame_late_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      frame_late_q <= 1'b0;
    end else if (seg_fire && seg_beat_i.sop && !seg_meta_i.settled && seg_meta_i.lead) begin
      frame_late_q <= rt_deadline_i;
    end else if (rt_deadline_i) begin
      frame_late_q <= 1'b1;
    end
  end

  always_comb begin
    state_d       = state_q;
    stale_d       = stale_q;
    pending_d     = pending_q;
    drop_write    = 2'd0;
    drop_deadline = 3'd0;
    drop_seal     = 2'd0;

    // Sealer finishes a copy, or a settled copy is skipped for lack of room
    if (copy_done) begin
      pending_d[read_half_q] = remaining;
      if (stale_q[read_half_q]) begin
        drop_seal              = copies(remaining);
        pending_d[read_half_q] = '0;
        state_d[read_half_q]   = HALF_FREE;
      end else if (remaining == '0) begin
        state_d[read_half_q] = HALF_FREE;
      end
    end

    // Builder writes. The copies are fixed at the first word, and sealing
    // may start from there; a half being sealed is freed by the sealer.
    if (seg_fire && seg_beat_i.sop) begin
      state_d[write_half_q] = HALF_FILL;
      stale_d[write_half_q] = seg_late;
      pending_d[write_half_q] = (direct && skip) ? seg_dests & ~(NumDest'(1) << req_dest)
                                                 : seg_dests;
    end
    if (seg_fire && seg_beat_i.eop) begin
      if (pending_d[write_half_q] == '0) begin
        state_d[write_half_q] = HALF_FREE;
      end else if (stale_d[write_half_q] && !sealing_write_half) begin
        state_d[write_half_q]   = HALF_FREE;
        drop_write              = copies(pending_d[write_half_q]);
        pending_d[write_half_q] = '0;
      end else begin
        state_d[write_half_q] = HALF_FULL;
      end
    end

    // Real-time deadline, which settled segments ignore. While a deadline is
    // due and its close not yet taken, the builder can only be finishing the
    // slot before it, so its segments other than the leads are dropped too.
    // While tx_en is 0 nothing is sealed, and segments of both kinds are
    // dropped, so the settled walks and the sweep after a stop still end.
    if (rt_deadline_i || rt_due_i || (alive_q && !tx_en_i)) begin
      for (int h = 0; h < NumHalves; h++) begin
        if (tx_en_i && (settled_d[h] || (!rt_deadline_i && lead_d[h]))) begin
          continue;
        end else if (state_d[h] == HALF_FULL && !(sealing && read_half_q == 1'(h))) begin
          drop_deadline = drop_deadline + {1'b0, copies(pending_d[h])};
          state_d[h]    = HALF_FREE;
          pending_d[h]  = '0;
        end else if (state_d[h] != HALF_FREE) begin
          stale_d[h] = 1'b1;
        end
      end
    end
  end

  // Follow the halves in the order they were filled. A half that was free
  // stays younger than the other half when the builder starts a segment in
  // it, so the old state is tested as well as the new.
  always_comb begin
    read_half_d = read_half_q;
    if (!sealing) begin
      if ((state_q[read_half_q] == HALF_FREE || state_d[read_half_q] == HALF_FREE)
          && state_d[!read_half_q] != HALF_FREE) begin
        read_half_d = !read_half_q;
      end else if (state_d == {HALF_FREE, HALF_FREE}) begin
        read_half_d = (seg_fire && seg_beat_i.eop) ? !write_half_q : write_half_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q       <= {HALF_FREE, HALF_FREE};
      stale_q       <= '0;
      pending_q     <= '0;
      write_half_q  <= 1'b0;
      read_half_q   <= 1'b0;
      write_index_q <= '0;
    end else begin
      state_q     <= state_d;
      stale_q     <= stale_d;
      pending_q   <= pending_d;
      read_half_q <= read_half_d;
      if (seg_fire) begin
        write_index_q <= word_index + 12'd1;
        if (seg_beat_i.eop) begin
          write_half_q <= !write_half_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (seg_fire && seg_beat_i.sop) begin
      meta_q[write_half_q] <= seg_meta_i;
    end
  end

  // Kind of each half, as the deadline sees it in the cycle of the first word
  always_comb begin
    settled_d = settled_q;
    lead_d    = lead_q;
    if (seg_fire && seg_beat_i.sop) begin
      settled_d[write_half_q] = seg_meta_i.settled;
      lead_d[write_half_q]    = seg_meta_i.lead;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      settled_q <= '0;
      lead_q    <= '0;
    end else begin
      settled_q <= settled_d;
      lead_q    <= lead_d;
    end
  end

  // Fill order, for the checks only
  logic [NumHalves-1:0] younger_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      younger_q <= '0;
    end else begin
      for (int h = 0; h < NumHalves; h++) begin
        if (state_d[!1'(h)] == HALF_FREE) begin
          younger_q[h] <= 1'b0;
        end else if (seg_fire && seg_beat_i.sop && write_half_q == 1'(h)) begin
          younger_q[h] <= 1'b1;
        end
      end
    end
  end

  assign drop_o = {1'b0, drop_write} + drop_deadline + {1'b0, drop_seal};
  assign idle_o = (state_q == {HALF_FREE, HALF_FREE}) && !sealing;

  // A half with a settled segment is freed once its last copy is sealed,
  // or at its last word when no destination takes it. Both halves can be
  // freed in one cycle, so the reports wait in a count and leave one a
  // cycle, in the order the segments arrived.
  logic [NumHalves-1:0] settled_free;
  logic [          1:0] sealed_owed_q;

  always_comb begin
    for (int h = 0; h < NumHalves; h++) begin
      settled_free[h] = settled_q[h] && (state_q[h] != HALF_FREE) && (state_d[h] == HALF_FREE);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      sealed_owed_q <= '0;
    end else begin
      sealed_owed_q <= sealed_owed_q + 2'(settled_free[0]) + 2'(settled_free[1])
                     - 2'(sealed_owed_q != '0);
    end
  end

  assign sealed_o = (sealed_owed_q != '0);

  // ===========================================================================
  // Segment RAM
  // ===========================================================================

  logic                re;
  logic [RamAddrW-1:0] raddr;
  logic [   DataW-1:0] rdata;

  bpdc_ram_1r1w #(
      .DEPTH(RamDepth),
      .WIDTH(DataW)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (seg_fire),
      .waddr_i(waddr),
      .wdata_i(seg_beat_i.data),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  // ===========================================================================
  // Sealer
  // ===========================================================================

  bpdc_seg_meta_t               head_meta;
  bpdc_thdr_t                   thdr;
  bpdc_thdr_t                   thdr_q;
  bpdc_seg_hdr_t                seg_hdr;
  logic           [  DestW-1:0] next_dest;
  logic                         can_request;
  logic                         grant;
  logic           [        2:0] hdr_index_q;
  logic                         rec_valid;
  logic           [  DataW-1:0] rec_data;
  logic                         rec_last;
  logic                         rec_ready;
  logic                         reader_idle;
  logic                         in_fire;
  logic           [  DataW-1:0] hdr_word;

  logic           [NumDest-1:0] head_pending;

  assign direct = seg_fire && seg_beat_i.sop && (read_half_q == write_half_q)
                && (state_q == {HALF_FREE, HALF_FREE});
  assign head_meta = direct ? seg_meta_i : meta_q[read_half_q];
  assign head_pending = direct ? seg_dests : pending_q[read_half_q];
  assign next_dest = head_pending[0] ? DestW'(0) : DestW'(1);
  assign can_request = alive_q && tx_en_i && (slot_free_i || head_meta.settled) && reader_idle
                     && !rt_deadline_i
                     && (direct && !seg_late
                         || state_q[read_half_q] != HALF_FREE && !stale_q[read_half_q])
                     && head_pending != '0;

  // The first request goes out from idle, so a grant in that cycle saves one
  assign req_dest = (seal_state_q == SEAL_IDLE) ? next_dest : cur_dest_q;
  assign seq_req_valid_o = (seal_state_q == SEAL_IDLE && can_request) || seal_state_q == SEAL_REQ;
  assign grant = seq_req_valid_o && seq_gnt_i;
  assign seq_req_o.dest = req_dest;
  assign seq_req_o.settled = head_meta.settled;

  // Words the reader may take while the builder is still writing
  logic [11:0] avail;

  assign avail = (state_q[read_half_q] == HALF_FILL) ? write_index_q : '1;

  // Transport header of this copy
  always_comb begin
    thdr                 = '0;
    thdr.version         = ThdrVersion;
    thdr.ptype           = PTYPE_DATA;
    thdr.stream          = seq_rsp_i.stream;
    thdr.flags.dir_out   = 1'b1;
    thdr.flags.clear     = clear_en_i;
    thdr.flags.key_phase = key_phase_i[req_dest];
    thdr.count           = 8'(head_meta.records);
    thdr.length          = 16'd16 + {2'd0, head_meta.records, 7'd0};
    thdr.epoch           = seq_rsp_i.epoch;
    thdr.seq             = seq_rsp_i.seq;
  end

  always_comb begin
    seg_hdr              = '0;
    seg_hdr.rate         = head_meta.rate;
    seg_hdr.slot_sec     = head_meta.slot.sec;
    seg_hdr.slot_ns      = 32'(head_meta.slot.ns);
    seg_hdr.seg_index    = head_meta.seg_index;
    seg_hdr.first_stream = head_meta.first_stream;
    seg_hdr.last         = head_meta.last;
    seg_hdr.slot_index   = head_meta.slot.index;
  end

  always_comb begin
    case (hdr_index_q)
      3'd0:    hdr_word = thdr_q[255:192];
      3'd1:    hdr_word = thdr_q[191:128];
      3'd2:    hdr_word = thdr_q[127:64];
      3'd3:    hdr_word = thdr_q[63:0];
      3'd4:    hdr_word = seg_hdr[127:64];
      default: hdr_word = seg_hdr[63:0];
    endcase
  end

  // A skipped settled copy is not sealed and counts as done at its grant
  assign skip      = grant && seq_skip_i;
  assign copy_done = push_done || skip;

  always_comb begin
    seal_state_d = seal_state_q;
    case (seal_state_q)
      SEAL_IDLE:
      if (can_request) seal_state_d = !seq_gnt_i ? SEAL_REQ : skip ? SEAL_IDLE : SEAL_PUSH;
      SEAL_REQ: if (seq_gnt_i) seal_state_d = skip ? SEAL_IDLE : SEAL_PUSH;
      default: if (push_done) seal_state_d = SEAL_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      seal_state_q <= SEAL_IDLE;
      cur_dest_q   <= '0;
      hdr_index_q  <= '0;
    end else begin
      seal_state_q <= seal_state_d;
      if (seal_state_q == SEAL_IDLE && can_request) begin
        cur_dest_q <= next_dest;
      end
      if (grant) begin
        hdr_index_q <= '0;
      end else if (in_fire && hdr_index_q != 3'(HdrWords)) begin
        hdr_index_q <= hdr_index_q + 3'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant) begin
      thdr_q                 <= thdr;
      seal_in_ctx_o.key_slot <= KeySlotW'(NUM_STREAMS) + KeySlotW'(req_dest);
      seal_in_ctx_o.nonce    <= {seq_rsp_i.stream, 15'd0, 1'b1, seq_rsp_i.epoch, seq_rsp_i.seq};
      seal_in_ctx_o.phase    <= key_phase_i[req_dest];
      seal_in_ctx_o.clear    <= clear_en_i;
    end
  end

  assign seal_in_valid_o     = (seal_state_q == SEAL_PUSH)
                             && (hdr_index_q != 3'(HdrWords) || rec_valid);
  assign seal_in_beat_o.data = (hdr_index_q != 3'(HdrWords)) ? hdr_word : rec_data;
  assign seal_in_beat_o.sop = (hdr_index_q == 3'd0);
  assign seal_in_beat_o.eop = (hdr_index_q == 3'(HdrWords)) && rec_last;
  assign seal_in_beat_o.aad = (hdr_index_q < 3'(ThdrWords));
  assign in_fire = seal_in_valid_o && seal_in_ready_i;
  assign rec_ready           = (seal_state_q == SEAL_PUSH) && (hdr_index_q == 3'(HdrWords))
                             && seal_in_ready_i;
  assign push_done = in_fire && seal_in_beat_o.eop;
  assign seal_settled_o = in_fire && head_meta.settled;

  bpdc_tx_reader #(
      .DEPTH(RamDepth)
  ) u_reader (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .start_i(grant && !skip),
      .base_i (half_base(read_half_q)),
      .words_i({1'b0, head_meta.records, 4'd0}),
      .avail_i(avail),
      .idle_o (reader_idle),
      .re_o   (re),
      .raddr_o(raddr),
      .rdata_i(rdata),
      .valid_o(rec_valid),
      .ready_i(rec_ready),
      .data_o (rec_data),
      .last_o (rec_last)
  );

  assign alloc_o           = grant && !skip;
  assign alloc_settled_o   = head_meta.settled;
  assign alloc_dest_o      = req_dest;
  assign alloc_lead_o      = head_meta.lead;
  assign alloc_last_copy_o = (head_pending & ~(NumDest'(1) << req_dest)) == '0;
  assign alloc_stale_o     = !direct && stale_q[read_half_q];

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_seg_ready_known, seg_ready_o, clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_seal_valid_known, seal_in_valid_o, clk_i, rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_seal_in, seal_in_valid_o, seal_in_ready_i, {
                         seal_in_beat_o, seal_in_ctx_o}, clk_i, rst_n_i)
  `BPDC_ASSERT(a_seq_req_held, seq_req_valid_o && !seq_gnt_i |=> seq_req_valid_o && $stable
                               (seq_req_o), clk_i, rst_n_i)
  `BPDC_ASSERT(a_sop_starts, !(seg_fire && seg_beat_i.sop) || state_q[write_half_q] == HALF_FREE,
               clk_i, rst_n_i)
  `BPDC_ASSERT(a_half_room, !seg_fire || word_index < 12'(HalfWords), clk_i, rst_n_i)
  `BPDC_ASSERT(
      a_records,
      !(seg_fire && seg_beat_i.eop) || seg_meta_i.records != '0 && 32'(seg_meta_i.records) <= MaxSegRecords,
      clk_i, rst_n_i)
  `BPDC_ASSERT(
      a_length,
      !(seg_fire && seg_beat_i.eop) || seg_meta_i.settled || word_index == {1'b0, seg_meta_i.records, 4'd0} - 12'd1,
      clk_i, rst_n_i)
  `BPDC_ASSERT(a_sealing_held, !sealing || state_q[read_half_q] != HALF_FREE, clk_i, rst_n_i)
  `BPDC_ASSERT(a_skip_settled, !skip || head_meta.settled, clk_i, rst_n_i)
  `BPDC_ASSERT(a_meta_held, !(seg_fire && !seg_beat_i.sop) || seg_meta_i == meta_q[write_half_q],
               clk_i, rst_n_i)
  `BPDC_ASSERT(a_oldest_first, !grant || direct || !younger_q[read_half_q], clk_i, rst_n_i)
  `BPDC_ASSERT(a_push_after_write, !push_done || state_q[read_half_q] == HALF_FULL, clk_i, rst_n_i)
  `BPDC_COVER(c_deadline_while_sealing, rt_deadline_i && sealing, clk_i, rst_n_i)
  `BPDC_COVER(c_late_segment, seg_late, clk_i, rst_n_i)
  `BPDC_COVER(
      c_seal_waits_for_builder,
      seal_state_q == SEAL_PUSH && hdr_index_q == 3'(HdrWords) && !rec_valid && state_q[read_half_q] == HALF_FILL,
      clk_i, rst_n_i)
  `BPDC_COVER(c_direct_start, direct && grant, clk_i, rst_n_i)
  `BPDC_COVER(c_both_full, state_q == {HALF_FULL, HALF_FULL}, clk_i, rst_n_i)
  `BPDC_COVER(c_settled_pair, state_q == {HALF_FULL, HALF_FULL} && settled_q == '1, clk_i, rst_n_i)
  `BPDC_ASSERT(a_sealed_owed, sealed_owed_q != '1, clk_i, rst_n_i)

endmodule
