// =============================================================================
// bpdc_tx_retx_timer.sv : retransmit timer arms, backoff and give-up
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_tx_retx_timer
  import bpdc_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n_i,
    /* verilator lint_on SYNCASYNCNET */

    input logic                   active_i,
    input logic [TimerDelayW-1:0] retx_timeout_i,
    input logic [            7:0] giveup_i,

    // Tail entry
    input logic tail_live_i,
    input logic tail_sent_i,
    input logic tail_move_i,
    input logic outstanding_i,

    output logic                   arm_valid_o,
    output logic                   arm_cancel_o,
    output logic [TimerDelayW-1:0] arm_delay_o,
    input  logic                   arm_ready_i,
    input  logic                   exp_i,

    output logic resend_o,
    output logic giveup_o
);

  localparam int unsigned MaxBackoff = 4;

  logic [                       7:0] tries_q;
  logic [                       2:0] backoff_q;
  logic                              timer_run_q;
  logic                              arm_pend_q;
  logic                              arm_cancel_q;
  logic [           TimerDelayW-1:0] arm_delay_q;
  logic                              exp_take;
  logic                              exp_due;
  logic                              exp_resend;
  logic                              exp_giveup;
  logic                              progress;
  logic [TimerDelayW+MaxBackoff-1:0] delay_wide;
  logic [           TimerDelayW-1:0] delay;

  assign exp_take = exp_i && !(arm_pend_q && !arm_cancel_q);
  assign exp_due = exp_take && outstanding_i && tail_live_i && tail_sent_i;
  assign exp_resend = exp_due && (tries_q < giveup_i);
  assign exp_giveup = exp_due && (tries_q >= giveup_i);
  assign progress = tail_move_i && tail_sent_i;

  assign delay_wide = {{MaxBackoff{1'b0}}, retx_timeout_i} << backoff_q;
  assign delay = (delay_wide[TimerDelayW+:MaxBackoff] != '0) ? '1 : delay_wide[TimerDelayW-1:0];

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      tries_q      <= '0;
      backoff_q    <= '0;
      timer_run_q  <= 1'b0;
      arm_pend_q   <= 1'b0;
      arm_cancel_q <= 1'b0;
      arm_delay_q  <= '0;
    end else begin
      if (arm_pend_q && arm_ready_i) begin
        arm_pend_q <= 1'b0;
      end

      if (exp_take) begin
        timer_run_q <= 1'b0;
      end

      if (progress || exp_giveup) begin
        tries_q   <= '0;
        backoff_q <= '0;
      end else if (exp_resend) begin
        tries_q <= tries_q + 8'd1;
        if (backoff_q < 3'(MaxBackoff)) begin
          backoff_q <= backoff_q + 3'd1;
        end
      end

      // A newer arm replaces one that has not been taken
      if (progress && outstanding_i && active_i) begin
        arm_pend_q   <= 1'b1;
        arm_cancel_q <= 1'b0;
        arm_delay_q  <= retx_timeout_i;
        timer_run_q  <= 1'b1;
      end else if (active_i && outstanding_i && !timer_run_q && !exp_take) begin
        arm_pend_q   <= 1'b1;
        arm_cancel_q <= 1'b0;
        arm_delay_q  <= delay;
        timer_run_q  <= 1'b1;
      end else if ((!active_i || !outstanding_i) && timer_run_q && !exp_take) begin
        arm_pend_q   <= 1'b1;
        arm_cancel_q <= 1'b1;
        arm_delay_q  <= '0;
        timer_run_q  <= 1'b0;
      end
    end
  end

  assign arm_valid_o  = arm_pend_q;
  assign arm_cancel_o = arm_cancel_q;
  assign arm_delay_o  = arm_delay_q;
  assign resend_o     = exp_resend;
  assign giveup_o     = exp_giveup;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_arm_known, arm_valid_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_backoff_bound, backoff_q <= 3'(MaxBackoff), clk_i, rst_n_i)
  `BPDC_ASSERT(a_cancel_no_delay, !(arm_pend_q && arm_cancel_q) || (arm_delay_q == '0), clk_i,
               rst_n_i)

endmodule
