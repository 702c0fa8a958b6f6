// =============================================================================
// bpdc_aes_pipe.sv : AES-256 encryption pipeline, one block per cycle
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_aes_pipe
  import bpdc_crypto_pkg::*;
#(
    parameter int unsigned TAG_W = 3
) (
    input  logic               clk_i,
    input  logic               rst_n_i,
    input  logic               in_valid_i,
    input  logic [ BlockW-1:0] in_block_i,
    input  logic [AesKeyW-1:0] in_key_i,
    input  logic [  TAG_W-1:0] in_tag_i,
    output logic               out_valid_o,
    output logic [ BlockW-1:0] out_block_o,
    output logic [  TAG_W-1:0] out_tag_o
);

  logic               valid[AesRounds+1];
  logic [ BlockW-1:0] state[AesRounds+1];
  logic [AesKeyW-1:0] keys [AesRounds+1];
  logic [  TAG_W-1:0] tag  [AesRounds+1];

  // ===========================================================================
  // Input register with the first AddRoundKey
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      valid[0] <= 1'b0;
    end else begin
      valid[0] <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    state[0] <= in_block_i ^ in_key_i[255:128];
    keys[0]  <= in_key_i;
    tag[0]   <= in_tag_i;
  end

  // ===========================================================================
  // Rounds
  // ===========================================================================

  for (genvar r = 1; r <= AesRounds; r++) begin : g_round
    bpdc_aes_round #(
        .ROUND(r),
        .TAG_W(TAG_W)
    ) u_round (
        .clk_i  (clk_i),
        .rst_n_i(rst_n_i),
        .valid_i(valid[r-1]),
        .state_i(state[r-1]),
        .keys_i (keys[r-1]),
        .tag_i  (tag[r-1]),
        .valid_o(valid[r]),
        .state_o(state[r]),
        .keys_o (keys[r]),
        .tag_o  (tag[r])
    );
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= valid[AesRounds];
    end
  end

  always_ff @(posedge clk_i) begin
    out_block_o <= state[AesRounds];
    out_tag_o   <= tag[AesRounds];
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_valid_known, {in_valid_i, out_valid_o}, clk_i, rst_n_i)

endmodule
