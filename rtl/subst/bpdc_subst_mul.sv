// =============================================================================
// bpdc_subst_mul.sv : pipelined signed by unsigned multiplier
// =============================================================================

module bpdc_subst_mul #(
    parameter  int unsigned A_W    = 32,
    parameter  int unsigned B_W    = 32,
    localparam int unsigned P_W    = A_W + B_W,
    localparam int unsigned Chunks = (P_W + 31) / 32
) (
    input  logic                  clk_i,
    input  logic signed [A_W-1:0] a_i,
    input  logic        [B_W-1:0] b_i,
    output logic signed [P_W-1:0] p_o
);

  localparam int unsigned MagW = A_W - 1;
  localparam int unsigned DigitsA = (MagW + 7) / 8;
  localparam int unsigned DigitsB = (B_W + 7) / 8;
  localparam int unsigned SumW = Chunks * 32;
  localparam int unsigned Rows = 2 * DigitsB + 2;

  // ===========================================================================
  // Partial products
  // ===========================================================================

  // Products of 8-bit digits. Those of every other digit of a_i do not
  // overlap, so each digit of b_i gives two rows. The sign bit of a_i weighs
  // -2^(A_W-1), so a negative a_i adds the row -(b << (A_W-1)), kept as its
  // complement and a one.
  logic [8*DigitsA-1:0] a_wide;
  logic [8*DigitsB-1:0] b_wide;
  logic [         15:0] partial_q  [DigitsA*DigitsB];
  logic [     SumW-1:0] sign_row_q;
  logic                 sign_q;

  assign a_wide = (8 * DigitsA)'(a_i[MagW-1:0]);
  assign b_wide = (8 * DigitsB)'(b_i);

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < DigitsA; i++) begin
      for (int k = 0; k < DigitsB; k++) begin
        partial_q[i*DigitsB+k] <= a_wide[8*i+:8] * b_wide[8*k+:8];
      end
    end
    sign_q     <= a_i[A_W-1];
    sign_row_q <= a_i[A_W-1] ? ~(SumW'(b_i) << MagW) : '0;
  end

  // ===========================================================================
  // Carry-save reduction to two rows
  // ===========================================================================

  logic [SumW-1:0] rows       [Rows];
  logic [SumW-1:0] save_sum;
  logic [SumW-1:0] save_carry;
  logic [SumW-1:0] sum_q;
  logic [SumW-1:0] carry_q;

  always_comb begin
    for (int r = 0; r < Rows; r++) begin
      rows[r] = '0;
    end
    for (int k = 0; k < DigitsB; k++) begin
      for (int i = 0; i < DigitsA; i++) begin
        rows[2*k+(i%2)] = rows[2*k+(i%2)] | (SumW'(partial_q[i*DigitsB+k]) << (8 * (i + k)));
      end
    end
    rows[Rows-2] = sign_row_q;
    rows[Rows-1] = SumW'(sign_q);
  end

  always_comb begin
    logic [SumW-1:0] next_sum;
    save_sum   = rows[0];
    save_carry = rows[1];
    for (int r = 2; r < Rows; r++) begin
      next_sum   = save_sum ^ save_carry ^ rows[r];
      save_carry = ((save_sum & save_carry) | (save_sum & rows[r]) | (save_carry & rows[r])) << 1;
      save_sum   = next_sum;
    end
  end

  always_ff @(posedge clk_i) begin
    sum_q   <= save_sum;
    carry_q <= save_carry;
  end

  // ===========================================================================
  // Carry-propagate add, one 32-bit chunk per stage
  // ===========================================================================

  logic [SumW-1:0] stage_sum  [Chunks+1];
  logic [SumW-1:0] stage_carry[Chunks+1];
  logic [SumW-1:0] stage_out  [Chunks+1];
  logic            stage_cin  [Chunks+1];

  assign stage_sum[0]   = sum_q;
  assign stage_carry[0] = carry_q;
  assign stage_out[0]   = '0;
  assign stage_cin[0]   = 1'b0;

  for (genvar c = 0; c < Chunks; c++) begin : g_chunk
    logic [32:0] chunk_total;

    assign chunk_total = {1'b0, stage_sum[c][32*c+:32]} + {1'b0, stage_carry[c][32*c+:32]}
                       + 33'(stage_cin[c]);

    always_ff @(posedge clk_i) begin
      stage_sum[c+1]           <= stage_sum[c];
      stage_carry[c+1]         <= stage_carry[c];
      stage_out[c+1]           <= stage_out[c];
      stage_out[c+1][32*c+:32] <= chunk_total[31:0];
      stage_cin[c+1]           <= chunk_total[32];
    end
  end

  assign p_o = stage_out[Chunks][P_W-1:0];

endmodule
