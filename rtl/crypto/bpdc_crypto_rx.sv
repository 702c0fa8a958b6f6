// =============================================================================
// bpdc_crypto_rx.sv : receive checks, decryption and hold buffer commit
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_crypto_rx
  import bpdc_pkg::*;
  import bpdc_crypto_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 512,
    parameter int unsigned HOLD_WORDS = 4096,
    localparam int unsigned PtrW = $clog2(HOLD_WORDS) + 1
) (
    input  logic                         clk_i,
    input  logic                         rst_n_i,
    input  logic                         clear_en_i,
    input  bpdc_cfg_dest_t [NumDest-1:0] cfg_dest_i,
    input  logic                         tp_valid_i,
    input  bpdc_tp_beat_t                tp_beat_i,
    input  bpdc_rx_mark_t                tp_mark_i,
    input  bpdc_peer_t                   tp_peer_i,
    output logic                         peer_pop_o,
    input  logic           [ BlockW-1:0] ks_i,
    output logic                         ks_pop_o,
    input  logic           [ BlockW-1:0] j0_i,
    input  logic           [ BlockW-1:0] hash_i,
    output logic                         tag_pop_o,
    output logic                         hold_we_o,
    output logic           [   PtrW-2:0] hold_waddr_o,
    output logic           [  DataW-1:0] hold_wdata_o,
    input  logic           [   PtrW-1:0] rd_ptr_i,
    output logic                         desc_push_o,
    output bpdc_rx_pkt_t                 desc_o,
    input  logic                         desc_full_i,
    output logic           [ NumCnt-1:0] cnt_evt_o
);

  localparam int unsigned BeatIdxW = 11;

  // Beat input register
  logic                         tp_valid_q;
  bpdc_tp_beat_t                beat_q;
  bpdc_rx_mark_t                mark_q;
  logic          [  BlockW-1:0] expect_q;
  logic                         tag_high_q;
  logic                         skip_q;
  logic                         tag_ok;
  logic          [   DataW-1:0] keystream;

  // Packet in progress
  logic                         in_pkt_q;
  logic          [BeatIdxW-1:0] word_q;
  bpdc_thdr_t                   hdr_q;
  bpdc_peer_t                   peer_q;
  logic                         shape_ok_q;
  logic          [BeatIdxW-1:0] last_word_q;
  logic          [         6:0] records_q;
  logic                         slot_ok_q;
  logic                         fits_q;
  logic          [    PtrW-1:0] wr_ptr_q;
  logic          [    PtrW-1:0] commit_ptr_q;
  logic          [    PtrW-1:0] used_q;

  // Word 0 decode
  bpdc_thdr_t                   hdr0;
  logic                         shape0;
  logic                         slot_ok0;
  logic          [BeatIdxW-1:0] last0;

  logic                         beat;
  logic                         first;
  logic                         record_word;
  logic                         eop;
  logic                         abort;
  logic                         shape_good;
  logic                         commit;
  logic          [  NumCnt-1:0] cnt_d;

  // ===========================================================================
  // Beat register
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
    mark_q <= tp_mark_i;
    if (tp_valid_i && tp_beat_i.sop) begin
      peer_q <= tp_peer_i;
    end
  end

  assign peer_pop_o = tp_valid_i && tp_beat_i.sop;

  assign beat = tp_valid_q && (in_pkt_q || beat_q.sop);
  assign first = tp_valid_q && beat_q.sop;
  assign eop = beat && beat_q.eop;

  // ===========================================================================
  // Header word 0
  // ===========================================================================

  assign hdr0 = bpdc_thdr_t'({beat_q.data, 192'd0});

  // Key slot: data streams first, then each destination's control streams
  always_comb begin
    slot_ok0 = 1'b0;
    if (hdr0.ptype == PTYPE_DATA) begin
      slot_ok0 = 32'(hdr0.stream) < NUM_STREAMS;
    end else begin
      for (int d = NumDest - 1; d >= 0; d--) begin
        if (hdr0.stream == cfg_dest_i[d].rt_stream || hdr0.stream == cfg_dest_i[d].settled_stream)
        begin
          slot_ok0 = 1'b1;
        end
      end
    end
  end

  always_comb begin
    shape0 = (hdr0.version == ThdrVersion) && !hdr0.flags.dir_out;
    last0  = BeatIdxW'(ThdrWords + 1);
    unique case (hdr0.ptype)
      PTYPE_DATA: begin
        shape0 = shape0 && (hdr0.count != 8'd0) && (32'(hdr0.count) <= MaxSegRecords)
            && (hdr0.length == {1'b0, hdr0.count, 7'd0});
        last0 = BeatIdxW'(ThdrWords + 1) + {hdr0.count[6:0], 4'd0};
      end
      PTYPE_ACK, PTYPE_NAK: begin
        shape0 = shape0 && (32'(hdr0.count) <= NumRanges) && (hdr0.length == 16'd0);
      end
      default: shape0 = 1'b0;
    endcase
  end

  // ===========================================================================
  // Packet tracking
  // ===========================================================================

  assign record_word = beat && !first && (word_q >= BeatIdxW'(ThdrWords - 1))
      && (word_q < BeatIdxW'(ThdrWords - 1) + {records_q, 4'd0});

  // A start of packet inside another packet ends the older one as bad
  assign abort = first && in_pkt_q;

  assign shape_good = shape_ok_q && slot_ok_q && !first && (word_q + BeatIdxW'(1) == last_word_q);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      in_pkt_q <= 1'b0;
      word_q   <= '0;
    end else if (beat) begin
      in_pkt_q <= !beat_q.eop;
      if (first) begin
        word_q <= '0;
      end else if (word_q != '1) begin
        word_q <= word_q + BeatIdxW'(1);
      end
    end
  end

  // word_q counts the words before the current one
  always_ff @(posedge clk_i) begin
    if (first) begin
      hdr_q       <= hdr0;
      shape_ok_q  <= shape0;
      last_word_q <= last0;
      records_q   <= (hdr0.ptype == PTYPE_DATA && shape0) ? hdr0.count[6:0] : 7'd0;
      slot_ok_q   <= slot_ok0;
    end else if (beat) begin
      unique case (word_q)
        BeatIdxW'(0): hdr_q[191:128] <= beat_q.data;
        BeatIdxW'(1): hdr_q[127:64] <= beat_q.data;
        BeatIdxW'(2): hdr_q[63:0] <= beat_q.data;
        default: ;
      endcase
    end
    if (beat && !first && word_q == BeatIdxW'(0)) begin
      fits_q <= 32'(used_q) + 32'({records_q, 4'd0}) <= HOLD_WORDS;
    end
  end

  // ===========================================================================
  // Decryption and tag
  // ===========================================================================

  // A block issued for words that never came is skipped after the packet
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      skip_q <= 1'b0;
    end else if (tp_valid_q && mark_q.skip) begin
      skip_q <= 1'b1;
    end else if (!(tp_valid_q && mark_q.pop)) begin
      skip_q <= 1'b0;
    end
  end

  assign ks_pop_o  = (tp_valid_q && mark_q.pop) || skip_q;
  assign tag_pop_o = tp_valid_q && mark_q.tag_end;
  assign keystream = !mark_q.decrypt ? '0 : mark_q.upper ? ks_i[127:64] : ks_i[63:0];
  assign tag_ok    = mark_q.tag_end && tag_high_q && (beat_q.data == expect_q[63:0]);

  // The expected tag is registered from the queue heads, which settle well
  // before the packet's end, and its upper half is compared a word early, so
  // the commit sees one 64-bit compare.
  always_ff @(posedge clk_i) begin
    expect_q <= hash_i ^ j0_i;
    if (tp_valid_q) begin
      tag_high_q <= beat_q.data == expect_q[127:64];
    end
  end

  // ===========================================================================
  // Hold buffer write, commit and rewind
  // ===========================================================================

  assign hold_we_o = record_word && fits_q && shape_ok_q;
  assign hold_waddr_o = wr_ptr_q[PtrW-2:0];
  assign hold_wdata_o = beat_q.data ^ keystream;

  assign commit = eop && beat_q.good && shape_good
      && (hdr_q.flags.clear ? clear_en_i : (mark_q.key_ok && tag_ok)) && fits_q && !desc_full_i;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      wr_ptr_q     <= '0;
      commit_ptr_q <= '0;
      used_q       <= '0;
    end else begin
      used_q <= commit_ptr_q - rd_ptr_i;
      if (first) begin
        wr_ptr_q <= commit_ptr_q;
      end else if (commit) begin
        commit_ptr_q <= wr_ptr_q;
      end else if (eop) begin
        wr_ptr_q <= commit_ptr_q;
      end else if (hold_we_o) begin
        wr_ptr_q <= wr_ptr_q + PtrW'(1);
      end
    end
  end

  assign desc_push_o = commit;
  assign desc_o.hdr  = hdr_q;
  assign desc_o.peer = peer_q;

  // ===========================================================================
  // Counters
  // ===========================================================================

  // A frame that failed its checksum or MAC check was counted by the parser
  always_comb begin
    cnt_d = '0;
    if (abort) begin
      cnt_d[CNT_CR_BAD_FRAME] = 1'b1;
    end else if (eop && beat_q.good) begin
      if (!shape_good) begin
        cnt_d[CNT_CR_BAD_FRAME] = 1'b1;
      end else if (hdr_q.flags.clear && !clear_en_i) begin
        cnt_d[CNT_CR_CLEAR_REFUSED] = 1'b1;
      end else if (!hdr_q.flags.clear && !mark_q.key_ok) begin
        cnt_d[CNT_CR_NO_KEY] = 1'b1;
      end else if (!hdr_q.flags.clear && !tag_ok) begin
        cnt_d[CNT_CR_AUTH_FAIL] = 1'b1;
      end else if (!fits_q || desc_full_i) begin
        cnt_d[CNT_CR_HOLD_FULL] = 1'b1;
      end else if (hdr_q.ptype == PTYPE_DATA) begin
        cnt_d[CNT_CR_DATA] = 1'b1;
      end else begin
        cnt_d[CNT_CR_CONTROL] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      cnt_evt_o <= '0;
    end else begin
      cnt_evt_o <= cnt_d;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_valid_known, tp_valid_i, clk_i, rst_n_i)
  `BPDC_ASSERT(a_beat_known, tp_valid_i |-> !$isunknown({tp_beat_i.sop, tp_beat_i.eop,
                                                         tp_beat_i.good}), clk_i, rst_n_i)
  `BPDC_ASSERT(a_commit_counted, commit |-> cnt_d[CNT_CR_DATA] || cnt_d[CNT_CR_CONTROL], clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_no_overrun, hold_we_o |-> wr_ptr_q - rd_ptr_i < PtrW'(HOLD_WORDS), clk_i, rst_n_i)
  `BPDC_ASSERT(a_used_range, commit_ptr_q - rd_ptr_i <= PtrW'(HOLD_WORDS), clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_desc_room, desc_push_o, desc_full_i, clk_i, rst_n_i)

endmodule
