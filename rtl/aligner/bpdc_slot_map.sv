// =============================================================================
// bpdc_slot_map.sv : exact time to slot mapping
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_slot_map
  import bpdc_pkg::*;
#(
    parameter int unsigned TAG_W   = 1,
    parameter int unsigned DIGIT_W = 8
) (
    input  logic                           clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    // Only the slot-shaping fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  bpdc_cfg_slot_t                 cfg_slot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           cfg_ready_o,
    input  logic                           in_valid_i,
    input  logic           [     SecW-1:0] in_sec_i,
    input  logic           [      NsW-1:0] in_ns_i,
    input  logic           [    TAG_W-1:0] in_tag_i,
    output logic                           out_valid_o,
    output logic           [    TAG_W-1:0] out_tag_o,
    output logic           [     SecW-1:0] out_sec_o,
    output logic           [      NsW-1:0] out_ns_o,
    output logic           [    FracW-1:0] out_frac_o,
    output logic           [         15:0] out_number_o,
    output logic           [          7:0] out_j_o,
    output logic           [      NsW-1:0] out_base_ns_o,
    output logic           [NsW+FracW-1:0] out_offset_o,
    output logic                           out_offnom_o
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned RecipShift = 44;
  localparam int unsigned QuotW = 18;
  localparam int unsigned CountW = 27;
  localparam int unsigned PeriodW = NsW + FracW;
  localparam int unsigned ScaleW = 41;
  localparam int unsigned Latency = 25;

  logic [7:0] rate;
  logic [29:0] base_len;
  logic [PeriodW-1:0] period;

  assign rate     = cfg_slot_i.rate;
  assign base_len = cfg_slot_i.base_ns;
  assign period   = {cfg_slot_i.period_ns, cfg_slot_i.period_frac};

  // ===========================================================================
  // Split sums
  // ===========================================================================

  // Wide sums and differences are built in three parts of 11, 11 and 10
  // bits. The upper two are added with and without a carry, and the carry
  // of the part below picks one. Synthesis would otherwise size one ripple
  // chain to its own estimate, which leaves no room for the wires of
  // placement. Differences are written as sums of the inverted word, because
  // synthesis joins a - b and a - b - 1 into one chain again.
  function automatic logic [31:0] add_split(input logic [31:0] a, input logic [31:0] b,
                                            input logic carry);
    logic [11:0] low;
    logic [11:0] mid;
    logic [11:0] mid_carry;
    logic [11:0] mid_picked;
    logic [ 9:0] high;
    logic [ 9:0] high_carry;
    low        = {1'b0, a[10:0]} + {1'b0, b[10:0]} + 12'(carry);
    mid        = {1'b0, a[21:11]} + {1'b0, b[21:11]};
    mid_carry  = {1'b0, a[21:11]} + {1'b0, b[21:11]} + 12'd1;
    high       = a[31:22] + b[31:22];
    high_carry = a[31:22] + b[31:22] + 10'd1;
    mid_picked = low[11] ? mid_carry : mid;
    return {mid_picked[11] ? high_carry : high, mid_picked[10:0], low[10:0]};
  endfunction

  function automatic logic [31:0] diff_split(input logic [31:0] a, input logic [31:0] b);
    return add_split(a, ~b, 1'b1);
  endfunction

  // ===========================================================================
  // Derived constants
  // ===========================================================================

  // Base periods per second by restoring division, recomputed whenever the
  // rate, base length or reciprocal changes. The slot registers only change
  // while alignment is off, so a few dozen cycles of settling are harmless.
  localparam int unsigned DivSteps = NsW;
  localparam int unsigned SettleCycles = 8;

  logic [       7:0] snap_rate_q;
  logic [      29:0] snap_base_q;
  logic [      31:0] snap_recip_q;
  logic              cfg_changed;
  logic [       5:0] derive_step_q;
  logic [      29:0] remainder_q;
  logic [   NsW-1:0] quotient_q;
  logic [ QuotW-1:0] per_second_q;
  logic              derive_done_q;
  logic              dividend_bit_q;
  logic [      30:0] remainder_shift;
  logic [       8:0] rate_twice;
  logic [ScaleW-1:0] scale;
  // The slot number is kept modulo 2^16, so only the low half is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [      25:0] slots_per_second;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [      15:0] slots_per_second_low;

  assign cfg_changed = (rate != snap_rate_q) || (base_len != snap_base_q)
                     || (cfg_slot_i.recip != snap_recip_q);

  localparam logic [31:0] Dividend = 32'(NsPerSec);

  // Bit 31 of the difference is set when the shifted remainder is below L,
  // and bit 30 is then never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] derive_diff;
  /* verilator lint_on UNUSEDSIGNAL */

  // The dividend bit of each step is looked up a cycle ahead, which keeps
  // the decode of the step number off the compare.
  assign remainder_shift = {remainder_q, dividend_bit_q};
  assign derive_diff     = diff_split(32'(remainder_shift), 32'(base_len));

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      snap_rate_q    <= '0;
      snap_base_q    <= '0;
      snap_recip_q   <= '0;
      derive_step_q  <= 6'(DivSteps - 1);
      dividend_bit_q <= Dividend[DivSteps-1];
      remainder_q    <= '0;
      quotient_q     <= '0;
      per_second_q   <= '0;
      derive_done_q  <= 1'b0;
    end else if (cfg_changed) begin
      snap_rate_q    <= rate;
      snap_base_q    <= base_len;
      snap_recip_q   <= cfg_slot_i.recip;
      derive_step_q  <= 6'(DivSteps - 1);
      dividend_bit_q <= Dividend[DivSteps-1];
      remainder_q    <= '0;
      quotient_q     <= '0;
      derive_done_q  <= 1'b0;
    end else if (!derive_done_q) begin
      if (derive_step_q < 6'(DivSteps)) begin
        if (!derive_diff[31]) begin
          remainder_q <= derive_diff[29:0];
          quotient_q  <= quotient_q | (NsW'(1) << derive_step_q[4:0]);
        end else begin
          remainder_q <= remainder_shift[29:0];
        end
        derive_step_q <= (derive_step_q == '0) ? 6'(DivSteps + SettleCycles) : derive_step_q - 6'd1;
        dividend_bit_q <= Dividend[5'(derive_step_q-6'd1)];
      end else if (derive_step_q == 6'(DivSteps)) begin
        per_second_q  <= quotient_q[QuotW-1:0];
        derive_done_q <= 1'b1;
      end else begin
        per_second_q  <= quotient_q[QuotW-1:0];
        derive_step_q <= derive_step_q - 6'd1;
      end
    end
  end

  assign rate_twice = {rate, 1'b0};

  bpdc_mul_pipe #(
      .A_W(32),
      .B_W(9),
      .DIGIT_W(DIGIT_W)
  ) u_mul_scale (
      .clk_i(clk_i),
      .a_i  (cfg_slot_i.recip),
      .b_i  (rate_twice),
      .p_o  (scale)
  );

  bpdc_mul_pipe #(
      .A_W(QuotW),
      .B_W(8),
      .DIGIT_W(DIGIT_W)
  ) u_mul_sps (
      .clk_i(clk_i),
      .a_i  (per_second_q),
      .b_i  (rate),
      .p_o  (slots_per_second)
  );

  assign slots_per_second_low = slots_per_second[15:0];
  assign cfg_ready_o = derive_done_q && !cfg_changed;

  // ===========================================================================
  // Valid and tag pipeline
  // ===========================================================================

  logic [Latency-1:0] valid_q;
  logic [       16:0] checked_q;

  // Queries taken before the derived constants settle carry no promise
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      valid_q   <= '0;
      checked_q <= '0;
    end else begin
      valid_q   <= {valid_q[Latency-2:0], in_valid_i};
      checked_q <= {checked_q[15:0], in_valid_i && cfg_ready_o};
    end
  end

  assign out_valid_o = valid_q[Latency-1];

  bpdc_slot_delay #(
      .WIDTH (TAG_W),
      .CYCLES(Latency)
  ) u_tag_delay (
      .clk_i(clk_i),
      .d_i  (in_tag_i),
      .q_o  (out_tag_o)
  );

  // ===========================================================================
  // Stage 0 input register
  // ===========================================================================

  logic [SecW-1:0] in_sec_q;
  logic [ NsW-1:0] in_ns_q;

  always_ff @(posedge clk_i) begin
    in_sec_q <= in_sec_i;
    in_ns_q  <= in_ns_i;
  end

  // ===========================================================================
  // Stages 1 to 5, products with the reciprocal
  // ===========================================================================

  // q estimate from ns / L, and a estimate from 2 R ns / L. Each is at most
  // one below the true quotient because the dividends stay below 2^44.
  logic [    NsW+32-1:0] recip_product;
  logic [     NsW+9-1:0] twice_product;
  // Quotients are the bits above the reciprocal's binary point, and the
  // remainder check needs only the low 32 bits of 2 R ns
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    NsW+32-1:0] recip_product_d;
  logic [NsW+ScaleW-1:0] scale_product;
  logic [     NsW+9-1:0] twice_product_d;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [      SecW-1:0] sec_s1;
  logic [       NsW-1:0] ns_s1;

  bpdc_mul_pipe #(
      .A_W(NsW),
      .B_W(32),
      .DIGIT_W(DIGIT_W)
  ) u_mul_recip (
      .clk_i(clk_i),
      .a_i  (in_ns_q),
      .b_i  (cfg_slot_i.recip),
      .p_o  (recip_product)
  );

  bpdc_mul_pipe #(
      .A_W(NsW),
      .B_W(ScaleW),
      .DIGIT_W(DIGIT_W)
  ) u_mul_scaled (
      .clk_i(clk_i),
      .a_i  (in_ns_q),
      .b_i  (scale),
      .p_o  (scale_product)
  );

  bpdc_mul_pipe #(
      .A_W(NsW),
      .B_W(9),
      .DIGIT_W(DIGIT_W)
  ) u_mul_twice (
      .clk_i(clk_i),
      .a_i  (in_ns_q),
      .b_i  (rate_twice),
      .p_o  (twice_product)
  );

  bpdc_slot_delay #(
      .WIDTH (NsW + 32),
      .CYCLES(1)
  ) u_recip_align (
      .clk_i(clk_i),
      .d_i  (recip_product),
      .q_o  (recip_product_d)
  );

  bpdc_slot_delay #(
      .WIDTH (NsW + 9),
      .CYCLES(1)
  ) u_twice_align (
      .clk_i(clk_i),
      .d_i  (twice_product),
      .q_o  (twice_product_d)
  );

  bpdc_slot_delay #(
      .WIDTH (SecW + NsW),
      .CYCLES(5)
  ) u_s1_delay (
      .clk_i(clk_i),
      .d_i  ({in_sec_q, in_ns_q}),
      .q_o  ({sec_s1, ns_s1})
  );

  // ===========================================================================
  // Stages 6 to 9, estimates multiplied back
  // ===========================================================================

  logic [     QuotW-1:0] base_est;
  logic [    CountW-1:0] count_est;
  // Remainders are below 2 L, so the low 32 bits of each product suffice
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ QuotW+NsW-1:0] base_back;
  logic [CountW+NsW-1:0] count_back;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [     QuotW-1:0] base_est_s2;
  logic [    CountW-1:0] count_est_s2;
  logic [          31:0] twice_low_s2;
  logic [      SecW-1:0] sec_s2;
  logic [       NsW-1:0] ns_s2;

  assign base_est  = recip_product_d[RecipShift+:QuotW];
  assign count_est = scale_product[RecipShift+:CountW];

  bpdc_mul_pipe #(
      .A_W(QuotW),
      .B_W(NsW),
      .DIGIT_W(DIGIT_W)
  ) u_mul_base_back (
      .clk_i(clk_i),
      .a_i  (base_est),
      .b_i  (base_len),
      .p_o  (base_back)
  );

  bpdc_mul_pipe #(
      .A_W(CountW),
      .B_W(NsW),
      .DIGIT_W(DIGIT_W)
  ) u_mul_count_back (
      .clk_i(clk_i),
      .a_i  (count_est),
      .b_i  (base_len),
      .p_o  (count_back)
  );

  bpdc_slot_delay #(
      .WIDTH (QuotW + CountW + 32 + SecW + NsW),
      .CYCLES(4)
  ) u_s2_delay (
      .clk_i(clk_i),
      .d_i  ({base_est, count_est, twice_product_d[31:0], sec_s1, ns_s1}),
      .q_o  ({base_est_s2, count_est_s2, twice_low_s2, sec_s2, ns_s2})
  );

  // ===========================================================================
  // Stages 10 and 11, correcting compares
  // ===========================================================================

  // The remainders are below 2 L, so 32 bits of each side are exact
  logic [      31:0] count_rem_q;
  logic [      31:0] base_rem_q;
  logic [CountW-1:0] count_plus_one_q;
  logic [CountW-1:0] count_plus_two_q;
  logic [ QuotW-1:0] base_est_q;
  logic [ QuotW-1:0] base_plus_one_q;
  logic [  SecW-1:0] sec_s3_q;
  logic [   NsW-1:0] ns_s3_q;
  logic [CountW-1:0] in_second_q;
  logic [ QuotW-1:0] base_index_q;
  logic [  SecW-1:0] sec_s4_q;
  logic [   NsW-1:0] ns_s4_q;

  always_ff @(posedge clk_i) begin
    count_rem_q      <= diff_split(twice_low_s2, count_back[31:0]);
    base_rem_q       <= diff_split({2'b00, ns_s2}, base_back[31:0]);
    count_plus_one_q <= CountW'(({1'b0, count_est_s2} + (CountW + 1)'(1)) >> 1);
    count_plus_two_q <= CountW'(({1'b0, count_est_s2} + (CountW + 1)'(2)) >> 1);
    base_est_q       <= base_est_s2;
    base_plus_one_q  <= base_est_s2 + QuotW'(1);
    sec_s3_q         <= sec_s2;
    ns_s3_q          <= ns_s2;
  end

  // Half-way rounds up, slot in second = (floor(2 R ns / L) + 1) / 2
  always_ff @(posedge clk_i) begin
    if (count_rem_q >= {2'b00, base_len}) begin
      in_second_q <= count_plus_two_q;
    end else begin
      in_second_q <= count_plus_one_q;
    end
    base_index_q <= (base_rem_q >= {2'b00, base_len}) ? base_plus_one_q : base_est_q;
    sec_s4_q     <= sec_s3_q;
    ns_s4_q      <= ns_s3_q;
  end

  // ===========================================================================
  // Stages 12 to 16, base period and slot
  // ===========================================================================

  logic [QuotW+8-1:0] base_slots;
  logic [CountW-1:0] in_second_s5;
  logic [ QuotW-1:0] base_index_s5;
  logic [  SecW-1:0] sec_s5;
  logic [   NsW-1:0] ns_s5;

  bpdc_mul_pipe #(
      .A_W(QuotW),
      .B_W(8),
      .DIGIT_W(DIGIT_W)
  ) u_mul_base_slots (
      .clk_i(clk_i),
      .a_i  (base_index_q),
      .b_i  (rate),
      .p_o  (base_slots)
  );

  bpdc_slot_delay #(
      .WIDTH (CountW + QuotW + SecW + NsW),
      .CYCLES(3)
  ) u_s5_delay (
      .clk_i(clk_i),
      .d_i  ({in_second_q, base_index_q, sec_s4_q, ns_s4_q}),
      .q_o  ({in_second_s5, base_index_s5, sec_s5, ns_s5})
  );

  logic [       8:0] slot_q;
  logic [CountW-1:0] in_second_s6_q;
  logic [ QuotW-1:0] base_index_s6_q;
  logic [ QuotW-1:0] base_next_q;
  logic [  SecW-1:0] sec_s6_q;
  logic [  SecW-1:0] sec_next_q;
  logic [      31:0] ns_s6_q;
  logic [      31:0] ns_wrapped_q;

  always_ff @(posedge clk_i) begin
    slot_q          <= 9'(in_second_s5 - CountW'(base_slots));
    in_second_s6_q  <= in_second_s5;
    base_index_s6_q <= base_index_s5;
    base_next_q     <= base_index_s5 + QuotW'(1);
    sec_s6_q        <= sec_s5;
    sec_next_q      <= sec_s5 + SecW'(1);
    ns_s6_q         <= {2'b00, ns_s5};
    ns_wrapped_q    <= {2'b00, ns_s5} - NsPerSec;
  end

  // Slot R is slot 0 of the next base period, and base period M is the
  // first of the next second
  logic [       7:0] slot_s7_q;
  logic [CountW-1:0] in_second_s7_q;
  logic [ QuotW-1:0] base_index_s7_q;
  logic [  SecW-1:0] sec_s7_q;
  logic [      31:0] ns_adjusted_s7_q;
  logic              base_wrap;
  logic              second_wrap;

  assign base_wrap   = (slot_q == {1'b0, rate});
  assign second_wrap = base_wrap && (base_next_q == per_second_q);

  always_ff @(posedge clk_i) begin
    slot_s7_q        <= base_wrap ? 8'd0 : slot_q[7:0];
    in_second_s7_q   <= second_wrap ? '0 : in_second_s6_q;
    base_index_s7_q  <= second_wrap ? '0 : (base_wrap ? base_next_q : base_index_s6_q);
    sec_s7_q         <= second_wrap ? sec_next_q : sec_s6_q;
    ns_adjusted_s7_q <= second_wrap ? ns_wrapped_q : ns_s6_q;
  end

  // ===========================================================================
  // Stages 17 to 21, slot time and slot number
  // ===========================================================================

  logic [QuotW+NsW-1:0] base_start;
  logic [         31:0] number_high;
  logic [          7:0] slot_s8;
  // Base starts and slot offsets stay below 10^9 ns, and the slot number is
  // kept modulo 2^16
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QuotW+NsW-1:0] base_start_d;
  logic [8+PeriodW-1:0] offset;
  logic [         31:0] number_high_d;
  logic [   CountW-1:0] in_second_s8;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [     SecW-1:0] sec_s8;
  logic [         31:0] ns_adjusted_s8;

  bpdc_mul_pipe #(
      .A_W(QuotW),
      .B_W(NsW),
      .DIGIT_W(DIGIT_W)
  ) u_mul_base_start (
      .clk_i(clk_i),
      .a_i  (base_index_s7_q),
      .b_i  (base_len),
      .p_o  (base_start)
  );

  bpdc_mul_pipe #(
      .A_W(8),
      .B_W(PeriodW),
      .DIGIT_W(DIGIT_W)
  ) u_mul_offset (
      .clk_i(clk_i),
      .a_i  (slot_s7_q),
      .b_i  (period),
      .p_o  (offset)
  );

  bpdc_mul_pipe #(
      .A_W(16),
      .B_W(16),
      .DIGIT_W(DIGIT_W)
  ) u_mul_number (
      .clk_i(clk_i),
      .a_i  (sec_s7_q[15:0]),
      .b_i  (slots_per_second_low),
      .p_o  (number_high)
  );

  bpdc_slot_delay #(
      .WIDTH (QuotW + NsW),
      .CYCLES(1)
  ) u_base_align (
      .clk_i(clk_i),
      .d_i  (base_start),
      .q_o  (base_start_d)
  );

  bpdc_slot_delay #(
      .WIDTH (32),
      .CYCLES(2)
  ) u_number_align (
      .clk_i(clk_i),
      .d_i  (number_high),
      .q_o  (number_high_d)
  );

  bpdc_slot_delay #(
      .WIDTH (8 + CountW + SecW + 32),
      .CYCLES(5)
  ) u_s8_delay (
      .clk_i(clk_i),
      .d_i  ({slot_s7_q, in_second_s7_q, sec_s7_q, ns_adjusted_s7_q}),
      .q_o  ({slot_s8, in_second_s8, sec_s8, ns_adjusted_s8})
  );

  logic [    NsW-1:0] slot_ns_q;
  logic [  FracW-1:0] slot_frac_q;
  logic [       15:0] number_q;
  logic [    NsW-1:0] base_ns_q;
  logic [PeriodW-1:0] offset_q;
  logic [        7:0] slot_s9_q;
  logic [   SecW-1:0] sec_s9_q;
  logic [       31:0] ns_adjusted_s9_q;

  always_ff @(posedge clk_i) begin
    slot_ns_q        <= NsW'(add_split(32'(base_start_d[NsW-1:0]), 32'(offset[FracW+:NsW]), 1'b0));
    slot_frac_q      <= offset[FracW-1:0];
    number_q         <= number_high_d[15:0] + in_second_s8[15:0];
    base_ns_q        <= base_start_d[NsW-1:0];
    offset_q         <= offset[PeriodW-1:0];
    slot_s9_q        <= slot_s8;
    sec_s9_q         <= sec_s8;
    ns_adjusted_s9_q <= ns_adjusted_s8;
  end

  // ===========================================================================
  // Stages 22 to 24, distance from the slot time
  // ===========================================================================

  // With the slot time at ns + f (0 <= f < 1) and e = T - ns, the record is
  // off-nominal when e > tol, e < -tol, or e = -tol with f > 0
  logic signed [       31:0] error_q;
  logic        [    NsW-1:0] slot_ns_s10_q;
  logic        [  FracW-1:0] slot_frac_s10_q;
  logic        [       15:0] number_s10_q;
  logic        [    NsW-1:0] base_ns_s10_q;
  logic        [PeriodW-1:0] offset_s10_q;
  logic        [        7:0] slot_s10_q;
  logic        [   SecW-1:0] sec_s10_q;
  logic signed [       32:0] error_sum;
  logic                      offnom_q;

  always_ff @(posedge clk_i) begin
    error_q         <= diff_split(ns_adjusted_s9_q, {2'b00, slot_ns_q});
    slot_ns_s10_q   <= slot_ns_q;
    slot_frac_s10_q <= slot_frac_q;
    number_s10_q    <= number_q;
    base_ns_s10_q   <= base_ns_q;
    offset_s10_q    <= offset_q;
    slot_s10_q      <= slot_s9_q;
    sec_s10_q       <= sec_s9_q;
  end

  assign error_sum = 33'(error_q) + 33'(signed'({1'b0, cfg_slot_i.offnom_ns}));

  always_ff @(posedge clk_i) begin
    offnom_q      <= (error_q > signed'({2'b00, cfg_slot_i.offnom_ns})) || error_sum[32]
                   || ((error_sum == '0) && (slot_frac_s10_q != '0));
    out_sec_o <= sec_s10_q;
    out_ns_o <= slot_ns_s10_q;
    out_frac_o <= slot_frac_s10_q;
    out_number_o <= number_s10_q;
    out_j_o <= slot_s10_q;
    out_base_ns_o <= base_ns_s10_q;
    out_offset_o <= offset_s10_q;
  end

  assign out_offnom_o = offnom_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  // A step reads the dividend bit
  logic dividend_bit_read;

  assign dividend_bit_read = !cfg_changed && !derive_done_q && (derive_step_q < 6'(DivSteps));

  `BPDC_ASSERT_KNOWN(a_in_valid_known, in_valid_i, clk_i, rst_n_i)
  `BPDC_ASSERT(a_in_ns_range, !in_valid_i || (32'(in_ns_i) < NsPerSec), clk_i, rst_n_i)
  `BPDC_ASSERT(a_slot_range, !checked_q[15] || (slot_q <= {1'b0, rate}), clk_i, rst_n_i)
  `BPDC_ASSERT(a_base_range, !checked_q[16] || (base_index_s7_q < per_second_q), clk_i, rst_n_i)
  `BPDC_ASSERT(a_dividend_bit,
               !dividend_bit_read || (dividend_bit_q == Dividend[derive_step_q[4:0]]), clk_i,
               rst_n_i)

endmodule
