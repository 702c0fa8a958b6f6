// =============================================================================
// bpdc_time_probe_tb.sv : time unit corner cases
// =============================================================================

`timescale 1ns / 1fs

module bpdc_time_probe_tb;
  import bpdc_pkg::*;

  localparam real CorePeriod = 1000.0 / 480.0;
  localparam real MacPeriod = 6.4;
  localparam longint Billion = 64'd1_000_000_000;
  localparam int ShadowBoundNs = 10;
  localparam int RelockBoundMac = 96;
  localparam int EtsDepth = 16;
  localparam longint Watchdog = 64'd400_000;

  // ===========================================================================
  // Clocks, resets and the unit
  // ===========================================================================

  logic            clk_core = 1'b0;
  logic            clk_mac = 1'b0;
  logic            rst_core_n;
  logic            rst_mac_n;
  logic            phc_cmd_valid = 1'b0;
  bpdc_phc_cmd_t   phc_cmd = '0;
  bpdc_phc_inc_t   phc_inc = '{ns: 8'd2, frac: 32'h1555_5555};
  bpdc_phc_t       phc;
  logic            phc_step;
  bpdc_tstamp_t    mac_time;
  bpdc_cfg_pps_t   cfg_pps = '0;
  logic            pps_in = 1'b0;
  logic            pps_out;
  logic            pps_cap_valid;
  bpdc_tstamp_t    pps_cap;
  logic            ets_valid = 1'b0;
  bpdc_egress_ts_t ets = '0;
  logic            ets_rd_valid;
  bpdc_egress_ts_t ets_rd;
  logic            ets_pop = 1'b0;

  initial begin
    #0.7;
    forever #(CorePeriod / 2.0) clk_core = !clk_core;
  end

  initial begin
    #1.3;
    forever #(MacPeriod / 2.0) clk_mac = !clk_mac;
  end

  bpdc_time dut (
      .clk_core_i     (clk_core),
      .rst_core_n_i   (rst_core_n),
      .clk_mac_i      (clk_mac),
      .rst_mac_n_i    (rst_mac_n),
      .phc_cmd_valid_i(phc_cmd_valid),
      .phc_cmd_i      (phc_cmd),
      .phc_inc_i      (phc_inc),
      .phc_o          (phc),
      .phc_step_o     (phc_step),
      .mac_time_o     (mac_time),
      .cfg_pps_i      (cfg_pps),
      .pps_i          (pps_in),
      .pps_o          (pps_out),
      .pps_cap_valid_o(pps_cap_valid),
      .pps_cap_o      (pps_cap),
      .ets_valid_i    (ets_valid),
      .ets_i          (ets),
      .ets_rd_valid_o (ets_rd_valid),
      .ets_rd_o       (ets_rd),
      .ets_pop_i      (ets_pop)
  );

  // ===========================================================================
  // Results and reference arithmetic
  // ===========================================================================

  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL @%0t: %s", $realtime, what);
    end
  endtask

  // Time in units of 2^-32 ns, modulo 2^48 seconds
  localparam logic [127:0] Wrap = (128'(1) << 48) * 128'(Billion) << 32;

  function automatic logic [127:0] total(input bpdc_phc_t t);
    return ((128'(t.sec) * 128'(Billion) + 128'(t.ns)) << 32) + 128'(t.frac);
  endfunction

  function automatic logic [127:0] wrapped(input logic [127:0] value);
    return value % Wrap;
  endfunction

  function automatic logic [127:0] inc_total(input bpdc_phc_inc_t i);
    return (128'(i.ns) << 32) + 128'(i.frac);
  endfunction

  function automatic longint ns_of(input logic [47:0] sec, input logic [29:0] ns);
    return longint'(sec) * Billion + longint'(ns);
  endfunction

  // ===========================================================================
  // Helpers
  // ===========================================================================

  task automatic core_cycles(input int n);
    repeat (n) @(posedge clk_core);
  endtask

  task automatic mac_cycles(input int n);
    repeat (n) @(posedge clk_mac);
  endtask

  // Issue one command and check the value shown with its step pulse
  task automatic command(input bpdc_phc_op_e op, input bit negative, input logic [47:0] sec,
                         input logic [29:0] ns, input string what, input bit at_once = 1'b0);
    bpdc_phc_t             prior;
    bpdc_phc_inc_t         inc;
    logic          [127:0] expect_total;
    logic          [127:0] offset;
    if (!at_once) begin
      @(posedge clk_core);
      #0.1;
    end
    phc_cmd_valid = 1'b1;
    phc_cmd       = '{op: op, negative: negative, sec: sec, ns: ns, frac: '0};
    @(posedge clk_core);
    #0.1;
    phc_cmd_valid = 1'b0;
    phc_cmd       = '0;
    for (int c = 0; c < 6; c++) begin
      prior = phc;
      inc   = phc_inc;
      @(posedge clk_core);
      #0.1;
    end
    check(phc_step === 1'b1, {what, ": step pulse seven cycles after the command"});
    offset = (128'(sec) * 128'(Billion) + 128'(ns)) << 32;
    if (op == PHC_CMD_SET) begin
      expect_total = offset;
    end else if (negative) begin
      expect_total = wrapped(Wrap + total(prior) + inc_total(inc) - offset);
    end else begin
      expect_total = wrapped(total(prior) + inc_total(inc) + offset);
    end
    check(total(phc) == expect_total && phc.ns < 30'(Billion), $sformatf(
          "%s: PHC %0d.%09d, want %0h", what, phc.sec, phc.ns, expect_total));
  endtask

  // Egress timestamp pushes and a full drain of the FIFO
  task automatic push_ets(input int n, input int base);
    for (int i = 0; i < n; i++) begin
      @(posedge clk_mac);
      #0.2;
      ets_valid = 1'b1;
      ets = '0;
      ets.seq_id = 16'(base + i);
    end
    @(posedge clk_mac);
    #0.2;
    ets_valid = 1'b0;
  endtask

  task automatic drain_ets(output int seen[$]);
    seen.delete();
    core_cycles(20);
    while (ets_rd_valid) begin
      seen.push_back(int'(ets_rd.seq_id));
      @(posedge clk_core);
      #0.1;
      ets_pop = 1'b1;
      @(posedge clk_core);
      #0.1;
      ets_pop = 1'b0;
    end
  endtask

  // ===========================================================================
  // Shadow counter monitor
  // ===========================================================================

  longint shadow_err;
  int     since_reset = 0;
  int     shadow_late = 0;
  bit     shadow_watch = 1'b0;

  always @(posedge clk_mac) begin
    #0.3;
    shadow_err = ns_of(mac_time.sec, mac_time.ns) - ns_of(phc.sec, phc.ns);
    since_reset++;
    if (shadow_watch && since_reset > RelockBoundMac && (shadow_err > ShadowBoundNs ||
                                                          shadow_err < -ShadowBoundNs)) begin
      shadow_late++;
    end
  end

  // ===========================================================================
  // Cases
  // ===========================================================================

  // Steps near a second boundary and at the ends of the seconds field
  task automatic case_steps();
    command(PHC_CMD_SET, 1'b0, 48'd7, 30'd999_999_990, "set just below a second");
    command(PHC_CMD_ADD, 1'b0, 48'd0, 30'd999_999_999, "add that carries twice");
    command(PHC_CMD_ADD, 1'b1, 48'd1, 30'd999_999_999, "subtract across two seconds");
    command(PHC_CMD_SET, 1'b0, 48'd0, 30'd3, "set near zero");
    command(PHC_CMD_ADD, 1'b1, 48'd0, 30'd100, "subtract below zero wraps");
    command(PHC_CMD_ADD, 1'b0, 48'hFFFF_FFFF_FFFF, 30'd999_999_999, "add the largest offset");
    command(PHC_CMD_ADD, 1'b0, 48'd0, 30'd0, "add zero");
    command(PHC_CMD_ADD, 1'b1, 48'd0, 30'd0, "subtract zero");
    command(PHC_CMD_SET, 1'b0, 48'h0000_FFFF_FFFF, 30'd999_999_995,
            "set below a carry into bit 32");
    core_cycles(8);
    check(phc.sec == 48'h0001_0000_0000, "seconds carry from bit 31 into bit 32");
  endtask

  // A command in the first core cycle after a core reset
  task automatic case_command_after_reset();
    @(posedge clk_core);
    #0.1;
    rst_core_n = 1'b0;
    core_cycles(3);
    #0.1;
    rst_core_n = 1'b1;
    command(PHC_CMD_SET, 1'b0, 48'd123, 30'd999_999_999, "set in the first cycle after reset",
            1'b1);
    command(PHC_CMD_ADD, 1'b0, 48'd1, 30'd1, "add right after");
  endtask

  // The seconds field wraps at 2^48 like the subtraction does
  task automatic case_seconds_wrap();
    command(PHC_CMD_SET, 1'b0, 48'hFFFF_FFFF_FFFF, 30'd999_999_990, "set below the 2^48 wrap");
    core_cycles(10);
    check(phc.sec == 48'd0 && phc.ns < 30'd100, $sformatf(
          "seconds wrap to 0 at 2^48, PHC %0d.%09d", phc.sec, phc.ns));
  endtask

  // Capture of PPS edges around a second boundary
  task automatic case_pps_boundary();
    bpdc_phc_t at_rise;
    int        captures;
    cfg_pps.pps_cap_en = 1'b1;
    for (int offset = 0; offset < 12; offset++) begin
      command(PHC_CMD_SET, 1'b0, 48'd40, 30'd999_999_985, "set ahead of a PPS edge");

      // Raise pps_i just after a core edge, so the next edge meets setup
      core_cycles(offset);
      #0.1;
      at_rise  = phc;
      pps_in   = 1'b1;
      captures = 0;
      fork
        begin
          repeat (10) begin
            @(posedge clk_core);
            if (pps_cap_valid) begin
              captures++;
              check(pps_cap.sec == at_rise.sec && pps_cap.ns == at_rise.ns, $sformatf(
                    "PPS at %0d.%09d captured as %0d.%09d",
                    at_rise.sec,
                    at_rise.ns,
                    pps_cap.sec,
                    pps_cap.ns
                    ));
            end
          end
        end
        begin
          core_cycles(4);
          #0.1;
          pps_in = 1'b0;
        end
      join
      check(captures == 1, $sformatf("one capture per edge, got %0d", captures));
      core_cycles(4);
    end

    // An edge one cycle ahead of a step
    command(PHC_CMD_SET, 1'b0, 48'd50, 30'd500_000_000, "set ahead of a stepped PPS edge");
    @(posedge clk_core);
    #0.1;
    phc_cmd_valid = 1'b1;
    phc_cmd       = '{op: PHC_CMD_ADD, negative: 1'b0, sec: 48'd10, ns: 30'd0, frac: '0};
    @(posedge clk_core);
    #0.1;
    phc_cmd_valid = 1'b0;
    phc_cmd       = '0;
    core_cycles(5);
    #0.1;
    at_rise  = phc;
    pps_in   = 1'b1;
    captures = 0;
    repeat (10) begin
      @(posedge clk_core);
      if (pps_cap_valid) begin
        captures++;
        check(pps_cap.sec == at_rise.sec && pps_cap.ns == at_rise.ns, $sformatf(
              "PPS edge ahead of a step at %0d.%09d captured as %0d.%09d",
              at_rise.sec,
              at_rise.ns,
              pps_cap.sec,
              pps_cap.ns
              ));
      end
    end
    check(captures == 1, "one capture for the edge ahead of a step");
    pps_in = 1'b0;
    core_cycles(4);
    cfg_pps.pps_cap_en = 1'b0;
  endtask

  // A timestamp written in each of the first MAC cycles after a reset ends
  task automatic case_ets_after_reset(input bit core_side);
    int seen[$];
    int stamps;
    bit ordered;
    stamps = 8;
    if (core_side) begin
      @(posedge clk_core);
      #0.1;
      rst_core_n = 1'b0;
      core_cycles(5);
      @(posedge clk_mac);
      #0.1;
      rst_core_n = 1'b1;
    end else begin
      @(posedge clk_mac);
      #0.1;
      rst_mac_n = 1'b0;
      mac_cycles(3);
      #0.1;
      rst_mac_n = 1'b1;
    end

    // The first push is in the first MAC cycle after the release
    for (int i = 0; i < stamps; i++) begin
      ets_valid = 1'b1;
      ets = '0;
      ets.seq_id = 16'(16'h300 + i);
      @(posedge clk_mac);
      #0.2;
    end
    ets_valid = 1'b0;
    drain_ets(seen);
    // Stamps written before the FIFO's reset handshake ends (at most three
    // MAC cycles) are dropped; every later one is kept in order
    ordered = 1'b1;
    for (int i = 1; i < seen.size(); i++) begin
      if (seen[i] != seen[i-1] + 1) ordered = 1'b0;
    end
    check(seen.size() >= stamps - 3 && seen.size() != 0 && seen[$] == 16'h300 + stamps - 1
          && ordered, $sformatf(
          "%s reset: %0d of %0d stamps written after it kept, first %0h",
          core_side ? "core" : "MAC",
          seen.size(),
          stamps,
          (seen.size() != 0) ? seen[0] : -1
          ));
  endtask

  // Both resets overlapping with stamps in flight
  task automatic case_overlapping_resets();
    int seen[$];
    push_ets(6, 16'h400);
    @(posedge clk_core);
    #0.1;
    rst_core_n = 1'b0;
    mac_cycles(1);
    #0.1;
    rst_mac_n = 1'b0;
    fork
      push_ets(3, 16'h500);
    join
    core_cycles(7);
    #0.1;
    rst_core_n = 1'b1;
    mac_cycles(2);
    #0.1;
    rst_mac_n = 1'b1;
    since_reset = 0;
    shadow_watch = 1'b1;
    drain_ets(seen);
    check(seen.size() == 0, $sformatf("overlapping resets empty the FIFO, %0d left", seen.size()));

    // Normal order and depth afterwards
    mac_cycles(20);
    push_ets(EtsDepth + 2, 16'h600);
    drain_ets(seen);
    check(seen.size() == EtsDepth, $sformatf("FIFO holds %0d after the resets", seen.size()));
    foreach (seen[i]) begin
      if (seen[i] != 16'h600 + i) begin
        check(1'b0, $sformatf("entry %0d is %0h after the resets", i, seen[i]));
        break;
      end
    end

    // Shadow relock within the bound after the later reset
    mac_cycles(3 * RelockBoundMac);
    shadow_watch = 1'b0;
    check(shadow_late == 0, $sformatf(
          "shadow out of bound in %0d samples past %0d MAC cycles after overlapping resets",
          shadow_late,
          RelockBoundMac
          ));
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    rst_core_n = 1'b0;
    rst_mac_n  = 1'b0;
    core_cycles(4);
    #0.1;
    rst_core_n = 1'b1;
    mac_cycles(1);
    #0.1;
    rst_mac_n = 1'b1;
    mac_cycles(100);

    case_steps();
    case_pps_boundary();
    case_ets_after_reset(1'b1);
    mac_cycles(100);
    case_ets_after_reset(1'b0);
    mac_cycles(100);
    case_overlapping_resets();
    case_command_after_reset();
    case_seconds_wrap();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "time unit probe failed");
    $finish;
  end

  initial begin
    #(Watchdog * 1.0 * CorePeriod);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog expired");
  end

endmodule
