// =============================================================================
// bpdc_time_phc.sv : PTP hardware clock with atomic step
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_time_phc
  import bpdc_pkg::*;
  import bpdc_time_pkg::*;
(
    input  logic          clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input  logic          rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    input  logic          cmd_valid_i,
    input  bpdc_phc_cmd_t cmd_i,
    input  bpdc_phc_inc_t inc_i,
    output bpdc_phc_t     phc_o,
    output logic          step_o
);

  localparam logic signed [PhcSumW-1:0] Billion = PhcSumW'(NsPerSec);
  localparam logic signed [NsHiOpW-1:0] HiBillion = NsHiOpW'(NsPerSec >> NsLoW);

  // The fraction, nanosecond and seconds fields are updated in successive
  // cycles, each with one adder, and the carry between them is registered.
  // Each field is then delayed so that phc_o shows one instant. A command
  // travels with its instant through the same stages, so no mixed value is
  // ever visible.

  // ===========================================================================
  // Increment and command preparation
  // ===========================================================================

  bpdc_phc_inc_t               inc_q;
  logic                        cmd_take;
  logic                        cmd_set;
  logic                        cmd_negate;
  logic          [    NsW-1:0] cmd_ns;
  logic          [   SecW-1:0] cmd_sec;
  cmd_early_t                  early_q;
  cmd_late_t                   late_q;
  logic signed   [PhcSumW-1:0] early_bias;

  // A positive offset is applied as sec + 1 and ns - 10^9, and a negative
  // one as -sec and -ns, so the nanosecond sum always lies in
  // [-10^9, 10^9 + increment) and needs at most one correction. The
  // negation is an inversion here and the missing one enters as the bias.
  // The register file keeps the last command on cmd_i after its strobe, so
  // a cycle without a command enters as a negative offset of 0, which gives
  // the plain wrap corrections and leaves the next stages without a select.
  assign cmd_take   = cmd_valid_i && (cmd_i.op != PHC_CMD_NONE);
  assign cmd_set    = (cmd_i.op == PHC_CMD_SET);
  assign cmd_negate = !cmd_take || (!cmd_set && cmd_i.negative);
  assign cmd_ns     = cmd_take ? cmd_i.ns : '0;
  assign cmd_sec    = cmd_take ? cmd_i.sec : '0;
  assign early_bias = early_q.set ? '0 : early_q.negate ? PhcSumW'(1) : -Billion;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      inc_q <= '0;
      early_q <= '{valid: 1'b0, set: 1'b0, negate: 1'b1, ns: '1, sec: '1, frac: '0};
      late_q <= '{
          valid: 1'b0,
          set: 1'b0,
          ns_minus: -Billion,
          ns_zero: '0,
          ns_plus: Billion,
          sec_carry: 1'b0,
          sec: '0,
          sec_minus: '1,
          frac: '0
      };
    end else begin
      inc_q <= inc_i;

      early_q <= '{
          valid: cmd_take,
          set: cmd_take && cmd_set,
          negate: cmd_negate,
          ns: cmd_negate ? ~PhcSumW'(cmd_ns) : PhcSumW'(cmd_ns),
          sec: cmd_negate ? ~cmd_sec : cmd_sec,
          frac: cmd_i.frac
      };

      // Nanosecond operand with its versions one second lower and higher,
      // seconds operand and its value minus one. The increment of the
      // seconds carries into the upper bits in the next stage.
      late_q.valid <= early_q.valid;
      late_q.set <= early_q.set;
      late_q.ns_minus <= early_q.ns + (early_bias - Billion);
      late_q.ns_zero <= early_q.ns + early_bias;
      late_q.ns_plus <= early_q.ns + (early_bias + Billion);
      {late_q.sec_carry, late_q.sec[SecLoW-1:0]} <= {1'b0, early_q.sec[SecLoW-1:0]}
          + (SecLoW + 1)'(!early_q.set);
      late_q.sec[SecW-1:SecLoW] <= early_q.sec[SecW-1:SecLoW];
      late_q.sec_minus <= early_q.sec;
      late_q.frac <= early_q.frac;
    end
  end

  // ===========================================================================
  // Fraction stage
  // ===========================================================================

  logic        [  FracW-1:0] frac_q;
  logic                      frac_carry_q;
  logic signed [PhcSumW-1:0] op_zero_q;
  // The low bits of these two equal those of op_zero_q, since they differ
  // from it by 10^9
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [PhcSumW-1:0] op_minus_q;
  logic signed [PhcSumW-1:0] op_plus_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wave_ns_t                  wave_ns_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      frac_q       <= '0;
      frac_carry_q <= 1'b0;
      op_minus_q   <= -Billion;
      op_zero_q    <= '0;
      op_plus_q    <= Billion;
      wave_ns_q    <= '0;
    end else begin
      if (late_q.valid && late_q.set) begin
        {frac_carry_q, frac_q} <= {1'b0, late_q.frac};
      end else begin
        {frac_carry_q, frac_q} <= {1'b0, frac_q} + {1'b0, inc_q.frac};
      end

      // A SET leaves these unused
      op_minus_q <= PhcSumW'(inc_q.ns) + late_q.ns_minus;
      op_zero_q <= PhcSumW'(inc_q.ns) + late_q.ns_zero;
      op_plus_q <= PhcSumW'(inc_q.ns) + late_q.ns_plus;

      wave_ns_q.valid <= late_q.valid;
      wave_ns_q.set <= late_q.set;
      wave_ns_q.ns <= late_q.ns_zero[NsW-1:0];
      wave_ns_q.sec <= {
        late_q.sec[SecW-1:SecLoW] + SecHiW'(late_q.sec_carry), late_q.sec[SecLoW-1:0]
      };
      wave_ns_q.sec_minus <= late_q.sec_minus;
    end
  end

  // ===========================================================================
  // Nanosecond low stage
  // ===========================================================================

  // 10^9 is 1953125 * 2^9, so the nanoseconds are kept as a binary low part
  // of NsLoW bits and a high part that alone decides the wrap at one second.
  // The low part adds a cycle ahead of the high part and passes its carry
  // through a register, which keeps the wrap adder short.
  logic        [  NsLoW-1:0] ns_lo_q;
  logic                      ns_lo_carry_q;
  logic signed [NsHiOpW-1:0] hi_op_minus_q;
  logic signed [NsHiOpW-1:0] hi_op_zero_q;
  logic signed [NsHiOpW-1:0] hi_op_plus_q;
  wave_hi_t                  wave_hi_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      ns_lo_q       <= '0;
      ns_lo_carry_q <= 1'b0;
      hi_op_minus_q <= -HiBillion;
      hi_op_zero_q  <= '0;
      hi_op_plus_q  <= HiBillion;
      wave_hi_q     <= '0;
    end else begin
      if (wave_ns_q.valid && wave_ns_q.set) begin
        {ns_lo_carry_q, ns_lo_q} <= {1'b0, wave_ns_q.ns[NsLoW-1:0]};
      end else begin
        {ns_lo_carry_q, ns_lo_q} <= {1'b0, ns_lo_q} + {1'b0, op_zero_q[NsLoW-1:0]}
            + (NsLoW + 1)'(frac_carry_q);
      end

      // The three operands share their low bits, since they differ by 10^9
      hi_op_minus_q <= op_minus_q[PhcSumW-1:NsLoW];
      hi_op_zero_q <= op_zero_q[PhcSumW-1:NsLoW];
      hi_op_plus_q <= op_plus_q[PhcSumW-1:NsLoW];

      wave_hi_q <= '{
          valid: wave_ns_q.valid,
          set: wave_ns_q.set,
          ns_hi: wave_ns_q.ns[NsW-1:NsLoW],
          sec: wave_ns_q.sec,
          sec_minus: wave_ns_q.sec_minus
      };
    end
  end

  // ===========================================================================
  // Nanosecond high stage
  // ===========================================================================

  logic signed [NsHiOpW-1:0] sum_minus;
  logic signed [NsHiOpW-1:0] sum_zero;
  // Only the low bits of the selected sum are kept, since it lies in
  // [0, 1953125)
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [NsHiOpW-1:0] sum_plus;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [  NsHiW-1:0] ns_hi_q;
  logic                      carry_up_q;
  logic                      hi_load;
  logic                      wrap_down;
  wave_sec_t                 wave_sec_q;

  assign sum_minus = NsHiOpW'(ns_hi_q) + hi_op_minus_q + NsHiOpW'(ns_lo_carry_q);
  assign sum_zero  = NsHiOpW'(ns_hi_q) + hi_op_zero_q + NsHiOpW'(ns_lo_carry_q);
  assign sum_plus  = NsHiOpW'(ns_hi_q) + hi_op_plus_q + NsHiOpW'(ns_lo_carry_q);
  assign hi_load   = wave_hi_q.valid && wave_hi_q.set;
  assign wrap_down = !hi_load && sum_minus[NsHiOpW-1] && sum_zero[NsHiOpW-1];

  // The seconds operand is chosen here, so the seconds adder has no select
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      ns_hi_q    <= '0;
      carry_up_q <= 1'b0;
      wave_sec_q <= '0;
    end else begin
      if (hi_load) begin
        ns_hi_q    <= wave_hi_q.ns_hi;
        carry_up_q <= 1'b0;
      end else if (!sum_minus[NsHiOpW-1]) begin
        ns_hi_q    <= sum_minus[NsHiW-1:0];
        carry_up_q <= 1'b1;
      end else if (!sum_zero[NsHiOpW-1]) begin
        ns_hi_q    <= sum_zero[NsHiW-1:0];
        carry_up_q <= 1'b0;
      end else begin
        ns_hi_q    <= sum_plus[NsHiW-1:0];
        carry_up_q <= 1'b0;
      end
      wave_sec_q <= '{
          valid: wave_hi_q.valid,
          set: wave_hi_q.set,
          sec: wrap_down ? wave_hi_q.sec_minus : wave_hi_q.sec
      };
    end
  end

  // ===========================================================================
  // Seconds stages
  // ===========================================================================

  logic [SecLoW-1:0] sec_lo_q;
  logic              sec_lo_carry_q;
  logic [SecHiW-1:0] sec_hi_op_q;
  logic [SecHiW-1:0] sec_hi_q;
  logic              hi_valid_q;
  logic              hi_set_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      sec_lo_q       <= '0;
      sec_lo_carry_q <= 1'b0;
      sec_hi_op_q    <= '0;
      sec_hi_q       <= '0;
      hi_valid_q     <= 1'b0;
      hi_set_q       <= 1'b0;
    end else begin
      if (wave_sec_q.valid && wave_sec_q.set) begin
        {sec_lo_carry_q, sec_lo_q} <= {1'b0, wave_sec_q.sec[SecLoW-1:0]};
      end else begin
        {sec_lo_carry_q, sec_lo_q} <=
            add_split_carry(sec_lo_q, wave_sec_q.sec[SecLoW-1:0], carry_up_q);
      end
      sec_hi_op_q <= wave_sec_q.sec[SecW-1:SecLoW];
      hi_valid_q  <= wave_sec_q.valid;
      hi_set_q    <= wave_sec_q.set;

      if (hi_valid_q && hi_set_q) begin
        sec_hi_q <= sec_hi_op_q;
      end else begin
        sec_hi_q <= sec_hi_q + sec_hi_op_q + SecHiW'(sec_lo_carry_q);
      end
    end
  end

  // ===========================================================================
  // Alignment of the fields
  // ===========================================================================

  logic [ FracW-1:0] frac_d1_q;
  logic [ FracW-1:0] frac_d2_q;
  logic [ FracW-1:0] frac_d3_q;
  logic [ FracW-1:0] frac_d4_q;
  logic [ NsLoW-1:0] ns_lo_d1_q;
  logic [ NsLoW-1:0] ns_lo_d2_q;
  logic [ NsLoW-1:0] ns_lo_d3_q;
  logic [ NsHiW-1:0] ns_hi_d1_q;
  logic [ NsHiW-1:0] ns_hi_d2_q;
  logic [SecLoW-1:0] sec_lo_d1_q;
  logic              step_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      frac_d1_q   <= '0;
      frac_d2_q   <= '0;
      frac_d3_q   <= '0;
      frac_d4_q   <= '0;
      ns_lo_d1_q  <= '0;
      ns_lo_d2_q  <= '0;
      ns_lo_d3_q  <= '0;
      ns_hi_d1_q  <= '0;
      ns_hi_d2_q  <= '0;
      sec_lo_d1_q <= '0;
      step_q      <= 1'b0;
    end else begin
      frac_d1_q   <= frac_q;
      frac_d2_q   <= frac_d1_q;
      frac_d3_q   <= frac_d2_q;
      frac_d4_q   <= frac_d3_q;
      ns_lo_d1_q  <= ns_lo_q;
      ns_lo_d2_q  <= ns_lo_d1_q;
      ns_lo_d3_q  <= ns_lo_d2_q;
      ns_hi_d1_q  <= ns_hi_q;
      ns_hi_d2_q  <= ns_hi_d1_q;
      sec_lo_d1_q <= sec_lo_q;
      step_q      <= hi_valid_q;
    end
  end

  assign phc_o.sec  = {sec_hi_q, sec_lo_d1_q};
  assign phc_o.ns   = {ns_hi_d2_q, ns_lo_d3_q};
  assign phc_o.frac = frac_d4_q;
  assign step_o     = step_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_phc_known, {phc_o, step_o}, clk_i, rst_n_i)
  // The seconds wrap modulo 2^48, as a subtraction below zero does
  `BPDC_ASSERT(a_phc_monotonic, step_o || (phc_o >= $past(phc_o)) || (phc_o.sec == '0 && $past
               (phc_o.sec) == '1), clk_i, rst_n_i)
  `BPDC_ASSERT(a_ns_hi_range, NsHiOpW'(ns_hi_q) < HiBillion, clk_i, rst_n_i)
  `BPDC_COVER(c_step, step_o, clk_i, rst_n_i)
  `BPDC_COVER(c_second, carry_up_q, clk_i, rst_n_i)
  `BPDC_COVER(c_second_back, wrap_down, clk_i, rst_n_i)

endmodule
