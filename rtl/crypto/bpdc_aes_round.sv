// =============================================================================
// bpdc_aes_round.sv : one AES-256 round with its key step
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_aes_round
  import bpdc_crypto_pkg::*;
#(
    parameter int unsigned ROUND = 1,
    parameter int unsigned TAG_W = 3
) (
    input  logic               clk_i,
    input  logic               rst_n_i,
    input  logic               valid_i,
    input  logic [ BlockW-1:0] state_i,
    input  logic [AesKeyW-1:0] keys_i,
    input  logic [  TAG_W-1:0] tag_i,
    output logic               valid_o,
    output logic [ BlockW-1:0] state_o,
    output logic [AesKeyW-1:0] keys_o,
    output logic [  TAG_W-1:0] tag_o
);

  // keys_i holds round keys ROUND-1 (upper half) and ROUND (lower half)
  localparam bit Final = (ROUND == AesRounds);
  localparam bit RotateNext = ((ROUND + 1) % 2 == 0);

  logic               sub_valid_q;
  logic [ BlockW-1:0] sub_state;
  logic [ BlockW-1:0] sub_state_q;
  logic [AesKeyW-1:0] sub_keys_q;
  logic [  TAG_W-1:0] sub_tag_q;
  logic [       31:0] key_word;
  logic [       31:0] key_sub;
  logic [       31:0] key_sub_q;
  logic [ BlockW-1:0] round_key;
  logic [ BlockW-1:0] prev_key;
  logic [ BlockW-1:0] next_key;
  logic [ BlockW-1:0] shifted;

  // ===========================================================================
  // Stage 1: SubBytes, and SubWord of the last key word
  // ===========================================================================

  for (genvar b = 0; b < 16; b++) begin : g_sub
    bpdc_aes_sbox u_sbox (
        .in_i (state_i[8*b+:8]),
        .out_o(sub_state[8*b+:8])
    );
  end

  assign key_word = RotateNext ? {keys_i[23:0], keys_i[31:24]} : keys_i[31:0];

  for (genvar b = 0; b < 4; b++) begin : g_key_sub
    bpdc_aes_sbox u_sbox (
        .in_i (key_word[8*b+:8]),
        .out_o(key_sub[8*b+:8])
    );
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      sub_valid_q <= 1'b0;
    end else begin
      sub_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    sub_state_q <= sub_state;
    sub_keys_q  <= keys_i;
    sub_tag_q   <= tag_i;
    if (RotateNext) begin
      key_sub_q <= key_sub ^ {rcon((ROUND + 1) / 2), 24'd0};
    end else begin
      key_sub_q <= key_sub;
    end
  end

  // ===========================================================================
  // Stage 2: ShiftRows, MixColumns, AddRoundKey, and the next round key
  // ===========================================================================

  assign prev_key  = sub_keys_q[255:128];
  assign round_key = sub_keys_q[127:0];
  assign shifted   = shift_rows(sub_state_q);

  always_comb begin
    next_key[127:96] = prev_key[127:96] ^ key_sub_q;
    next_key[95:64]  = prev_key[95:64] ^ next_key[127:96];
    next_key[63:32]  = prev_key[63:32] ^ next_key[95:64];
    next_key[31:0]   = prev_key[31:0] ^ next_key[63:32];
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= sub_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    state_o <= (Final ? shifted : mix_columns(shifted)) ^ round_key;
    keys_o  <= {round_key, next_key};
    tag_o   <= sub_tag_q;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_valid_known, valid_i, clk_i, rst_n_i)

endmodule
