// =============================================================================
// bpdc_tmr_delivery_fv.sv : transport timer delivery bound proof wrapper
// =============================================================================

module bpdc_tmr_delivery_fv
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 4,
    parameter int unsigned BUCKETS     = 2,
    parameter int unsigned RUNNING     = 1
) (
    input logic          clk_i,
    input logic          rst_n_i,
    input logic          rx_arm_valid_i,
    input bpdc_tmr_arm_t rx_arm_i,
    input logic          tx_arm_valid_i,
    input bpdc_tmr_arm_t tx_arm_i,
    // The watched timer, held for the whole trace
    input logic [$clog2(NUM_STREAMS)+1:0] watch_entry_i
);

  // ===========================================================================
  // Bound
  // ===========================================================================

  // At most RUNNING timers run at once. One wheel round costs at most 9
  // cycles per bucket and 8 per running timer, and the tick is the shortest
  // that keeps the walk within it, or the wheel's own shortest of 16.
  localparam int unsigned StreamIdW = $clog2(NUM_STREAMS);
  localparam int unsigned EntryW    = 2 + StreamIdW;
  localparam int unsigned Entries   = 1 << EntryW;
  localparam int unsigned Bound     = 9 * BUCKETS + 8 * RUNNING;
  localparam int unsigned TickDiv   = (Bound + BUCKETS - 1) / BUCKETS;
  localparam int unsigned ShadowW   = 6;
  localparam int unsigned WaitW     = $clog2(Bound + 2);
  localparam int unsigned MaxDelay  = 4 * BUCKETS;
  localparam int unsigned CountW    = $clog2(Entries + 1);

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic          rx_arm_ready;
  logic          rx_exp_valid;
  bpdc_tmr_exp_t rx_exp;
  logic          tx_arm_ready;
  logic          tx_exp_valid;
  bpdc_tmr_exp_t tx_exp;

  // Both expiry ports take every expiry in the cycle it is offered
  bpdc_tmr_buckets #(
      .NUM_STREAMS(NUM_STREAMS),
      .BUCKETS    (BUCKETS)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_n_i       (rst_n_i),
      .tick_div_i    (16'(TickDiv)),
      .rx_arm_valid_i(rx_arm_valid_i),
      .rx_arm_ready_o(rx_arm_ready),
      .rx_arm_i      (rx_arm_i),
      .rx_exp_valid_o(rx_exp_valid),
      .rx_exp_ready_i(1'b1),
      .rx_exp_o      (rx_exp),
      .tx_arm_valid_i(tx_arm_valid_i),
      .tx_arm_ready_o(tx_arm_ready),
      .tx_arm_i      (tx_arm_i),
      .tx_exp_valid_o(tx_exp_valid),
      .tx_exp_ready_i(1'b1),
      .tx_exp_o      (tx_exp)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic              started_q = 1'b0;
  logic [EntryW-1:0] watch_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    watch_q   <= watch_entry_i;
  end

  // One reset at the start. The receive transport arms only its three kinds
  // for its streams, and the transmit transport arms only the retransmit
  // timer of its two destinations. Delays of up to four rounds reach every
  // case of the walk (due, a later round, re-armed and cancelled).
  always_comb begin
    assume (rst_n_i == started_q);
    if (started_q) begin
      assume (watch_entry_i == watch_q);
    end
    if (rx_arm_valid_i) begin
      assume (rx_arm_i.kind != TMR_RETX);
      assume (rx_arm_i.id < TimerIdW'(NUM_STREAMS));
      assume (rx_arm_i.delay < TimerDelayW'(MaxDelay));
    end
    if (tx_arm_valid_i) begin
      assume (tx_arm_i.kind == TMR_RETX);
      assume (tx_arm_i.id < TimerIdW'(NumDest));
      assume (tx_arm_i.delay < TimerDelayW'(MaxDelay));
    end
  end

  // ===========================================================================
  // Timers as the ports see them
  // ===========================================================================

  logic                        take_rx;
  logic                        take_tx;
  bpdc_tmr_arm_t               arm;
  logic          [ EntryW-1:0] arm_entry;
  logic          [ShadowW-1:0] arm_expiry;
  logic          [ShadowW-1:0] now;
  logic          [ EntryW-1:0] sent_entry;
  logic                        sent;

  // The low bits of the wheel's own tick count are enough, because every
  // delay is shorter than their range
  assign now        = u_dut.now_q[ShadowW-1:0];
  assign take_rx    = rx_arm_valid_i && rx_arm_ready;
  assign take_tx    = tx_arm_valid_i && tx_arm_ready;
  assign arm        = take_tx ? tx_arm_i : rx_arm_i;
  assign arm_entry  = {arm.kind, StreamIdW'(arm.id)};
  assign arm_expiry = now + ShadowW'((arm.delay == '0) ? TimerDelayW'(1) : arm.delay);

  // A timer is sent out when the walk puts its expiry into a queue
  assign sent       = u_dut.exp_push_rx || u_dut.exp_push_tx;
  assign sent_entry = {u_dut.exp_word.kind, StreamIdW'(u_dut.exp_word.id)};

  logic [Entries-1:0] armed_q;
  logic               due_q;
  logic [ShadowW-1:0] expiry_q;
  logic [  WaitW-1:0] wait_q;
  logic               leaves;
  logic               due;
  logic               arm_watched;

  assign arm_watched = (take_rx || take_tx) && arm_entry == watch_entry_i;
  assign leaves      = sent && sent_entry == watch_entry_i;
  assign due         = armed_q[watch_entry_i] && (due_q || now == expiry_q);

  // Every timer's running state, for the limit below, and the expiry and
  // wait of the watched one. An arm replaces the running timer, and a
  // cancel stops it. Counting starts in the first cycle of the tick in
  // which the timer is due.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      armed_q <= '0;
      due_q   <= 1'b0;
      wait_q  <= '0;
    end else begin
      if (sent) begin
        armed_q[sent_entry] <= 1'b0;
      end
      if (take_rx || take_tx) begin
        armed_q[arm_entry] <= !arm.cancel;
      end
      if (arm_watched) begin
        due_q    <= 1'b0;
        expiry_q <= arm_expiry;
        wait_q   <= '0;
      end else if (leaves) begin
        due_q  <= 1'b0;
        wait_q <= '0;
      end else if (due) begin
        due_q <= 1'b1;
        if (wait_q <= WaitW'(Bound)) begin
          wait_q <= wait_q + WaitW'(1);
        end
      end
    end
  end

  // A new timer starts only while fewer than RUNNING run, so the proof
  // covers every trace with up to RUNNING timers at once
  logic [CountW-1:0] running;

  always_comb begin
    running = '0;
    for (int e = 0; e < Entries; e++) begin
      running = running + CountW'(armed_q[e]);
    end
    if ((take_rx || take_tx) && !arm.cancel && !armed_q[arm_entry]) begin
      assume (running < CountW'(RUNNING));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // The watched timer, and so every timer, is sent out within the bound
  always_comb begin
    if (rst_n_i) begin
      a_delivery_bound : assert (wait_q <= WaitW'(Bound));
    end
  end

  // The bounded proof is not empty only if a timer can wait this long
  always_comb begin
    if (rst_n_i) begin
      c_timer_sent : cover (leaves && wait_q != '0);
      c_long_wait : cover (leaves && wait_q >= WaitW'(Bound / 4));
    end
  end

endmodule
