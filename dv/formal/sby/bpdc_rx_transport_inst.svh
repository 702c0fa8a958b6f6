// =============================================================================
// bpdc_rx_transport_inst.svh : receive transport under proof, shared instance
// =============================================================================

// The including wrapper drives cfg_tmr, slot_ticks, cfg_epoch,
// stream_tx_phase and clear_en, and has the parameters NUM_STREAMS and WINDOW and the inputs
// below as its own ports.

  logic                  rxd_ready;
  logic                  verdict_valid;
  bpdc_rx_verdict_t      verdict;
  logic                  resv_valid;
  logic [RecCountW-1:0]  resv_count;
  logic                  tmr_arm_valid;
  bpdc_tmr_arm_t         tmr_arm;
  logic                  tmr_exp_ready;
  logic                  ctl_valid;
  bpdc_ctl_pkt_t         ctl_pkt;
  logic [NumCnt-1:0]     cnt_evt;

  bpdc_rx_transport #(
      .NUM_STREAMS(NUM_STREAMS),
      .WINDOW     (WINDOW)
  ) u_dut (
      .clk_i               (clk_i),
      .rst_n_i             (rst_n_i),
      .cfg_tmr_i           (cfg_tmr),
      .slot_ticks_i        (slot_ticks),
      .cfg_epoch_i         (cfg_epoch),
      .stream_en_i         (stream_en_i),
      .stream_tx_phase_i   (stream_tx_phase),
      .clear_en_i          (clear_en),
      .stream_reset_valid_i(stream_reset_valid_i),
      .stream_reset_i      (stream_reset_i),
      .rxd_valid_i         (rxd_valid_i),
      .rxd_ready_o         (rxd_ready),
      .rxd_pkt_i           (rxd_pkt_i),
      .verdict_valid_o     (verdict_valid),
      .verdict_o           (verdict),
      .resv_valid_o        (resv_valid),
      .resv_count_o        (resv_count),
      .resv_ok_i           (resv_ok_i),
      .tmr_arm_valid_o     (tmr_arm_valid),
      .tmr_arm_ready_i     (tmr_arm_ready_i),
      .tmr_arm_o           (tmr_arm),
      .tmr_exp_valid_i     (tmr_exp_valid_i),
      .tmr_exp_ready_o     (tmr_exp_ready),
      .tmr_exp_i           (tmr_exp_i),
      .ctl_valid_o         (ctl_valid),
      .ctl_ready_i         (ctl_ready_i),
      .ctl_pkt_o           (ctl_pkt),
      .cnt_evt_o           (cnt_evt)
  );
