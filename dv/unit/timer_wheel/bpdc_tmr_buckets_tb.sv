// =============================================================================
// bpdc_tmr_buckets_tb.sv : transport timers on the bucketed wheel
// =============================================================================

module bpdc_tmr_buckets_tb;
  import bpdc_pkg::*;

  parameter int unsigned NumStreams = 16;

  localparam int unsigned TickDiv = 40;
  localparam int unsigned Arms = 6000;
  localparam int unsigned LateBound = 400;
  localparam int unsigned WatchdogCycles = 4_000_000;
  localparam int unsigned Timers = 4 * NumStreams;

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

  logic          rx_arm_valid;
  logic          rx_arm_ready;
  bpdc_tmr_arm_t rx_arm;
  logic          rx_exp_valid;
  logic          rx_exp_ready;
  bpdc_tmr_exp_t rx_exp;
  logic          tx_arm_valid;
  logic          tx_arm_ready;
  bpdc_tmr_arm_t tx_arm;
  logic          tx_exp_valid;
  logic          tx_exp_ready;
  bpdc_tmr_exp_t tx_exp;

  bpdc_tmr_buckets #(
      .NUM_STREAMS(NumStreams)
  ) u_dut (
      .clk_i         (clk),
      .rst_n_i       (rst_n),
      .tick_div_i    (16'(TickDiv)),
      .rx_arm_valid_i(rx_arm_valid),
      .rx_arm_ready_o(rx_arm_ready),
      .rx_arm_i      (rx_arm),
      .rx_exp_valid_o(rx_exp_valid),
      .rx_exp_ready_i(rx_exp_ready),
      .rx_exp_o      (rx_exp),
      .tx_arm_valid_i(tx_arm_valid),
      .tx_arm_ready_o(tx_arm_ready),
      .tx_arm_i      (tx_arm),
      .tx_exp_valid_o(tx_exp_valid),
      .tx_exp_ready_i(tx_exp_ready),
      .tx_exp_o      (tx_exp)
  );

  // ===========================================================================
  // Model
  // ===========================================================================

  // The tick counts TickDiv cycles from the end of the sweep after reset,
  // which is the first cycle in which an arm can be taken
  int unsigned cycle;
  int unsigned now;
  int unsigned due_cycle      [longint unsigned];
  bit          ticking;

  bit          armed          [Timers];
  int unsigned expiry         [Timers];
  int unsigned expired;
  int unsigned last_rx_expiry;
  int unsigned last_tx_expiry;

  // Arms and expiries are noted before the tick moves, in one process, as
  // the wheel sees them at the same clock edge
  always @(posedge clk) begin
    if (rst_n) begin
      if (rx_arm_valid && rx_arm_ready) note_arm(rx_arm);
      if (tx_arm_valid && tx_arm_ready) note_arm(tx_arm);
      if (rx_exp_valid && rx_exp_ready) note_expiry(rx_exp, 1'b0);
      if (tx_exp_valid && tx_exp_ready) note_expiry(tx_exp, 1'b1);
    end
    if (!rst_n) begin
      cycle   = 0;
      now     = 0;
      ticking = 1'b0;
    end else if (!ticking) begin
      if (rx_arm_valid && rx_arm_ready) begin
        ticking = 1'b1;
        cycle   = 1;
      end
    end else begin
      cycle++;
      if (cycle % TickDiv == 0) begin
        now++;
        due_cycle[now] = cycle;
      end
    end
  end

  function automatic int unsigned timer_of(input bpdc_tmr_kind_e kind, input int unsigned id);
    return int'(kind) * NumStreams + id;
  endfunction

  task automatic note_arm(input bpdc_tmr_arm_t a);
    int unsigned t;
    t = timer_of(a.kind, int'(a.id));
    armed[t] = !a.cancel;
    expiry[t] = now + ((a.delay == 0) ? 1 : int'(a.delay));
  endtask

  task automatic note_expiry(input bpdc_tmr_exp_t e, input bit tx);
    int unsigned t;
    t = timer_of(e.kind, int'(e.id));
    check(tx == (e.kind == TMR_RETX), "expiry on the wrong port");
    if (!armed[t]) begin
      check(1'b0, $sformatf("expiry of timer %0d that is not armed", t));
      return;
    end
    check(now >= expiry[t], $sformatf("timer %0d expired at tick %0d, due %0d", t, now, expiry[t]));
    check(cycle <= due_cycle[expiry[t]] + LateBound, $sformatf(
          "timer %0d expired %0d cycles after its tick", t, cycle - due_cycle[expiry[t]]));
    if (tx) begin
      check(expiry[t] >= last_tx_expiry, "transmit expiries out of tick order");
      last_tx_expiry = expiry[t];
    end else begin
      check(expiry[t] >= last_rx_expiry, "receive expiries out of tick order");
      last_rx_expiry = expiry[t];
    end
    armed[t] = 1'b0;
    expired++;
  endtask

  always @(negedge clk) begin
    rx_exp_ready = ($urandom_range(0, 3) != 0);
    tx_exp_ready = ($urandom_range(0, 3) != 0);
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // A timer within two ticks of expiry is not touched, so that its expiry
  // and a new arm never cross inside the wheel
  function automatic bit touchable(input int unsigned t);
    return !armed[t] || expiry[t] > now + 2;
  endfunction

  function automatic bpdc_tmr_arm_t random_arm(input bit tx);
    bpdc_tmr_arm_t a;
    a.kind   = tx ? TMR_RETX : bpdc_tmr_kind_e'($urandom_range(0, 2));
    a.id     = TimerIdW'(tx ? $urandom_range(0, NumDest - 1) : $urandom_range(0, NumStreams - 1));
    a.cancel = ($urandom_range(0, 9) == 0);
    unique case ($urandom_range(
        0, 3
    ))
      0: a.delay = TimerDelayW'($urandom_range(0, 4));
      1: a.delay = TimerDelayW'($urandom_range(1000, 1100));
      2: a.delay = TimerDelayW'($urandom_range(1, 3000));
      default: a.delay = TimerDelayW'($urandom_range(1, 200));
    endcase
    return a;
  endfunction

  task automatic drive_arms(input int unsigned count);
    int unsigned sent;
    sent = 0;
    while (sent < count) begin
      bpdc_tmr_arm_t a;
      bit            tx;
      @(negedge clk);
      rx_arm_valid = 1'b0;
      tx_arm_valid = 1'b0;
      if ($urandom_range(0, 2) != 0) continue;
      tx = ($urandom_range(0, 4) == 0);
      a  = random_arm(tx);
      if (!touchable(timer_of(a.kind, int'(a.id)))) continue;
      if (tx) begin
        tx_arm       = a;
        tx_arm_valid = 1'b1;
      end else begin
        rx_arm       = a;
        rx_arm_valid = 1'b1;
      end
      @(posedge clk);
      while (!(tx ? tx_arm_ready : rx_arm_ready)) @(posedge clk);
      sent++;
    end
    @(negedge clk);
    rx_arm_valid = 1'b0;
    tx_arm_valid = 1'b0;
  endtask

  function automatic int unsigned armed_count();
    int unsigned n;
    n = 0;
    foreach (armed[t]) if (armed[t]) n++;
    return n;
  endfunction

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

  initial begin
    passed         = 0;
    failed         = 0;
    expired        = 0;
    last_rx_expiry = 0;
    last_tx_expiry = 0;
    rx_arm_valid   = 1'b0;
    tx_arm_valid   = 1'b0;
    rx_arm         = '0;
    tx_arm         = '0;
    foreach (armed[t]) armed[t] = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Arms wait for the sweep of the RAMs after reset
    @(negedge clk);
    rx_arm       = '{kind: TMR_ACK, id: '0, cancel: 1'b0, delay: TimerDelayW'(3)};
    rx_arm_valid = 1'b1;
    @(posedge clk);
    check(!rx_arm_ready, "arm taken during the sweep");
    while (!rx_arm_ready) @(posedge clk);
    @(negedge clk);
    rx_arm_valid = 1'b0;

    drive_arms(Arms);

    // Every timer still armed expires within its delay
    repeat (3100 * TickDiv + LateBound) @(posedge clk);
    check(armed_count() == 0, $sformatf("%0d timers never expired", armed_count()));
    check(expired > Arms / 10, $sformatf("only %0d expiries", expired));
    $display("%0d expiries", expired);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "failures");
    $finish;
  end

endmodule
