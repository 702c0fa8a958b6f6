// =============================================================================
// tb_tx_transport_model.sv : protocol model counterexamples as directed cases
// =============================================================================

`timescale 1ns / 1ps

module tb_tx_transport_model
  import bpdc_pkg::*;
#(
    parameter int unsigned WINDOW = 64
);

  localparam int unsigned WatchdogCycles = 5000;
  localparam logic [31:0] OldEpoch = 32'h0000_0010;
  localparam logic [31:0] NewEpoch = 32'h0000_0011;

  // ===========================================================================
  // Clock, reset and the unit
  // ===========================================================================

  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;
  bpdc_cfg_glb_t                 cfg_glb;
  bpdc_cfg_dest_t  [NumDest-1:0] cfg_dest;
  bpdc_cfg_epoch_t               cfg_epoch;
  bpdc_cfg_tmr_t                 cfg_tmr;
  logic                          epoch_wr;
  logic                          seq_req_valid;
  bpdc_seq_req_t                 seq_req;
  logic                          seq_gnt;
  bpdc_seq_rsp_t                 seq_rsp;
  logic                          rxc_valid;
  logic                          rxc_ready;
  bpdc_rx_pkt_t                  rxc_pkt;
  logic                          tmr_arm_valid;
  bpdc_tmr_arm_t                 tmr_arm;
  logic                          tmr_exp_ready;
  logic            [ NumCnt-1:0] cnt_evt;
  logic            [ NumIrq-1:0] irq_evt;

  always #1.0417 clk = ~clk;

  bpdc_tx_transport #(
      .WINDOW    (WINDOW),
      .RETX_BYTES(65536),
      .TX_ENTRIES(128)
  ) dut (
      .clk_i          (clk),
      .rst_n_i        (rst_n),
      .cfg_glb_i      (cfg_glb),
      .cfg_dest_i     (cfg_dest),
      .cfg_epoch_i    (cfg_epoch),
      .cfg_tmr_i      (cfg_tmr),
      .epoch_wr_i     (epoch_wr),
      .seq_req_valid_i(seq_req_valid),
      .seq_req_i      (seq_req),
      .seq_gnt_o      (seq_gnt),
      .seq_rsp_o      (seq_rsp),
      .rxc_valid_i    (rxc_valid),
      .rxc_ready_o    (rxc_ready),
      .rxc_pkt_i      (rxc_pkt),
      .tmr_arm_valid_o(tmr_arm_valid),
      .tmr_arm_ready_i(1'b1),
      .tmr_arm_o      (tmr_arm),
      .tmr_exp_valid_i(1'b0),
      .tmr_exp_ready_o(tmr_exp_ready),
      .tmr_exp_i      ('0),
      .cnt_evt_o      (cnt_evt),
      .irq_evt_o      (irq_evt)
  );

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  int    passed = 0;
  int    failed = 0;
  int    cycles = 0;
  int    replays = 0;
  int    events = 0;
  string current = "reset";

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("FAIL %s: %s", current, what);
    end
  endtask

  always @(posedge clk) begin
    cycles++;
    if (rst_n) begin
      replays += int'(cnt_evt[CNT_TT_CTL_REPLAY]);
      events += $countones(cnt_evt);
    end
    if (cycles > WatchdogCycles) begin
      $error("FAIL watchdog");
      $fatal(1, "%0d passed, %0d failed", passed, failed + 1);
    end
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  task automatic send_ctl(input int d, input logic [31:0] epoch, input logic [31:0] seq);
    @(negedge clk);
    rxc_valid           = 1'b1;
    rxc_pkt             = '0;
    rxc_pkt.hdr.version = ThdrVersion;
    rxc_pkt.hdr.ptype   = PTYPE_ACK;
    rxc_pkt.hdr.stream  = cfg_dest[d].settled_stream;
    rxc_pkt.hdr.epoch   = epoch;
    rxc_pkt.hdr.seq     = seq;
    rxc_pkt.peer        = cfg_dest[d].peer;
    @(posedge clk);
    #0.1;
    check(rxc_ready, "control packet taken");
    rxc_valid = 1'b0;
  endtask

  // The only event that a control packet can raise is the replay count, so
  // an event of any kind marks a rejection even when it lands on a wrong bit.
  task automatic expect_ctl(input int d, input logic [31:0] epoch, input logic [31:0] seq,
                            input bit reject, input string what);
    int prior_replays = replays;
    int prior_events = events;
    send_ctl(d, epoch, seq);
    repeat (4) @(posedge clk);
    check((events - prior_events) == int'(reject), $sformatf(
          "%s: %0s, expected %0s",
          what,
          (events - prior_events) != 0 ? "rejected" : "accepted",
          reject ? "rejected" : "accepted"
          ));
    check((replays - prior_replays) == int'(reject), $sformatf(
          "%s: %0d pulses of CNT_TT_CTL_REPLAY, expected %0d",
          what,
          replays - prior_replays,
          int'(reject)
          ));
  endtask

  // ===========================================================================
  // Model counterexamples
  // ===========================================================================

  // M3 control epoch first
  task automatic case_m3_control_epoch_first();
    current = "M3 control epoch first";
    expect_ctl(0, OldEpoch, 32'd5, 1'b0, "sequence 5 of the old epoch");
    expect_ctl(0, OldEpoch, 32'd6, 1'b0, "sequence 6 of the old epoch");
    expect_ctl(0, NewEpoch, 32'd0, 1'b0, "sequence 0 of the new epoch");
    expect_ctl(0, OldEpoch, 32'd6, 1'b1, "replay of sequence 6 of the old epoch");
    expect_ctl(0, NewEpoch, 32'd0, 1'b1, "replay of sequence 0 of the new epoch");
    expect_ctl(0, NewEpoch, 32'd1, 1'b0, "sequence 1 of the new epoch");
    check(tmr_arm_valid === 1'b0, "no retransmit timer touched");
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    seq_req_valid = 1'b0;
    seq_req       = '0;
    rxc_valid     = 1'b0;
    rxc_pkt       = '0;
    epoch_wr      = 1'b0;
    cfg_glb       = '0;
    cfg_glb.tx_en = 1'b1;
    cfg_tmr       = '0;
    cfg_epoch     = '0;
    cfg_dest      = '0;
    for (int d = 0; d < NumDest; d++) begin
      cfg_dest[d].enable         = 1'b1;
      cfg_dest[d].rt_en          = 1'b1;
      cfg_dest[d].settled_en     = 1'b1;
      cfg_dest[d].rt_stream      = 16'h0200 + 16'(2 * d);
      cfg_dest[d].settled_stream = 16'h0201 + 16'(2 * d);
    end
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    case_m3_control_epoch_first();

    repeat (5) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_tx_transport_model failed");
    $finish;
  end

endmodule
