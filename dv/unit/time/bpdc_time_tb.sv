// =============================================================================
// bpdc_time_tb.sv : unit testbench of the time unit
// =============================================================================

`timescale 1ns / 1fs

module bpdc_time_tb;
  import bpdc_pkg::*;

  localparam real CorePeriod = 1000.0 / 480.0;
  localparam real MacPeriod = 6.4;
  localparam longint Billion = 64'd1_000_000_000;
  localparam int ShadowBoundNs = 10;
  localparam int RelockBoundMac = 96;
  localparam int IncLatency = 6;
  localparam int EtsDepth = 16;
  localparam longint Watchdog = 64'd8_000_000;

  // ===========================================================================
  // Clocks, resets and the unit
  // ===========================================================================

  logic            clk_core = 1'b0;
  logic            clk_mac = 1'b0;
  logic            rst_core_n = 1'b0;
  logic            rst_mac_n = 1'b0;
  logic            phc_cmd_valid = 1'b0;
  bpdc_phc_cmd_t   phc_cmd = '0;
  bpdc_phc_inc_t   phc_inc = '0;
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
  // Results
  // ===========================================================================

  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("FAIL %s", what);
    end
  endtask

  // ===========================================================================
  // Reference arithmetic
  // ===========================================================================

  // Time in units of 2^-32 ns, modulo 2^48 seconds
  localparam logic [127:0] Wrap = (128'(1) << 48) * 128'(Billion) << 32;

  function automatic logic [127:0] wrapped(input logic [127:0] value);
    return value % Wrap;
  endfunction

  function automatic logic [127:0] total(input bpdc_phc_t t);
    return ((128'(t.sec) * 128'(Billion) + 128'(t.ns)) << 32) + 128'(t.frac);
  endfunction

  function automatic logic [127:0] inc_total(input bpdc_phc_inc_t i);
    return (128'(i.ns) << 32) + 128'(i.frac);
  endfunction

  function automatic longint ns_of(input logic [47:0] sec, input logic [29:0] ns);
    return longint'(sec) * Billion + longint'(ns);
  endfunction

  // ===========================================================================
  // PHC monitor
  // ===========================================================================

  // Every cycle the PHC must advance by exactly the increment, except in a
  // step cycle, where it must show the value that the reference computes
  // from the previous value and the command. No other value may appear.
  bpdc_phc_cmd_t pending             [$];
  bpdc_phc_t     prev_phc;
  bpdc_phc_inc_t prev_inc;
  int            quiet = 0;
  int            rate_checks = 0;
  int            rate_errors = 0;
  int            step_errors = 0;
  int            steps_seen = 0;
  int            range_errors = 0;
  logic          pps_prev_expect;
  int            pps_errors = 0;
  int            pps_high_cycles = 0;

  always @(negedge clk_core) begin
    if (!rst_core_n) begin
      quiet = 8;
      pending.delete();
    end else begin
      logic [127:0] expect_total;
      if (phc.ns >= 30'(Billion)) range_errors++;
      if (pps_out !== pps_prev_expect) pps_errors++;
      if (pps_out) pps_high_cycles++;
      if (phc_step) begin
        steps_seen++;
        if (pending.size() == 0) begin
          step_errors++;
          $error("step without a command");
        end else begin
          bpdc_phc_cmd_t p;
          p = pending.pop_front();
          if (p.op == PHC_CMD_SET) begin
            expect_total = ((128'(p.sec) * 128'(Billion) + 128'(p.ns)) << 32) | 128'(p.frac);
          end else begin
            logic [127:0] offset;
            offset = (128'(p.sec) * 128'(Billion) + 128'(p.ns)) << 32;
            expect_total = total(prev_phc) + inc_total(prev_inc);
            expect_total =
                wrapped(p.negative ? Wrap + expect_total - offset : expect_total + offset);
          end
          if (total(phc) != expect_total) begin
            step_errors++;
            $error("step value %0d.%09d, expected %0h, got %0h, op %0d", phc.sec, phc.ns,
                   expect_total, total(phc), p.op);
          end
        end
      end else if (quiet == 0) begin
        rate_checks++;
        if (total(phc) != wrapped(total(prev_phc) + inc_total(prev_inc))) begin
          rate_errors++;
          if (rate_errors < 5)
            $error("rate: %0d.%09d after %0d.%09d", phc.sec, phc.ns, prev_phc.sec, prev_phc.ns);
        end
      end
      if (quiet > 0) quiet--;
      pps_prev_expect = cfg_pps.pps_out_en && (phc.ns < 30'd100_000_000);
    end
    prev_phc = phc;
    prev_inc = phc_inc;
  end

  // ===========================================================================
  // Shadow counter monitor
  // ===========================================================================

  longint shadow_err;
  longint shadow_max = 0;
  longint shadow_min = 0;
  bit     shadow_track = 1'b0;
  int     shadow_bad_run = 0;
  int     since_event = 0;
  int     last_bad = 0;

  always @(posedge clk_mac) begin
    #0.3;
    shadow_err = ns_of(mac_time.sec, mac_time.ns) - ns_of(phc.sec, phc.ns);
    since_event++;
    if (shadow_err > ShadowBoundNs || shadow_err < -ShadowBoundNs) begin
      last_bad = since_event;
    end
    if (shadow_track) begin
      if (shadow_err > shadow_max) shadow_max = shadow_err;
      if (shadow_err < shadow_min) shadow_min = shadow_err;
    end
  end

  // Cycles from an event until the error last left the bound
  task automatic measure_relock(input string what, output int cycles);
    since_event = 0;
    last_bad = 0;
    repeat (RelockBoundMac * 3) @(posedge clk_mac);
    cycles = last_bad;
    $display("relock after %s: %0d MAC cycles", what, cycles);
    check(cycles <= RelockBoundMac, {"relock after ", what});
  endtask

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  task automatic core_cycles(input int n);
    repeat (n) @(posedge clk_core);
  endtask

  // The register file keeps the last command on phc_cmd_i after the strobe
  bit hold_cmd = 1'b0;

  // One command strobe, from the next core edge unless at_once is set. The
  // fields clear after the strobe unless keep is set.
  task automatic strobe_cmd(input bpdc_phc_cmd_t cmd, input bit at_once = 1'b0,
                            input bit keep = 1'b0);
    if (!at_once) begin
      @(posedge clk_core);
      #0.1;
    end
    phc_cmd_valid = 1'b1;
    phc_cmd = cmd;
    pending.push_back(cmd);
    @(posedge clk_core);
    #0.1;
    phc_cmd_valid = 1'b0;
    if (!keep) phc_cmd = '0;
  endtask

  // ADD ignores the fraction, so it gets a random one
  task automatic send_cmd(input bpdc_phc_op_e op, input bit negative, input longint sec,
                          input longint ns, input logic [31:0] frac = 32'h0);
    bpdc_phc_cmd_t cmd;
    cmd.op = op;
    cmd.negative = negative;
    cmd.sec = 48'(sec);
    cmd.ns = 30'(ns);
    cmd.frac = (op == PHC_CMD_SET) ? frac : $urandom;
    strobe_cmd(cmd, 1'b0, hold_cmd);
  endtask

  task automatic set_inc(input int ns, input logic [31:0] frac);
    @(posedge clk_core);
    #0.1;
    phc_inc.ns = 8'(ns);
    phc_inc.frac = frac;
    quiet = 8;
  endtask

  task automatic core_reset(input int cycles = 5);
    @(posedge clk_core);
    #0.1;
    rst_core_n = 1'b0;
    core_cycles(cycles);
    #0.1;
    rst_core_n = 1'b1;
  endtask

  task automatic mac_reset();
    @(posedge clk_mac);
    #0.1;
    rst_mac_n = 1'b0;
    repeat (3) @(posedge clk_mac);
    #0.1;
    rst_mac_n = 1'b1;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_rate();
    logic          [127:0] start;
    logic          [127:0] stop;
    int                    n;
    bpdc_phc_inc_t         incs  [5];
    incs[0] = '{ns: 8'd2, frac: 32'h1555_5555};
    incs[1] = '{ns: 8'd4, frac: 32'h0000_0000};
    incs[2] = '{ns: 8'd2, frac: 32'h0000_0001};
    incs[3] = '{ns: 8'd255, frac: 32'hFFFF_FFFF};
    incs[4] = '{ns: 8'd1, frac: 32'h8000_0000};
    foreach (incs[i]) begin
      int errors_before;
      set_inc(incs[i].ns, incs[i].frac);
      core_cycles(12);
      @(negedge clk_core);
      start = total(phc);
      errors_before = rate_errors;
      n = 5000;
      repeat (n) @(negedge clk_core);
      stop = total(phc);
      check(stop - start == 128'(n) * inc_total(incs[i]) && rate_errors == errors_before, $sformatf(
            "rate for increment %0d + %08h/2^32 ns", incs[i].ns, incs[i].frac));
    end
  endtask

  task automatic test_commands();
    int steps_before;
    steps_before = steps_seen;
    set_inc(2, 32'h1555_5555);
    core_cycles(10);

    // SET close to a second and 32-bit seconds boundary
    send_cmd(PHC_CMD_SET, 1'b0, 64'h0_FFFF_FFFF, 999_999_990);
    core_cycles(20);
    check(phc.sec == 48'h1_0000_0000, "seconds carry into the upper field");

    // ADD forward and backward with nanosecond wrap in both directions
    send_cmd(PHC_CMD_ADD, 1'b0, 5, 999_999_999);
    core_cycles(10);
    send_cmd(PHC_CMD_ADD, 1'b1, 3, 999_999_999);
    core_cycles(10);
    send_cmd(PHC_CMD_SET, 1'b0, 1000, 5);
    core_cycles(3);
    send_cmd(PHC_CMD_ADD, 1'b1, 0, 7);
    core_cycles(10);
    send_cmd(PHC_CMD_ADD, 1'b0, 0, 0);
    core_cycles(10);
    send_cmd(PHC_CMD_SET, 1'b0, 1000, 999_999_999);
    core_cycles(20);
    send_cmd(PHC_CMD_SET, 1'b0, 999, 999_999_999, 32'hFFFF_FFF0);
    core_cycles(20);
    send_cmd(PHC_CMD_SET, 1'b0, 1000, 999_999_999, 32'h8000_0000);
    core_cycles(2);
    send_cmd(PHC_CMD_ADD, 1'b1, 1001, 0);
    core_cycles(10);

    // Commands in consecutive cycles
    @(posedge clk_core);
    #0.1;
    for (int i = 0; i < 4; i++) begin
      bpdc_phc_cmd_t cmd;
      cmd = '{
          op: (i == 0) ? PHC_CMD_SET : PHC_CMD_ADD,
          negative: i[0],
          sec: 48'((i == 0) ? 1077 : i),
          ns: 30'(999_999_000 + i * 300),
          frac: 32'(i * 32'h5000_0001)
      };
      phc_cmd_valid = 1'b1;
      phc_cmd = cmd;
      pending.push_back(cmd);
      @(posedge clk_core);
      #0.1;
    end
    phc_cmd_valid = 1'b0;
    phc_cmd = '0;
    core_cycles(20);

    // Random commands
    for (int i = 0; i < 200; i++) begin
      bit neg;
      longint sec;
      longint ns;
      neg = $urandom_range(0, 1);
      sec = $urandom_range(0, 3);
      ns  = $urandom_range(0, 999_999_999);
      if ($urandom_range(0, 3) == 0) begin
        send_cmd(PHC_CMD_SET, 1'b0, 64'(sec) + 64'd100, ns);
      end else begin
        send_cmd(PHC_CMD_ADD, neg, sec, ns);
      end
      core_cycles($urandom_range(0, 6));
    end
    core_cycles(20);
    check(steps_seen - steps_before == 214 && pending.size() == 0, "one step pulse per command");
    check(step_errors == 0, "every step lands on the commanded value");
  endtask

  task automatic test_start_and_latency();
    bpdc_phc_inc_t         next_inc;
    logic          [127:0] last_total;
    int                    cycles;
    int                    rate_before;
    int                    step_before;

    core_reset();
    core_cycles(20);
    check(phc.sec == 48'd0 && phc.ns < 30'd100, $sformatf(
          "PHC starts from 0 after a core reset (%0d.%09d)", phc.sec, phc.ns));

    // Cycle 0 is the one in which the new increment is presented
    set_inc(2, 32'h0);
    core_cycles(12);
    next_inc = '{ns: 8'd4, frac: 32'h0};
    @(posedge clk_core);
    #0.1;
    phc_inc = next_inc;
    quiet   = 12;
    @(negedge clk_core);
    last_total = total(phc);
    cycles = -1;
    for (int k = 1; k <= 12 && cycles < 0; k++) begin
      @(negedge clk_core);
      if (total(phc) - last_total == inc_total(next_inc)) cycles = k;
      last_total = total(phc);
    end
    check(cycles == IncLatency, $sformatf("new increment shows after %0d cycles", cycles));

    // Command fields that stay after the strobe must not act again
    set_inc(2, 32'h1555_5555);
    core_cycles(12);
    rate_before = rate_errors;
    step_before = step_errors;
    hold_cmd = 1'b1;
    send_cmd(PHC_CMD_SET, 1'b0, 64'h1234_5678_9ABC, 999_999_000);
    core_cycles(40);
    send_cmd(PHC_CMD_ADD, 1'b1, 64'h0000_0001_0000, 999_999_999);
    core_cycles(40);
    send_cmd(PHC_CMD_ADD, 1'b0, 64'h0000_0001_0000, 999_999_999);
    core_cycles(40);
    hold_cmd = 1'b0;
    phc_cmd  = '0;
    check(rate_errors == rate_before && step_errors == step_before,
          "held command fields leave the PHC alone between strobes");
  endtask

  task automatic test_shadow();
    int cycles;
    set_inc(2, 32'h1555_5555);
    send_cmd(PHC_CMD_SET, 1'b0, 5000, 0);
    measure_relock("PHC SET", cycles);

    // Steady state with several increments
    shadow_track = 1'b1;
    repeat (20000) @(posedge clk_mac);
    set_inc(2, 32'h1560_0000);
    repeat (20000) @(posedge clk_mac);
    shadow_track = 1'b0;
    $display("shadow counter error, steady state: %0d to %0d ns", shadow_min, shadow_max);
    check(shadow_max <= ShadowBoundNs && shadow_min >= -ShadowBoundNs, "shadow counter bound");

    send_cmd(PHC_CMD_ADD, 1'b1, 2, 123_456_789);
    measure_relock("PHC ADD backward", cycles);
    send_cmd(PHC_CMD_ADD, 1'b0, 0, 500);
    measure_relock("PHC ADD forward 500 ns", cycles);

    // Across second boundaries
    // The offsets sweep the second boundary across one exchange period
    shadow_min = 0;
    shadow_max = 0;
    for (int i = 0; i < 80; i++) begin
      send_cmd(PHC_CMD_SET, 1'b0, 64'(20 + i), 999_999_000 + i * 2);
      repeat (RelockBoundMac) @(posedge clk_mac);
      shadow_track = 1'b1;
      repeat (100) @(posedge clk_mac);
      shadow_track = 1'b0;
    end
    $display("shadow counter error, across seconds: %0d to %0d ns", shadow_min, shadow_max);
    check(shadow_max <= ShadowBoundNs && shadow_min >= -ShadowBoundNs,
          "shadow counter bound across seconds");

    mac_reset();
    measure_relock("MAC reset", cycles);
    core_reset();
    measure_relock("core reset", cycles);

    // A core reset long enough that a request goes unanswered
    core_reset(300);
    measure_relock("long core reset", cycles);
    set_inc(2, 32'h1555_5555);
  endtask

  // The capture of an edge raised at at_rise must arrive within 40 cycles
  task automatic expect_capture(input bpdc_phc_t at_rise, input string what);
    fork
      begin
        @(posedge pps_cap_valid);
        #0.1;
        check(pps_cap.sec == at_rise.sec && pps_cap.ns == at_rise.ns, $sformatf(
              "%s %0d.%09d, PHC at the edge %0d.%09d",
              what,
              pps_cap.sec,
              pps_cap.ns,
              at_rise.sec,
              at_rise.ns
              ));
      end
      begin
        core_cycles(40);
      end
    join_any
    disable fork;
  endtask

  // Captures over the next ten cycles, each checked against at_rise
  task automatic count_captures(input bpdc_phc_t at_rise, input string what,
                                output int captures);
    captures = 0;
    repeat (10) begin
      @(posedge clk_core);
      if (pps_cap_valid) begin
        captures++;
        check(pps_cap.sec == at_rise.sec && pps_cap.ns == at_rise.ns, $sformatf(
              "%s at %0d.%09d captured as %0d.%09d",
              what,
              at_rise.sec,
              at_rise.ns,
              pps_cap.sec,
              pps_cap.ns
              ));
      end
    end
  endtask

  task automatic test_pps();
    bpdc_phc_t at_rise;
    int        caps;
    cfg_pps = '{pps_out_en: 1'b1, pps_cap_en: 1'b1};
    send_cmd(PHC_CMD_SET, 1'b0, 42, 999_999_000);
    core_cycles(600);
    check(pps_out === 1'b1 && phc.sec == 48'd43 && phc.ns < 30'd2000, "pulse rises at the second");
    for (int i = 0; i < 20; i++) begin
      core_cycles($urandom_range(20, 60));
      #($urandom_range(50, 1900) / 1000.0);
      pps_in  = 1'b1;
      at_rise = phc;
      expect_capture(at_rise, "PPS capture");
      core_cycles(10);
      pps_in = 1'b0;
    end

    // Capture in the last cycle of a second, so the result borrows
    for (int i = 0; i < 4; i++) begin
      send_cmd(PHC_CMD_SET, 1'b0, 64'(60 + i), 999_999_950);
      while (!(phc.sec == 48'(60 + i) && phc.ns > 30'(999_999_997 - 2 * i))) @(negedge clk_core);
      #0.5;
      pps_in  = 1'b1;
      at_rise = phc;
      expect_capture(at_rise, "PPS capture across a second");
      core_cycles(10);
      pps_in = 1'b0;
      core_cycles(10);
    end

    // Capture disabled
    cfg_pps.pps_cap_en = 1'b0;
    caps = 0;
    fork
      begin
        forever begin
          @(posedge pps_cap_valid);
          caps++;
        end
      end
      begin
        core_cycles(10);
        pps_in = 1'b1;
        core_cycles(30);
        pps_in = 1'b0;
      end
    join_any
    disable fork;
    check(caps == 0, "no capture while disabled");

    // Pulse output length over a few seconds at a large increment
    set_inc(255, 32'hFFFF_FFFF);
    pps_high_cycles = 0;
    fork
      send_cmd(PHC_CMD_SET, 1'b0, 9, 0);
      @(posedge phc_step);
    join
    @(negedge clk_core);
    pps_high_cycles = 0;
    core_cycles(800_000);
    check(pps_high_cycles >= 390_624 && pps_high_cycles <= 390_627, $sformatf(
          "pulse high for %0d cycles of 256 ns", pps_high_cycles));
    cfg_pps.pps_out_en = 1'b0;
    core_cycles(5);
    check(pps_out === 1'b0, "pulse off when disabled");
    set_inc(2, 32'h1555_5555);
  endtask

  task automatic push_ets(input int n, input int base);
    for (int i = 0; i < n; i++) begin
      @(posedge clk_mac);
      #0.1;
      ets_valid = 1'b1;
      ets.msg_type = 4'(i);
      ets.seq_id = 16'(base + i);
      ets.stamp.sec = 48'(base);
      ets.stamp.ns = 30'(i * 1000);
    end
    @(posedge clk_mac);
    #0.1;
    ets_valid = 1'b0;
  endtask

  task automatic pop_all_ets(output int count, output int order_errors, input int base);
    count = 0;
    order_errors = 0;
    repeat (20) @(posedge clk_core);
    while (ets_rd_valid) begin
      if (ets_rd.seq_id != 16'(base + count) || ets_rd.stamp.ns != 30'(count * 1000)) begin
        order_errors++;
      end
      count++;
      @(posedge clk_core);
      #0.1;
      ets_pop = 1'b1;
      @(posedge clk_core);
      #0.1;
      ets_pop = 1'b0;
      repeat (2) @(posedge clk_core);
    end
  endtask

  task automatic test_ets();
    int count;
    int errors;
    push_ets(5, 100);
    pop_all_ets(count, errors, 100);
    check(count == 5 && errors == 0, "egress stamps in order");

    push_ets(20, 200);
    pop_all_ets(count, errors, 200);
    check(count == 16 && errors == 0, $sformatf("full FIFO keeps the first 16 (%0d)", count));

    // Pops every core cycle while pushes run
    fork
      push_ets(12, 300);
      begin
        int got;
        got = 0;
        repeat (400) begin
          @(posedge clk_core);
          #0.1;
          if (ets_rd_valid) begin
            if (ets_rd.seq_id != 16'(300 + got)) errors++;
            got++;
            ets_pop = 1'b1;
          end else begin
            ets_pop = 1'b0;
          end
        end
        ets_pop = 1'b0;
        count   = got;
      end
    join
    check(count == 12 && errors == 0, "egress stamps with concurrent pops");

    // A reset of either domain empties the FIFO
    push_ets(6, 400);
    repeat (10) @(posedge clk_mac);
    mac_reset();
    repeat (10) @(posedge clk_mac);
    check(!ets_rd_valid, "MAC reset empties the egress FIFO");
    push_ets(6, 500);
    repeat (10) @(posedge clk_mac);
    core_reset();
    core_cycles(20);
    check(!ets_rd_valid, "core reset empties the egress FIFO");

    // First cycle after each reset
    mac_reset();
    push_ets(1, 600);
    pop_all_ets(count, errors, 600);
    check(count == 1 || count == 0,
          "push in the first MAC cycle after reset is kept or dropped whole");
  endtask

  // ===========================================================================
  // Corner cases
  // ===========================================================================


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
    strobe_cmd('{op: op, negative: negative, sec: sec, ns: ns, frac: '0}, at_once);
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

  // Relock watch after overlapping resets, on the error of the shadow monitor
  int since_reset = 0;
  int shadow_late = 0;
  bit shadow_watch = 1'b0;

  always @(posedge clk_mac) begin
    #0.4;
    since_reset++;
    if (shadow_watch && since_reset > RelockBoundMac && (shadow_err > ShadowBoundNs ||
                                                          shadow_err < -ShadowBoundNs)) begin
      shadow_late++;
    end
  end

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
    core_reset(3);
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
      fork
        count_captures(at_rise, "PPS", captures);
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
    strobe_cmd('{op: PHC_CMD_ADD, negative: 1'b0, sec: 48'd10, ns: 30'd0, frac: '0});
    core_cycles(5);
    #0.1;
    at_rise  = phc;
    pps_in   = 1'b1;
    count_captures(at_rise, "PPS edge ahead of a step", captures);
    check(captures == 1, "one capture for the edge ahead of a step");
    pps_in = 1'b0;
    core_cycles(4);
    cfg_pps.pps_cap_en = 1'b0;
  endtask
  // ===========================================================================
  // PPS edges at random phases
  // ===========================================================================

  localparam int PpsPhaseEdges = 200;
  localparam int CapEdges = 6;

  // Time of every core edge and the PHC shown after it, while edges run
  bit           phase_run = 1'b0;
  longint       edge_count = 0;
  realtime      edge_time            [longint];
  bpdc_tstamp_t shown                [longint];
  realtime      rise_time            [$];
  int           phase_exact = 0;
  int           phase_late = 0;
  int           phase_coincident = 0;

  always @(posedge clk_core) begin
    edge_count++;
    if (phase_run) edge_time[edge_count] = $realtime;
  end

  // Each capture must hold the PHC shown when pps_i rose and come on the
  // sixth core edge after the rise, or, where the first flop missed the
  // edge, the PHC of the next cycle one edge later. A simulation without
  // delays has no setup window, so only an edge that lands on a core edge
  // may be taken late.
  always @(negedge clk_core) begin
    if (phase_run) begin
      shown[edge_count] = '{sec: phc.sec, ns: phc.ns};
      if (pps_cap_valid) begin
        realtime t;
        longint  last_edge;
        bit      exact;
        bit      late;
        bit      coincident;
        if (rise_time.size() == 0) begin
          check(1'b0, $sformatf("capture %0d.%09d with no edge", pps_cap.sec, pps_cap.ns));
        end else begin
          t = rise_time.pop_front();
          last_edge = edge_count;
          while (last_edge > 0 && edge_time.exists(
              last_edge
          ) && edge_time[last_edge] > t)
          last_edge--;
          coincident = edge_time[last_edge] == t;
          if (coincident) begin
            phase_coincident++;
            last_edge--;
          end
          exact = pps_cap == shown[last_edge] && edge_count == last_edge + CapEdges;
          late = coincident && pps_cap == shown[last_edge+1]
              && edge_count == last_edge + CapEdges + 1;
          if (exact) phase_exact++;
          if (late) phase_late++;
          check(exact || late, $sformatf(
                "edge at %.6f ns captured as %0d.%09d on edge %0d, PHC %0d.%09d after edge %0d",
                t,
                pps_cap.sec,
                pps_cap.ns,
                edge_count,
                shown[last_edge].sec,
                shown[last_edge].ns,
                last_edge
                ));
        end
      end
    end
  end

  // The first three edges land on a core edge and one step of the time
  // resolution after and last_edge it, the rest at random phases. High and
  // low times are random above the two cycles that the spec asks for.
  task automatic case_pps_phases();
    longint  period_fs;
    longint  offset_fs;
    realtime start;
    cfg_pps.pps_cap_en = 1'b1;
    @(posedge clk_core);
    start = $realtime;
    @(posedge clk_core);
    period_fs = longint'(($realtime - start) * 1.0e6);
    phase_run = 1'b1;
    core_cycles(8);
    for (int i = 0; i < PpsPhaseEdges; i++) begin
      @(posedge clk_core);
      case (i)
        0: offset_fs = 0;
        1: offset_fs = 1;
        2: offset_fs = period_fs - 1;
        default: offset_fs = longint'($urandom_range(0, 32'(period_fs - 1)));
      endcase
      #(real'(offset_fs) / 1.0e6);
      pps_in = 1'b1;
      rise_time.push_back($realtime);
      #(real'(2 * period_fs + longint'($urandom_range(0, 32'(6 * period_fs)))) / 1.0e6);
      pps_in = 1'b0;
      #(real'(2 * period_fs + longint'($urandom_range(0, 32'(6 * period_fs)))) / 1.0e6);
    end
    core_cycles(20);
    phase_run = 1'b0;
    $display("PPS phases: %0d edges, %0d exact, %0d a cycle late, %0d on a core edge",
             PpsPhaseEdges, phase_exact, phase_late, phase_coincident);
    check(rise_time.size() == 0 && phase_exact + phase_late == PpsPhaseEdges, $sformatf(
          "%0d captures checked of %0d edges, %0d not captured",
          phase_exact + phase_late,
          PpsPhaseEdges,
          rise_time.size()
          ));
    rise_time.delete();
    edge_time.delete();
    shown.delete();
    cfg_pps.pps_cap_en = 1'b0;
  endtask


  // A timestamp written in each of the first MAC cycles after a reset ends
  task automatic case_ets_after_reset(input bit core_side);
    int seen[$];
    int stamps;
    bit ordered;
    stamps = 12;
    if (core_side) begin
      @(posedge clk_core);
      #0.1;
      rst_core_n = 1'b0;
      core_cycles(5);
      @(posedge clk_mac);
      #0.1;
      rst_core_n = 1'b1;
    end else begin
      mac_reset();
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
    // Stamps written before the FIFO's reset handshake ends (at most eleven
    // MAC cycles) are dropped; every later one is kept in order
    ordered = 1'b1;
    for (int i = 1; i < seen.size(); i++) begin
      if (seen[i] != seen[i-1] + 1) ordered = 1'b0;
    end
    check(
        seen.size() >= stamps - 11 && seen.size() != 0 && seen[$] == 16'h300 + stamps - 1 && ordered,
        $sformatf(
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

  task automatic corner_cases();
    case_steps();
    case_pps_phases();
    case_pps_boundary();
    case_ets_after_reset(1'b1);
    mac_cycles(100);
    case_ets_after_reset(1'b0);
    mac_cycles(100);
    case_overlapping_resets();
    case_command_after_reset();
    case_seconds_wrap();
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    pps_prev_expect = 1'b0;
    phc_inc = '{ns: 8'd2, frac: 32'h1555_5555};
    core_cycles(4);
    fork
      begin
        @(posedge clk_core);
        #0.1;
        rst_core_n = 1'b1;
      end
      begin
        @(posedge clk_mac);
        #0.1;
        rst_mac_n = 1'b1;
      end
    join
    core_cycles(20);

    test_rate();
    test_start_and_latency();
    test_commands();
    test_shadow();
    test_pps();
    test_ets();
    corner_cases();

    check(rate_errors == 0 && rate_checks > 10000, $sformatf(
          "PHC advanced by the increment in %0d checked cycles", rate_checks));
    check(range_errors == 0, "nanoseconds below 10^9");
    check(pps_errors == 0, "pulse output follows the PHC");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "time unit test failed");
    $finish;
  end

  initial begin
    #(Watchdog * 1.0 * CorePeriod);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog expired");
  end

endmodule
