// =============================================================================
// bpdc_mul_pipe.sv : pipelined carry-save multiplier
// =============================================================================

module bpdc_mul_pipe #(
    parameter  int unsigned A_W        = 32,
    parameter  int unsigned B_W        = 32,
    parameter  bit          SIGNED_A   = 1'b0,
    parameter  int unsigned DIGIT_W    = 16,
    parameter  int unsigned ADD_STAGES = (A_W + B_W + 31) / 32,
    localparam int unsigned P_W        = A_W + B_W
) (
    input  logic           clk_i,
    input  logic [A_W-1:0] a_i,
    input  logic [B_W-1:0] b_i,
    output logic [P_W-1:0] p_o
);

  localparam int unsigned MaxAddW = 32;
  localparam int unsigned AddW = (P_W + ADD_STAGES - 1) / ADD_STAGES;
  localparam int unsigned SumW = ADD_STAGES * AddW;
  localparam int unsigned PartW = 8;
  localparam int unsigned Parts = (AddW + PartW - 1) / PartW;
  localparam int unsigned PadW = Parts * PartW;
  localparam int unsigned MagW = SIGNED_A ? A_W - 1 : A_W;
  localparam int unsigned MaxDigitW = 8;
  localparam int unsigned DigitW = DIGIT_W > MaxDigitW ? (DIGIT_W + 1) / 2 : DIGIT_W;
  localparam int unsigned DigitsA = (MagW + DigitW - 1) / DigitW;
  localparam int unsigned DigitsB = (B_W + DigitW - 1) / DigitW;
  localparam int unsigned ProductW = 2 * DigitW;
  localparam int unsigned SignRows = SIGNED_A ? 2 : 0;
  localparam int unsigned Rows = 2 * DigitsB + SignRows;

  if (ADD_STAGES < 1 || AddW > MaxAddW) begin : g_bad_stages
    $error("ADD_STAGES leaves a carry-propagate add wider than 32 bits");
  end

  if (DIGIT_W < 1 || DIGIT_W > 16) begin : g_bad_digit
    $error("DIGIT_W out of range");
  end

  // ===========================================================================
  // Partial products
  // ===========================================================================

  // A digit wider than 8 bits is split in two, because the product of two
  // 16-bit digits and the wire into this stage do not fit one cycle.
  logic [DigitW*DigitsA-1:0] a_wide;
  logic [DigitW*DigitsB-1:0] b_wide;
  logic [      ProductW-1:0] partial_q[DigitsA*DigitsB];

  assign a_wide = (DigitW * DigitsA)'(a_i[MagW-1:0]);
  assign b_wide = (DigitW * DigitsB)'(b_i);

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < DigitsA; i++) begin
      for (int k = 0; k < DigitsB; k++) begin
        partial_q[i*DigitsB+k] <= a_wide[DigitW*i+:DigitW] * b_wide[DigitW*k+:DigitW];
      end
    end
  end

  // The sign bit of a_i weighs -2^(A_W-1), so a negative a_i adds the row
  // -(b << (A_W-1)), kept as its complement and a one.
  logic [SumW-1:0] sign_row_q;
  logic            sign_q;

  if (SIGNED_A) begin : g_sign
    always_ff @(posedge clk_i) begin
      sign_q     <= a_i[A_W-1];
      sign_row_q <= a_i[A_W-1] ? ~(SumW'(b_i) << MagW) : '0;
    end
  end else begin : g_no_sign
    assign sign_q     = 1'b0;
    assign sign_row_q = '0;
  end

  // ===========================================================================
  // Carry-save reduction to two rows
  // ===========================================================================

  // Products of every other digit of a_i do not overlap, so each digit of b_i
  // fills two rows.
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
        rows[2*k+(i%2)] = rows[2*k+(i%2)] | (SumW'(partial_q[i*DigitsB+k]) << (DigitW * (i + k)));
      end
    end
    if (SIGNED_A) begin
      rows[Rows-2] = sign_row_q;
      rows[Rows-1] = SumW'(sign_q);
    end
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
  // Carry-propagate add, one chunk per stage
  // ===========================================================================

  logic [SumW-1:0] stage_sum  [ADD_STAGES+1];
  logic [SumW-1:0] stage_carry[ADD_STAGES+1];
  logic [SumW-1:0] stage_out  [ADD_STAGES+1];
  logic            stage_cin  [ADD_STAGES+1];

  assign stage_sum[0]   = sum_q;
  assign stage_carry[0] = carry_q;
  assign stage_out[0]   = '0;
  assign stage_cin[0]   = 1'b0;

  // Each part of a chunk is added with a carry-in of 0 and of 1 at once, and
  // the carry from below selects one, so a stage ripples over one part only.
  for (genvar c = 0; c < ADD_STAGES; c++) begin : g_chunk
    logic [PadW-1:0] chunk_sum;
    logic [PadW-1:0] chunk_carry;
    logic [PadW-1:0] chunk_out;
    logic [ Parts:0] part_cin;
    logic [  AddW:0] chunk_total;

    assign chunk_sum   = PadW'(stage_sum[c][AddW*c+:AddW]);
    assign chunk_carry = PadW'(stage_carry[c][AddW*c+:AddW]);
    assign part_cin[0] = stage_cin[c];

    for (genvar j = 0; j < Parts; j++) begin : g_part
      logic [PartW:0] total_zero;
      logic [PartW:0] total_one;

      assign total_zero = {1'b0, chunk_sum[PartW*j+:PartW]} + {1'b0, chunk_carry[PartW*j+:PartW]};
      assign total_one  = {1'b0, chunk_sum[PartW*j+:PartW]} + {1'b0, chunk_carry[PartW*j+:PartW]}
                        + (PartW + 1)'(1);

      assign chunk_out[PartW*j+:PartW] = part_cin[j] ? total_one[PartW-1:0] : total_zero[PartW-1:0];
      assign part_cin[j+1] = part_cin[j] ? total_one[PartW] : total_zero[PartW];
    end

    // The carry-out of a zero-padded chunk lands at bit AddW of its sum
    assign chunk_total = (AddW + 1)'({part_cin[Parts], chunk_out});

    always_ff @(posedge clk_i) begin
      stage_sum[c+1]               <= stage_sum[c];
      stage_carry[c+1]             <= stage_carry[c];
      stage_out[c+1]               <= stage_out[c];
      stage_out[c+1][AddW*c+:AddW] <= chunk_total[AddW-1:0];
      stage_cin[c+1]               <= chunk_total[AddW];
    end
  end

  assign p_o = stage_out[ADD_STAGES][P_W-1:0];

endmodule
