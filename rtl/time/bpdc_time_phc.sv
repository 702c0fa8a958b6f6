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

  // The seconds, nanoseconds and fraction fields are updated in successive
  // cycles, each with one adder, and the carry between them is registered.
  // Each field is then delayed so that phc_o shows one instant. A command
  // travels with its instant through the same stages, so no mixed value is
  // ever visible.

  // ===========================================================================
  // Increment and command preparation
  // ===========================================================================

  bpdc_phc_inc_t inc_q;
  logic          cmd_valid_q;
  bpdc_phc_cmd_t cmd_q;
  cmd_early_t    early_q;
  cmd_late_t     late_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      inc_q       <= '0;
      cmd_valid_q <= 1'b0;
      early_q     <= '0;
      late_q      <= '0;
    end else begin
      inc_q         <= inc_i;
      cmd_valid_q   <= cmd_valid_i && (cmd_i.op != PHC_CMD_NONE);

      // A positive offset is applied as sec + 1 and ns - 10^9, and a negative
      // one as -sec and -ns, so the nanosecond sum always lies in
      // [-10^9, 10^9 + increment) and needs at most one correction.
      early_q.valid <= cmd_valid_q;
      early_q.set   <= (cmd_q.op == PHC_CMD_SET);
      if (cmd_q.op == PHC_CMD_SET) begin
        early_q.ns  <= PhcSumW'(cmd_q.ns);
        early_q.sec <= cmd_q.sec;
      end else if (cmd_q.negative) begin
        early_q.ns  <= -PhcSumW'(cmd_q.ns);
        early_q.sec <= ~cmd_q.sec;
      end else begin
        early_q.ns  <= PhcSumW'(cmd_q.ns) - Billion;
        early_q.sec <= cmd_q.sec;
      end

      // Seconds operand and its value minus one
      late_q.valid     <= early_q.valid;
      late_q.set       <= early_q.set;
      late_q.ns_minus  <= early_q.ns - Billion;
      late_q.ns_zero   <= early_q.ns;
      late_q.ns_plus   <= early_q.ns + Billion;
      late_q.sec       <= early_q.set ? early_q.sec : early_q.sec + SecW'(1);
      late_q.sec_minus <= early_q.sec;
    end
  end

  always_ff @(posedge clk_i) begin
    cmd_q <= cmd_i;
  end

  // ===========================================================================
  // Fraction stage
  // ===========================================================================

  logic                      add_cmd;
  logic        [  FracW-1:0] frac_q;
  logic                      frac_carry_q;
  logic signed [PhcSumW-1:0] op_minus_q;
  logic signed [PhcSumW-1:0] op_zero_q;
  logic signed [PhcSumW-1:0] op_plus_q;
  wave_ns_t                  wave_ns_q;

  assign add_cmd = late_q.valid && !late_q.set;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      frac_q       <= '0;
      frac_carry_q <= 1'b0;
      op_minus_q   <= '0;
      op_zero_q    <= '0;
      op_plus_q    <= '0;
      wave_ns_q    <= '0;
    end else begin
      if (late_q.valid && late_q.set) begin
        {frac_carry_q, frac_q} <= '0;
      end else begin
        {frac_carry_q, frac_q} <= {1'b0, frac_q} + {1'b0, inc_q.frac};
      end

      op_minus_q          <= PhcSumW'(inc_q.ns) + (add_cmd ? late_q.ns_minus : -Billion);
      op_zero_q           <= PhcSumW'(inc_q.ns) + (add_cmd ? late_q.ns_zero : '0);
      op_plus_q           <= PhcSumW'(inc_q.ns) + (add_cmd ? late_q.ns_plus : Billion);

      wave_ns_q.valid     <= late_q.valid;
      wave_ns_q.set       <= late_q.set;
      wave_ns_q.ns        <= late_q.ns_zero[NsW-1:0];
      wave_ns_q.sec       <= add_cmd || late_q.set ? late_q.sec : '0;
      wave_ns_q.sec_minus <= add_cmd ? late_q.sec_minus : '1;
    end
  end

  // ===========================================================================
  // Nanosecond stage
  // ===========================================================================

  logic signed [PhcSumW-1:0] sum_minus;
  logic signed [PhcSumW-1:0] sum_zero;
  // Only the low bits of the selected sum are kept, since it lies in [0, 10^9)
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [PhcSumW-1:0] sum_plus;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [    NsW-1:0] ns_q;
  logic                      carry_up_q;
  logic                      carry_down_q;
  wave_sec_t                 wave_sec_q;

  assign sum_minus = PhcSumW'(ns_q) + op_minus_q + PhcSumW'(frac_carry_q);
  assign sum_zero  = PhcSumW'(ns_q) + op_zero_q + PhcSumW'(frac_carry_q);
  assign sum_plus  = PhcSumW'(ns_q) + op_plus_q + PhcSumW'(frac_carry_q);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      ns_q         <= '0;
      carry_up_q   <= 1'b0;
      carry_down_q <= 1'b0;
      wave_sec_q   <= '0;
    end else begin
      if (wave_ns_q.valid && wave_ns_q.set) begin
        ns_q         <= wave_ns_q.ns;
        carry_up_q   <= 1'b0;
        carry_down_q <= 1'b0;
      end else if (!sum_minus[PhcSumW-1]) begin
        ns_q         <= sum_minus[NsW-1:0];
        carry_up_q   <= 1'b1;
        carry_down_q <= 1'b0;
      end else if (!sum_zero[PhcSumW-1]) begin
        ns_q         <= sum_zero[NsW-1:0];
        carry_up_q   <= 1'b0;
        carry_down_q <= 1'b0;
      end else begin
        ns_q         <= sum_plus[NsW-1:0];
        carry_up_q   <= 1'b0;
        carry_down_q <= 1'b1;
      end
      wave_sec_q <= '{
          valid: wave_ns_q.valid,
          set: wave_ns_q.set,
          sec: wave_ns_q.sec,
          sec_minus: wave_ns_q.sec_minus
      };
    end
  end

  // ===========================================================================
  // Seconds stages
  // ===========================================================================

  logic [  SecW-1:0] sec_op;
  logic [SecLoW-1:0] sec_lo_q;
  logic              sec_lo_carry_q;
  logic [SecHiW-1:0] sec_hi_op_q;
  logic [SecHiW-1:0] sec_hi_q;
  logic              hi_valid_q;
  logic              hi_set_q;
  logic [SecHiW-1:0] hi_sec_q;

  assign sec_op = carry_down_q ? wave_sec_q.sec_minus : wave_sec_q.sec;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      sec_lo_q       <= '0;
      sec_lo_carry_q <= 1'b0;
      sec_hi_op_q    <= '0;
      sec_hi_q       <= '0;
      hi_valid_q     <= 1'b0;
      hi_set_q       <= 1'b0;
      hi_sec_q       <= '0;
    end else begin
      if (wave_sec_q.valid && wave_sec_q.set) begin
        {sec_lo_carry_q, sec_lo_q} <= {1'b0, wave_sec_q.sec[SecLoW-1:0]};
      end else begin
        {sec_lo_carry_q, sec_lo_q} <= {1'b0, sec_lo_q} + {1'b0, sec_op[SecLoW-1:0]}
            + (SecLoW + 1)'(carry_up_q);
      end
      sec_hi_op_q <= sec_op[SecW-1:SecLoW];
      hi_valid_q  <= wave_sec_q.valid;
      hi_set_q    <= wave_sec_q.set;
      hi_sec_q    <= wave_sec_q.sec[SecW-1:SecLoW];

      if (hi_valid_q && hi_set_q) begin
        sec_hi_q <= hi_sec_q;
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
  logic [   NsW-1:0] ns_d1_q;
  logic [   NsW-1:0] ns_d2_q;
  logic [SecLoW-1:0] sec_lo_d1_q;
  logic              step_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      frac_d1_q   <= '0;
      frac_d2_q   <= '0;
      frac_d3_q   <= '0;
      ns_d1_q     <= '0;
      ns_d2_q     <= '0;
      sec_lo_d1_q <= '0;
      step_q      <= 1'b0;
    end else begin
      frac_d1_q   <= frac_q;
      frac_d2_q   <= frac_d1_q;
      frac_d3_q   <= frac_d2_q;
      ns_d1_q     <= ns_q;
      ns_d2_q     <= ns_d1_q;
      sec_lo_d1_q <= sec_lo_q;
      step_q      <= hi_valid_q;
    end
  end

  assign phc_o.sec  = {sec_hi_q, sec_lo_d1_q};
  assign phc_o.ns   = ns_d2_q;
  assign phc_o.frac = frac_d3_q;
  assign step_o     = step_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_phc_known, {phc_o, step_o}, clk_i, rst_n_i)
  // The seconds wrap modulo 2^48, as a subtraction below zero does
  `BPDC_ASSERT(a_phc_monotonic, step_o || (phc_o >= $past(phc_o)) || (phc_o.sec == '0 && $past
               (phc_o.sec) == '1), clk_i, rst_n_i)
  `BPDC_COVER(c_step, step_o, clk_i, rst_n_i)
  `BPDC_COVER(c_second, carry_up_q, clk_i, rst_n_i)

endmodule
