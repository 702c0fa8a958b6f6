// =============================================================================
// bpdc_timer_wheel_bounce_tb.sv : close order across a short PHC step
// =============================================================================

module bpdc_timer_wheel_bounce_tb;
  import bpdc_pkg::*;

  localparam int unsigned WatchdogCycles = 400_000;
  localparam longint unsigned Billion = 64'd1_000_000_000;
  localparam longint unsigned BaseNs = 64'd1_000_000;
  localparam longint unsigned Rate = 64'd50;
  localparam longint unsigned PeriodNs = BaseNs / Rate;
  localparam longint unsigned StepNs = 64'd40 * PeriodNs;

  int unsigned passed;
  int unsigned failed;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  // ===========================================================================
  // Device under test
  // ===========================================================================

  bpdc_cfg_glb_t         cfg_glb;
  bpdc_cfg_slot_t        cfg_slot;
  bpdc_cfg_tmr_t         cfg_tmr;
  bpdc_phc_t             phc;
  logic                  close_valid;
  bpdc_close_t           close_evt;
  logic                  rt_deadline;
  logic           [23:0] rt_slack;
  logic                  rx_arm_ready;
  logic                  rx_exp_valid;
  bpdc_tmr_exp_t         rx_exp;
  logic                  tx_arm_ready;
  logic                  tx_exp_valid;
  bpdc_tmr_exp_t         tx_exp;

  bpdc_timer_wheel #(
      .NUM_STREAMS(4)
  ) u_dut (
      .clk_i             (clk),
      .rst_n_i           (rst_n),
      .cfg_glb_i         (cfg_glb),
      .cfg_slot_i        (cfg_slot),
      .cfg_tmr_i         (cfg_tmr),
      .phc_i             (phc),
      .close_valid_o     (close_valid),
      .close_ready_i     (1'b1),
      .close_o           (close_evt),
      .rt_deadline_o     (rt_deadline),
      .rt_slack_ns_o     (rt_slack),
      .rx_tmr_arm_valid_i(1'b0),
      .rx_tmr_arm_ready_o(rx_arm_ready),
      .rx_tmr_arm_i      ('0),
      .rx_tmr_exp_valid_o(rx_exp_valid),
      .rx_tmr_exp_ready_i(1'b1),
      .rx_tmr_exp_o      (rx_exp),
      .tx_tmr_arm_valid_i(1'b0),
      .tx_tmr_arm_ready_o(tx_arm_ready),
      .tx_tmr_arm_i      ('0),
      .tx_tmr_exp_valid_o(tx_exp_valid),
      .tx_tmr_exp_ready_i(1'b1),
      .tx_tmr_exp_o      (tx_exp)
  );

  // ===========================================================================
  // PHC
  // ===========================================================================

  longint unsigned now_ns;

  always @(negedge clk) begin
    phc.sec  = SecW'(now_ns / Billion);
    phc.ns   = NsW'(now_ns % Billion);
    phc.frac = '0;
    now_ns   = now_ns + 2;
  end

  // ===========================================================================
  // Close order of each kind
  // ===========================================================================

  longint unsigned last_slot[2];
  bit              seen     [2];
  int unsigned     closes   [2];

  always @(posedge clk) begin
    if (rst_n && close_valid) begin
      longint unsigned slot_ns;
      bit              kind;
      kind    = close_evt.settled;
      slot_ns = longint'(close_evt.slot.sec) * Billion + longint'(close_evt.slot.ns);
      if (seen[kind]) begin
        check(slot_ns > last_slot[kind], $sformatf(
              "%s close of slot %0d ns after slot %0d ns",
              kind ? "settled" : "rt",
              slot_ns,
              last_slot[kind]
              ));
      end
      seen[kind]      = 1'b1;
      last_slot[kind] = slot_ns;
      closes[kind]++;
    end
  end

  // ===========================================================================
  // Steps
  // ===========================================================================

  task automatic run_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // The PHC moves past the ring and comes back before the restart search
  // samples it, so the restart must not go back to slots already closed
  task automatic bounce(input int unsigned hold);
    @(posedge clk);
    now_ns = now_ns + StepNs;
    run_cycles(hold);
    now_ns = now_ns - StepNs;
    run_cycles(20_000);
  endtask

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

  initial begin
    passed               = 0;
    failed               = 0;
    seen                 = '{0, 0};
    closes               = '{0, 0};
    now_ns               = 64'd100_000 * Billion + 64'd123_456;
    cfg_glb              = '0;
    cfg_tmr              = '0;
    cfg_tmr.tick_div     = 16'd480;
    cfg_slot             = '0;
    cfg_slot.rate        = 8'(Rate);
    cfg_slot.base_ns     = NsW'(BaseNs);
    cfg_slot.recip       = 32'((64'd1 << 44) / BaseNs);
    cfg_slot.period_ns   = NsW'(PeriodNs);
    cfg_slot.deadline_ns = NsW'(5_000);
    cfg_slot.horizon_ns  = NsW'(45_000);
    cfg_slot.future_ns   = NsW'(PeriodNs);
    rst_n                = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    run_cycles(80);
    cfg_glb.align_en = 1'b1;
    run_cycles(40_000);

    for (int hold = 0; hold < 4; hold++) begin
      bounce(hold);
    end
    check(closes[0] >= 5 && closes[1] >= 5, $sformatf(
          "%0d rt and %0d settled closes", closes[0], closes[1]));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "failures");
    $finish;
  end

endmodule
