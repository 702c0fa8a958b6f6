// =============================================================================
// bpdc_crypto_seal.sv : sealing service for the transmit path
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_crypto_seal
  import bpdc_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_n_i,
    input  logic            seal_in_valid_i,
    output logic            seal_in_ready_o,
    input  bpdc_seal_beat_t seal_in_beat_i,
    // Key slot and nonce select the GCM key and counter, which clear sealing
    // does not use
    /* verilator lint_off UNUSEDSIGNAL */
    input  bpdc_seal_ctx_t  seal_in_ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            seal_out_valid_o,
    input  logic            seal_out_ready_i,
    output bpdc_seal_beat_t seal_out_beat_o
);

  logic                  out_valid_q;
  bpdc_seal_beat_t       out_q;
  logic            [1:0] tag_left_q;
  logic                  load;
  logic                  take;

  // ===========================================================================
  // Payload, then two tag words
  // ===========================================================================

  assign load            = !out_valid_q || seal_out_ready_i;
  assign seal_in_ready_o = load && (tag_left_q == 2'd0);
  assign take            = seal_in_valid_i && seal_in_ready_o;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      out_valid_q <= 1'b0;
      tag_left_q  <= 2'd0;
    end else if (load) begin
      if (tag_left_q != 2'd0) begin
        out_valid_q <= 1'b1;
        tag_left_q  <= tag_left_q - 2'd1;
      end else begin
        out_valid_q <= take;
        if (take && seal_in_beat_i.eop) begin
          tag_left_q <= 2'd2;
        end
      end
    end
  end

  // A clear packet carries an all-zero tag
  always_ff @(posedge clk_i) begin
    if (load) begin
      if (tag_left_q != 2'd0) begin
        out_q.data <= '0;
        out_q.sop  <= 1'b0;
        out_q.eop  <= (tag_left_q == 2'd1);
        out_q.aad  <= 1'b0;
      end else if (take) begin
        out_q     <= seal_in_beat_i;
        out_q.eop <= 1'b0;
      end
    end
  end

  assign seal_out_valid_o = out_valid_q;
  assign seal_out_beat_o  = out_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_HANDSHAKE(a_in_hs, seal_in_valid_i, seal_in_ready_o, seal_in_beat_i, clk_i, rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_out_hs, seal_out_valid_o, seal_out_ready_i, seal_out_beat_o, clk_i,
                         rst_n_i)
  `BPDC_ASSERT(a_clear_only, seal_in_valid_i && seal_in_beat_i.sop |-> seal_in_ctx_i.clear, clk_i,
               rst_n_i)
  `BPDC_ASSERT_KNOWN(a_valid_known, {seal_in_valid_i, seal_out_valid_o, seal_in_ready_o}, clk_i,
                     rst_n_i)

endmodule
