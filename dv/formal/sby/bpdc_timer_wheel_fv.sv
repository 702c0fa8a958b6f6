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
    input bpdc_cfg_glb_t  cfg_glb_i,
    input bpdc_cfg_slot_t cfg_slot_i,
    input bpdc_cfg_tmr_t  cfg_tmr_i,
    input bpdc_phc_t      phc_i,
    input logic           close_ready_i,
    input logic           rx_tmr_arm_valid_i,
    input bpdc_tmr_arm_t  rx_tmr_arm_i,
    input logic           rx_tmr_exp_ready_i,
    input logic           tx_tmr_arm_valid_i,
    input bpdc_tmr_arm_t  tx_tmr_arm_i,
    input logic           tx_tmr_exp_ready_i
);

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

  bpdc_timer_wheel #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_n_i           (rst_n_i),
      .cfg_glb_i         (cfg_glb_i),
      .cfg_slot_i        (cfg_slot_i),
      .cfg_tmr_i         (cfg_tmr_i),
      .phc_i             (phc_i),
      .close_valid_o     (close_valid),
      .close_ready_i     (close_ready_i),
      .close_o           (close),
      .rt_deadline_o     (rt_deadline),
      .rt_slack_ns_o     (rt_slack_ns),
      .rx_tmr_arm_valid_i(rx_tmr_arm_valid_i),
      .rx_tmr_arm_ready_o(rx_tmr_arm_ready),
      .rx_tmr_arm_i      (rx_tmr_arm_i),
      .rx_tmr_exp_valid_o(rx_tmr_exp_valid),
      .rx_tmr_exp_ready_i(rx_tmr_exp_ready_i),
      .rx_tmr_exp_o      (rx_tmr_exp),
      .tx_tmr_arm_valid_i(tx_tmr_arm_valid_i),
      .tx_tmr_arm_ready_o(tx_tmr_arm_ready),
      .tx_tmr_arm_i      (tx_tmr_arm_i),
      .tx_tmr_exp_valid_o(tx_tmr_exp_valid),
      .tx_tmr_exp_ready_i(tx_tmr_exp_ready_i),
      .tx_tmr_exp_o      (tx_tmr_exp)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  // One reset at the start. The slot registers and the enable hold still,
  // because software writes them only while the aligner is disabled. The PHC
  // is free, so forward and backward steps are covered.
  logic           started_q = 1'b0;
  bpdc_cfg_glb_t  cfg_glb_q;
  bpdc_cfg_slot_t cfg_slot_q;

  always_ff @(posedge clk_i) begin
    started_q  <= 1'b1;
    cfg_glb_q  <= cfg_glb_i;
    cfg_slot_q <= cfg_slot_i;
  end

  always_comb begin
    assume (rst_n_i == started_q);
    assume (cfg_slot_i.period_ns != '0);
    assume (cfg_slot_i.rate >= 8'd10 && cfg_slot_i.rate <= 8'd240);
    assume (phc_i.ns < NsW'(NsPerSec));
    if (started_q) begin
      assume (cfg_glb_i == cfg_glb_q);
      assume (cfg_slot_i == cfg_slot_q);
    end
  end

  // ===========================================================================
  // Closes of each kind
  // ===========================================================================

  logic [1:0]      seen_q;
  logic [1:0][SecW+NsW-1:0] last_q;
  logic            taken;
  logic [SecW+NsW-1:0] slot_time;

  assign taken     = close_valid && close_ready_i;
  assign slot_time = {SecW'(close.slot.sec), close.slot.ns};

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      seen_q <= '0;
    end else if (taken) begin
      seen_q[close.settled] <= 1'b1;
      last_q[close.settled] <= slot_time;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_n_i && taken && seen_q[close.settled]) begin
      a_close_order : assert (slot_time > last_q[close.settled]);
    end
  end

  // The bounded proof is not empty only if two closes of one kind fit in it.
  always_comb begin
    if (rst_n_i) begin
      c_second_close : cover (taken && seen_q[close.settled]);
    end
  end

endmodule
