// =============================================================================
// bpdc_crypto.sv : AES-256-GCM opening, hold buffer and sealing
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_crypto
  import bpdc_pkg::*;
  import bpdc_crypto_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 512
) (
    input  logic                           clk_i,
    input  logic                           rst_n_i,
    // Only the clear-mode bit concerns this unit
    /* verilator lint_off UNUSEDSIGNAL */
    input  bpdc_cfg_glb_t                  cfg_glb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bpdc_cfg_dest_t   [NumDest-1:0] cfg_dest_i,
    input  logic                           key_wr_valid_i,
    input  bpdc_key_wr_t                   key_wr_i,
    output logic                           key_busy_o,
    input  logic                           tp_valid_i,
    input  bpdc_tp_beat_t                  tp_beat_i,
    input  bpdc_peer_t                     tp_peer_i,
    output logic                           rxd_valid_o,
    input  logic                           rxd_ready_i,
    output bpdc_rx_pkt_t                   rxd_pkt_o,
    input  logic                           verdict_valid_i,
    input  bpdc_rx_verdict_t               verdict_i,
    output logic                           rec_wr_valid_o,
    input  logic                           rec_wr_ready_i,
    output bpdc_rec_wr_t                   rec_wr_o,
    output logic                           rxc_valid_o,
    input  logic                           rxc_ready_i,
    output bpdc_rx_pkt_t                   rxc_pkt_o,
    input  logic                           seal_in_valid_i,
    output logic                           seal_in_ready_o,
    input  bpdc_seal_beat_t                seal_in_beat_i,
    input  bpdc_seal_ctx_t                 seal_in_ctx_i,
    output logic                           seal_out_valid_o,
    input  logic                           seal_out_ready_i,
    output bpdc_seal_beat_t                seal_out_beat_o,
    output logic                           seal_out_fail_o,
    input  logic                           ctl_seal_valid_i,
    output logic                           ctl_seal_ready_o,
    input  bpdc_thdr_t                     ctl_seal_hdr_i,
    input  bpdc_seal_ctx_t                 ctl_seal_ctx_i,
    output logic                           ctl_tag_valid_o,
    input  logic                           ctl_tag_ready_i,
    output logic             [      127:0] ctl_tag_o,
    output logic                           ctl_tag_fail_o,
    output logic             [ NumCnt-1:0] cnt_evt_o
);

  localparam int unsigned NumSlots = NUM_STREAMS + NumDest;
  localparam int unsigned HoldWords = 32768 / 8;
  localparam int unsigned DescDepth = 32;
  localparam int unsigned PtrW = $clog2(HoldWords) + 1;
  localparam int unsigned RxDelay = 36;
  localparam int unsigned KsDepth = 32;
  localparam int unsigned RxTagDepth = 16;
  localparam int unsigned TxJ0Depth = 8;
  localparam int unsigned PeerDepth = 64;
  localparam int unsigned CountW = 11;

  // Key slots
  logic                                commit_req;
  logic          [ AesKeyW-1:0]        commit_key;
  logic                                commit_gnt;
  logic                                commit_done;
  logic                                commit_mul_valid;
  logic                                commit_mul_ready;
  logic          [  BlockW-1:0]        commit_mul_a;
  logic          [  BlockW-1:0]        commit_mul_b;
  logic                                commit_mul_done;
  logic          [  BlockW-1:0]        commit_mul_product;
  logic                                rx_lookup;
  logic          [KeySlotW-1:0]        rx_lookup_slot;
  logic                                rx_lookup_phase;
  logic                                rx_key_valid;
  logic                                tx_lookup;
  logic          [KeySlotW-1:0]        tx_lookup_slot;
  logic                                tx_lookup_phase;
  logic                                tx_lookup_grant;
  logic                                tx_key_valid;
  logic          [ AesKeyW-1:0]        lookup_key;
  logic          [         3:0][127:0] lookup_powers;

  // AES pipeline
  logic                                turn_q;
  logic                                rx_aes_req;
  logic          [  BlockW-1:0]        rx_aes_block;
  logic          [ AesKeyW-1:0]        rx_aes_key;
  logic                                rx_aes_j0;
  logic                                rx_aes_gnt;
  logic                                tx_aes_req;
  logic          [  BlockW-1:0]        tx_aes_block;
  logic          [ AesKeyW-1:0]        tx_aes_key;
  logic                                tx_aes_j0;
  logic                                tx_aes_gnt;
  logic                                aes_in_valid;
  logic          [  BlockW-1:0]        aes_in_block;
  logic          [ AesKeyW-1:0]        aes_in_key;
  bpdc_aes_tag_t                       aes_in_tag;
  logic                                aes_out_valid;
  logic          [  BlockW-1:0]        aes_out_block;
  bpdc_aes_tag_t                       aes_out_tag;

  // Receive
  logic                                rx_hash_start;
  logic          [  CountW-1:0]        rx_hash_blocks;
  logic          [         3:0][127:0] rx_hash_powers;
  logic                                rx_hash_valid;
  logic          [  BlockW-1:0]        rx_hash_block;
  logic                                rx_hash_flush;
  logic                                rx_hash_done;
  logic          [  BlockW-1:0]        rx_hash;
  logic                                late_valid;
  bpdc_tp_beat_t                       late_beat;
  bpdc_rx_mark_t                       late_mark;
  logic                                peer_push;
  bpdc_peer_t                          peer_in;
  logic                                peer_pop;
  bpdc_peer_t                          peer_head;
  logic                                peer_full;
  logic                                rx_ks_full;
  logic                                rx_ks_empty;
  logic                                rx_ks_pop;
  logic          [  BlockW-1:0]        rx_ks;
  logic                                rx_j0_full;
  logic                                rx_j0_empty;
  logic          [  BlockW-1:0]        rx_j0;
  logic                                rx_sum_full;
  logic                                rx_sum_empty;
  logic          [  BlockW-1:0]        rx_sum;
  logic                                rx_tag_pop;
  logic          [  NumCnt-1:0]        rx_cnt;

  logic                                hold_we;
  logic          [    PtrW-2:0]        hold_waddr;
  logic          [   DataW-1:0]        hold_wdata;
  logic                                hold_re;
  logic          [    PtrW-2:0]        hold_raddr;
  logic          [   DataW-1:0]        hold_rdata;
  logic          [    PtrW-1:0]        rd_ptr;

  logic                                desc_push;
  bpdc_rx_pkt_t                        desc_in;
  logic                                desc_full;
  logic                                desc_pop;
  bpdc_rx_pkt_t                        desc_head;
  logic                                desc_empty;

  // Transmit
  logic                                tx_hash_start;
  logic          [  CountW-1:0]        tx_hash_blocks;
  logic          [         3:0][127:0] tx_hash_powers;
  logic                                tx_hash_valid;
  logic                                tx_hash_flush;
  logic          [  BlockW-1:0]        tx_hash_block;
  logic                                tx_hash_done;
  logic          [  BlockW-1:0]        tx_hash;
  logic                                tx_ks_full;
  logic                                tx_ks_empty;
  logic                                tx_ks_pop;
  logic          [  BlockW-1:0]        tx_ks;
  logic                                tx_j0_full;
  logic                                tx_j0_empty;
  logic                                tx_j0_pop;
  logic          [  BlockW-1:0]        tx_j0;
  logic                                tx_no_key;
  logic                                tx_no_key_q;

  // ===========================================================================
  // Key slots
  // ===========================================================================

  bpdc_crypto_keys #(
      .NUM_SLOTS(NumSlots)
  ) u_keys (
      .clk_i         (clk_i),
      .rst_n_i       (rst_n_i),
      .key_wr_valid_i(key_wr_valid_i),
      .key_wr_i      (key_wr_i),
      .busy_o        (key_busy_o),
      .aes_req_o     (commit_req),
      .aes_key_o     (commit_key),
      .aes_gnt_i     (commit_gnt),
      .aes_done_i    (commit_done),
      .aes_block_i   (aes_out_block),
      .mul_valid_o   (commit_mul_valid),
      .mul_ready_i   (commit_mul_ready),
      .mul_a_o       (commit_mul_a),
      .mul_b_o       (commit_mul_b),
      .mul_done_i    (commit_mul_done),
      .mul_product_i (commit_mul_product),
      .rx_lookup_i   (rx_lookup),
      .rx_slot_i     (rx_lookup_slot),
      .rx_phase_i    (rx_lookup_phase),
      .rx_valid_o    (rx_key_valid),
      .tx_lookup_i   (tx_lookup),
      .tx_slot_i     (tx_lookup_slot),
      .tx_phase_i    (tx_lookup_phase),
      .tx_grant_o    (tx_lookup_grant),
      .tx_valid_o    (tx_key_valid),
      .key_o         (lookup_key),
      .powers_o      (lookup_powers)
  );

  // ===========================================================================
  // AES pipeline: even cycles to receive, odd cycles to transmit
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      turn_q <= 1'b0;
    end else begin
      turn_q <= !turn_q;
    end
  end

  // The owner of the cycle goes first, then a key commit, then the other
  // direction. A commit then waits only for the owner's own blocks, and
  // neither direction loses any of its guaranteed cycles.
  assign rx_aes_gnt = rx_aes_req && (!turn_q || (!tx_aes_req && !commit_req));
  assign tx_aes_gnt = tx_aes_req && (turn_q || (!rx_aes_req && !commit_req));
  assign commit_gnt = commit_req && (turn_q ? !tx_aes_req : !rx_aes_req);

  always_comb begin
    aes_in_valid = rx_aes_gnt || tx_aes_gnt || commit_gnt;
    aes_in_block = '0;
    aes_in_key   = commit_key;
    aes_in_tag   = '{user: AES_COMMIT, j0: 1'b0};
    if (rx_aes_gnt) begin
      aes_in_block = rx_aes_block;
      aes_in_key   = rx_aes_key;
      aes_in_tag   = '{user: AES_RX, j0: rx_aes_j0};
    end else if (tx_aes_gnt) begin
      aes_in_block = tx_aes_block;
      aes_in_key   = tx_aes_key;
      aes_in_tag   = '{user: AES_TX, j0: tx_aes_j0};
    end
  end

  bpdc_aes_pipe #(
      .TAG_W($bits(bpdc_aes_tag_t))
  ) u_aes (
      .clk_i      (clk_i),
      .rst_n_i    (rst_n_i),
      .in_valid_i (aes_in_valid),
      .in_block_i (aes_in_block),
      .in_key_i   (aes_in_key),
      .in_tag_i   (aes_in_tag),
      .out_valid_o(aes_out_valid),
      .out_block_o(aes_out_block),
      .out_tag_o  (aes_out_tag)
  );

  assign commit_done = aes_out_valid && (aes_out_tag.user == AES_COMMIT);

  // ===========================================================================
  // Receive front: lookup, counter blocks, GHASH, word delay
  // ===========================================================================

  bpdc_crypto_rx_front #(
      .NUM_STREAMS(NUM_STREAMS),
      .DELAY      (RxDelay)
  ) u_rx_front (
      .clk_i         (clk_i),
      .rst_n_i       (rst_n_i),
      .cfg_dest_i    (cfg_dest_i),
      .tp_valid_i    (tp_valid_i),
      .tp_beat_i     (tp_beat_i),
      .tp_peer_i     (tp_peer_i),
      .lookup_o      (rx_lookup),
      .lookup_slot_o (rx_lookup_slot),
      .lookup_phase_o(rx_lookup_phase),
      .key_valid_i   (rx_key_valid),
      .key_i         (lookup_key),
      .powers_i      (lookup_powers),
      .aes_req_o     (rx_aes_req),
      .aes_block_o   (rx_aes_block),
      .aes_key_o     (rx_aes_key),
      .aes_j0_o      (rx_aes_j0),
      .aes_gnt_i     (rx_aes_gnt),
      .hash_start_o  (rx_hash_start),
      .hash_blocks_o (rx_hash_blocks),
      .hash_powers_o (rx_hash_powers),
      .hash_valid_o  (rx_hash_valid),
      .hash_block_o  (rx_hash_block),
      .hash_flush_o  (rx_hash_flush),
      .late_valid_o  (late_valid),
      .late_beat_o   (late_beat),
      .late_mark_o   (late_mark),
      .peer_push_o   (peer_push),
      .peer_o        (peer_in)
  );

  bpdc_crypto_ghash #(
      .COUNT_W(CountW)
  ) u_rx_ghash (
      .clk_i        (clk_i),
      .rst_n_i      (rst_n_i),
      .start_i      (rx_hash_start),
      .blocks_i     (rx_hash_blocks),
      .powers_i     (rx_hash_powers),
      .block_valid_i(rx_hash_valid),
      .block_i      (rx_hash_block),
      .flush_i      (rx_hash_flush),
      .out_valid_o  (rx_hash_done),
      .out_o        (rx_hash),
      .ext_valid_i  (1'b0),
      .ext_a_i      ('0),
      .ext_b_i      ('0),
      // The receive engine computes no key powers
      /* verilator lint_off PINCONNECTEMPTY */
      .ext_ready_o  (),
      .ext_valid_o  (),
      .ext_product_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  bpdc_fifo_sync #(
      .WIDTH(BlockW),
      .DEPTH(KsDepth)
  ) u_rx_ks_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (aes_out_valid && aes_out_tag.user == AES_RX && !aes_out_tag.j0),
      .wdata_i(aes_out_block),
      .full_o (rx_ks_full),
      .pop_i  (rx_ks_pop),
      .rdata_o(rx_ks),
      .empty_o(rx_ks_empty),
      // Occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  bpdc_fifo_sync #(
      .WIDTH(BlockW),
      .DEPTH(RxTagDepth)
  ) u_rx_j0_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (aes_out_valid && aes_out_tag.user == AES_RX && aes_out_tag.j0),
      .wdata_i(aes_out_block),
      .full_o (rx_j0_full),
      .pop_i  (rx_tag_pop),
      .rdata_o(rx_j0),
      .empty_o(rx_j0_empty),
      // Occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  bpdc_fifo_sync #(
      .WIDTH(BlockW),
      .DEPTH(RxTagDepth)
  ) u_rx_sum_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (rx_hash_done),
      .wdata_i(rx_hash),
      .full_o (rx_sum_full),
      .pop_i  (rx_tag_pop),
      .rdata_o(rx_sum),
      .empty_o(rx_sum_empty),
      // Occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  bpdc_fifo_sync #(
      .WIDTH($bits(bpdc_peer_t)),
      .DEPTH(PeerDepth)
  ) u_peer_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (peer_push),
      .wdata_i(peer_in),
      .full_o (peer_full),
      .pop_i  (peer_pop),
      .rdata_o(peer_head),
      // Every start of packet leaves the delay after its address was queued
      /* verilator lint_off PINCONNECTEMPTY */
      .empty_o(),
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ===========================================================================
  // Receive checks, decryption and hold buffer
  // ===========================================================================

  bpdc_crypto_rx #(
      .NUM_STREAMS(NUM_STREAMS),
      .HOLD_WORDS (HoldWords)
  ) u_rx (
      .clk_i       (clk_i),
      .rst_n_i     (rst_n_i),
      .clear_en_i  (cfg_glb_i.clear_en),
      .cfg_dest_i  (cfg_dest_i),
      .tp_valid_i  (late_valid),
      .tp_beat_i   (late_beat),
      .tp_mark_i   (late_mark),
      .tp_peer_i   (peer_head),
      .peer_pop_o  (peer_pop),
      .ks_i        (rx_ks),
      .ks_pop_o    (rx_ks_pop),
      .j0_i        (rx_j0),
      .hash_i      (rx_sum),
      .tag_pop_o   (rx_tag_pop),
      .hold_we_o   (hold_we),
      .hold_waddr_o(hold_waddr),
      .hold_wdata_o(hold_wdata),
      .rd_ptr_i    (rd_ptr),
      .desc_push_o (desc_push),
      .desc_o      (desc_in),
      .desc_full_i (desc_full),
      .cnt_evt_o   (rx_cnt)
  );

  bpdc_crypto_hold #(
      .HOLD_WORDS(HoldWords)
  ) u_hold_ram (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .we_i   (hold_we),
      .waddr_i(hold_waddr),
      .wdata_i(hold_wdata),
      .re_i   (hold_re),
      .raddr_i(hold_raddr),
      .rdata_o(hold_rdata)
  );

  bpdc_fifo_sync #(
      .WIDTH($bits(bpdc_rx_pkt_t)),
      .DEPTH(DescDepth)
  ) u_desc_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (desc_push),
      .wdata_i(desc_in),
      .full_o (desc_full),
      .pop_i  (desc_pop),
      .rdata_o(desc_head),
      .empty_o(desc_empty),
      // Occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  bpdc_crypto_drain #(
      .HOLD_WORDS(HoldWords)
  ) u_drain (
      .clk_i          (clk_i),
      .rst_n_i        (rst_n_i),
      .desc_empty_i   (desc_empty),
      .desc_i         (desc_head),
      .desc_pop_o     (desc_pop),
      .hold_re_o      (hold_re),
      .hold_raddr_o   (hold_raddr),
      .hold_rdata_i   (hold_rdata),
      .rd_ptr_o       (rd_ptr),
      .rxd_valid_o    (rxd_valid_o),
      .rxd_ready_i    (rxd_ready_i),
      .rxd_pkt_o      (rxd_pkt_o),
      .verdict_valid_i(verdict_valid_i),
      .verdict_i      (verdict_i),
      .rec_wr_valid_o (rec_wr_valid_o),
      .rec_wr_ready_i (rec_wr_ready_i),
      .rec_wr_o       (rec_wr_o),
      .rxc_valid_o    (rxc_valid_o),
      .rxc_ready_i    (rxc_ready_i),
      .rxc_pkt_o      (rxc_pkt_o)
  );

  // ===========================================================================
  // Sealing
  // ===========================================================================

  bpdc_crypto_seal #(
      .KS_DEPTH(KsDepth),
      .J0_DEPTH(TxJ0Depth)
  ) u_seal (
      .clk_i           (clk_i),
      .rst_n_i         (rst_n_i),
      .seal_in_valid_i (seal_in_valid_i),
      .seal_in_ready_o (seal_in_ready_o),
      .seal_in_beat_i  (seal_in_beat_i),
      .seal_in_ctx_i   (seal_in_ctx_i),
      .seal_out_valid_o(seal_out_valid_o),
      .seal_out_ready_i(seal_out_ready_i),
      .seal_out_beat_o (seal_out_beat_o),
      .seal_out_fail_o (seal_out_fail_o),
      .ctl_seal_valid_i(ctl_seal_valid_i),
      .ctl_seal_ready_o(ctl_seal_ready_o),
      .ctl_seal_hdr_i  (ctl_seal_hdr_i),
      .ctl_seal_ctx_i  (ctl_seal_ctx_i),
      .ctl_tag_valid_o (ctl_tag_valid_o),
      .ctl_tag_ready_i (ctl_tag_ready_i),
      .ctl_tag_o       (ctl_tag_o),
      .ctl_tag_fail_o  (ctl_tag_fail_o),
      .lookup_o        (tx_lookup),
      .lookup_slot_o   (tx_lookup_slot),
      .lookup_phase_o  (tx_lookup_phase),
      .lookup_grant_i  (tx_lookup_grant),
      .key_valid_i     (tx_key_valid),
      .key_i           (lookup_key),
      .powers_i        (lookup_powers),
      .aes_req_o       (tx_aes_req),
      .aes_block_o     (tx_aes_block),
      .aes_key_o       (tx_aes_key),
      .aes_j0_o        (tx_aes_j0),
      .aes_gnt_i       (tx_aes_gnt),
      .ks_empty_i      (tx_ks_empty),
      .ks_i            (tx_ks),
      .ks_pop_o        (tx_ks_pop),
      .j0_empty_i      (tx_j0_empty),
      .j0_i            (tx_j0),
      .j0_pop_o        (tx_j0_pop),
      .hash_start_o    (tx_hash_start),
      .hash_blocks_o   (tx_hash_blocks),
      .hash_powers_o   (tx_hash_powers),
      .hash_valid_o    (tx_hash_valid),
      .hash_flush_o    (tx_hash_flush),
      .hash_block_o    (tx_hash_block),
      .hash_done_i     (tx_hash_done),
      .hash_i          (tx_hash),
      .no_key_o        (tx_no_key)
  );

  bpdc_crypto_ghash #(
      .COUNT_W(CountW)
  ) u_tx_ghash (
      .clk_i        (clk_i),
      .rst_n_i      (rst_n_i),
      .start_i      (tx_hash_start),
      .blocks_i     (tx_hash_blocks),
      .powers_i     (tx_hash_powers),
      .block_valid_i(tx_hash_valid),
      .block_i      (tx_hash_block),
      .flush_i      (tx_hash_flush),
      .out_valid_o  (tx_hash_done),
      .out_o        (tx_hash),
      .ext_valid_i  (commit_mul_valid),
      .ext_ready_o  (commit_mul_ready),
      .ext_a_i      (commit_mul_a),
      .ext_b_i      (commit_mul_b),
      .ext_valid_o  (commit_mul_done),
      .ext_product_o(commit_mul_product)
  );

  bpdc_fifo_sync #(
      .WIDTH(BlockW),
      .DEPTH(KsDepth)
  ) u_tx_ks_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (aes_out_valid && aes_out_tag.user == AES_TX && !aes_out_tag.j0),
      .wdata_i(aes_out_block),
      .full_o (tx_ks_full),
      .pop_i  (tx_ks_pop),
      .rdata_o(tx_ks),
      .empty_o(tx_ks_empty),
      // Occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  bpdc_fifo_sync #(
      .WIDTH(BlockW),
      .DEPTH(TxJ0Depth)
  ) u_tx_j0_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (aes_out_valid && aes_out_tag.user == AES_TX && aes_out_tag.j0),
      .wdata_i(aes_out_block),
      .full_o (tx_j0_full),
      .pop_i  (tx_j0_pop),
      .rdata_o(tx_j0),
      .empty_o(tx_j0_empty),
      // Occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ===========================================================================
  // Counters
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      tx_no_key_q <= 1'b0;
    end else begin
      tx_no_key_q <= tx_no_key;
    end
  end

  always_comb begin
    cnt_evt_o                   = rx_cnt;
    cnt_evt_o[CNT_CR_TX_NO_KEY] = tx_no_key_q;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_NO_OVERFLOW(a_rx_ks_room,
                           aes_out_valid && aes_out_tag.user == AES_RX && !aes_out_tag.j0,
                           rx_ks_full, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_rx_j0_room,
                           aes_out_valid && aes_out_tag.user == AES_RX && aes_out_tag.j0,
                           rx_j0_full, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_rx_sum_room, rx_hash_done, rx_sum_full, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_peer_room, peer_push, peer_full, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_tx_ks_room,
                           aes_out_valid && aes_out_tag.user == AES_TX && !aes_out_tag.j0,
                           tx_ks_full, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_tx_j0_room,
                           aes_out_valid && aes_out_tag.user == AES_TX && aes_out_tag.j0,
                           tx_j0_full, clk_i, rst_n_i)
  `BPDC_ASSERT(a_rx_ks_ready, rx_ks_pop |-> !rx_ks_empty, clk_i, rst_n_i)
  `BPDC_ASSERT(a_rx_tag_ready, rx_tag_pop |-> !rx_j0_empty && !rx_sum_empty, clk_i, rst_n_i)
  `BPDC_ASSERT(a_one_grant, $onehot0({rx_aes_gnt, tx_aes_gnt, commit_gnt}), clk_i, rst_n_i)

  // GHASH feed rates that keep a lane's product out of its next take
  `BPDC_ASSERT(a_rx_hash_run, rx_hash_valid && $past(rx_hash_valid) |-> !$past(rx_hash_valid, 2),
               clk_i, rst_n_i)
  `BPDC_ASSERT(a_tx_hash_run, tx_hash_valid && $past(tx_hash_valid) |-> !$past(tx_hash_valid, 2),
               clk_i, rst_n_i)
  `BPDC_ASSERT(a_rx_start_gap, rx_hash_start |-> !$past(rx_hash_start) && !$past(rx_hash_start, 2),
               clk_i, rst_n_i)
  `BPDC_ASSERT(a_tx_start_gap, tx_hash_start |-> !$past(tx_hash_start) && !$past(tx_hash_start, 2),
               clk_i, rst_n_i)

  `BPDC_ASSERT_KNOWN(a_outputs_known, {rxd_valid_o, rec_wr_valid_o, rxc_valid_o, seal_in_ready_o,
                                       seal_out_valid_o, ctl_seal_ready_o, ctl_tag_valid_o,
                                       key_busy_o, cnt_evt_o}, clk_i, rst_n_i)

endmodule
