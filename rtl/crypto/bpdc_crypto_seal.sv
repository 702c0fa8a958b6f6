// =============================================================================
// bpdc_crypto_seal.sv : sealing service for the transmit path
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_crypto_seal
  import bpdc_pkg::*;
  import bpdc_crypto_pkg::*;
#(
    parameter  int unsigned KS_DEPTH = 32,
    parameter  int unsigned J0_DEPTH = 8,
    localparam int unsigned CountW   = 11
) (
    input  logic                                  clk_i,
    input  logic                                  rst_n_i,
    // Data packets
    input  logic                                  seal_in_valid_i,
    output logic                                  seal_in_ready_o,
    input  bpdc_seal_beat_t                       seal_in_beat_i,
    input  bpdc_seal_ctx_t                        seal_in_ctx_i,
    output logic                                  seal_out_valid_o,
    input  logic                                  seal_out_ready_i,
    output bpdc_seal_beat_t                       seal_out_beat_o,
    output logic                                  seal_out_fail_o,
    // Ack and NAK headers
    input  logic                                  ctl_seal_valid_i,
    output logic                                  ctl_seal_ready_o,
    input  bpdc_thdr_t                            ctl_seal_hdr_i,
    input  bpdc_seal_ctx_t                        ctl_seal_ctx_i,
    output logic                                  ctl_tag_valid_o,
    input  logic                                  ctl_tag_ready_i,
    output logic            [  BlockW-1:0]        ctl_tag_o,
    output logic                                  ctl_tag_fail_o,
    // Key lookup, data one cycle after the grant
    output logic                                  lookup_o,
    output logic            [KeySlotW-1:0]        lookup_slot_o,
    output logic                                  lookup_phase_o,
    input  logic                                  lookup_grant_i,
    input  logic                                  key_valid_i,
    input  logic            [ AesKeyW-1:0]        key_i,
    input  logic            [         3:0][127:0] powers_i,
    // Counter blocks and their keystream
    output logic                                  aes_req_o,
    output logic            [  BlockW-1:0]        aes_block_o,
    output logic            [ AesKeyW-1:0]        aes_key_o,
    output logic                                  aes_j0_o,
    input  logic                                  aes_gnt_i,
    input  logic                                  ks_empty_i,
    input  logic            [  BlockW-1:0]        ks_i,
    output logic                                  ks_pop_o,
    input  logic                                  j0_empty_i,
    input  logic            [  BlockW-1:0]        j0_i,
    output logic                                  j0_pop_o,
    // GHASH engine
    output logic                                  hash_start_o,
    output logic            [  CountW-1:0]        hash_blocks_o,
    output logic            [         3:0][127:0] hash_powers_o,
    output logic                                  hash_valid_o,
    output logic                                  hash_flush_o,
    output logic            [  BlockW-1:0]        hash_block_o,
    input  logic                                  hash_done_i,
    input  logic            [  BlockW-1:0]        hash_i,
    output logic                                  no_key_o
);

  // Kept in registers (60 x 68 bits) so a word can leave in the cycle after it
  // is taken, which the lead latency needs
  localparam int unsigned WordDepth = 60;
  localparam int unsigned InfoDepth = 4;
  localparam int unsigned KsCountW = $clog2(KS_DEPTH + 1);
  localparam int unsigned J0CountW = $clog2(J0_DEPTH + 1);

  typedef enum logic [2:0] {
    IN_IDLE,
    IN_LOOKUP,
    IN_DECIDE,
    IN_DATA,
    IN_CTL
  } in_state_e;

  typedef enum logic [2:0] {
    OUT_IDLE,
    OUT_WORDS,
    OUT_LENGTH,
    OUT_WAIT,
    OUT_TAG_HIGH,
    OUT_TAG_LOW
  } out_state_e;

  typedef struct packed {
    logic            ctl;
    bpdc_seal_beat_t beat;
  } word_t;

  typedef struct packed {
    logic              ctl;
    logic              sealed;
    logic              fail;
    logic [CountW-1:0] blocks;
    logic [3:0][127:0] powers;
  } info_t;

  // Input side
  in_state_e                      in_state_q;
  logic                           pick_ctl_q;
  bpdc_seal_ctx_t                 ctx_q;
  bpdc_thdr_t                     ctl_hdr_q;
  logic            [  CountW-1:0] blocks_q;
  logic            [         1:0] ctl_word_q;
  logic            [ AesKeyW-1:0] key_q;
  logic            [        95:0] nonce_q;
  logic            [  CountW-1:0] allowed_q;
  logic            [  CountW-1:0] issued_q;
  logic            [KsCountW-1:0] ks_out_q;
  logic            [J0CountW-1:0] j0_out_q;
  logic                           sealed;
  logic                           take_data;
  logic                           take_ctl;
  logic                           lookup_free;

  logic                           word_push;
  word_t                          word_in;
  logic                           word_full;
  logic                           word_pop;
  word_t                          word_head;
  logic                           word_empty;
  logic                           info_push;
  info_t                          info_in;
  logic                           info_full;
  logic                           info_pop;
  info_t                          info_head;
  logic                           info_empty;

  // Output side
  out_state_e                     out_state_q;
  // Powers go to the GHASH engine at the start and are not kept
  /* verilator lint_off UNUSEDSIGNAL */
  info_t                          cur_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           upper_q;
  logic            [   DataW-1:0] pair_q;
  logic                           pair_half_q;
  logic                           hash_ready_q;
  logic            [  BlockW-1:0] hash_q;
  logic                           out_valid_q;
  bpdc_seal_beat_t                out_q;
  logic                           out_fail_q;
  logic                           ctl_tag_valid_q;
  logic                           out_free;
  logic                           word_ready;
  logic                           emit;
  logic            [   DataW-1:0] cipher;
  logic            [  BlockW-1:0] tag;
  logic                           hash_valid;
  logic            [  CountW-1:0] payload_words_q;
  logic            [  BlockW-1:0] hash_block;

  // ===========================================================================
  // Packet intake, control headers ahead of data packets
  // ===========================================================================

  // A waiting control header is always taken before the next data packet.
  // The transmit path offers one only while its sealed control queue has
  // room, and that queue drains at the wire rate of control frames, so data
  // packets keep most of the intake.
  assign take_ctl = (in_state_q == IN_IDLE) && ctl_seal_valid_i;
  assign take_data = (in_state_q == IN_IDLE) && !take_ctl && seal_in_valid_i && seal_in_beat_i.sop;
  assign ctl_seal_ready_o = take_ctl;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      in_state_q <= IN_IDLE;
      pick_ctl_q <= 1'b0;
      ctl_word_q <= '0;
    end else begin
      unique case (in_state_q)
        IN_IDLE: begin
          if (take_ctl || take_data) begin
            in_state_q <= IN_LOOKUP;
            pick_ctl_q <= take_ctl;
          end
        end
        IN_LOOKUP: begin
          if (lookup_grant_i || (ctx_q.clear && lookup_free)) begin
            in_state_q <= IN_DECIDE;
          end
        end
        IN_DECIDE: begin
          in_state_q <= pick_ctl_q ? IN_CTL : IN_DATA;
          ctl_word_q <= '0;
        end
        IN_DATA: begin
          if (seal_in_valid_i && seal_in_ready_o && seal_in_beat_i.eop) begin
            in_state_q <= IN_IDLE;
          end
        end
        IN_CTL: begin
          if (!word_full) begin
            ctl_word_q <= ctl_word_q + 2'd1;
            if (ctl_word_q == 2'd3) begin
              in_state_q <= IN_IDLE;
            end
          end
        end
        default: in_state_q <= IN_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_ctl) begin
      ctx_q     <= ctl_seal_ctx_i;
      ctl_hdr_q <= ctl_seal_hdr_i;
      blocks_q  <= '0;
    end else if (take_data) begin
      ctx_q    <= seal_in_ctx_i;
      blocks_q <= CountW'(seal_in_beat_i.data[15:4]);
    end
  end

  // The next packet looks up its key only when the last one's blocks are
  // issued, because the counter state holds one packet
  assign lookup_free = (issued_q == allowed_q) && !info_full;
  assign lookup_o = (in_state_q == IN_LOOKUP) && lookup_free && !ctx_q.clear;
  assign lookup_slot_o = ctx_q.key_slot;
  assign lookup_phase_o = ctx_q.phase;

  // A clear packet reads no key, so the lookup outputs are not looked at
  assign sealed = !ctx_q.clear && key_valid_i;
  assign info_push = (in_state_q == IN_DECIDE);
  assign info_in = '{
          ctl: pick_ctl_q,
          sealed: sealed,
          fail: !ctx_q.clear && !key_valid_i,
          blocks: blocks_q,
          powers: sealed ? powers_i : '0
      };
  assign no_key_o = info_push && info_in.fail;

  // ===========================================================================
  // Word queue
  // ===========================================================================

  assign seal_in_ready_o = (in_state_q == IN_DATA) && !word_full;

  always_comb begin
    word_push = 1'b0;
    word_in   = '{ctl: 1'b0, beat: seal_in_beat_i};
    if (in_state_q == IN_DATA) begin
      word_push = seal_in_valid_i && !word_full;
    end else if (in_state_q == IN_CTL) begin
      word_push = !word_full;
      word_in.ctl = 1'b1;
      word_in.beat = '{
          data: ctl_hdr_q[255-64*ctl_word_q-:64],
          sop: ctl_word_q == 2'd0,
          eop: ctl_word_q == 2'd3,
          aad: 1'b1
      };
    end
  end

  bpdc_fifo_sync #(
      .WIDTH($bits(word_t)),
      .DEPTH(WordDepth)
  ) u_word_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (word_push),
      .wdata_i(word_in),
      .full_o (word_full),
      .pop_i  (word_pop),
      .rdata_o(word_head),
      .empty_o(word_empty),
      // Occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // The info queue is pushed only from IN_DECIDE, which waits for room
  bpdc_fifo_sync #(
      .WIDTH($bits(info_t)),
      .DEPTH(InfoDepth)
  ) u_info_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (info_push),
      .wdata_i(info_in),
      .full_o (info_full),
      .pop_i  (info_pop),
      .rdata_o(info_head),
      .empty_o(info_empty),
      // Occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ===========================================================================
  // Counter blocks: J0, then every block of the packet as credit allows
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (in_state_q == IN_DECIDE) begin
      key_q   <= key_i;
      nonce_q <= ctx_q.nonce;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      allowed_q <= '0;
      issued_q  <= '0;
      ks_out_q  <= '0;
      j0_out_q  <= '0;
    end else begin
      if (in_state_q == IN_DECIDE) begin
        allowed_q <= sealed ? blocks_q + CountW'(1) : '0;
        issued_q  <= '0;
      end else begin
        issued_q <= issued_q + CountW'(aes_gnt_i);
      end
      ks_out_q <= ks_out_q + KsCountW'(aes_gnt_i && !aes_j0_o) - KsCountW'(ks_pop_o);
      j0_out_q <= j0_out_q + J0CountW'(aes_gnt_i && aes_j0_o) - J0CountW'(j0_pop_o);
    end
  end

  assign aes_j0_o = issued_q == '0;
  assign aes_req_o   = (issued_q != allowed_q)
      && (aes_j0_o ? (32'(j0_out_q) < J0_DEPTH) : (32'(ks_out_q) < KS_DEPTH));
  assign aes_block_o = {nonce_q, 32'(issued_q) + 32'd1};
  assign aes_key_o = key_q;

  // ===========================================================================
  // Output: header, ciphertext, then the tag
  // ===========================================================================

  assign out_free = !out_valid_q || seal_out_ready_i;
  assign word_ready = !word_empty && (word_head.ctl || out_free)
      && (word_head.beat.aad || !cur_q.sealed || !ks_empty_i);
  assign emit = (out_state_q == OUT_WORDS) && word_ready;
  assign word_pop = emit;
  assign info_pop = (out_state_q == OUT_IDLE) && !info_empty && !word_empty;

  assign cipher = word_head.beat.data
      ^ ((word_head.beat.aad || !cur_q.sealed) ? '0 : upper_q ? ks_i[127:64] : ks_i[63:0]);
  assign ks_pop_o = emit && !word_head.beat.aad && cur_q.sealed && !upper_q;

  assign tag = cur_q.sealed ? (hash_q ^ j0_i) : '0;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      out_state_q  <= OUT_IDLE;
      upper_q      <= 1'b1;
      pair_half_q  <= 1'b0;
      hash_ready_q <= 1'b0;
    end else begin
      if (hash_done_i) begin
        hash_ready_q <= 1'b1;
      end
      unique case (out_state_q)
        OUT_IDLE: begin
          upper_q     <= 1'b1;
          pair_half_q <= 1'b0;
          if (info_pop) begin
            out_state_q <= OUT_WORDS;
          end
        end
        OUT_WORDS: begin
          if (emit) begin
            if (!word_head.beat.aad) begin
              upper_q <= !upper_q;
            end
            pair_half_q <= !pair_half_q;
            if (word_head.beat.eop) begin
              out_state_q <= OUT_LENGTH;
            end
          end
        end
        OUT_LENGTH: out_state_q <= cur_q.sealed ? OUT_WAIT : OUT_TAG_HIGH;
        OUT_WAIT: begin
          if ((hash_ready_q || hash_done_i) && !j0_empty_i) begin
            out_state_q <= OUT_TAG_HIGH;
          end
        end
        OUT_TAG_HIGH: begin
          if (cur_q.ctl ? !ctl_tag_valid_q : out_free) begin
            out_state_q  <= cur_q.ctl ? OUT_IDLE : OUT_TAG_LOW;
            hash_ready_q <= 1'b0;
          end
        end
        OUT_TAG_LOW: begin
          if (out_free) begin
            out_state_q <= OUT_IDLE;
          end
        end
        default: out_state_q <= OUT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (info_pop) begin
      cur_q           <= info_head;
      payload_words_q <= '0;
    end else if (emit && !word_head.beat.aad) begin
      payload_words_q <= payload_words_q + CountW'(1);
    end
    if (emit) begin
      pair_q <= cipher;
    end
    if (hash_done_i) begin
      hash_q <= hash_i;
    end
  end

  assign j0_pop_o = cur_q.sealed && (((out_state_q == OUT_TAG_HIGH) && cur_q.ctl
      && !ctl_tag_valid_q) || ((out_state_q == OUT_TAG_LOW) && out_free));

  // ===========================================================================
  // GHASH feed
  // ===========================================================================

  assign hash_start_o = info_pop && info_head.sealed;
  assign hash_blocks_o = info_head.blocks + CountW'(3);
  assign hash_powers_o = info_head.powers;

  // Blocks are registered on their way to the engine, which keeps the word
  // queue's read path out of the multiplier's first stage
  always_comb begin
    hash_valid = 1'b0;
    hash_block = {pair_q, cipher};
    if (cur_q.sealed) begin
      if (emit && pair_half_q) begin
        hash_valid = 1'b1;
      end else if (out_state_q == OUT_LENGTH) begin
        hash_valid = 1'b1;
        hash_block = {64'd256, 46'd0, cur_q.blocks, 7'd0};
      end
    end
  end

  // The length block ends the packet in the engine even if the plaintext
  // fell short of the header's length, so a bad request cannot hang the
  // service (it is an assertion failure below)
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      hash_valid_o <= 1'b0;
      hash_flush_o <= 1'b0;
    end else begin
      hash_valid_o <= hash_valid;
      hash_flush_o <= cur_q.sealed && (out_state_q == OUT_LENGTH);
    end
  end

  always_ff @(posedge clk_i) begin
    hash_block_o <= hash_block;
  end

  // ===========================================================================
  // Output registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      out_valid_q     <= 1'b0;
      ctl_tag_valid_q <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid_q <= (emit && !word_head.ctl)
            || (!cur_q.ctl && (out_state_q == OUT_TAG_HIGH || out_state_q == OUT_TAG_LOW));
      end
      if (out_state_q == OUT_TAG_HIGH && cur_q.ctl && !ctl_tag_valid_q) begin
        ctl_tag_valid_q <= 1'b1;
      end else if (ctl_tag_ready_i) begin
        ctl_tag_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free) begin
      if (emit) begin
        out_q      <= word_head.beat;
        out_q.data <= cipher;
        out_q.eop  <= 1'b0;
        out_fail_q <= 1'b0;
      end else if (out_state_q == OUT_TAG_HIGH) begin
        out_q      <= '{data: tag[127:64], sop: 1'b0, eop: 1'b0, aad: 1'b0};
        out_fail_q <= 1'b0;
      end else if (out_state_q == OUT_TAG_LOW) begin
        out_q      <= '{data: tag[63:0], sop: 1'b0, eop: 1'b1, aad: 1'b0};
        out_fail_q <= cur_q.fail;
      end
    end
    if (out_state_q == OUT_TAG_HIGH && cur_q.ctl && !ctl_tag_valid_q) begin
      ctl_tag_o      <= tag;
      ctl_tag_fail_o <= cur_q.fail;
    end
  end

  assign seal_out_valid_o = out_valid_q;
  assign seal_out_beat_o  = out_q;
  assign seal_out_fail_o  = out_fail_q;
  assign ctl_tag_valid_o  = ctl_tag_valid_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_HANDSHAKE(a_in_hs, seal_in_valid_i, seal_in_ready_o, seal_in_beat_i, clk_i, rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_out_hs, seal_out_valid_o, seal_out_ready_i, seal_out_beat_o, clk_i,
                         rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_ctl_hs, ctl_seal_valid_i, ctl_seal_ready_o, ctl_seal_hdr_i, clk_i,
                         rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_tag_hs, ctl_tag_valid_o, ctl_tag_ready_i, ctl_tag_o, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_info_room, info_push, info_full, clk_i, rst_n_i)
  `BPDC_ASSERT(a_ks_ready, ks_pop_o |-> !ks_empty_i, clk_i, rst_n_i)
  `BPDC_ASSERT(
      a_length_matches,
      emit && word_head.beat.eop && cur_q.sealed |-> payload_words_q + CountW'(!word_head.beat.aad) == {cur_q.blocks[CountW-2:0], 1'b0},
      clk_i, rst_n_i)
  `BPDC_ASSERT(a_j0_ready, j0_pop_o |-> !j0_empty_i, clk_i, rst_n_i)
  `BPDC_ASSERT(
      a_blocks_whole,
      seal_in_valid_i && seal_in_beat_i.sop && !seal_in_ctx_i.clear |-> seal_in_beat_i.data[3:0] == 4'd0,
      clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_valid_known, {seal_in_valid_i, ctl_seal_valid_i, seal_out_valid_o,
                                     ctl_tag_valid_o}, clk_i, rst_n_i)

  `BPDC_COVER(c_no_key, no_key_o, clk_i, rst_n_i)
  `BPDC_COVER(
      c_keystream_waits,
      (out_state_q == OUT_WORDS) && !word_empty && !word_head.beat.aad && cur_q.sealed && ks_empty_i,
      clk_i, rst_n_i)
  `BPDC_COVER(c_word_queue_full, seal_in_valid_i && (in_state_q == IN_DATA) && word_full, clk_i,
              rst_n_i)

endmodule
