// =============================================================================
// bpdc_tx_csum_acc.sv : checksum accumulator over 64-bit chunks
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_tx_csum_acc
  import bpdc_pkg::*;
(
    input  logic             clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             valid_i,
    input  logic             first_i,
    input  logic             last_i,
    input  logic [DataW-1:0] data_i,
    output logic             sum_valid_o,
    output logic [     31:0] sum_o
);

  // The 32-bit sum is folded only at the end. A 9,000-byte packet adds at
  // most 1,125 chunks of under 2^18, so it never carries out.

  // ===========================================================================
  // Chunk sum
  // ===========================================================================

  // The four halves are added in one stage. As a 4:2 compressor and an
  // 18-bit adder this is shorter than one 32-bit add.
  logic        chunk_valid_q;
  logic        chunk_first_q;
  logic        chunk_last_q;
  logic [17:0] chunk_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      chunk_valid_q <= 1'b0;
      chunk_first_q <= 1'b0;
      chunk_last_q  <= 1'b0;
    end else begin
      chunk_valid_q <= valid_i;
      chunk_first_q <= valid_i && first_i;
      chunk_last_q  <= valid_i && last_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      chunk_q <= {2'b0, data_i[63:48]} + {2'b0, data_i[47:32]} + {2'b0, data_i[31:16]}
               + {2'b0, data_i[15:0]};
    end
  end

  // ===========================================================================
  // Accumulator
  // ===========================================================================

  logic [31:0] acc_q;
  logic        done_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      done_q <= 1'b0;
    end else begin
      done_q <= chunk_valid_q && chunk_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (chunk_valid_q) begin
      acc_q <= (chunk_first_q ? 32'd0 : acc_q) + {14'd0, chunk_q};
    end
  end

  assign sum_valid_o = done_q;
  assign sum_o       = acc_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_valid_known, valid_i, clk_i, rst_n_i)
  `BPDC_ASSERT(a_no_carry_out, !chunk_valid_q || chunk_first_q || !acc_q[31], clk_i, rst_n_i)

endmodule
