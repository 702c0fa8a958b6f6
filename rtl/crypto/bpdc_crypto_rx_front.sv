// =============================================================================
// bpdc_crypto_rx_front.sv : receive key lookup, counter blocks and GHASH feed
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_crypto_rx_front
  import bpdc_pkg::*;
  import bpdc_crypto_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 512,
    parameter int unsigned DELAY = 36,
    localparam int unsigned CountW = 11
) (
    input  logic                                 clk_i,
    input  logic                                 rst_n_i,
    input  bpdc_cfg_dest_t [ NumDest-1:0]        cfg_dest_i,
    input  logic                                 tp_valid_i,
    input  bpdc_tp_beat_t                        tp_beat_i,
    input  bpdc_peer_t                           tp_peer_i,
    // Key lookup, answered one cycle later
    output logic                                 lookup_o,
    output logic           [KeySlotW-1:0]        lookup_slot_o,
    output logic                                 lookup_phase_o,
    input  logic                                 key_valid_i,
    input  logic           [ AesKeyW-1:0]        key_i,
    input  logic           [         3:0][127:0] powers_i,
    // Counter blocks
    output logic                                 aes_req_o,
    output logic           [  BlockW-1:0]        aes_block_o,
    output logic           [ AesKeyW-1:0]        aes_key_o,
    output logic                                 aes_j0_o,
    input  logic                                 aes_gnt_i,
    // GHASH engine
    output logic                                 hash_start_o,
    output logic           [  CountW-1:0]        hash_blocks_o,
    output logic           [         3:0][127:0] hash_powers_o,
    output logic                                 hash_valid_o,
    output logic           [  BlockW-1:0]        hash_block_o,
    output logic                                 hash_flush_o,
    // Delayed words
    output logic                                 late_valid_o,
    output bpdc_tp_beat_t                        late_beat_o,
    output bpdc_rx_mark_t                        late_mark_o,
    output logic                                 peer_push_o,
    output bpdc_peer_t                           peer_o
);

  localparam int unsigned WordW = 11;
  localparam int unsigned HashDelay = 2;

  typedef struct packed {
    bpdc_tp_beat_t beat;
    bpdc_rx_mark_t mark;
  } delay_t;

  logic                          tp_valid_q;
  bpdc_tp_beat_t                 beat_q;

  logic                          in_pkt_q;
  logic          [    WordW-1:0] word_q;
  // Only the first word of the header is decoded here
  /* verilator lint_off UNUSEDSIGNAL */
  bpdc_thdr_t                    hdr0;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          shape0;
  logic                          slot_ok0;
  logic          [ KeySlotW-1:0] slot0;
  logic          [    WordW-1:0] blocks0;
  logic                          sealed_q;
  logic                          shape_ok_q;
  logic                          slot_ok_q;
  logic          [ KeySlotW-1:0] slot_q;
  logic                          phase_q;
  logic          [    WordW-1:0] blocks_q;
  logic          [    WordW-1:0] record_end;
  logic          [         15:0] stream_q;
  logic          [         63:0] epoch_seq_q;

  logic                          lookup_q;
  logic                          decide;
  logic                          hashing;
  logic                          hashing_q;
  logic                          key_ok;
  logic                          key_ok_q;
  logic          [  AesKeyW-1:0] key_q;

  logic          [    WordW-1:0] allowed_q;
  logic          [    WordW-1:0] allowed_next;
  logic          [    WordW-1:0] issued_q;
  logic                          pending_q;
  logic                          pending;

  logic                          beat;
  logic                          first;
  logic                          abort;
  logic          [    WordW-1:0] index;
  logic                          record;
  logic                          pop;
  logic                          trigger;
  bpdc_rx_mark_t                 mark;

  logic          [         63:0] pair_q;
  logic                          hash_valid;
  logic          [   BlockW-1:0] hash_block;
  logic          [HashDelay-1:0] hash_valid_q;
  logic          [HashDelay-1:0] hash_flush_q;
  logic          [HashDelay-1:0] hash_first_q;
  logic                          hash_first;
  logic          [   BlockW-1:0] hash_block_q  [HashDelay];

  logic          [    DELAY-1:0] delay_valid_q;
  delay_t                        delay_q       [    DELAY];

  // ===========================================================================
  // Beat register and packet tracking
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      tp_valid_q <= 1'b0;
    end else begin
      tp_valid_q <= tp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    beat_q <= tp_beat_i;
  end

  assign beat  = tp_valid_q && (in_pkt_q || beat_q.sop);
  assign first = tp_valid_q && beat_q.sop;
  assign index = first ? '0 : word_q;

  // A start of packet inside another packet ends the older one here. Its
  // hashing state still holds in this cycle, so its tag queues and keystream
  // are released as at an end of packet.
  assign abort = first && in_pkt_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      in_pkt_q <= 1'b0;
      word_q   <= '0;
    end else if (beat) begin
      in_pkt_q <= !beat_q.eop;
      if (index != '1) begin
        word_q <= index + WordW'(1);
      end
    end
  end

  assign peer_push_o = tp_valid_i && tp_beat_i.sop;
  assign peer_o      = tp_peer_i;

  // ===========================================================================
  // Header word 0: slot, phase and block count
  // ===========================================================================

  assign hdr0        = bpdc_thdr_t'({beat_q.data, 192'd0});

  always_comb begin
    slot_ok0 = 1'b0;
    slot0    = KeySlotW'(hdr0.stream);
    if (hdr0.ptype == PTYPE_DATA) begin
      slot_ok0 = 32'(hdr0.stream) < NUM_STREAMS;
    end else begin
      for (int d = NumDest - 1; d >= 0; d--) begin
        if (hdr0.stream == cfg_dest_i[d].rt_stream || hdr0.stream == cfg_dest_i[d].settled_stream)
        begin
          slot_ok0 = 1'b1;
          slot0    = KeySlotW'(NUM_STREAMS + d);
        end
      end
    end
  end

  always_comb begin
    shape0  = (hdr0.version == ThdrVersion) && !hdr0.flags.dir_out;
    blocks0 = '0;
    unique case (hdr0.ptype)
      PTYPE_DATA: begin
        shape0 = shape0 && (hdr0.count != 8'd0) && (32'(hdr0.count) <= MaxSegRecords)
            && (hdr0.length == {1'b0, hdr0.count, 7'd0});
        blocks0 = WordW'({hdr0.count[6:0], 3'd0});
      end
      PTYPE_ACK, PTYPE_NAK: begin
        shape0 = shape0 && (32'(hdr0.count) <= NumRanges) && (hdr0.length == 16'd0);
      end
      default: shape0 = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (first) begin
      sealed_q   <= !hdr0.flags.clear;
      shape_ok_q <= shape0;
      slot_ok_q  <= slot_ok0;
      slot_q     <= slot0;
      phase_q    <= hdr0.flags.key_phase;
      blocks_q   <= shape0 ? blocks0 : '0;
      stream_q   <= hdr0.stream;
    end
    if (beat && index == WordW'(1)) begin
      epoch_seq_q <= beat_q.data;
    end
  end

  // ===========================================================================
  // Key lookup on word 1, decision one cycle later
  // ===========================================================================

  assign lookup_o       = beat && (index == WordW'(1)) && slot_ok_q;
  assign lookup_slot_o  = slot_q;
  assign lookup_phase_o = phase_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      lookup_q  <= 1'b0;
      hashing_q <= 1'b0;
      key_ok_q  <= 1'b0;
    end else begin
      lookup_q <= lookup_o && !beat_q.eop;
      if (first) begin
        hashing_q <= 1'b0;
        key_ok_q  <= 1'b0;
      end else if (decide) begin
        hashing_q <= hashing;
        key_ok_q  <= key_ok;
      end
    end
  end

  // A packet is hashed and decrypted only if it is sealed, well formed and
  // its key phase holds a key. One cut right after its second word is not,
  // which bounds the packets in the delay that hold a tag queue entry.
  assign decide  = lookup_q;
  assign key_ok  = decide ? key_valid_i : key_ok_q;
  assign hashing = decide ? (key_valid_i && sealed_q && shape_ok_q && !first) : hashing_q;

  always_ff @(posedge clk_i) begin
    if (decide) begin
      key_q <= key_i;
    end
  end

  // ===========================================================================
  // Counter blocks: J0 at the decision, block k at word 2k + 3
  // ===========================================================================

  assign record_end = WordW'(ThdrWords) + {blocks_q[WordW-2:0], 1'b0};
  assign record = (index >= WordW'(ThdrWords)) && (index < record_end);
  assign trigger    = beat && hashing && !first && (index >= WordW'(ThdrWords - 1))
      && (index < record_end - WordW'(1)) && index[0];

  assign allowed_next = (decide ? WordW'(hashing) : allowed_q) + WordW'(trigger);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      allowed_q <= '0;
      issued_q  <= '0;
    end else begin
      allowed_q <= allowed_next;
      issued_q  <= decide ? '0 : issued_q + WordW'(aes_gnt_i);
    end
  end

  assign aes_req_o   = issued_q != allowed_q;
  assign aes_block_o = {stream_q, 16'd0, epoch_seq_q, 32'(issued_q) + 32'd1};
  assign aes_key_o   = key_q;
  assign aes_j0_o    = issued_q == '0;

  // ===========================================================================
  // Marks for the delayed words
  // ===========================================================================

  // Every keystream block issued for a packet is used or skipped by the end of
  // the packet, so the keystream queue holds only later packets' blocks. Block
  // k is issued at word 2k + 3 and used at word 2k + 5, so at most one is
  // pending at a time.
  assign pop         = beat && hashing && record && index[0];
  assign pending     = (pending_q && !pop) || trigger;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      pending_q <= 1'b0;
    end else if (first) begin
      pending_q <= 1'b0;
    end else if (beat) begin
      pending_q <= pending;
    end
  end

  always_comb begin
    mark         = '0;
    mark.key_ok  = key_ok;
    mark.decrypt = beat && hashing && record;
    mark.upper   = index[0] == 1'b0;
    mark.pop     = pop;
    mark.tag_end = (beat && beat_q.eop && hashing) || (abort && hashing);
    mark.skip    = mark.tag_end && pending;
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      delay_valid_q <= '0;
    end else begin
      delay_valid_q <= {delay_valid_q[DELAY-2:0], tp_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    delay_q[0] <= '{beat: beat_q, mark: mark};
    for (int i = 1; i < DELAY; i++) begin
      delay_q[i] <= delay_q[i-1];
    end
  end

  assign late_valid_o = delay_valid_q[DELAY-1];
  assign late_beat_o  = delay_q[DELAY-1].beat;
  assign late_mark_o  = delay_q[DELAY-1].mark;

  // ===========================================================================
  // GHASH feed: header, ciphertext, then the length block
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (beat) begin
      pair_q <= beat_q.data;
    end
  end

  // The first header block is formed before the key decision, which it
  // meets at the end of the delay
  assign hash_first = beat && (index == WordW'(1)) && !beat_q.eop;

  always_comb begin
    hash_valid = 1'b0;
    hash_block = {pair_q, beat_q.data};
    if (beat && hashing && !first) begin
      if (index[0] && (index < record_end)) begin
        hash_valid = 1'b1;
      end else if (index == record_end) begin
        hash_valid = 1'b1;
        hash_block = {64'd256, 46'd0, blocks_q, 7'd0};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      hash_valid_q <= '0;
      hash_flush_q <= '0;
      hash_first_q <= '0;
    end else begin
      hash_first_q <= {hash_first_q[HashDelay-2:0], hash_first};
      hash_valid_q <= {hash_valid_q[HashDelay-2:0], hash_valid};
      hash_flush_q <= {hash_flush_q[HashDelay-2:0], mark.tag_end};
    end
  end

  always_ff @(posedge clk_i) begin
    hash_block_q[0] <= hash_block;
    for (int i = 1; i < HashDelay; i++) begin
      hash_block_q[i] <= hash_block_q[i-1];
    end
  end

  assign hash_start_o  = decide && hashing;
  assign hash_blocks_o = CountW'(blocks_q) + CountW'(3);
  assign hash_powers_o = powers_i;
  assign hash_valid_o  = hash_valid_q[HashDelay-1] || (hash_first_q[HashDelay-1] && hashing_q);
  assign hash_block_o  = hash_block_q[HashDelay-1];
  assign hash_flush_o  = hash_flush_q[HashDelay-1];

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_valid_known, tp_valid_i, clk_i, rst_n_i)
  `BPDC_ASSERT(a_requests_done, decide |-> issued_q + WordW'(aes_gnt_i) == allowed_q, clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_start_before_block, hash_start_o |-> !hash_valid_o, clk_i, rst_n_i)

  `BPDC_COVER(c_skip, mark.skip, clk_i, rst_n_i)
  `BPDC_COVER(c_request_waits, aes_req_o && !aes_gnt_i, clk_i, rst_n_i)

endmodule
