// =============================================================================
// bpdc_timer_wheel_tb.sv : slot close timing, order and PHC steps
// =============================================================================

module bpdc_timer_wheel_tb;
  import bpdc_pkg::*;

  localparam int unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned CloseLatency = 3;
  localparam longint unsigned Billion = 64'd1_000_000_000;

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
  logic                  close_ready;
  bpdc_close_t           close_evt;
  logic                  rt_deadline;
  logic           [23:0] rt_slack;
  logic                  rx_arm_ready;
  logic                  rx_exp_valid;
  bpdc_tmr_exp_t         rx_exp;
  logic                  tx_arm_ready;
  logic                  tx_exp_valid;
  bpdc_tmr_exp_t         tx_exp;
  logic                  arm_valid;

  bpdc_timer_wheel #(
      .NUM_STREAMS(16)
  ) u_dut (
      .clk_i             (clk),
      .rst_n_i           (rst_n),
      .cfg_glb_i         (cfg_glb),
      .cfg_slot_i        (cfg_slot),
      .cfg_tmr_i         (cfg_tmr),
      .phc_i             (phc),
      .close_valid_o     (close_valid),
      .close_ready_i     (close_ready),
      .close_o           (close_evt),
      .rt_deadline_o     (rt_deadline),
      .rt_slack_ns_o     (rt_slack),
      .rx_tmr_arm_valid_i(arm_valid),
      .rx_tmr_arm_ready_o(rx_arm_ready),
      .rx_tmr_arm_i      ('0),
      .rx_tmr_exp_valid_o(rx_exp_valid),
      .rx_tmr_exp_ready_i(1'b1),
      .rx_tmr_exp_o      (rx_exp),
      .tx_tmr_arm_valid_i(arm_valid),
      .tx_tmr_arm_ready_o(tx_arm_ready),
      .tx_tmr_arm_i      ('0),
      .tx_tmr_exp_valid_o(tx_exp_valid),
      .tx_tmr_exp_ready_i(1'b1),
      .tx_tmr_exp_o      (tx_exp)
  );

  // ===========================================================================
  // PHC model
  // ===========================================================================

  // Time as whole ns since sec_base seconds and a 32-bit fraction. The
  // offset lets runs near the end of the 48-bit seconds fit 64-bit ns.
  typedef struct {
    longint unsigned ns;
    longint unsigned frac;
  } tb_time_t;

  function automatic bit time_ge(input tb_time_t a, input tb_time_t b);
    return (a.ns > b.ns) || (a.ns == b.ns && a.frac >= b.frac);
  endfunction

  tb_time_t        now;
  tb_time_t        history  [int unsigned];
  int unsigned     cycle;
  longint unsigned inc_frac;
  bit              phc_run;
  longint unsigned sec_base;

  function automatic bpdc_phc_t to_phc(input tb_time_t t);
    bpdc_phc_t p;
    p.sec  = SecW'(sec_base + t.ns / Billion);
    p.ns   = NsW'(t.ns % Billion);
    p.frac = FracW'(t.frac);
    return p;
  endfunction

  // 2.083 ns a cycle, as at 480 MHz. The PHC changes on the falling edge,
  // so history[cycle] is the value that the rising edge of this cycle samples.
  always @(negedge clk) begin
    cycle++;
    history[cycle] = now;
    phc = to_phc(now);
    if (phc_run) begin
      now.frac = now.frac + inc_frac;
      now.ns   = now.ns + 2 + (now.frac >> 32);
      now.frac = now.frac & 64'hFFFF_FFFF;
    end
  end

  task automatic phc_step(input longint signed delta_ns);
    @(posedge clk);
    now.ns = 64'(longint'(now.ns) + delta_ns);
  endtask

  // ===========================================================================
  // Slot model
  // ===========================================================================

  longint unsigned base_len;
  longint unsigned rate;
  longint unsigned per_second;

  task automatic set_slots(input longint unsigned base, input longint unsigned r,
                           input longint unsigned deadline, input longint unsigned horizon);
    base_len             = base;
    rate                 = r;
    per_second           = (Billion / base) * r;
    cfg_slot             = '0;
    cfg_slot.rate        = 8'(r);
    cfg_slot.base_ns     = NsW'(base);
    cfg_slot.recip       = 32'((64'd1 << 44) / base);
    cfg_slot.period_ns   = NsW'(base / r);
    cfg_slot.period_frac = 32'((((base % r) << 32) + r - 1) / r);
    cfg_slot.deadline_ns = NsW'(deadline);
    cfg_slot.horizon_ns  = NsW'(horizon);
    cfg_slot.future_ns   = NsW'(base / r);
  endtask

  // Slot number n counts from the PHC epoch
  function automatic tb_time_t slot_time(input longint unsigned n);
    tb_time_t        t;
    longint unsigned in_second;
    longint unsigned j;
    longint unsigned fine;
    in_second = n % per_second;
    j = in_second % rate;
    fine = j * longint'(cfg_slot.period_frac);
    t.ns      = (n / per_second) * Billion + (in_second / rate) * base_len
              + j * longint'(cfg_slot.period_ns) + (fine >> 32);
    t.frac = fine & 64'hFFFF_FFFF;
    return t;
  endfunction

  function automatic tb_time_t close_time(input longint unsigned n, input bit settled);
    tb_time_t t;
    t    = slot_time(n);
    t.ns = t.ns + (settled ? longint'(cfg_slot.horizon_ns) : longint'(cfg_slot.deadline_ns));
    return t;
  endfunction

  function automatic longint unsigned slot_of(input tb_time_t t);
    longint unsigned n;
    n = (t.ns / Billion) * per_second + ((t.ns % Billion) * rate) / base_len;
    return n;
  endfunction

  // Last slot whose close of the given kind is due at time t
  function automatic longint unsigned last_due(input tb_time_t t, input bit settled);
    longint unsigned n;
    n = slot_of(t) + 2;
    while (!time_ge(t, close_time(n, settled))) n--;
    return n;
  endfunction

  // ===========================================================================
  // Close monitor
  // ===========================================================================

  longint unsigned next_slot          [2];
  bit              started            [2];
  int unsigned     closes             [2];
  int unsigned     inversions;
  tb_time_t        last_close_time;
  bit              last_close_settled;
  bit              exact_timing;
  bit              was_valid;
  bit              expect_jump        [2];
  bit              jump_or_keep;
  longint unsigned jump_first         [2];
  int unsigned     jump_orders;

  function automatic bit slot_matches(input bpdc_slot_t s, input longint unsigned n);
    tb_time_t t;
    t = slot_time(n);
    return s.sec == 32'(sec_base + t.ns / Billion) && s.ns == NsW'(t.ns % Billion)
        && s.index == 16'((n % per_second) % rate);
  endfunction

  always @(posedge clk) begin
    if (rst_n && close_valid && !was_valid) begin
      bit              kind;
      bit              tie;
      longint unsigned n;
      tb_time_t        due;
      kind = close_evt.settled;
      if (!started[kind]) begin
        n = next_slot[kind];
        started[kind] = 1'b1;
      end else begin
        n = next_slot[kind];
      end
      // Both restarts end before the first close, so the earlier of the two
      // first closes goes out first, real-time on a tie
      if (expect_jump[0] && expect_jump[1] && !jump_or_keep) begin
        bit settled_first;
        settled_first = !time_ge(close_time(jump_first[1], 1'b1), close_time(jump_first[0], 1'b0));
        jump_orders++;
        check(kind == settled_first, $sformatf(
              "first close after a ring jump is %s", kind ? "settled" : "rt"));
      end
      // After a short step each tracker either restarted from the stepped
      // PHC or kept its next slot, as its own search sampled the PHC
      if (expect_jump[kind]) begin
        if (!jump_or_keep || !slot_matches(close_evt.slot, n)) n = jump_first[kind];
        expect_jump[kind] = 1'b0;
      end
      check(slot_matches(close_evt.slot, n), $sformatf(
            "%s close of slot %0d: got %0d.%09d index %0d",
            kind ? "settled" : "rt",
            n,
            close_evt.slot.sec,
            close_evt.slot.ns,
            close_evt.slot.index
            ));
      due = close_time(n, kind);
      check(time_ge(history[cycle-CloseLatency], due), $sformatf(
            "slot %0d %s close early", n, kind ? "settled" : "rt"));
      // A settled close that ties with a real-time close follows it by two cycles
      if (exact_timing) begin
        tie = kind && !last_close_settled && due.ns == last_close_time.ns
            && due.frac == last_close_time.frac;
        check(!time_ge(history[cycle-CloseLatency-(tie?3 : 1)], due), $sformatf(
              "slot %0d %s close late", n, kind ? "settled" : "rt"));
      end
      // While a backlog drains, a close may pass one of the other kind that
      // was due earlier, by at most one period
      if (!time_ge(due, last_close_time)) begin
        inversions++;
        check(!exact_timing && time_ge('{due.ns + base_len / rate, due.frac}, last_close_time),
              $sformatf("slot %0d %s close out of time order", n, kind ? "settled" : "rt"));
      end
      check(
          !(due.ns == last_close_time.ns && due.frac == last_close_time.frac && !kind
            && last_close_settled),
          $sformatf("slot %0d: settled close before real-time", n));
      check(rt_deadline == !kind, "rt_deadline_o does not match the close kind");
      last_close_time    = due;
      last_close_settled = kind;
      next_slot[kind]    = n + 1;
      closes[kind]++;
    end else if (rst_n && rt_deadline && (!close_valid || was_valid)) begin
      check(1'b0, "rt_deadline_o without a new real-time close");
    end
    was_valid = close_valid && !close_ready;
  end

  // Slack against the model while no real-time close is pending. While
  // zero_watch is set, slack that reads zero well before the deadline is
  // timed as well, since the check above skips zero.
  int unsigned slack_checks;
  bit          slack_pause;
  bit          zero_watch;
  int unsigned zero_run;
  int unsigned zero_run_max;

  always @(posedge clk) begin
    if (rst_n && cfg_glb.align_en && started[0] && !close_valid && !slack_pause && cycle > 8) begin
      tb_time_t      t;
      tb_time_t      sample;
      longint signed want;
      t      = close_time(next_slot[0], 1'b0);
      sample = history[cycle-3];
      want   = longint'(t.ns) - longint'(sample.ns) - ((t.frac < sample.frac) ? 1 : 0);
      if (want > 64'sd16_777_215) want = 64'sd16_777_215;
      if (zero_watch && rt_slack == 0 && want > 64) begin
        zero_run++;
        if (zero_run > zero_run_max) zero_run_max = zero_run;
      end else begin
        zero_run = 0;
      end
      if (rt_slack != 0 && want > 8) begin
        slack_checks++;
        check(longint'(rt_slack) <= want && longint'(rt_slack) + 8 >= want, $sformatf(
              "slack %0d, want %0d (cycle %0d, slot %0d)", rt_slack, want, cycle, next_slot[0]));
      end
    end
  end

  // Restart searches that found a slot behind the tracker, so that the
  // bounce scenario is known to have reached that case
  int unsigned behind_searches;

  always @(posedge clk) begin
    if (rst_n && u_dut.req_state_q.name() == "REQ_COMPARE" && u_dut.found_behind) behind_searches++;
  end

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  task automatic enable(input bit on);
    @(posedge clk);
    cfg_glb.align_en <= on;
  endtask

  task automatic expect_start();
    tb_time_t t;
    t = history[cycle];
    t.ns = t.ns;
    next_slot[0] = last_due(t, 1'b0) + 1;
    next_slot[1] = next_slot[0];
    started[0] = 1'b0;
    started[1] = 1'b0;
  endtask

  task automatic run_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic scenario_steady(input longint unsigned base, input longint unsigned r,
                                 input longint unsigned deadline, input longint unsigned horizon,
                                 input int unsigned slots);
    int unsigned start_rt;
    int unsigned start_st;
    enable(1'b0);
    started = '{0, 0};
    // The register file takes slot writes only once alignment is off
    run_cycles(2);
    @(negedge clk);
    set_slots(base, r, deadline, horizon);
    run_cycles(80);
    exact_timing = 1'b1;
    last_close_time = '{0, 0};
    enable(1'b1);
    run_cycles(1);
    expect_start();
    start_rt = closes[0];
    start_st = closes[1];
    run_cycles(int'((slots * (base / r)) / 2));
    check(
        closes[0] - start_rt >= slots - 2 && closes[1] - start_st >= slots - 2 - horizon * r / base,
        $sformatf(
        "R %0d: %0d rt and %0d settled closes in %0d slots",
        r,
        closes[0] - start_rt,
        closes[1] - start_st,
        slots
        ));
  endtask

  // Closes across a carry out of the low seconds. The PHC starts just below
  // second last_sec + 1, where last_sec ends in 32 or 48 ones, at a period
  // of 10 us with both offsets over two periods. With jump set, the PHC
  // steps past the ring and across the carry instead.
  task automatic scenario_carry(input longint unsigned last_sec, input bit jump);
    int unsigned start_rt;
    int unsigned start_st;
    enable(1'b0);
    started = '{0, 0};
    run_cycles(2);
    @(negedge clk);
    set_slots(64'd200_000, 64'd20, 64'd23_000, 64'd56_000);
    sec_base = last_sec;
    now.ns   = jump ? 64'd999_700_000 : 64'd999_940_000;
    run_cycles(80);
    exact_timing    = 1'b1;
    last_close_time = '{0, 0};
    zero_run        = 0;
    zero_run_max    = 0;
    zero_watch      = 1'b1;
    enable(1'b1);
    run_cycles(1);
    expect_start();
    start_rt = closes[0];
    start_st = closes[1];
    if (jump) begin
      tb_time_t after;
      tb_time_t soon;
      run_cycles(24_000);
      soon    = history[cycle];
      soon.ns = soon.ns + 100;
      while (!time_ge(
          close_time(next_slot[0], 1'b0), soon
      ) || !time_ge(
          close_time(next_slot[1], 1'b1), soon
      )) begin
        run_cycles(1);
        soon    = history[cycle];
        soon.ns = soon.ns + 100;
      end
      exact_timing = 1'b0;
      phc_step(64'sd1_000_000);
      run_cycles(1);
      after          = history[cycle];
      jump_first[0]  = last_due(after, 1'b0) - 31;
      jump_first[1]  = last_due(after, 1'b1) - 31;
      expect_jump[0] = 1'b1;
      expect_jump[1] = 1'b1;
      run_cycles(4000);
      check(!expect_jump[0] && !expect_jump[1], $sformatf(
            "no close after a ring jump across second %0d", last_sec));
      run_cycles(24_000);
    end else begin
      run_cycles(14 * 10_000 / 2);
      check(closes[0] - start_rt >= 13 && closes[1] - start_st >= 10, $sformatf(
            "%0d rt and %0d settled closes in 14 slots across second %0d",
            closes[0] - start_rt, closes[1] - start_st, last_sec));
    end
    zero_watch = 1'b0;
    check(zero_run_max <= 24, $sformatf(
          "slack read zero for %0d cycles ahead of a deadline near second %0d",
          zero_run_max, last_sec));
  endtask

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

  initial begin
    passed           = 0;
    failed           = 0;
    cycle            = 0;
    slack_checks     = 0;
    inversions       = 0;
    jump_orders      = 0;
    behind_searches  = 0;
    slack_pause      = 1'b0;
    zero_watch       = 1'b0;
    zero_run         = 0;
    zero_run_max     = 0;
    sec_base         = 0;
    jump_or_keep     = 1'b0;
    closes           = '{0, 0};
    started          = '{0, 0};
    expect_jump      = '{0, 0};
    was_valid        = 1'b0;
    inc_frac         = 64'h1555_5555;
    now.ns           = 64'd100_000 * Billion + 64'($urandom_range(0, 999_999_999));
    now.frac         = 64'($urandom());
    phc_run          = 1'b1;
    cfg_glb          = '0;
    cfg_tmr          = '0;
    cfg_tmr.tick_div = 16'd480;
    close_ready      = 1'b1;
    arm_valid        = 1'b0;
    rst_n            = 1'b0;
    set_slots(64'd1_000_000, 64'd50, 64'd5_000, 64'd45_000);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Ties every slot: the horizon is the deadline plus two periods
    scenario_steady(64'd1_000_000, 64'd50, 64'd5_000, 64'd45_000, 12);
    // Periods that are not whole ns, at several rates
    scenario_steady(64'd1_000_000, 64'd240, 64'd3_000, 64'd11_000, 30);
    scenario_steady(64'd1_000_000, 64'd60, 64'd7_000, 64'd40_000, 12);
    scenario_steady(64'd2_000_000, 64'd120, 64'd2_500, 64'd30_000, 16);

    // Forward step of a few slots: every slot closes in order
    exact_timing = 1'b0;
    phc_step(64'sd5 * 64'sd16_666 + 64'sd1000);
    run_cycles(60000);

    // Forward step past the ring: only the last 32 due slots close
    begin
      tb_time_t after;
      phc_step(64'sd500 * 64'sd16_666);
      run_cycles(1);
      after = history[cycle];
      jump_first[0] = last_due(after, 1'b0) - 31;
      jump_first[1] = last_due(after, 1'b1) - 31;
      expect_jump[0] = 1'b1;
      expect_jump[1] = 1'b1;
      run_cycles(4000);
      check(!expect_jump[0] && !expect_jump[1], "no close after the ring jump");
      run_cycles(40000);
    end

    // Ring jumps a quarter period apart, so that each kind comes first
    for (int k = 1; k <= 4; k++) begin
      tb_time_t after;
      tb_time_t soon;
      // Step only while no close is due in the next 100 ns, because a close
      // already due would still go out after the step
      soon    = history[cycle];
      soon.ns = soon.ns + 100;
      while (!time_ge(
          close_time(next_slot[0], 1'b0), soon
      ) || !time_ge(
          close_time(next_slot[1], 1'b1), soon
      )) begin
        run_cycles(1);
        soon    = history[cycle];
        soon.ns = soon.ns + 100;
      end
      phc_step(64'sd500 * 64'sd16_666 + 64'(k) * 64'sd4_166);
      run_cycles(1);
      after = history[cycle];
      jump_first[0] = last_due(after, 1'b0) - 31;
      jump_first[1] = last_due(after, 1'b1) - 31;
      expect_jump[0] = 1'b1;
      expect_jump[1] = 1'b1;
      run_cycles(4000);
      check(!expect_jump[0] && !expect_jump[1], "no close after a ring jump");
      run_cycles(8000);
    end
    check(jump_orders == 5, $sformatf("%0d of 5 ring jumps checked for order", jump_orders));

    // Backward step: closes pause and resume with the next slot
    begin
      int unsigned closes_before_rt;
      phc_step(-64'sd3 * 64'sd16_666);
      closes_before_rt = closes[0];
      run_cycles(16000);
      check(closes[0] == closes_before_rt,
            "close after a backward step closes_before time caught up");
      run_cycles(40000);
      check(closes[0] > closes_before_rt, "closes did not resume after a backward step");
    end

    // PHC steps past the ring and back before the restart search samples
    // the PHC, two cycles after the jump flag. The search finds a slot
    // behind the tracker, which then keeps its next slot.
    for (int bounce = 0; bounce < 4; bounce++) begin
      phc_step(64'sd40 * longint'(base_len / rate));
      run_cycles(bounce % 2);
      phc_step(-64'sd40 * longint'(base_len / rate));
      run_cycles(20_000);
    end
    check(behind_searches > 0, "no restart search found a slot behind its tracker");

    // The same with the step held until the first search samples it. The
    // real-time tracker restarts from the stepped PHC, and its first close
    // waits until the PHC, stepped back, reaches it. The settled search
    // follows it and may find the PHC stepped back. The slack check pauses
    // until both kinds have closed again.
    for (int hold = 2; hold < 4; hold++) begin
      tb_time_t after;
      tb_time_t soon;
      soon    = history[cycle];
      soon.ns = soon.ns + 100;
      while (!time_ge(
          close_time(next_slot[0], 1'b0), soon
      ) || !time_ge(
          close_time(next_slot[1], 1'b1), soon
      )) begin
        run_cycles(1);
        soon    = history[cycle];
        soon.ns = soon.ns + 100;
      end
      slack_pause  = 1'b1;
      jump_or_keep = 1'b1;
      phc_step(64'sd40 * longint'(base_len / rate));
      run_cycles(1);
      after          = history[cycle];
      jump_first[0]  = last_due(after, 1'b0) - 31;
      jump_first[1]  = last_due(after, 1'b1) - 31;
      expect_jump[0] = 1'b1;
      expect_jump[1] = 1'b1;
      run_cycles(hold - 1);
      phc_step(-64'sd40 * longint'(base_len / rate));
      run_cycles(12 * int'(base_len / rate) / 2);
      check(!expect_jump[0] && !expect_jump[1], $sformatf(
            "no close after a restart from a PHC stepped for %0d cycles", hold + 1));
      check(next_slot[0] > jump_first[0], $sformatf(
            "real-time tracker kept its slot after a PHC stepped for %0d cycles", hold + 1));
      jump_or_keep = 1'b0;
      slack_pause  = 1'b0;
    end

    // Stalled consumer: closes wait and stay in order
    repeat (40000) begin
      @(posedge clk);
      close_ready <= ($urandom_range(0, 3) == 0);
    end
    close_ready <= 1'b1;
    run_cycles(20000);

    // Alignment stopped while a close waits: the close is withdrawn
    begin
      int unsigned waited;
      close_ready <= 1'b0;
      waited = 0;
      while (!close_valid && waited < 100_000) begin
        run_cycles(1);
        waited++;
      end
      check(close_valid, "close offered to a stalled consumer");
      run_cycles(3);
      enable(1'b0);
      run_cycles(2);
      check(!close_valid, "close withdrawn when alignment stops");
      close_ready <= 1'b1;
      run_cycles(100);
    end

    // Reset in mid-operation: the register file resets too, so alignment
    // is off afterwards. An arm is offered from the first cycle after reset.
    @(negedge clk);
    rst_n            = 1'b0;
    cfg_glb.align_en = 1'b0;
    arm_valid        = 1'b1;
    started          = '{0, 0};
    repeat (5) begin
      @(posedge clk);
      check(!close_valid && !rx_arm_ready && !tx_arm_ready && !rx_exp_valid && !tx_exp_valid,
            "a port is active in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    check(!close_valid, "close right after reset");
    // The timer RAMs are swept before the first arm is taken
    begin
      int unsigned waited;
      bit          rx_taken;
      bit          tx_taken;
      waited   = 0;
      rx_taken = 1'b0;
      tx_taken = 1'b0;
      while (!(rx_taken && tx_taken) && waited < 5000) begin
        @(posedge clk);
        rx_taken |= rx_arm_ready;
        tx_taken |= tx_arm_ready;
        waited++;
      end
      check(rx_taken && tx_taken, "arms not taken after reset");
    end
    @(negedge clk);
    arm_valid = 1'b0;
    scenario_steady(64'd1_000_000, 64'd120, 64'd4_000, 64'd21_000, 10);

    // Disable: nothing closes
    begin
      int unsigned closes_before;
      enable(1'b0);
      run_cycles(8);
      closes_before = closes[0] + closes[1];
      run_cycles(30000);
      check(closes[0] + closes[1] == closes_before, "close while alignment is off");
      check(rt_slack == 24'hFF_FFFF, "slack not saturated while off");
    end

    // Enable again later: the first slot whose deadline is in the future
    scenario_steady(64'd1_000_000, 64'd25, 64'd10_000, 64'd90_000, 8);

    // Seconds that carry into bit 32, and the wrap of the 48-bit seconds
    scenario_carry(64'h0000_FFFF_FFFF, 1'b0);
    scenario_carry(64'hEC93_FFFF_FFFF, 1'b0);
    scenario_carry(64'hFFFF_FFFF_FFFF, 1'b0);
    scenario_carry(64'h0000_FFFF_FFFF, 1'b1);
    scenario_carry(64'hFFFF_FFFF_FFFF, 1'b1);
    enable(1'b0);

    check(slack_checks > 1000, $sformatf("only %0d slack checks", slack_checks));
    $display("%0d closes passed one of the other kind during backlogs", inversions);
    check(!rx_exp_valid && !tx_exp_valid, "timer expiry left over");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "failures");
    $finish;
  end

endmodule
