// =============================================================================
// bpdc_crypto_harness.svh : crypto unit, clock, watchdog and checks
// =============================================================================

// Included inside a testbench module that imports bpdc_pkg and sets
// NUM_STREAMS and MaxCycles.

  logic                           clk;
  logic                           rst_n;
  bpdc_cfg_glb_t                  cfg_glb;
  bpdc_cfg_dest_t   [NumDest-1:0] cfg_dest;
  logic                           key_wr_valid;
  bpdc_key_wr_t                   key_wr;
  logic                           tp_valid;
  bpdc_tp_beat_t                  tp_beat;
  bpdc_peer_t                     tp_peer;
  logic                           rxd_valid;
  logic                           rxd_ready;
  bpdc_rx_pkt_t                   rxd_pkt;
  logic                           verdict_valid;
  bpdc_rx_verdict_t               verdict;
  logic                           rec_wr_valid;
  logic                           rec_wr_ready;
  bpdc_rec_wr_t                   rec_wr;
  logic                           rxc_valid;
  logic                           rxc_ready;
  bpdc_rx_pkt_t                   rxc_pkt;
  logic                           seal_in_valid;
  logic                           seal_in_ready;
  bpdc_seal_beat_t                seal_in_beat;
  bpdc_seal_ctx_t                 seal_in_ctx;
  logic                           seal_out_valid;
  logic                           seal_out_ready;
  bpdc_seal_beat_t                seal_out_beat;
  logic             [ NumCnt-1:0] cnt_evt;
  logic                           key_busy;
  logic                           seal_out_fail;
  logic                           ctl_seal_valid;
  logic                           ctl_seal_ready;
  bpdc_thdr_t                     ctl_seal_hdr;
  bpdc_seal_ctx_t                 ctl_seal_ctx;
  logic                           ctl_tag_valid;
  logic                           ctl_tag_ready;
  logic             [      127:0] ctl_tag;
  logic                           ctl_tag_fail;

  bpdc_crypto #(
      .NUM_STREAMS(NUM_STREAMS)
  ) dut (
      .clk_i           (clk),
      .rst_n_i         (rst_n),
      .cfg_glb_i       (cfg_glb),
      .cfg_dest_i      (cfg_dest),
      .key_wr_valid_i  (key_wr_valid),
      .key_wr_i        (key_wr),
      .key_busy_o      (key_busy),
      .tp_valid_i      (tp_valid),
      .tp_beat_i       (tp_beat),
      .tp_peer_i       (tp_peer),
      .rxd_valid_o     (rxd_valid),
      .rxd_ready_i     (rxd_ready),
      .rxd_pkt_o       (rxd_pkt),
      .verdict_valid_i (verdict_valid),
      .verdict_i       (verdict),
      .rec_wr_valid_o  (rec_wr_valid),
      .rec_wr_ready_i  (rec_wr_ready),
      .rec_wr_o        (rec_wr),
      .rxc_valid_o     (rxc_valid),
      .rxc_ready_i     (rxc_ready),
      .rxc_pkt_o       (rxc_pkt),
      .seal_in_valid_i (seal_in_valid),
      .seal_in_ready_o (seal_in_ready),
      .seal_in_beat_i  (seal_in_beat),
      .seal_in_ctx_i   (seal_in_ctx),
      .seal_out_valid_o(seal_out_valid),
      .seal_out_ready_i(seal_out_ready),
      .seal_out_beat_o (seal_out_beat),
      .seal_out_fail_o (seal_out_fail),
      .ctl_seal_valid_i(ctl_seal_valid),
      .ctl_seal_ready_o(ctl_seal_ready),
      .ctl_seal_hdr_i  (ctl_seal_hdr),
      .ctl_seal_ctx_i  (ctl_seal_ctx),
      .ctl_tag_valid_o (ctl_tag_valid),
      .ctl_tag_ready_i (ctl_tag_ready),
      .ctl_tag_o       (ctl_tag),
      .ctl_tag_fail_o  (ctl_tag_fail),
      .cnt_evt_o       (cnt_evt)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int unsigned cycle;
  int unsigned passed;
  int unsigned failed;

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
      $error("cycle %0d: %s", cycle, what);
    end
  endtask
