// =============================================================================
// bpdc_rx_transport_harness.svh : receive transport testbench harness
// =============================================================================

  // ===========================================================================
  // Harness
  // ===========================================================================

  logic                               clk;
  logic                               rst_n;
  bpdc_cfg_tmr_t                      cfg_tmr;
  logic             [TimerDelayW-1:0] slot_ticks;
  bpdc_cfg_epoch_t                    cfg_epoch;
  logic             [NUM_STREAMS-1:0] stream_en;
  logic                               stream_reset_valid;
  logic             [    StreamW-1:0] stream_reset;
  logic                               rxd_valid;
  logic                               rxd_ready;
  bpdc_rx_pkt_t                       rxd_pkt;
  logic                               verdict_valid;
  bpdc_rx_verdict_t                   verdict;
  logic                               resv_valid;
  logic             [  RecCountW-1:0] resv_count;
  logic                               resv_ok;
  logic                               tmr_arm_valid;
  logic                               tmr_arm_ready;
  bpdc_tmr_arm_t                      tmr_arm;
  logic                               tmr_exp_valid;
  logic                               tmr_exp_ready;
  bpdc_tmr_exp_t                      tmr_exp;
  logic                               ctl_valid;
  logic                               ctl_ready;
  bpdc_ctl_pkt_t                      ctl_pkt;
  logic             [     NumCnt-1:0] cnt_evt;

  bpdc_rx_transport #(
      .NUM_STREAMS(NUM_STREAMS),
      .WINDOW     (WINDOW)
  ) dut (
      .clk_i               (clk),
      .rst_n_i             (rst_n),
      .cfg_tmr_i           (cfg_tmr),
      .slot_ticks_i        (slot_ticks),
      .cfg_epoch_i         (cfg_epoch),
      .stream_en_i         (stream_en),
      .stream_tx_phase_i   ('0),
      .clear_en_i          (1'b1),
      .stream_reset_valid_i(stream_reset_valid),
      .stream_reset_i      (stream_reset),
      .rxd_valid_i         (rxd_valid),
      .rxd_ready_o         (rxd_ready),
      .rxd_pkt_i           (rxd_pkt),
      .verdict_valid_o     (verdict_valid),
      .verdict_o           (verdict),
      .resv_valid_o        (resv_valid),
      .resv_count_o        (resv_count),
      .resv_ok_i           (resv_ok),
      .tmr_arm_valid_o     (tmr_arm_valid),
      .tmr_arm_ready_i     (tmr_arm_ready),
      .tmr_arm_o           (tmr_arm),
      .tmr_exp_valid_i     (tmr_exp_valid),
      .tmr_exp_ready_o     (tmr_exp_ready),
      .tmr_exp_i           (tmr_exp),
      .ctl_valid_o         (ctl_valid),
      .ctl_ready_i         (ctl_ready),
      .ctl_pkt_o           (ctl_pkt),
      .cnt_evt_o           (cnt_evt)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int unsigned cycle;
  int unsigned passed;
  int unsigned failed;
  string       current = "";

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $display("watchdog: no end after %0d cycles", MaxCycles);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s%s", cycle, (current == "") ? "" : {current, ": "}, what);
    end
  endtask
