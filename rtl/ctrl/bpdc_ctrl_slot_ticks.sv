// =============================================================================
// bpdc_ctrl_slot_ticks.sv : slot period in timer ticks
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_ctrl_slot_ticks
  import bpdc_pkg::*;
#(
    parameter logic [NsW-1:0] PERIOD_RESET   = NsW'(20_000_000),
    parameter logic [   15:0] TICK_DIV_RESET = 16'd480
) (
    input logic clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n_i,
    /* verilator lint_on SYNCASYNCNET */

    input  logic [        NsW-1:0] period_ns_i,
    input  logic [      FracW-1:0] period_frac_i,
    input  logic [           15:0] tick_div_i,
    output logic [TimerDelayW-1:0] slot_ticks_o
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  // The 480 MHz core clock runs 12 cycles in 25 ns
  localparam int unsigned CoreCycles = 12;
  localparam int unsigned CoreNs = 25;

  // Shortest tick of the timer wheel
  localparam logic [15:0] MinTick = 16'd16;

  localparam int unsigned NumW = NsW + 4;
  localparam int unsigned DenW = 16 + 5;
  localparam int unsigned StepW = 6;

  localparam logic [StepW-1:0] StepIdle = StepW'(0);
  localparam logic [StepW-1:0] StepScale = StepW'(1);
  localparam logic [StepW-1:0] StepNumerator = StepW'(2);
  localparam logic [StepW-1:0] StepDivide = StepW'(3);
  localparam logic [StepW-1:0] StepRound = StepW'(3 + NumW);

  function automatic logic [TimerDelayW-1:0] reset_ticks();
    logic            [15:0] tick;
    longint unsigned        numerator;
    longint unsigned        denominator;
    longint unsigned        ticks;
    tick        = (TICK_DIV_RESET < MinTick) ? MinTick : TICK_DIV_RESET;
    numerator   = longint'(PERIOD_RESET) * longint'(CoreCycles);
    denominator = longint'(tick) * longint'(CoreNs);
    ticks       = (numerator + denominator - 1) / denominator;
    return (ticks > longint'({TimerDelayW{1'b1}})) ? '1 : TimerDelayW'(ticks);
  endfunction

  localparam logic [TimerDelayW-1:0] ResetTicks = reset_ticks();

  // ===========================================================================
  // Signals
  // ===========================================================================

  logic [        NsW-1:0] period_q;
  logic                   frac_q;
  logic [           15:0] tick_q;
  logic [      StepW-1:0] step_q;
  logic [TimerDelayW-1:0] ticks_q;

  logic [          NsW:0] ceil_q;
  logic [       DenW-1:0] den_q;
  logic [       NumW-1:0] num_q;
  logic [       DenW-1:0] rem_q;

  logic                   frac_nonzero;
  logic                   changed;
  logic [           15:0] tick_length;
  logic [         DenW:0] trial;
  logic                   fits;
  logic                   round_up;
  logic                   over;
  logic [TimerDelayW-1:0] rounded;

  // ===========================================================================
  // Sequence
  // ===========================================================================

  // A change of any operand restarts the conversion, and the result is
  // loaded only at its end, so the output always belongs to one set of
  // register values.
  assign frac_nonzero = (period_frac_i != '0);
  assign changed = (period_ns_i != period_q) || (frac_nonzero != frac_q) || (tick_div_i != tick_q);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      period_q <= PERIOD_RESET;
      frac_q   <= 1'b0;
      tick_q   <= TICK_DIV_RESET;
      step_q   <= StepIdle;
      ticks_q  <= ResetTicks;
    end else if (changed) begin
      period_q <= period_ns_i;
      frac_q   <= frac_nonzero;
      tick_q   <= tick_div_i;
      step_q   <= StepScale;
    end else if (step_q == StepRound) begin
      step_q  <= StepIdle;
      ticks_q <= rounded;
    end else if (step_q != StepIdle) begin
      step_q <= step_q + StepW'(1);
    end
  end

  // ===========================================================================
  // Shift-subtract divider
  // ===========================================================================

  // Ticks = ceil(ceil(period) x 12 / (25 x tick)). The numerator register
  // takes the quotient bits as the dividend shifts out.
  assign tick_length = (tick_q < MinTick) ? MinTick : tick_q;
  assign trial       = {rem_q, num_q[NumW-1]};

  // Trial subtract as two carry-select halves of trial + ~den + 1, to keep the
  // step in one cycle
  localparam int unsigned LowW = (DenW + 1) / 2;
  localparam int unsigned HighW = DenW + 1 - LowW;

  logic [ DenW:0] den_inverse;
  logic [ LowW:0] low_sum;
  logic [HighW:0] high_plain;
  logic [HighW:0] high_carry;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HighW:0] high_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  assign den_inverse = ~{1'b0, den_q};
  assign low_sum     = {1'b0, trial[LowW-1:0]} + {1'b0, den_inverse[LowW-1:0]} + (LowW + 1)'(1);
  assign high_plain  = {1'b0, trial[DenW:LowW]} + {1'b0, den_inverse[DenW:LowW]};
  assign high_carry  = {1'b0, trial[DenW:LowW]} + {1'b0, den_inverse[DenW:LowW]} + (HighW + 1)'(1);
  assign high_sum    = low_sum[LowW] ? high_carry : high_plain;
  assign fits        = high_sum[HighW];

  // The numerator is 4 x (ceil + 2 x ceil), added in two carry-select halves
  // to keep the product in one cycle.
  logic [16:0] triple_low;
  logic [15:0] triple_high_plain;
  logic [15:0] triple_high_carry;
  logic [15:0] triple_high;

  assign triple_low        = {1'b0, ceil_q[15:0]} + {1'b0, ceil_q[14:0], 1'b0};
  assign triple_high_plain = {1'b0, ceil_q[30:16]} + ceil_q[30:15];
  assign triple_high_carry = {1'b0, ceil_q[30:16]} + ceil_q[30:15] + 16'd1;
  assign triple_high       = triple_low[16] ? triple_high_carry : triple_high_plain;

  always_ff @(posedge clk_i) begin
    if (step_q == StepScale) begin
      ceil_q <= (NsW + 1)'(period_q) + (NsW + 1)'(frac_q);
      den_q  <= DenW'(tick_length) * DenW'(CoreNs);
    end else if (step_q == StepNumerator) begin
      num_q <= {triple_high, triple_low[15:0], 2'b00};
      rem_q <= '0;
    end else if (step_q >= StepDivide && step_q < StepRound) begin
      num_q <= {num_q[NumW-2:0], fits};
      rem_q <= fits ? {high_sum[HighW-2:0], low_sum[LowW-1:0]} : trial[DenW-1:0];
    end
  end

  // Round up, then saturate at the largest timer delay
  assign round_up     = (rem_q != '0);
  assign over         = (num_q[NumW-1:TimerDelayW] != '0) || (&num_q[TimerDelayW-1:0] && round_up);
  assign rounded      = over ? '1 : num_q[TimerDelayW-1:0] + TimerDelayW'(round_up);

  assign slot_ticks_o = ticks_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT(a_step_range, step_q <= StepRound, clk_i, rst_n_i)
  `BPDC_ASSERT(a_rem_below, step_q > StepDivide && step_q <= StepRound |-> rem_q < den_q, clk_i,
               rst_n_i)
  `BPDC_ASSERT_KNOWN(a_ticks_known, {step_q, ticks_q}, clk_i, rst_n_i)
  `BPDC_COVER(c_saturate, step_q == StepRound && over, clk_i, rst_n_i)
  `BPDC_COVER(c_restart, changed && step_q != StepIdle, clk_i, rst_n_i)

endmodule
