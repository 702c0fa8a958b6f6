// =============================================================================
// bpdc_ctrl_probe_tb.sv : control unit corner cases
// =============================================================================

`timescale 1ns / 1ps

module bpdc_ctrl_probe_tb
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 512,
    parameter int unsigned WINDOW      = 128,
    parameter int unsigned NUM_RECORDS = 16384,
    parameter int unsigned NUM_PHASORS = 12
);

  localparam int unsigned Watchdog = 600_000;
  localparam int unsigned HrxFrames = 32;
  localparam int unsigned HostBeats = 2048;
  localparam int unsigned length_set[2] = '{8, 20};

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                                 clk = 1'b0;
  logic                                 rst_n;
  logic                                 psel = 1'b0;
  logic                                 penable = 1'b0;
  logic                                 pwrite = 1'b0;
  logic               [   ApbAddrW-1:0] paddr = '0;
  logic               [   ApbDataW-1:0] pwdata = '0;
  logic               [            3:0] pstrb = '0;
  logic               [   ApbDataW-1:0] prdata;
  logic                                 pready;
  logic                                 pslverr;
  logic                                 irq;
  bpdc_cfg_glb_t                        cfg_glb;
  bpdc_cfg_net_t                        cfg_net;
  bpdc_cfg_slot_t                       cfg_slot;
  bpdc_cfg_tmr_t                        cfg_tmr;
  bpdc_cfg_out_t                        cfg_out;
  bpdc_cfg_epoch_t                      cfg_epoch;
  bpdc_cfg_pps_t                        cfg_pps;
  bpdc_cfg_dest_t     [    NumDest-1:0] cfg_dest;
  logic                                 epoch_wr;
  logic                                 phc_cmd_valid;
  bpdc_phc_cmd_t                        phc_cmd;
  bpdc_phc_inc_t                        phc_inc;
  bpdc_phc_t                            phc = '0;
  logic                                 phc_step = 1'b0;
  logic                                 pps_cap_valid = 1'b0;
  bpdc_tstamp_t                         pps_cap = '0;
  logic                                 ets_rd_valid = 1'b0;
  bpdc_egress_ts_t                      ets_rd = '0;
  logic                                 ets_pop;
  logic               [NUM_STREAMS-1:0] stream_en;
  logic               [NUM_STREAMS-1:0] stream_drained = '1;
  logic                                 stream_reset_valid;
  logic               [    StreamW-1:0] stream_reset;
  logic                                 key_wr_valid;
  bpdc_key_wr_t                         key_wr;
  logic                                 hrx_valid = 1'b0;
  bpdc_host_beat_t                      hrx_beat = '0;
  logic                                 htx_valid;
  logic                                 htx_ready = 1'b1;
  bpdc_host_tx_beat_t                   htx_beat;
  logic               [     NumCnt-1:0] cnt_evt = '0;
  logic               [     NumIrq-1:0] irq_evt = '0;

  bpdc_ctrl #(
      .NUM_STREAMS(NUM_STREAMS),
      .WINDOW     (WINDOW),
      .NUM_RECORDS(NUM_RECORDS),
      .NUM_PHASORS(NUM_PHASORS)
  ) u_dut (
      .clk_i               (clk),
      .rst_n_i             (rst_n),
      .psel_i              (psel),
      .penable_i           (penable),
      .pwrite_i            (pwrite),
      .paddr_i             (paddr),
      .pwdata_i            (pwdata),
      .pstrb_i             (pstrb),
      .pprot_i             (3'b000),
      .prdata_o            (prdata),
      .pready_o            (pready),
      .pslverr_o           (pslverr),
      .irq_o               (irq),
      .cfg_glb_o           (cfg_glb),
      .cfg_net_o           (cfg_net),
      .cfg_slot_o          (cfg_slot),
      .cfg_tmr_o           (cfg_tmr),
      .cfg_out_o           (cfg_out),
      .cfg_epoch_o         (cfg_epoch),
      .cfg_pps_o           (cfg_pps),
      .cfg_dest_o          (cfg_dest),
      .epoch_wr_o          (epoch_wr),
      .phc_cmd_valid_o     (phc_cmd_valid),
      .phc_cmd_o           (phc_cmd),
      .phc_inc_o           (phc_inc),
      .phc_i               (phc),
      .phc_step_i          (phc_step),
      .pps_cap_valid_i     (pps_cap_valid),
      .pps_cap_i           (pps_cap),
      .ets_rd_valid_i      (ets_rd_valid),
      .ets_rd_i            (ets_rd),
      .ets_pop_o           (ets_pop),
      .stream_en_o         (stream_en),
      .stream_drained_i    (stream_drained),
      .stream_reset_valid_o(stream_reset_valid),
      .stream_reset_o      (stream_reset),
      .key_wr_valid_o      (key_wr_valid),
      .key_wr_o            (key_wr),
      .key_busy_i          (1'b0),
      .hrx_valid_i         (hrx_valid),
      .hrx_beat_i          (hrx_beat),
      .htx_valid_o         (htx_valid),
      .htx_ready_i         (htx_ready),
      .htx_beat_o          (htx_beat),
      .cnt_evt_i           (cnt_evt),
      .irq_evt_i           (irq_evt)
  );

  // ===========================================================================
  // Clock and results
  // ===========================================================================

  always #1 clk = !clk;

  int unsigned cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL @%0d: %s", cycle, what);
    end
  endtask

  // ===========================================================================
  // APB master
  // ===========================================================================

  int unsigned last_waits;
  int unsigned last_setup;

  // Signals change on the falling edge. The setup cycle is the one that
  // follows the first falling edge of the task.
  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    @(negedge clk);
    psel       = 1'b1;
    penable    = 1'b0;
    pwrite     = write;
    paddr      = addr;
    pwdata     = write ? wdata : 32'hDEAD_BEEF;
    pstrb      = write ? strb : 4'b0000;
    last_setup = cycle;
    @(negedge clk);
    penable    = 1'b1;
    last_waits = 0;
    while (pready !== 1'b1) begin
      @(negedge clk);
      last_waits++;
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #0.1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input bit want_err,
                    input string what);
    logic [31:0] unused;
    bit          err;
    apb(1'b1, addr, data, 4'hF, unused, err);
    check(err == want_err, $sformatf("%s: write %h PSLVERR %0d, want %0d", what, addr, err, want_err
          ));
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data, output bit err);
    apb(1'b0, addr, '0, 4'h0, data, err);
  endtask

  task automatic rd_check(input logic [15:0] addr, input logic [31:0] want, input string what);
    logic [31:0] data;
    bit          err;
    rd(addr, data, err);
    check(!err && data == want, $sformatf(
          "%s: read %h = %h err %0d, want %h", what, addr, data, err, want));
  endtask

  // ===========================================================================
  // Host receive driver
  // ===========================================================================

  task automatic hrx_frame(input int unsigned length, input logic [7:0] fill, input bit good);
    int unsigned beats;
    beats = (length + 7) / 8;
    for (int i = 0; i < beats; i++) begin
      @(negedge clk);
      hrx_valid     = 1'b1;
      hrx_beat      = '0;
      hrx_beat.sop  = (i == 0);
      hrx_beat.eop  = (i == beats - 1);
      hrx_beat.good = good;
      for (int b = 0; b < KeepW; b++) begin
        if (8 * i + b < length) begin
          hrx_beat.data[8*b+:8] = fill ^ 8'(8 * i + b);
          hrx_beat.keep[b]      = 1'b1;
        end
      end
    end
    @(negedge clk);
    hrx_valid = 1'b0;
    hrx_beat  = '0;
  endtask

  function automatic logic [31:0] hrx_word(input logic [7:0] fill, input int unsigned word,
                                           input int unsigned length);
    logic [31:0] value;
    value = '0;
    for (int b = 0; b < 4; b++) begin
      if (4 * word + b < length) value[8*b+:8] = fill ^ 8'(4 * word + b);
    end
    return value;
  endfunction

  // ===========================================================================
  // Cases
  // ===========================================================================

  // A period of 0 must be refused even when horizon and future are 0
  task automatic case_period_zero();
    wr(RegHorizon, 32'd0, 1'b0, "period zero");
    wr(RegFuture, 32'd0, 1'b0, "period zero");
    wr(RegSlotPeriod, 32'd0, 1'b0, "period zero");
    wr(RegCtrl, 32'h2, 1'b1, "ALIGN_EN with a period of 0");
    rd_check(RegCtrl, 32'h0, "CTRL after a refused ALIGN_EN");
    if (cfg_glb.align_en) wr(RegCtrl, 32'h0, 1'b0, "period zero cleanup");
  endtask

  // Span found by the adder at exact multiples and one past them
  task automatic case_span_edges();
    int unsigned            period;
    int unsigned            sums   [6];
    int unsigned            want   [6];
    logic            [31:0] data;
    bit                     err;
    bit                     ok;
    longint unsigned        total;
    period = 1_000_003;
    sums   = '{0, 1, period, period + 1, 31 * period, 31 * period + 1};
    foreach (sums[i]) begin
      total   = longint'(sums[i]);
      want[i] = int'((total + period - 1) / period);
    end
    wr(RegSlotPeriod, period, 1'b0, "span edges");
    foreach (sums[i]) begin
      wr(RegHorizon, sums[i] / 2, 1'b0, "span edges");
      wr(RegFuture, sums[i] - sums[i] / 2, 1'b0, "span edges");
      ok = (want[i] < 32) && (want[i] < WINDOW);
      wr(RegCtrl, 32'h2, !ok, $sformatf("ALIGN_EN at H+F = %0d", sums[i]));
      check(last_waits <= 36, $sformatf("span wait %0d cycles", last_waits));
      if (ok) begin
        rd(RegSlotSpan, data, err);
        check(!err && data == want[i], $sformatf(
              "SLOT_SPAN %0d at H+F = %0d, want %0d", data, sums[i], want[i]));
        wr(RegCtrl, 32'h0, 1'b0, "span edges");
      end
    end

    // Largest horizon and future with the largest period
    wr(RegSlotPeriod, 32'h3FFF_FFFF, 1'b0, "span edges");
    wr(RegHorizon, 32'h3FFF_FFFF, 1'b0, "span edges");
    wr(RegFuture, 32'h3FFF_FFFF, 1'b0, "span edges");
    wr(RegCtrl, 32'h2, 1'b0, "ALIGN_EN at the largest times");
    rd_check(RegSlotSpan, 32'd2, "span at the largest times");
    wr(RegCtrl, 32'h0, 1'b0, "span edges");

    // Restore the reset shape
    wr(RegSlotPeriod, 32'd20_000_000, 1'b0, "span edges");
    wr(RegHorizon, 32'd100_000_000, 1'b0, "span edges");
    wr(RegFuture, 32'd20_000_000, 1'b0, "span edges");
  endtask

  // A host drop and a counter pulse on the same bit in one cycle count twice
  task automatic case_host_drop_merge();
    logic        [31:0] count_before;
    logic        [31:0] after;
    bit                 err;
    int unsigned        pulses;
    logic        [15:0] addr;
    addr = RegCntBase + 16'(4 * CNT_RX_HOST_DROP);
    rd(addr, count_before, err);

    // Hold the counter input high over the whole fill, so one of its pulses
    // meets the drop of the 33rd frame
    pulses = 0;
    fork
      begin
        for (int f = 0; f <= HrxFrames; f++) hrx_frame(16, 8'(f), 1'b1);
        repeat (8) @(negedge clk);
      end
      begin
        @(negedge clk);
        cnt_evt[CNT_RX_HOST_DROP] = 1'b1;
        repeat (3 * (HrxFrames + 1) + 20) begin
          @(posedge clk);
          pulses++;
          @(negedge clk);
        end
        cnt_evt[CNT_RX_HOST_DROP] = 1'b0;
      end
    join
    repeat (4) @(negedge clk);
    rd(addr, after, err);
    check(after - count_before == pulses + 1, $sformatf(
          "CNT_RX_HOST_DROP rose by %0d for %0d input pulses and one queue drop",
          after - count_before,
          pulses
          ));

    // Empty the queue
    for (int f = 0; f < HrxFrames; f++) wr(RegHrxPop, 32'h1, 1'b0, "host drop cleanup");
  endtask

  // Accesses whose setup cycle falls just before or after a frame commits.
  // A status read at the same offset tells whether the setup cycle saw the
  // frame, and the data read or pop at that offset must agree with it.
  task automatic hrx_race(input int unsigned length, input int unsigned delay, input bit write,
                          input logic [15:0] addr, input logic [7:0] fill, output logic [31:0] data,
                          output bit err);
    fork
      hrx_frame(length, fill, 1'b1);
      begin
        repeat (delay) @(negedge clk);
        apb(write, addr, 32'h1, 4'hF, data, err);
      end
    join
    repeat (4) @(negedge clk);
  endtask

  task automatic case_hrx_race();
    logic        [31:0] data;
    logic        [31:0] status;
    bit                 err;
    bit                 seen;
    logic        [ 7:0] fill;
    int unsigned        length;

    // Fill the whole frame memory with a pattern so a stale beat is visible
    for (int pass = 0; pass < 2; pass++) begin
      hrx_frame(8 * HostBeats / 2, 8'hA5, 1'b1);
      repeat (4) @(negedge clk);
      rd(RegHrxStatus, status, err);
      check(status[0], "pattern frame queued");
      wr(RegHrxPop, 32'h1, 1'b0, "pattern frame pop");
    end

    foreach (length_set[l]) begin
      length = length_set[l];
      for (int delay = 0; delay < 3 + (length + 7) / 8; delay++) begin
        fill = 8'(16 * delay + l);

        // Status read at this offset
        hrx_race(length, delay, 1'b0, RegHrxStatus, fill, status, err);
        seen = status[0];
        wr(RegHrxPop, 32'h1, 1'b0, "status probe pop");

        // Data read at the same offset
        hrx_race(length, delay, 1'b0, RegHrxData, fill, data, err);
        check(!err && data == (seen ? hrx_word(fill, 0, length) : 32'h0), $sformatf(
              "%0d-byte frame: HRX_DATA %h with its setup %0d cycles in, want %h",
              length,
              data,
              delay,
              seen ? hrx_word(
                  fill, 0, length
              ) : 32'h0
              ));
        rd_check(RegHrxData, hrx_word(fill, seen ? 1 : 0, length), $sformatf(
                 "%0d-byte frame: next HRX_DATA after a read %0d cycles in", length, delay));
        wr(RegHrxPop, 32'h1, 1'b0, "data probe pop");

        // Pop at the same offset removes the frame only if the setup saw it
        hrx_race(length, delay, 1'b1, RegHrxPop, fill, data, err);
        rd(RegHrxStatus, status, err);
        check(status[0] == !seen, $sformatf(
              "%0d-byte frame: HRX_POP %0d cycles in left AVAIL %0d, want %0d",
              length,
              delay,
              status[0],
              !seen
              ));
        if (status[0]) wr(RegHrxPop, 32'h1, 1'b0, "pop probe cleanup");
      end
    end
  endtask

  // Counter reads at the carry into the upper half
  task automatic case_counter_wrap();
    logic        [31:0] data;
    bit                 err;
    int unsigned        index[4];
    index = '{CNT_CR_DATA, CNT_CR_CONTROL, CNT_RXT_ACCEPT, CNT_TX_FRAMES};

    // Bring four counters to 0xFFFF together
    @(negedge clk);
    foreach (index[i]) cnt_evt[index[i]] = 1'b1;
    repeat (16'hFFFF) @(negedge clk);
    cnt_evt = '0;
    repeat (4) @(negedge clk);
    foreach (index[i]) begin
      rd_check(RegCntBase + 16'(4 * index[i]), 32'h0000_FFFF, "counter at 0xFFFF");
    end

    // One pulse, then a read whose setup cycle is 0 to 3 cycles later. The
    // read includes pulses up to two cycles before its setup cycle.
    foreach (index[d]) begin
      fork
        begin
          @(negedge clk);
          cnt_evt[index[d]] = 1'b1;
          @(negedge clk);
          cnt_evt[index[d]] = 1'b0;
        end
        begin
          repeat (d) @(negedge clk);
          rd(RegCntBase + 16'(4 * index[d]), data, err);
        end
      join
      check(!err && data == ((d >= 2) ? 32'h0001_0000 : 32'h0000_FFFF), $sformatf(
            "counter read %h with its setup %0d cycles after the wrapping pulse", data, d));
      rd_check(RegCntBase + 16'(4 * index[d]), 32'h0001_0000, "counter after the wrap");
    end
  endtask

  // A drained flag that changes between setup and access cycles
  task automatic case_drain_edge();
    logic [31:0] unused;
    bit          err;
    wr(RegStreamSel, 32'd3, 1'b0, "drain edge");

    // Not drained in the setup cycle, drained in the access cycle
    stream_drained[3] = 1'b0;
    fork
      apb(1'b1, RegStreamCtrl, 32'h1, 4'hF, unused, err);
      begin
        @(negedge clk);
        @(negedge clk);
        stream_drained[3] = 1'b1;
      end
    join
    check(err && !stream_en[3], "enable refused when not drained in the setup cycle");

    // Drained in the setup cycle only
    fork
      apb(1'b1, RegStreamCtrl, 32'h1, 4'hF, unused, err);
      begin
        @(negedge clk);
        @(negedge clk);
        stream_drained[3] = 1'b0;
      end
    join
    check(!err && stream_en[3], "enable taken when drained in the setup cycle");
    stream_drained[3] = 1'b1;
    wr(RegStreamCtrl, 32'h0, 1'b0, "drain edge cleanup");
  endtask

  // Unaligned and unlisted addresses in every decoded region
  task automatic case_unaligned();
    logic [15:0] addrs[8];
    logic [31:0] data;
    bit          err;
    addrs = '{16'h0011, 16'h0102, 16'h0141, 16'h0803, 16'h0C05, 16'h0401, 16'h0213, 16'h012C};
    foreach (addrs[i]) begin
      rd(addrs[i], data, err);
      check(err && data == 32'h0, $sformatf("read of %h: err %0d data %h", addrs[i], err, data));
      wr(addrs[i], 32'hFFFF_FFFF, 1'b1, $sformatf("write of %h", addrs[i]));
    end
    rd_check(RegCtrl, 32'h0, "CTRL after unaligned writes");
    rd_check(RegDestBase, 32'h0, "DEST_CTRL after unaligned writes");
  endtask

  // Hardware events while PREADY is held low by a span check
  task automatic case_events_in_span();
    logic [31:0] unused;
    logic [31:0] count_start;
    bit          err;
    rd(RegCntBase + 16'(4 * CNT_RS_POISON), count_start, err);
    wr(RegIrqStatus, 32'hFF, 1'b0, "events in span");
    wr(RegStatus, 32'h8, 1'b0, "events in span");
    wr(RegSlotPeriod, 32'd1000, 1'b0, "events in span");
    wr(RegHorizon, 32'd14_000, 1'b0, "events in span");
    wr(RegFuture, 32'd500, 1'b0, "events in span");
    fork
      apb(1'b1, RegCtrl, 32'h2, 4'hF, unused, err);
      begin
        repeat (3) @(negedge clk);
        irq_evt[IRQ_POISON] = 1'b1;
        cnt_evt[CNT_RS_POISON] = 1'b1;
        phc_step = 1'b1;
        @(negedge clk);
        irq_evt  = '0;
        phc_step = 1'b0;
        repeat (4) @(negedge clk);
        cnt_evt = '0;
        hrx_frame(24, 8'h5A, 1'b1);
      end
    join
    check(!err && last_waits > 8, $sformatf(
          "span check with events: err %0d, %0d wait cycles", err, last_waits));
    repeat (4) @(negedge clk);
    rd_check(RegIrqStatus, 32'h1 | (32'h1 << IRQ_POISON), "IRQ_STATUS after events in a span wait");
    rd_check(RegStatus, 32'h9, "STATUS after events in a span wait");
    rd_check(RegCntBase + 16'(4 * CNT_RS_POISON), count_start + 5, "counter pulses in a span wait");
    rd_check(RegHrxData, hrx_word(8'h5A, 0, 24), "frame committed in a span wait");
    wr(RegHrxPop, 32'h1, 1'b0, "events in span cleanup");
    wr(RegCtrl, 32'h0, 1'b0, "events in span cleanup");
    wr(RegIrqStatus, 32'hFF, 1'b0, "events in span cleanup");
    wr(RegSlotPeriod, 32'd20_000_000, 1'b0, "events in span cleanup");
    wr(RegHorizon, 32'd100_000_000, 1'b0, "events in span cleanup");
    wr(RegFuture, 32'd20_000_000, 1'b0, "events in span cleanup");
  endtask

  // Reset with frames in both host queues and one arriving
  task automatic case_reset_mid_queues();
    logic [31:0] status;
    bit          err;
    int          beats_out;
    htx_ready = 1'b0;
    for (int f = 0; f < 2; f++) begin
      for (int w = 0; w < 6; w++) wr(RegHtxData, 32'(32'h1000 * f + w), 1'b0, "htx fill");
      wr(RegHtxSend, 32'd24, 1'b0, "htx send");
    end
    hrx_frame(40, 8'h11, 1'b1);
    repeat (4) @(negedge clk);
    check(htx_valid, "host transmit frame waiting before the reset");

    // The reset lands in the middle of a receive frame
    fork
      hrx_frame(64, 8'h22, 1'b1);
      begin
        repeat (3) @(negedge clk);
        rst_n = 1'b0;
        @(negedge clk);
        check(!htx_valid && !irq, "host transmit output and irq low in reset");
        rst_n = 1'b1;
      end
    join
    htx_ready = 1'b1;
    beats_out = 0;
    repeat (10) begin
      @(posedge clk);
      if (htx_valid) beats_out++;
    end
    check(beats_out == 0, $sformatf("%0d host transmit beats after reset", beats_out));
    rd_check(RegHtxStatus, 32'h0000_4000, "HTX_STATUS after reset");
    rd(RegHrxStatus, status, err);
    check(!err && status == 32'h0, $sformatf("HRX_STATUS %h after reset, want empty", status));

    // Both queues work normally afterwards
    hrx_frame(16, 8'h33, 1'b1);
    repeat (4) @(negedge clk);
    rd_check(RegHrxStatus, {1'b0, 1'b0, 14'd16, 15'd0, 1'b1}, "frame after reset");
    rd_check(RegHrxData, hrx_word(8'h33, 0, 16), "word 0 of the frame after reset");
    wr(RegHrxPop, 32'h1, 1'b0, "pop after reset");
    for (int w = 0; w < 4; w++) wr(RegHtxData, 32'hABC0 + w, 1'b0, "htx after reset");
    wr(RegHtxSend, 32'd14, 1'b0, "htx send after reset");
    beats_out = 0;
    repeat (20) begin
      @(posedge clk);
      if (htx_valid && htx_ready) begin
        beats_out++;
        if (beats_out == 1)
          check(htx_beat.data == 64'h0000_ABC1_0000_ABC0, "first beat after reset");
        if (beats_out == 2) check(htx_beat.last && htx_beat.keep == 8'h3f, "last beat keep");
      end
    end
    check(beats_out == 2, $sformatf("%0d beats of a 14-byte frame after reset", beats_out));
  endtask

  // Reset in the middle of a span check, then a transfer whose setup cycle
  // is the first cycle after reset
  task automatic case_reset_in_span();
    logic [31:0] data;
    logic [31:0] ctrl_after;
    wr(RegSlotPeriod, 32'd1000, 1'b0, "reset in span");
    wr(RegHorizon, 32'd14_000, 1'b0, "reset in span");
    wr(RegFuture, 32'd500, 1'b0, "reset in span");
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = RegCtrl;
    pwdata  = 32'h2;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    repeat (10) @(negedge clk);
    check(!pready, "PREADY low during the span check");
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    @(negedge clk);
    check(!pready, "PREADY low in reset");
    @(negedge clk);
    rst_n  = 1'b1;
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = RegCtrl;
    @(negedge clk);
    penable = 1'b1;
    check(pready === 1'b1 && pslverr === 1'b0 && prdata == 32'h0,
          "read with its setup in the first cycle after reset completes at once");
    @(posedge clk);
    #0.1;
    psel    = 1'b0;
    penable = 1'b0;
    rd_check(RegSlotSpan, 32'h0, "SLOT_SPAN after reset");
    rd_check(RegSlotPeriod, 32'd20_000_000, "SLOT_PERIOD after reset");

    // The span engine starts clean
    wr(RegSlotPeriod, 32'd1000, 1'b0, "after reset");
    wr(RegHorizon, 32'd14_000, 1'b0, "after reset");
    wr(RegFuture, 32'd500, 1'b0, "after reset");
    wr(RegCtrl, 32'h2, 1'b0, "ALIGN_EN after reset");
    rd_check(RegSlotSpan, 32'd15, "SLOT_SPAN after the first check");
    wr(RegCtrl, 32'h0, 1'b0, "after reset cleanup");
    wr(RegSlotPeriod, 32'd20_000_000, 1'b0, "after reset cleanup");
    wr(RegHorizon, 32'd100_000_000, 1'b0, "after reset cleanup");
    wr(RegFuture, 32'd20_000_000, 1'b0, "after reset cleanup");
  endtask

  // The egress timestamp entry after a pop is shown by the next transfer
  bpdc_egress_ts_t ets_queue[$];

  always @(negedge clk) begin
    ets_rd_valid = (ets_queue.size() != 0);
    ets_rd       = (ets_queue.size() != 0) ? ets_queue[0] : '0;
  end

  always @(posedge clk) begin
    if (rst_n && ets_pop && ets_queue.size() != 0) void'(ets_queue.pop_front());
  end

  task automatic case_ets_pop_next();
    bpdc_egress_ts_t entry;
    for (int i = 0; i < 3; i++) begin
      entry = '0;
      entry.msg_type = 4'(i + 1);
      entry.seq_id = 16'(16'h1000 + i);
      entry.stamp.ns = 30'(1000 * i + 7);
      ets_queue.push_back(entry);
    end
    repeat (2) @(negedge clk);
    for (int i = 0; i < 3; i++) begin
      rd_check(RegEtsInfo, {12'd0, 4'(i + 1), 16'(16'h1000 + i)}, "ETS_INFO of the head entry");
      wr(RegEtsPop, 32'h1, 1'b0, "ETS_POP");
    end
    rd_check(RegEtsStatus, 32'h0, "ETS_STATUS after the last pop");
    wr(RegEtsPop, 32'h1, 1'b0, "ETS_POP while empty");
  endtask

  // An entry that arrives between the setup and access cycles of ETS_POP.
  // A status read at the same offset tells whether the setup saw it.
  task automatic case_ets_pop_race();
    bpdc_egress_ts_t        entry;
    logic            [31:0] data;
    bit                     err;
    bit                     seen;
    for (int delay = 0; delay < 3; delay++) begin
      for (int probe = 0; probe < 2; probe++) begin
        entry = '0;
        entry.seq_id = 16'(16'h2000 + 2 * delay + probe);
        fork
          begin
            @(negedge clk);
            @(negedge clk);
            ets_queue.push_back(entry);
          end
          begin
            repeat (delay) @(negedge clk);
            apb(probe == 1, probe == 0 ? RegEtsStatus : RegEtsPop, 32'h1, 4'hF, data, err);
          end
        join
        repeat (3) @(negedge clk);
        if (probe == 0) begin
          seen = data[0];
          wr(RegEtsPop, 32'h1, 1'b0, "status probe pop");
        end else begin
          check(ets_queue.size() == (seen ? 0 : 1), $sformatf(
                "ETS_POP %0d cycles before the entry left %0d entries, want %0d",
                delay,
                ets_queue.size(),
                seen ? 0 : 1
                ));
          if (ets_queue.size() != 0) wr(RegEtsPop, 32'h1, 1'b0, "pop probe cleanup");
        end
      end
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case_period_zero();
    case_span_edges();
    case_host_drop_merge();
    case_hrx_race();
    case_counter_wrap();
    case_drain_edge();
    case_unaligned();
    case_ets_pop_next();
    case_ets_pop_race();
    case_events_in_span();
    case_reset_mid_queues();
    case_reset_in_span();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "control probe failed");
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog expired");
  end

endmodule
