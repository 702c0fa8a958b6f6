// =============================================================================
// bpdc_tx_abort_tb.sv : transmit aborts under core and MAC reset sweeps
// =============================================================================

`timescale 1ns / 1ps

module bpdc_tx_abort_tb;
  import bpdc_pkg::*;

  localparam realtime CorePeriod = 2.0833;
  localparam realtime MacPeriod = 6.4;
  localparam int MaxSpacing = 40;
  localparam int unsigned FrameBytes = 600;
  localparam int unsigned SureSpacing = 8;
  localparam longint WatchdogCycles = 4_000_000;

  // ===========================================================================
  // Clocks and resets
  // ===========================================================================

  // The resets reach the unit as in the top: a two-flop synchronizer for each
  // domain and a release register on the core side
  logic    clk_core = 1'b0;
  logic    clk_mac = 1'b0;
  logic    rst_core_pin_n = 1'b1;
  logic    rst_mac_pin_n = 1'b1;
  logic    rst_core_sync_n;
  logic    rst_core_stage_n;
  logic    rst_mac_sync_n;
  logic    rst_core_n;
  logic    rst_mac_n;
  logic    start = 1'b1;
  int      seed = 1;
  realtime mac_phase;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    mac_phase = 0.01 * $urandom_range(1, 639);
    #0.001;
    rst_core_pin_n = 1'b0;
    rst_mac_pin_n  = 1'b0;
    start          = 1'b0;
  end

  // From a random start state a synchronizer flop that starts low gives its
  // loads no falling edge, so the unit's resets fall from a known high at the
  // first pin edge. The pin term changes nothing later, as the pin clears
  // both synchronizer stages at once.
  assign rst_core_n = start || (rst_core_stage_n && rst_core_pin_n);
  assign rst_mac_n  = start || (rst_mac_sync_n && rst_mac_pin_n);

  always #(CorePeriod / 2) clk_core = ~clk_core;

  initial begin
    #(mac_phase);
    forever #(MacPeriod / 2) clk_mac = ~clk_mac;
  end

  bpdc_rst_sync u_rst_sync_core (
      .clk_i  (clk_core),
      .rst_n_i(rst_core_pin_n),
      .rst_n_o(rst_core_sync_n)
  );

  bpdc_rst_stage u_rst_stage_core (
      .clk_i  (clk_core),
      .rst_n_i(rst_core_sync_n),
      .rst_n_o(rst_core_stage_n)
  );

  bpdc_rst_sync u_rst_sync_mac (
      .clk_i  (clk_mac),
      .rst_n_i(rst_mac_pin_n),
      .rst_n_o(rst_mac_sync_n)
  );

  // ===========================================================================
  // Unit
  // ===========================================================================

  bpdc_cfg_glb_t                               cfg_glb;
  bpdc_cfg_net_t                               cfg_net;
  bpdc_cfg_dest_t     [NumDest-1:0]            cfg_dest;
  logic                                        seg_ready;
  logic                                        seq_req_valid;
  bpdc_seq_req_t                               seq_req;
  logic                                        ctl_ready;
  logic                                        htx_valid = 1'b0;
  logic                                        htx_ready;
  bpdc_host_tx_beat_t                          htx_beat = '0;
  logic                                        seal_in_valid;
  bpdc_seal_beat_t                             seal_in_beat;
  bpdc_seal_ctx_t                              seal_in_ctx;
  logic                                        seal_out_ready;
  logic                                        ctl_seal_valid;
  bpdc_thdr_t                                  ctl_seal_hdr;
  bpdc_seal_ctx_t                              ctl_seal_ctx;
  logic                                        ctl_tag_ready;
  logic                                        ets_valid;
  bpdc_egress_ts_t                             ets;
  logic                                        tx_tvalid;
  logic               [  DataW-1:0]            tx_tdata;
  logic               [  KeepW-1:0]            tx_tkeep;
  logic                                        tx_tlast;
  logic                                        tx_tuser;
  logic                                        tx_tready = 1'b1;
  logic               [ NumCnt-1:0]            cnt_evt;
  logic               [ NumIrq-1:0]            irq_evt;
  logic               [NumDest-1:0]            app_valid;
  logic               [NumDest-1:0][     10:0] app_word;
  logic               [NumDest-1:0][DataW-1:0] app_data;
  logic               [NumDest-1:0]            app_done_valid;
  logic               [NumDest-1:0][     13:0] app_done_bytes;
  logic               [NumDest-1:0]            app_done_cancel;
  logic                                        take_valid;
  logic               [  DestW-1:0]            take_dest;
  logic                                        take_class;
  logic                                        rd_ready;
  logic               [NumDest-1:0]            dest_sent;

  initial begin
    cfg_glb       = '0;
    cfg_glb.tx_en = 1'b1;
    cfg_net       = '0;
    cfg_net.mac   = 48'h0200_0000_0001;
    cfg_dest      = '0;
  end

  bpdc_tx_path dut (
      .clk_core_i       (clk_core),
      .rst_core_n_i     (rst_core_n),
      .clk_mac_i        (clk_mac),
      .rst_mac_n_i      (rst_mac_n),
      .cfg_glb_i        (cfg_glb),
      .cfg_net_i        (cfg_net),
      .cfg_dest_i       (cfg_dest),
      .rt_deadline_i    (1'b0),
      .rt_slack_ns_i    ('1),
      .seg_valid_i      (1'b0),
      .seg_ready_o      (seg_ready),
      .seg_beat_i       ('0),
      .seg_meta_i       ('0),
      .st_unbound_i     (1'b0),
      .seq_req_valid_o  (seq_req_valid),
      .seq_req_o        (seq_req),
      .seq_gnt_i        (1'b0),
      .seq_rsp_i        ('0),
      .seq_skip_i       (1'b0),
      .app_valid_o      (app_valid),
      .app_word_o       (app_word),
      .app_data_o       (app_data),
      .app_done_valid_o (app_done_valid),
      .app_done_bytes_o (app_done_bytes),
      .app_done_cancel_o(app_done_cancel),
      .ring_valid_i     ('0),
      .ring_bytes_i     ('0),
      .take_valid_o     (take_valid),
      .take_dest_o      (take_dest),
      .take_class_o     (take_class),
      .rd_valid_i       (1'b0),
      .rd_data_i        ('0),
      .rd_keep_i        ('0),
      .rd_last_i        (1'b0),
      .rd_ready_o       (rd_ready),
      .ctl_valid_i      (1'b0),
      .ctl_ready_o      (ctl_ready),
      .ctl_pkt_i        ('0),
      .htx_valid_i      (htx_valid),
      .htx_ready_o      (htx_ready),
      .htx_beat_i       (htx_beat),
      .seal_in_valid_o  (seal_in_valid),
      .seal_in_ready_i  (1'b1),
      .seal_in_beat_o   (seal_in_beat),
      .seal_in_ctx_o    (seal_in_ctx),
      .seal_out_valid_i (1'b0),
      .seal_out_ready_o (seal_out_ready),
      .seal_out_beat_i  ('0),
      .seal_out_fail_i  (1'b0),
      .ctl_seal_valid_o (ctl_seal_valid),
      .ctl_seal_ready_i (1'b1),
      .ctl_seal_hdr_o   (ctl_seal_hdr),
      .ctl_seal_ctx_o   (ctl_seal_ctx),
      .ctl_tag_valid_i  (1'b0),
      .ctl_tag_ready_o  (ctl_tag_ready),
      .ctl_tag_i        ('0),
      .ctl_tag_fail_i   (1'b0),
      .mac_time_i       ('0),
      .ets_valid_o      (ets_valid),
      .ets_o            (ets),
      .tx_tvalid_o      (tx_tvalid),
      .tx_tdata_o       (tx_tdata),
      .tx_tkeep_o       (tx_tkeep),
      .tx_tlast_o       (tx_tlast),
      .tx_tuser_o       (tx_tuser),
      .tx_tready_i      (tx_tready),
      .dest_sent_o      (dest_sent),
      .cnt_evt_o        (cnt_evt),
      .irq_evt_o        (irq_evt)
  );

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  typedef byte unsigned bytes_t[$];

  int     passed = 0;
  int     failed = 0;
  string  phase = "reset";
  longint core_cycle = 0;
  bytes_t sent_frames     [int];
  int     whole_seen      [int];

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("FAIL %s: %s", phase, what);
    end
  endtask

`include "bpdc_tx_host_harness.svh"

  // Abort reports counted since the last core reset, as the counter reads
  int abort_window = 0;
  int abort_events = 0;

  always @(posedge clk_core) begin
    core_cycle++;
    if (!rst_core_n) begin
      abort_window = 0;
    end else if (cnt_evt[CNT_TX_ABORT]) begin
      abort_window++;
      abort_events++;
    end
    if (core_cycle > WatchdogCycles) begin
      $error("FAIL watchdog in %s", phase);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "bpdc_tx_abort_tb watchdog");
    end
  end

  // ===========================================================================
  // MAC port monitor
  // ===========================================================================

  // Every frame at the port must close with its own last beat, whole and
  // unchanged, or with one abort beat after a prefix of itself. A MAC reset
  // drops the frame the MAC was collecting.
  bytes_t                   collected;
  bit                       port_open = 1'b0;
  int                       aborts_seen = 0;
  int                       short_frames = 0;
  int                       bad_frames = 0;
  int                       whole_frames = 0;
  int                       valid_in_mac_reset = 0;
  int                       ready_percent = 100;
  int                       ready_hold = 0;

  function automatic int frame_id(input bytes_t frame);
    if (frame.size() < 16) return -1;
    return {frame[14], frame[15]};
  endfunction

  function automatic bit is_prefix(input bytes_t part);
    int id = frame_id(part);
    if (!sent_frames.exists(id) || part.size() > sent_frames[id].size()) return 1'b0;
    for (int i = 0; i < part.size(); i++) begin
      if (part[i] != sent_frames[id][i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit is_whole(input bytes_t frame);
    int id = frame_id(frame);
    return sent_frames.exists(id) && frame == sent_frames[id];
  endfunction

  always @(posedge clk_mac) begin
    if (!rst_mac_n) begin
      port_open = 1'b0;
      collected.delete();
      if (tx_tvalid) valid_in_mac_reset++;
    end else begin
      if (tx_tvalid && tx_tready) begin
        if (tx_tuser) begin
          if (!tx_tlast || tx_tkeep != KeepW'(1) || tx_tdata != '0 || !port_open) begin
            bad_frames++;
            $error("FAIL %s: abort beat malformed or outside a frame", phase);
          end else if (!is_prefix(collected)) begin
            bad_frames++;
            $error("FAIL %s: aborted frame is not a prefix of a host frame", phase);
          end
          aborts_seen++;
          port_open = 1'b0;
          collected.delete();
        end else begin
          port_open = 1'b1;
          for (int b = 0; b < KeepW; b++) begin
            if (tx_tkeep[b]) collected.push_back(tx_tdata[8*b+:8]);
          end
          if (tx_tlast) begin
            if (!is_whole(collected)) begin
              short_frames++;
              $error(
                  "FAIL %s: frame of %0d bytes ends without an abort and is not a whole host frame",
                  phase, collected.size());
            end else begin
              whole_frames++;
              whole_seen[frame_id(collected)]++;
            end
            port_open = 1'b0;
            collected.delete();
          end
        end
      end
    end
    if (ready_hold > 0) begin
      ready_hold--;
      tx_tready <= 1'b0;
    end else begin
      tx_tready <= ($urandom_range(99) < ready_percent);
    end
  end

  // ===========================================================================
  // Host frame driver
  // ===========================================================================

  // A core reset cuts the frame being written, as it resets the host queue
  // in the top
  bytes_t host_queue  [$];
  int     next_id = 1;

  task automatic queue_frame(input int length);
    bytes_t frame = host_frame(next_id, length);
    sent_frames[next_id] = frame;
    whole_seen[next_id]  = 0;
    host_queue.push_back(frame);
    next_id++;
  endtask

  initial begin
    forever begin
      bytes_t frame;
      int     beats;
      int     beat;
      @(negedge clk_core);
      if (host_queue.size() == 0 || !rst_core_n) continue;
      frame = host_queue.pop_front();
      beats = (frame.size() + 7) / 8;
      beat  = 0;
      while (beat < beats && rst_core_n) begin
        htx_valid = 1'b1;
        htx_beat  = host_beat(frame, beat, HCLASS_HOST);
        @(posedge clk_core);
        if (htx_valid && htx_ready) beat++;
        @(negedge clk_core);
      end
      htx_valid = 1'b0;
    end
  end

  // ===========================================================================
  // Steps
  // ===========================================================================

  task automatic core_cycles(input int count);
    repeat (count) @(negedge clk_core);
  endtask

  // A reset pin changes at a random point of the core cycle, since the pins
  // are asynchronous to both clocks
  task automatic pin_delay();
    #(0.001 * $urandom_range(0, 2083));
  endtask

  // The frame number sits in bytes 14 and 15, so the port must have taken
  // two beats before a cut, or the prefix cannot be matched
  task automatic wait_open(input int beats);
    int waited = 0;
    while (!(port_open && collected.size() >= 8 * beats) && waited < 20_000) begin
      @(negedge clk_mac);
      waited++;
    end
    check(port_open, "frame open at the port before the resets");
  endtask

  task automatic settle();
    ready_hold    = 0;
    ready_percent = 100;
    core_cycles(400);
    check(!port_open, "port closed after the resets");
    check(host_queue.size() == 0 && !htx_valid, "host queue drained");
  endtask

  // One frame through whole after a case, so the path recovered
  task automatic frame_after();
    int whole = whole_frames;
    queue_frame(128);
    core_cycles(300);
    check(whole_frames == whole + 1, "next frame whole after the resets");
  endtask

  // Tready modes: 0 always ready, 1 ready at random, 2 held low from the
  // first reset to a random point after the last
  task automatic set_ready(input int mode);
    case (mode)
      0:       ready_percent = 100;
      1:       ready_percent = 10 + 40 * $urandom_range(0, 1);
      default: ready_percent = 30;
    endcase
  endtask

  // Core resets alone: count pulses with the given spacing in core cycles
  // from the release of one to the assertion of the next
  task automatic core_reset_case(input int count, input int spacing, input int mode);
    int aborts = aborts_seen;
    int events = abort_events;
    int lengths[3];

    for (int k = 0; k < count; k++) lengths[k] = $urandom_range(1, 40);
    set_ready(mode);
    queue_frame(FrameBytes);
    wait_open($urandom_range(2, 8));
    if (mode == 2) ready_hold = 1_000;
    @(negedge clk_core);
    pin_delay();
    for (int k = 0; k < count; k++) begin
      rst_core_pin_n = 1'b0;
      core_cycles(lengths[k]);
      rst_core_pin_n = 1'b1;
      if (k != count - 1) core_cycles(spacing);
    end
    if (mode == 2) ready_hold = $urandom_range(0, 60);
    core_cycles(200);
    settle();

    check(aborts_seen == aborts + 1, $sformatf(
          "%0d resets %0d apart (lengths %0d %0d %0d, ready mode %0d): one abort beat, seen %0d",
          count,
          spacing,
          lengths[0],
          lengths[1],
          lengths[2],
          mode,
          aborts_seen - aborts
          ));
    check(abort_window <= 1, $sformatf(
          "abort counted at most once after the last reset, read %0d", abort_window));
    check(abort_events > events, "abort counted after some reset");
    if (count == 1 || spacing <= SureSpacing) begin
      check(abort_window == 1, $sformatf(
            "%0d resets %0d apart: abort counted after the last reset, read %0d",
            count,
            spacing,
            abort_window
            ));
    end
    frame_after();
  endtask

  // MAC reset alone in mid-frame
  task automatic mac_reset_case(input int length, input int mode);
    int aborts = aborts_seen;
    int events = abort_events;

    set_ready(mode);
    queue_frame(FrameBytes);
    wait_open($urandom_range(2, 8));
    @(negedge clk_mac);
    pin_delay();
    rst_mac_pin_n = 1'b0;
    repeat (length) @(negedge clk_mac);
    rst_mac_pin_n = 1'b1;
    settle();
    check(aborts_seen == aborts, "no abort beat for a MAC reset");
    check(abort_events == events, "no abort counted for a MAC reset");
    frame_after();
  endtask

  // Core and MAC resets overlapping: the MAC reset starts offset core cycles
  // after the core reset (before it when negative)
  task automatic overlap_case(input int offset, input int mode);
    int aborts = aborts_seen;
    int events = abort_events;
    int core_length = $urandom_range(1, 40);
    int mac_length = $urandom_range(1, 40);
    longint core_start;
    longint mac_start;

    set_ready(mode);
    queue_frame(FrameBytes);
    wait_open($urandom_range(2, 8));
    if (mode == 2) ready_hold = 1_000;
    @(negedge clk_core);
    fork
      begin
        if (offset < 0) core_cycles(-offset);
        pin_delay();
        core_start     = core_cycle;
        rst_core_pin_n = 1'b0;
        core_cycles(core_length);
        rst_core_pin_n = 1'b1;
      end
      begin
        if (offset > 0) core_cycles(offset);
        pin_delay();
        mac_start     = core_cycle;
        rst_mac_pin_n = 1'b0;
        repeat (mac_length) @(negedge clk_mac);
        rst_mac_pin_n = 1'b1;
      end
    join
    if (mode == 2) ready_hold = $urandom_range(0, 60);
    core_cycles(200);
    settle();

    check(valid_in_mac_reset == 0, "no valid during a MAC reset");
    check(aborts_seen <= aborts + 1, "at most one abort beat");
    // One core reset cuts at most one frame, and a MAC reset adds no abort,
    // so there is at most one report in all
    check(abort_events - events <= 1, $sformatf(
          "offset %0d (core %0d, MAC %0d cycles, ready mode %0d): %0d reports for %0d abort beats",
          offset,
          core_length,
          mac_length,
          mode,
          abort_events - events,
          aborts_seen - aborts
          ));
    // A MAC reset that starts first drops the frame, so nothing is aborted
    if (mac_start + 1 < core_start) begin
      check(aborts_seen == aborts && abort_events == events,
            "no abort and no count after a MAC reset that came first");
    end
    frame_after();
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    automatic int sweeps = 1;
    void'($value$plusargs("sweeps=%d", sweeps));

    phase = "reset";
    core_cycles(10);
    rst_mac_pin_n = 1'b1;
    core_cycles(4);
    rst_core_pin_n = 1'b1;
    core_cycles(40);
    frame_after();

    phase = "one core reset";
    for (int mode = 0; mode < 3; mode++) core_reset_case(1, 0, mode);

    for (int sweep = 0; sweep < sweeps; sweep++) begin
      for (int count = 2; count <= 3; count++) begin
        phase = $sformatf("%0d core resets", count);
        for (int spacing = 1; spacing <= MaxSpacing; spacing++) begin
          core_reset_case(count, spacing, $urandom_range(0, 2));
        end
      end

      phase = "mac reset alone";
      for (int length = 1; length <= 20; length++) begin
        mac_reset_case(length, $urandom_range(0, 2));
      end

      phase = "core and mac resets overlapping";
      for (int offset = -MaxSpacing; offset <= MaxSpacing; offset += 2) begin
        overlap_case(offset, $urandom_range(0, 2));
      end
    end

    phase = "end";
    check(short_frames == 0, "no frame cut short without an abort");
    check(bad_frames == 0, "every abort beat well formed");
    foreach (whole_seen[id]) begin
      check(whole_seen[id] <= 1, $sformatf("frame %0d whole at most once", id));
    end
    $display("%0d aborts, %0d whole frames, %0d abort reports", aborts_seen, whole_frames,
             abort_events);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "bpdc_tx_abort_tb failed");
    end
    $finish;
  end

endmodule
