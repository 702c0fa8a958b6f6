// =============================================================================
// bpdc_time_shadow.sv : MAC-domain shadow of the PHC
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_time_shadow
  import bpdc_pkg::*;
  import bpdc_time_pkg::*;
(
    input  logic         clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input  logic         rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    output logic         req_o,
    input  logic         snap_valid_i,
    input  snap_t        snap_i,
    output logic         snap_pop_o,
    output bpdc_tstamp_t time_o
);

  localparam int unsigned SumW = ShadowPosW + 2;
  localparam logic signed [SumW-1:0] Second = SumW'(NsPerSec) <<< ShadowFracW;

  localparam int unsigned TimerW = 6;
  localparam logic [TimerW-1:0] Interval = TimerW'(15);
  localparam logic [TimerW-1:0] Timeout = TimerW'(40);

  // ===========================================================================
  // Exchange sequence
  // ===========================================================================

  // Every Interval cycles the request pulses, the counter value of that cycle
  // is saved, and the PHC snapshot that comes back corrects the counter by
  // the difference. A response that arrives outside SHADOW_WAIT is stale (it
  // answers a request from before a reset or a timeout) and is discarded.
  shadow_state_e                  state_q;
  logic          [    TimerW-1:0] timer_q;
  logic                           req_q;
  logic          [      SecW-1:0] count_sec_q;
  logic          [ShadowPosW-1:0] count_pos_q;
  logic          [ShadowPosW-1:0] count_pos_d1_q;
  logic          [      SecW-1:0] saved_sec_q;
  logic          [ShadowPosW-1:0] saved_pos_q;
  logic signed   [      SumW-1:0] diff_pos_q;
  logic          [      SecW-1:0] diff_sec_q;
  logic          [   MacIncW-1:0] new_inc_q;
  logic signed   [      SumW-1:0] corr_pos_q;
  logic          [      SecW-1:0] corr_sec_q;
  logic          [   MacIncW-1:0] inc_q;

  assign snap_pop_o = snap_valid_i;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q <= SHADOW_IDLE;
      timer_q <= '0;
      req_q   <= 1'b0;
      inc_q   <= '0;
    end else begin
      req_q <= 1'b0;
      case (state_q)
        SHADOW_IDLE: begin
          timer_q <= timer_q + TimerW'(1);
          if (timer_q == Interval) begin
            req_q   <= 1'b1;
            timer_q <= '0;
            state_q <= SHADOW_WAIT;
          end
        end
        SHADOW_WAIT: begin
          timer_q <= timer_q + TimerW'(1);
          if (snap_valid_i) begin
            state_q <= SHADOW_DIFF;
          end else if (timer_q == Timeout) begin
            timer_q <= '0;
            state_q <= SHADOW_IDLE;
          end
        end
        SHADOW_DIFF: begin
          state_q <= SHADOW_APPLY;
        end
        default: begin
          inc_q   <= new_inc_q;
          timer_q <= '0;
          state_q <= SHADOW_IDLE;
        end
      endcase
    end
  end

  // ===========================================================================
  // Error against the snapshot
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (req_q) begin
      saved_sec_q <= count_sec_q;
      saved_pos_q <= count_pos_d1_q;
    end

    if (state_q == SHADOW_WAIT && snap_valid_i) begin
      diff_pos_q <= SumW'(snap_i.pos) - SumW'(snap_i.comp) - SumW'(saved_pos_q);
      diff_sec_q <= snap_i.sec - saved_sec_q;
      new_inc_q  <= snap_i.mac_inc;
    end

    // Bring the nanosecond part into [-10^9, 0) as the counter update expects
    if (state_q == SHADOW_DIFF) begin
      if (!diff_pos_q[SumW-1]) begin
        corr_pos_q <= diff_pos_q - Second;
        corr_sec_q <= diff_sec_q + SecW'(1);
      end else if (diff_pos_q < -Second) begin
        corr_pos_q <= diff_pos_q + Second;
        corr_sec_q <= diff_sec_q - SecW'(1);
      end else begin
        corr_pos_q <= diff_pos_q;
        corr_sec_q <= diff_sec_q;
      end
    end
  end

  // ===========================================================================
  // Step operands
  // ===========================================================================

  // The step of the next cycle and its versions one second lower and higher
  // are registered a cycle ahead, so the counter update needs only parallel
  // adders and a select. The corrected step is loaded in SHADOW_APPLY and
  // the plain increment in every other cycle.
  logic signed [SumW-1:0] step_zero_q;
  logic signed [SumW-1:0] step_minus_q;
  logic signed [SumW-1:0] step_plus_q;
  logic        [SecW-1:0] step_sec_zero_q;
  logic        [SecW-1:0] step_sec_up_q;
  logic        [SecW-1:0] step_sec_down_q;
  logic signed [SumW-1:0] apply_pos;

  assign apply_pos = corr_pos_q + SumW'(new_inc_q);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      step_zero_q     <= '0;
      step_minus_q    <= -Second;
      step_plus_q     <= Second;
      step_sec_zero_q <= '0;
      step_sec_up_q   <= SecW'(1);
      step_sec_down_q <= '1;
    end else if (state_q == SHADOW_APPLY) begin
      step_zero_q     <= apply_pos;
      step_minus_q    <= apply_pos - Second;
      step_plus_q     <= apply_pos + Second;
      step_sec_zero_q <= corr_sec_q;
      step_sec_up_q   <= corr_sec_q + SecW'(1);
      step_sec_down_q <= corr_sec_q - SecW'(1);
    end else begin
      step_zero_q     <= SumW'(inc_q);
      step_minus_q    <= SumW'(inc_q) - Second;
      step_plus_q     <= SumW'(inc_q) + Second;
      step_sec_zero_q <= '0;
      step_sec_up_q   <= SecW'(1);
      step_sec_down_q <= '1;
    end
  end

  // ===========================================================================
  // Counter
  // ===========================================================================

  // The position is updated first and the seconds a cycle later, from the
  // registered seconds step, so each cycle holds one adder. The position is
  // delayed by a cycle to show one instant, and since the saved value is
  // taken from the same output, the corrections absorb that delay.
  logic signed [SumW-1:0] sum_zero;
  logic signed [SumW-1:0] sum_minus;
  // Only the low bits of the selected sum are kept, since it lies in [0, 10^9)
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [SumW-1:0] sum_plus;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [SecW-1:0] sec_step_q;

  assign sum_zero  = SumW'(count_pos_q) + step_zero_q;
  assign sum_minus = SumW'(count_pos_q) + step_minus_q;
  assign sum_plus  = SumW'(count_pos_q) + step_plus_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      count_pos_q    <= '0;
      sec_step_q     <= '0;
      count_sec_q    <= '0;
      count_pos_d1_q <= '0;
    end else begin
      if (!sum_minus[SumW-1]) begin
        count_pos_q <= sum_minus[ShadowPosW-1:0];
        sec_step_q  <= step_sec_up_q;
      end else if (!sum_zero[SumW-1]) begin
        count_pos_q <= sum_zero[ShadowPosW-1:0];
        sec_step_q  <= step_sec_zero_q;
      end else begin
        count_pos_q <= sum_plus[ShadowPosW-1:0];
        sec_step_q  <= step_sec_down_q;
      end

      count_sec_q    <= count_sec_q + sec_step_q;
      count_pos_d1_q <= count_pos_q;
    end
  end

  assign req_o      = req_q;
  assign time_o.sec = count_sec_q;
  assign time_o.ns  = count_pos_d1_q[ShadowPosW-1:ShadowFracW];

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_time_known, {req_o, snap_pop_o, time_o}, clk_i, rst_n_i)
  `BPDC_ASSERT(a_ns_range, time_o.ns < NsW'(NsPerSec), clk_i, rst_n_i)
  `BPDC_COVER(c_apply, state_q == SHADOW_APPLY, clk_i, rst_n_i)
  `BPDC_COVER(c_timeout, state_q == SHADOW_WAIT && timer_q == Timeout, clk_i, rst_n_i)

endmodule
