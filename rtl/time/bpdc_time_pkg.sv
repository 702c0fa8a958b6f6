// =============================================================================
// bpdc_time_pkg.sv : time unit internal types
// =============================================================================

package bpdc_time_pkg;
  import bpdc_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // Each constant serves some of the submodules, not all of them
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned PhcSumW = 32;
  localparam int unsigned SecLoW = 32;
  localparam int unsigned SecHiW = SecW - SecLoW;
  localparam int unsigned MacIncW = 32;
  localparam int unsigned ShadowFracW = 22;
  localparam int unsigned ShadowPosW = NsW + ShadowFracW;

  // 10^9 has the factor 2^9, so the low nine bits of the nanoseconds never
  // take part in the wrap
  localparam int unsigned NsLoW = 9;
  localparam int unsigned NsHiW = NsW - NsLoW;
  localparam int unsigned NsHiOpW = PhcSumW - NsLoW;
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // PHC command pipeline
  // ===========================================================================

  // Command with a negative offset already inverted
  typedef struct packed {
    logic                      valid;
    logic                      set;
    logic                      negate;
    logic signed [PhcSumW-1:0] ns;
    logic [SecW-1:0]           sec;
    logic [FracW-1:0]          frac;
  } cmd_early_t;

  typedef struct packed {
    logic                      valid;
    logic                      set;
    logic signed [PhcSumW-1:0] ns_minus;
    logic signed [PhcSumW-1:0] ns_zero;
    logic signed [PhcSumW-1:0] ns_plus;
    logic                      sec_carry;
    logic [SecW-1:0]           sec;
    logic [SecW-1:0]           sec_minus;
    logic [FracW-1:0]          frac;
  } cmd_late_t;

  typedef struct packed {
    logic            valid;
    logic            set;
    logic [NsW-1:0]  ns;
    logic [SecW-1:0] sec;
    logic [SecW-1:0] sec_minus;
  } wave_ns_t;

  typedef struct packed {
    logic             valid;
    logic             set;
    logic [NsHiW-1:0] ns_hi;
    logic [SecW-1:0]  sec;
    logic [SecW-1:0]  sec_minus;
  } wave_hi_t;

  // Seconds operand of the accumulator, or the value of a SET
  typedef struct packed {
    logic            valid;
    logic            set;
    logic [SecW-1:0] sec;
  } wave_sec_t;

  // ===========================================================================
  // Split adder
  // ===========================================================================

  // The upper half is added with and without a carry, and the carry of the
  // lower half picks one, so no carry runs through more than half the word.
  // Synthesis sizes the carry chain of a whole sum to its own estimate, which
  // leaves no room for the wires of placement.
  localparam int unsigned SplitW = 32;
  localparam int unsigned SplitLoW = SplitW / 2;
  localparam int unsigned SplitHiW = SplitW - SplitLoW;

  function automatic logic [SplitW:0] add_split_carry(
      input logic [SplitW-1:0] a, input logic [SplitW-1:0] b, input logic carry_in);
    logic [SplitLoW:0] low;
    logic [SplitHiW:0] high;
    logic [SplitHiW:0] high_carry;
    low        = {1'b0, a[SplitLoW-1:0]} + {1'b0, b[SplitLoW-1:0]} + (SplitLoW + 1)'(carry_in);
    high       = {1'b0, a[SplitW-1:SplitLoW]} + {1'b0, b[SplitW-1:SplitLoW]};
    high_carry = {1'b0, a[SplitW-1:SplitLoW]} + {1'b0, b[SplitW-1:SplitLoW]} + (SplitHiW + 1)'(1);
    return {low[SplitLoW] ? high_carry : high, low[SplitLoW-1:0]};
  endfunction

  function automatic logic [SplitW-1:0] add_split(input logic [SplitW-1:0] a,
                                                  input logic [SplitW-1:0] b, input logic carry_in);
    // The carry out is dropped
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SplitW:0] total;
    /* verilator lint_on UNUSEDSIGNAL */
    total = add_split_carry(a, b, carry_in);
    return total[SplitW-1:0];
  endfunction

  // ===========================================================================
  // Shadow counter
  // ===========================================================================

  // PHC snapshot with the MAC increment and the mean request delay, both in
  // 10.22 ns
  typedef struct packed {
    logic [SecW-1:0]       sec;
    logic [ShadowPosW-1:0] pos;
    logic [MacIncW-1:0]    mac_inc;
    logic [MacIncW-1:0]    comp;
  } snap_t;

  typedef enum logic [1:0] {
    SHADOW_IDLE,
    SHADOW_WAIT,
    SHADOW_DIFF,
    SHADOW_APPLY
  } shadow_state_e;

endpackage
