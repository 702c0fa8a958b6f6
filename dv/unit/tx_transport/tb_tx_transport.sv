// =============================================================================
// tb_tx_transport.sv : unit testbench of the transmit transport
// =============================================================================

`timescale 1ns / 1ps

module tb_tx_transport
  import bpdc_pkg::*;
#(
    parameter int unsigned WINDOW = 64
);

  localparam logic [31:0] Limit = 32'h8000_0000 - WINDOW;
  localparam logic [31:0] Warn = 32'h4000_0000;
  localparam int unsigned WatchdogCycles = 200_000;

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

  int passed = 0;
  int failed = 0;
  int limit_stops = 0;
  int epoch_irqs = 0;
  int ctl_rejects = 0;
  int cycles = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("FAIL %s", what);
    end
  endtask

  always @(posedge clk) begin
    cycles++;
    if (rst_n) begin
      limit_stops += int'(cnt_evt[CNT_TT_LIMIT_STOP]);
      ctl_rejects += int'(cnt_evt[CNT_TT_CTL_REPLAY]);
      if (cnt_evt[CNT_RXT_CTL_REPLAY] !== 1'b0) begin
        failed++;
        $error("FAIL receive transport replay counter pulsed");
      end
      epoch_irqs += int'(irq_evt[IRQ_EPOCH_LIMIT]);
      if (tmr_arm_valid !== 1'b0) begin
        failed++;
        $error("FAIL timer arm while idle");
      end
    end
    if (cycles > WatchdogCycles) begin
      $error("FAIL watchdog");
      $fatal(1, "%0d passed, %0d failed", passed, failed + 1);
    end
  end

  // Reference of the sequence counters, written from the rules
  logic [NumDest-1:0][1:0][31:0] ref_seq;

  // ===========================================================================
  // Drivers
  // ===========================================================================

  task automatic idle_inputs();
    seq_req_valid = 1'b0;
    seq_req       = '0;
    rxc_valid     = 1'b0;
    rxc_pkt       = '0;
    epoch_wr      = 1'b0;
  endtask

  // One request held for a cycle; returns whether it was granted
  task automatic request(input int d, input bit settled, output bit granted,
                         output bpdc_seq_rsp_t rsp);
    @(negedge clk);
    seq_req_valid   = 1'b1;
    seq_req.dest    = DestW'(d);
    seq_req.settled = settled;
    #0.5;
    granted = seq_gnt;
    rsp     = seq_rsp;
    @(posedge clk);
    #0.1;
    seq_req_valid = 1'b0;
  endtask

  task automatic expect_grant(input int d, input bit settled);
    bit                   granted;
    bpdc_seq_rsp_t        rsp;
    logic          [15:0] stream;
    request(d, settled, granted, rsp);
    stream = settled ? cfg_dest[d].settled_stream : cfg_dest[d].rt_stream;
    check(granted, $sformatf("grant d%0d s%0d", d, settled));
    check(rsp.stream == stream, $sformatf("stream d%0d s%0d", d, settled));
    check(rsp.epoch == cfg_epoch.epoch, "epoch in response");
    check(rsp.seq == ref_seq[d][settled], $sformatf(
          "seq d%0d s%0d got %0h want %0h", d, settled, rsp.seq, ref_seq[d][settled]));
    ref_seq[d][settled]++;
  endtask

  task automatic expect_no_grant(input int d, input bit settled, input string why);
    bit            granted;
    bpdc_seq_rsp_t rsp;
    request(d, settled, granted, rsp);
    check(!granted, why);
  endtask

  task automatic write_epoch(input logic [31:0] value);
    @(negedge clk);
    cfg_epoch.epoch       = value;
    cfg_epoch.epoch_valid = 1'b1;
    epoch_wr              = 1'b1;
    seq_req_valid         = 1'b1;
    seq_req               = '0;
    #0.5;
    check(!seq_gnt, "no grant in the epoch write cycle");
    @(posedge clk);
    #0.1;
    epoch_wr      = 1'b0;
    seq_req_valid = 1'b0;
    ref_seq       = '0;
  endtask

  // Writes a counter value into the unit, as if that many packets had gone
  task automatic deposit(input int d, input bit settled, input logic [31:0] value);
    @(negedge clk);
    dut.next_seq_q[d][settled] = value;
    ref_seq[d][settled]        = value;
  endtask

  task automatic send_ctl(input int d, input bpdc_ptype_e ptype, input logic [15:0] stream,
                          input logic [31:0] epoch, input logic [31:0] seq);
    @(negedge clk);
    rxc_valid           = 1'b1;
    rxc_pkt             = '0;
    rxc_pkt.hdr.version = ThdrVersion;
    rxc_pkt.hdr.ptype   = ptype;
    rxc_pkt.hdr.stream  = stream;
    rxc_pkt.hdr.epoch   = epoch;
    rxc_pkt.hdr.seq     = seq;
    rxc_pkt.peer        = cfg_dest[d].peer;
    @(posedge clk);
    #0.1;
    check(rxc_ready, "control packet accepted");
    rxc_valid = 1'b0;
  endtask

  // ===========================================================================
  // Control replay reference
  // ===========================================================================

  bit          peer_sync [NumDest];
  logic [31:0] peer_epoch[NumDest];
  logic [31:0] peer_seq  [NumDest];

  function automatic bit newer(input logic [31:0] a, input logic [31:0] b);
    logic [31:0] diff = a - b;
    return diff != 0 && diff < 32'h8000_0000;
  endfunction

  // Returns 1 when the model rejects the packet
  function automatic bit model_ctl(input int d, input logic [31:0] epoch, input logic [31:0] seq);
    if (!peer_sync[d] || newer(epoch, peer_epoch[d])) begin
      peer_sync[d]  = 1'b1;
      peer_epoch[d] = epoch;
      peer_seq[d]   = seq;
      return 1'b0;
    end
    if (epoch != peer_epoch[d]) return 1'b1;
    if (!newer(seq, peer_seq[d])) return 1'b1;
    peer_seq[d] = seq;
    return 1'b0;
  endfunction

  task automatic ctl_case(input int d, input logic [31:0] epoch, input logic [31:0] seq,
                          input string what);
    int prior;
    bit want_reject;
    want_reject = model_ctl(d, epoch, seq);
    prior       = ctl_rejects;
    send_ctl(d, (seq[0] ? PTYPE_NAK : PTYPE_ACK), cfg_dest[d].settled_stream, epoch, seq);
    repeat (3) @(posedge clk);
    check((ctl_rejects - prior) == int'(want_reject), $sformatf(
          "%s: reject %0d want %0d", what, ctl_rejects - prior, want_reject));
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    bit            granted;
    bpdc_seq_rsp_t rsp;
    int            stops;
    int            irqs;
    int            prior;

    idle_inputs();
    cfg_glb       = '0;
    cfg_glb.tx_en = 1'b1;
    cfg_tmr       = '0;
    cfg_epoch     = '0;
    cfg_dest      = '0;
    for (int d = 0; d < NumDest; d++) begin
      cfg_dest[d].enable         = 1'b1;
      cfg_dest[d].rt_en          = 1'b1;
      cfg_dest[d].settled_en     = 1'b1;
      cfg_dest[d].rt_stream      = 16'h0100 + 16'(2 * d);
      cfg_dest[d].settled_stream = 16'h0101 + 16'(2 * d);
    end
    ref_seq       = '0;

    // Reset, with a request and a control packet pending through it
    seq_req_valid = 1'b1;
    rxc_valid     = 1'b1;
    repeat (4) @(posedge clk);
    check(!seq_gnt && !rxc_ready, "nothing accepted in reset");
    @(negedge clk);
    rst_n = 1'b1;
    #0.5;
    check(!rxc_ready, "control not accepted before the first clock");
    idle_inputs();

    // No grant prior the epoch is written
    expect_no_grant(0, 1'b0, "no grant before the epoch");
    expect_no_grant(1, 1'b1, "no grant before the epoch, settled");

    // Allocation per destination and kind
    write_epoch(32'h1234_5678);
    for (int i = 0; i < 40; i++) begin
      expect_grant(i % 2, 1'(i % 3 == 0));
    end
    for (int i = 0; i < 5; i++) begin
      expect_grant(1, 1'b1);
    end

    // Transmit disabled
    @(negedge clk);
    cfg_glb.tx_en = 1'b0;
    expect_no_grant(0, 1'b0, "no grant with tx_en low");
    @(negedge clk);
    cfg_glb.tx_en = 1'b1;
    expect_grant(0, 1'b0);

    // Restart at an epoch write
    write_epoch(32'h1234_5679);
    expect_grant(0, 1'b0);
    expect_grant(0, 1'b1);
    expect_grant(1, 1'b0);
    expect_grant(1, 1'b1);

    // Early warning at 2^30 packets
    deposit(1, 1'b0, Warn - 2);
    irqs  = epoch_irqs;
    stops = limit_stops;
    expect_grant(1, 1'b0);
    @(posedge clk);
    check(epoch_irqs == irqs, "no warning below 2^30");
    expect_grant(1, 1'b0);
    @(posedge clk);
    check(epoch_irqs == irqs + 1, "warning at 2^30 packets");
    check(limit_stops == stops, "no stop at the warning");
    expect_grant(1, 1'b0);
    expect_grant(0, 1'b0);

    // Stop at 2^31 - WINDOW packets on one stream stops every stream
    deposit(0, 1'b1, Limit - 2);
    irqs = epoch_irqs;
    expect_grant(0, 1'b1);
    expect_grant(0, 1'b1);
    @(posedge clk);
    check(limit_stops == stops + 1, "limit stop counted once");
    check(epoch_irqs == irqs + 1, "limit interrupt");
    expect_no_grant(0, 1'b1, "stopped stream");
    expect_no_grant(0, 1'b0, "stopped, other stream");
    expect_no_grant(1, 1'b1, "stopped, other destination");
    repeat (10) @(posedge clk);
    expect_no_grant(1, 1'b0, "still stopped");
    write_epoch(32'h2000_0000);
    expect_grant(0, 1'b1);
    expect_grant(1, 1'b0);
    check(limit_stops == stops + 1, "no further stop");

    // Control replay rule
    ctl_case(0, 32'h9000_0000, 32'h8000_0100, "first packet loads");
    ctl_case(0, 32'h9000_0000, 32'h8000_0100, "same sequence");
    ctl_case(0, 32'h9000_0000, 32'h8000_00ff, "older sequence");
    ctl_case(0, 32'h9000_0000, 32'h8000_0101, "next sequence");
    ctl_case(0, 32'h9000_0000, 32'h0000_0105, "sequence far ahead compares older");
    ctl_case(0, 32'h8fff_ffff, 32'h8000_0200, "older epoch");
    ctl_case(0, 32'h9000_0001, 32'h0000_0003, "newer epoch loads");
    ctl_case(0, 32'h9000_0001, 32'h0000_0003, "replay in new epoch");
    ctl_case(0, 32'h9000_0000, 32'h0000_0004, "previous epoch after change");
    ctl_case(1, 32'h0000_0001, 32'hffff_fffe, "other destination loads separately");
    ctl_case(1, 32'h0000_0001, 32'hffff_ffff, "prior wrap");
    ctl_case(1, 32'h0000_0001, 32'h0000_0000, "across wrap");
    ctl_case(1, 32'h0000_0001, 32'hffff_ffff, "behind wrap");
    ctl_case(0, 32'h9000_0001, 32'h0000_0004, "destination 0 unaffected by 1");

    // A packet on another stream is not a control packet of a destination
    prior = ctl_rejects;
    send_ctl(0, PTYPE_ACK, 16'h0777, 32'h9000_0001, 32'h0000_0001);
    send_ctl(0, PTYPE_DATA, cfg_dest[0].settled_stream, 32'h9000_0001, 32'h0000_0001);
    repeat (3) @(posedge clk);
    check(ctl_rejects == prior, "foreign stream and data type ignored");

    // Back-to-back replays of one destination
    @(negedge clk);
    rxc_valid          = 1'b1;
    rxc_pkt            = '0;
    rxc_pkt.hdr.ptype  = PTYPE_ACK;
    rxc_pkt.hdr.stream = cfg_dest[0].settled_stream;
    rxc_pkt.hdr.epoch  = 32'h9000_0001;
    rxc_pkt.hdr.seq    = 32'h0000_0010;
    prior              = ctl_rejects;
    @(negedge clk);
    rxc_pkt.hdr.seq = 32'h0000_0010;
    @(negedge clk);
    rxc_pkt.hdr.seq = 32'h0000_0011;
    @(negedge clk);
    rxc_valid = 1'b0;
    repeat (3) @(posedge clk);
    check(ctl_rejects == prior + 1, "back-to-back replay caught");
    void'(model_ctl(0, 32'h9000_0001, 32'h10));
    void'(model_ctl(0, 32'h9000_0001, 32'h10));
    void'(model_ctl(0, 32'h9000_0001, 32'h11));

    // Disabling a destination drops its synchronization
    @(negedge clk);
    cfg_dest[0].enable = 1'b0;
    @(negedge clk);
    cfg_dest[0].enable = 1'b1;
    peer_sync[0]       = 1'b0;
    ctl_case(0, 32'h0000_0005, 32'h0000_0001, "reload after re-enable");

    // Reset in the middle of traffic, then a request in the first cycle
    @(negedge clk);
    seq_req_valid = 1'b1;
    seq_req       = '0;
    rst_n         = 1'b0;
    #0.5;
    check(!seq_gnt && !rxc_ready, "nothing accepted in reset");
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n   = 1'b1;
    ref_seq = '0;
    #0.5;
    check(!seq_gnt, "no grant before the first clock after reset");
    @(posedge clk);
    #0.1;
    seq_req_valid = 1'b0;
    expect_grant(0, 1'b0);
    check(!dut.stopped_q, "not stopped after reset");
    for (int d = 0; d < NumDest; d++) peer_sync[d] = 1'b0;
    ctl_case(0, 32'h0000_0001, 32'h0000_0001, "control after reset loads");

    check(tmr_exp_ready, "timer expiries drained");
    repeat (5) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_tx_transport failed");
    end
    $finish;
  end

endmodule
