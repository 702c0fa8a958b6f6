// =============================================================================
// bpdc_tx_retx_sva.sv : retransmit entry frees and takes, bound for simulation
// =============================================================================

module bpdc_tx_retx_sva
  import bpdc_pkg::*;
#(
    parameter int unsigned TX_ENTRIES   = 1024,
    parameter int unsigned READ_LATENCY = 1,
    parameter int unsigned SlotW        = 10,
    parameter int unsigned DescW        = 27,
    parameter int unsigned GroupW       = 4,
    parameter int unsigned GroupBits    = 64
) (
    input logic                  clk_i,
    input logic                  rst_n_i,
    input logic [          31:0] epoch_i,
    input logic [          31:0] offset_cur_q,
    input logic                  alloc_i,
    input logic                  ctl_valid_i,
    input bpdc_thdr_t            ctl_hdr_i,
    input logic                  ctl_drop_o,
    input logic [          31:0] head_q,
    input logic [          31:0] send_q,
    input logic [          31:0] tail_q,
    input logic [          31:0] drop_q,
    input logic [TX_ENTRIES-1:0] live_q,
    input logic [TX_ENTRIES-1:0] sent_q,
    input logic [TX_ENTRIES-1:0] free_bits,
    input logic                  op_valid,
    input logic                  op_resend,
    input logic [    GroupW-1:0] op_group,
    input logic [ GroupBits-1:0] op_mask,
    input logic                  walk_abandon,
    input logic                  exp_giveup,
    input logic                  cancel,
    input logic                  desc_we,
    input logic [     DescW-1:0] desc_wdata,
    input logic                  take_rs,
    input logic                  take_fs,
    input logic [     SlotW-1:0] rs_slot_q,
    input logic [     DescW-1:0] take_desc,
    input logic                  desc_re,
    input logic                  turn_q,
    input logic [     SlotW-1:0] desc_raddr
);

  // ===========================================================================
  // Acks that name each entry
  // ===========================================================================

  // Each slot keeps the epoch and sequence of its entry from the allocation,
  // and whether an ack taken into the queue named it. An ack still queued at
  // the allocation acts on the new entry when it leaves the queue, so the
  // last eight acks taken count for it too.
  localparam int unsigned Recent = 8;

  logic       [          31:0] slot_epoch[TX_ENTRIES];
  logic       [          31:0] slot_seq  [TX_ENTRIES];
  logic       [TX_ENTRIES-1:0] named;
  bpdc_thdr_t                  recent    [$];
  logic       [          31:0] alloc_seq;
  bit                          alloc_named;

  function automatic bit names(bpdc_thdr_t hdr, logic [31:0] seq);
    if (seq == hdr.ack_high) return 1'b1;
    for (int r = 0; r < NumRanges; r++) begin
      if (hdr.ranges[r].length != 0
          && 32'(hdr.ack_high - seq) >= 32'(hdr.ranges[r].offset)
          && 32'(hdr.ack_high - seq) < 32'(hdr.ranges[r].offset) + 32'(hdr.ranges[r].length))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  assign alloc_seq = head_q - offset_cur_q;

  always_comb begin
    alloc_named = 1'b0;
    foreach (recent[k]) begin
      if (recent[k].ack_epoch == epoch_i && names(recent[k], alloc_seq)) alloc_named = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      named <= '0;
      recent.delete();
    end else begin
      if (ctl_valid_i && !ctl_drop_o && ctl_hdr_i.ptype == PTYPE_ACK) begin
        for (int k = 0; k < TX_ENTRIES; k++) begin
          if (slot_epoch[k] == ctl_hdr_i.ack_epoch && names(ctl_hdr_i, slot_seq[k])) begin
            named[k] <= 1'b1;
          end
        end
        recent.push_back(ctl_hdr_i);
        if (recent.size() > Recent) void'(recent.pop_front());
      end
      if (alloc_i) begin
        named[head_q[SlotW-1:0]] <= alloc_named;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      slot_epoch[head_q[SlotW-1:0]] <= epoch_i;
      slot_seq[head_q[SlotW-1:0]]   <= alloc_seq;
    end
  end

  // ===========================================================================
  // Causes of a free
  // ===========================================================================

  // Every live entry that is freed names one of the four causes of the sender
  // rules: an ack over a sent entry that named it, the abandon rule at drop,
  // a give-up at the tail, or the cancel of the entry being filled.
  logic [TX_ENTRIES-1:0] cause;

  always_comb begin
    cause = '0;
    if (op_valid && !op_resend) begin
      cause[op_group*GroupBits+:GroupBits] = op_mask;
    end
    cause = cause & sent_q & named;
    if (walk_abandon) cause[drop_q[SlotW-1:0]] = 1'b1;
    if (exp_giveup) cause[tail_q[SlotW-1:0]] = 1'b1;
    if (cancel) cause[SlotW'(head_q - 32'd1)] = 1'b1;
  end

  a_freed_by_ack_or_abandon :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) (live_q & free_bits & ~cause) == '0)
  else $error("%m: a_freed_by_ack_or_abandon");

  // ===========================================================================
  // Descriptor of every take
  // ===========================================================================

  // A take must carry the descriptor committed for the entry that now holds
  // its slot, and that entry must be live. A descriptor left over from an
  // entry freed earlier in the same slot is a send after the free.
  logic [DescW-1:0] committed[TX_ENTRIES];
  logic [SlotW-1:0] take_slot;
  logic             take;

  assign take      = take_rs || take_fs;
  assign take_slot = take_rs ? rs_slot_q : send_q[SlotW-1:0];

  always_ff @(posedge clk_i) begin
    if (desc_we) begin
      committed[SlotW'(head_q - 32'd1)] <= desc_wdata;
    end
  end

  a_never_sent_after_free :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   !take || (live_q[take_slot] && take_desc == committed[take_slot]))
  else $error("%m: a_never_sent_after_free");

  // ===========================================================================
  // Resend reads against allocations
  // ===========================================================================

  // A resend descriptor read is in flight from its issue until it loads,
  // READ_LATENCY cycles later. No allocation may take its slot meanwhile.
  logic [READ_LATENCY-1:0] flight_q;
  logic [     SlotW-1:0]   flight_slot_q[READ_LATENCY];
  logic                    resend_issue;
  logic                    flight_hit;

  assign resend_issue = desc_re && !turn_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      flight_q <= '0;
    end else begin
      flight_q <= READ_LATENCY'({flight_q, resend_issue});
    end
  end

  always_ff @(posedge clk_i) begin
    flight_slot_q[0] <= desc_raddr;
    for (int i = 1; i < READ_LATENCY; i++) flight_slot_q[i] <= flight_slot_q[i-1];
  end

  always_comb begin
    flight_hit = resend_issue && (desc_raddr == head_q[SlotW-1:0]);
    for (int i = 0; i < READ_LATENCY; i++) begin
      if (flight_q[i] && flight_slot_q[i] == head_q[SlotW-1:0]) flight_hit = 1'b1;
    end
  end

  a_resend_read_not_reused :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) !(alloc_i && flight_hit))
  else $error("%m: a_resend_read_not_reused");

endmodule

bind bpdc_tx_retx bpdc_tx_retx_sva #(
    .TX_ENTRIES  (TX_ENTRIES),
    .READ_LATENCY(READ_LATENCY),
    .SlotW       (SlotW),
    .DescW       ($bits(desc_t)),
    .GroupW      (GroupW),
    .GroupBits   (GroupBits)
) u_free_sva (
    .clk_i       (clk_i),
    .rst_n_i     (rst_n_i),
    .epoch_i     (epoch_i),
    .offset_cur_q(offset_cur),
    .alloc_i     (alloc_i),
    .ctl_valid_i (ctl_valid_i),
    .ctl_hdr_i   (ctl_hdr_i),
    .ctl_drop_o  (ctl_drop_o),
    .head_q      (head_q),
    .send_q      (send_q),
    .tail_q      (tail_q),
    .drop_q      (drop),
    .live_q      (live_q),
    .sent_q      (sent_q),
    .free_bits   (free_bits),
    .op_valid    (op_valid),
    .op_resend   (op_resend),
    .op_group    (op_group),
    .op_mask     (op_mask),
    .walk_abandon(walk_abandon),
    .exp_giveup  (exp_giveup),
    .cancel      (cancel),
    .desc_we     (desc_we),
    .desc_wdata  (desc_wdata),
    .take_rs     (take_rs),
    .take_fs     (take_fs),
    .rs_slot_q   (rs_slot_q),
    .take_desc   (take_desc),
    .desc_re     (desc_re),
    .turn_q      (turn_q),
    .desc_raddr  (desc_raddr)
);
