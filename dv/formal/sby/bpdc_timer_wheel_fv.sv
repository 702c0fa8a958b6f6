// =============================================================================
// bpdc_timer_wheel_fv.sv : slot close order proof wrapper
// =============================================================================

module bpdc_timer_wheel_fv
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 4
) (
    input logic           clk_i,
    input logic           rst_n_i,
    input logic [16:0]    phc_offset_i,
    input logic           close_ready_i
);

  // ===========================================================================
  // Configuration
  // ===========================================================================

  // A short base period (L = 5,000 ns, R = 10, P = 500 ns) and offsets of
  // tens of ns let closes follow each other within a few cycles. The
  // registers are tied rather than assumed, so products of constants fold.
  localparam int unsigned BaseNs     = 5_000;
  localparam int unsigned Rate       = 10;
  localparam int unsigned PeriodNs   = BaseNs / Rate;
  localparam int unsigned DeadlineNs = 20;
  localparam int unsigned HorizonNs  = 100;

  bpdc_cfg_glb_t  cfg_glb;
  bpdc_cfg_slot_t cfg_slot;
  bpdc_cfg_tmr_t  cfg_tmr;
  bpdc_phc_t      phc;

  always_comb begin
    cfg_glb              = '0;
    cfg_glb.align_en     = 1'b1;
    cfg_slot             = '0;
    cfg_slot.rate        = 8'(Rate);
    cfg_slot.base_ns     = NsW'(BaseNs);
    cfg_slot.recip       = 32'((64'd1 << 44) / BaseNs);
    cfg_slot.period_ns   = NsW'(PeriodNs);
    cfg_slot.deadline_ns = NsW'(DeadlineNs);
    cfg_slot.horizon_ns  = NsW'(HorizonNs);
    cfg_slot.future_ns   = NsW'(PeriodNs);
    cfg_tmr              = '0;
    cfg_tmr.tick_div     = 16'd1;
  end

  // The PHC is free in a window of 2^17 ns that spans the start of second 2,
  // so every cycle may step it forward or backward by up to eight ring
  // spans, and the trackers carry into the next second
  localparam int unsigned WindowStartNs = NsPerSec - (1 << 16);

  logic [NsW:0] window_ns;

  assign window_ns = (NsW + 1)'(WindowStartNs) + (NsW + 1)'(phc_offset_i);
  assign phc.sec   = (window_ns >= (NsW + 1)'(NsPerSec)) ? SecW'(2) : SecW'(1);
  assign phc.ns    = (window_ns >= (NsW + 1)'(NsPerSec)) ? NsW'(window_ns - (NsW + 1)'(NsPerSec))
                                                         : window_ns[NsW-1:0];
  assign phc.frac  = '0;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic          close_valid;
  bpdc_close_t   close;
  logic          rt_deadline;
  logic [23:0]   rt_slack_ns;
  logic          rx_tmr_arm_ready;
  logic          rx_tmr_exp_valid;
  bpdc_tmr_exp_t rx_tmr_exp;
  logic          tx_tmr_arm_ready;
  logic          tx_tmr_exp_valid;
  bpdc_tmr_exp_t tx_tmr_exp;

  // The transport timers share nothing with the close path, so they stay idle
  bpdc_timer_wheel #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_n_i           (rst_n_i),
      .cfg_glb_i         (cfg_glb),
      .cfg_slot_i        (cfg_slot),
      .cfg_tmr_i         (cfg_tmr),
      .phc_i             (phc),
      .close_valid_o     (close_valid),
      .close_ready_i     (close_ready_i),
      .close_o           (close),
      .rt_deadline_o     (rt_deadline),
      .rt_slack_ns_o     (rt_slack_ns),
      .rx_tmr_arm_valid_i(1'b0),
      .rx_tmr_arm_ready_o(rx_tmr_arm_ready),
      .rx_tmr_arm_i      ('0),
      .rx_tmr_exp_valid_o(rx_tmr_exp_valid),
      .rx_tmr_exp_ready_i(1'b1),
      .rx_tmr_exp_o      (rx_tmr_exp),
      .tx_tmr_arm_valid_i(1'b0),
      .tx_tmr_arm_ready_o(tx_tmr_arm_ready),
      .tx_tmr_arm_i      ('0),
      .tx_tmr_exp_valid_o(tx_tmr_exp_valid),
      .tx_tmr_exp_ready_i(1'b1),
      .tx_tmr_exp_o      (tx_tmr_exp)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Hold the PHC until the start search has sampled it (cycle 41). With a
  // free sample the mapper's products stall the solver near the first close.
  localparam int unsigned StartOffsetNs = 1 << 15;
  localparam int unsigned HoldCycles    = 56;

  logic       started_q = 1'b0;
  logic [5:0] hold_q = '0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    if (hold_q != 6'(HoldCycles)) begin
      hold_q <= hold_q + 6'd1;
    end
  end

  always_comb begin
    assume (rst_n_i == started_q);
    if (hold_q != 6'(HoldCycles)) begin
      assume (phc_offset_i == 17'(StartOffsetNs));
    end
  end

  // ===========================================================================
  // PHC steps
  // ===========================================================================

  logic [17:0] now_q;
  logic        step_back;
  logic        step_forward;

  assign step_back    = 18'(phc_offset_i) < now_q;
  assign step_forward = 18'(phc_offset_i) > now_q + 18'(PeriodNs);

  always_ff @(posedge clk_i) begin
    now_q <= 18'(phc_offset_i);
  end

  // ===========================================================================
  // Closes of each kind
  // ===========================================================================

  logic [1:0]               seen_q;
  logic [1:0][SecW+NsW-1:0] last_q;
  logic [1:0]               back_q;
  logic [1:0]               forward_q;
  logic                     taken;
  logic                     kind;
  logic [SecW+NsW-1:0]      slot_time;

  assign taken     = close_valid && close_ready_i;
  assign kind      = close.settled;
  assign slot_time = {SecW'(close.slot.sec), close.slot.ns};

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      seen_q    <= '0;
      back_q    <= '0;
      forward_q <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (taken && kind == 1'(k)) begin
          back_q[k]    <= 1'b0;
          forward_q[k] <= 1'b0;
        end else begin
          back_q[k]    <= back_q[k] || (started_q && step_back);
          forward_q[k] <= forward_q[k] || (started_q && step_forward);
        end
      end
      if (taken) begin
        seen_q[kind] <= 1'b1;
        last_q[kind] <= slot_time;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_n_i && taken && seen_q[kind]) begin
      a_close_order : assert (slot_time > last_q[kind]);
    end
  end

  // The bounded proof is empty unless a second close of each kind, after a
  // backward and a forward PHC step, fits in its depth
  always_comb begin
    if (rst_n_i) begin
      c_rt_back    : cover (taken && !kind && seen_q[0] && back_q[0]);
      c_rt_forward : cover (taken && !kind && seen_q[0] && forward_q[0]);
      c_st_back    : cover (taken && kind && seen_q[1] && back_q[1]);
      c_st_forward : cover (taken && kind && seen_q[1] && forward_q[1]);
    end
  end

endmodule
