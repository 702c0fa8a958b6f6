// =============================================================================
// bpdc_tmr_delivery_sva.sv : transport timer delivery bound, for simulation
// =============================================================================

module bpdc_tmr_delivery_sva
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 512,
    parameter int unsigned BUCKETS     = 1024
) (
    input logic                     clk_i,
    input logic                     rst_n_i,
    input logic          [    15:0] tick_length_i,
    input logic                     rx_arm_valid_i,
    input logic                     rx_arm_ready_o,
    input bpdc_tmr_arm_t            rx_arm_i,
    input logic                     tx_arm_valid_i,
    input logic                     tx_arm_ready_o,
    input bpdc_tmr_arm_t            tx_arm_i,
    input logic [TimerDelayW+1:0]   now_i,
    input logic                     sent_i,
    input bpdc_tmr_exp_t            sent_exp_i,
    input logic                     stalled_i
);

  localparam int unsigned StreamIdW = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam int unsigned EntryW    = 2 + StreamIdW;
  localparam int unsigned Entries   = 1 << EntryW;
  localparam int unsigned TickW     = TimerDelayW + 2;
  localparam int unsigned Timers    = 3 * NUM_STREAMS + NumDest;
  localparam longint      Bound     = 9 * BUCKETS + 8 * Timers;

  // ===========================================================================
  // Running timers
  // ===========================================================================

  typedef struct {
    int unsigned entry;
    int unsigned gen;
  } ref_t;

  typedef struct {
    int unsigned entry;
    int unsigned gen;
    longint      start;
  } due_t;

  bit          armed[Entries];
  logic [TickW-1:0] expiry[Entries];
  int unsigned gen[Entries];
  ref_t        by_tick[logic [TickW-1:0]][$];
  due_t        due_list[$];
  ref_t        starting[$];
  longint      live_q;
  logic [TickW-1:0] last_now_q;
  bit          applies;
  bit          early;
  longint      worst;

  logic          take;
  bpdc_tmr_arm_t arm;
  int unsigned   arm_entry;
  int unsigned   sent_entry;

  assign take       = (rx_arm_valid_i && rx_arm_ready_o) || (tx_arm_valid_i && tx_arm_ready_o);
  assign arm        = (tx_arm_valid_i && tx_arm_ready_o) ? tx_arm_i : rx_arm_i;
  assign arm_entry  = int'({arm.kind, StreamIdW'(arm.id)});
  assign sent_entry = int'({sent_exp_i.kind, StreamIdW'(sent_exp_i.id)});

  // The bound is claimed only for a tick long enough that the walk keeps up
  assign applies = 64'(tick_length_i) * BUCKETS >= Bound;

  // The oldest due timer that is still running waits longest
  always_comb begin
    worst = 0;
    foreach (due_list[i]) begin
      if (armed[due_list[i].entry] && gen[due_list[i].entry] == due_list[i].gen) begin
        worst = live_q - due_list[i].start;
        break;
      end
    end
  end

  // A timer sent out before its tick, or not running, is early
  assign early = sent_i && !(armed[sent_entry]
                             && (now_i - expiry[sent_entry]) < TickW'(1 << (TickW - 1)));

  // Cycles in which the walk waits for room in a full expiry queue do not
  // count, because the bound assumes that each port takes its expiry at once
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      foreach (armed[e]) begin
        armed[e] = 1'b0;
        gen[e]   = 0;
      end
      by_tick.delete();
      due_list.delete();
      live_q     <= 0;
      last_now_q <= '0;
    end else begin
      live_q     <= live_q + (stalled_i ? 0 : 1);
      last_now_q <= now_i;

      if (now_i != last_now_q && by_tick.exists(now_i)) begin
        starting = by_tick[now_i];
        foreach (starting[i]) begin
          if (armed[starting[i].entry] && gen[starting[i].entry] == starting[i].gen) begin
            due_list.push_back('{entry: starting[i].entry, gen: starting[i].gen, start: live_q});
          end
        end
        by_tick.delete(now_i);
      end

      if (sent_i) begin
        armed[sent_entry] = 1'b0;
        gen[sent_entry]   = gen[sent_entry] + 1;
      end

      if (take) begin
        gen[arm_entry]    = gen[arm_entry] + 1;
        armed[arm_entry]  = !arm.cancel;
        expiry[arm_entry] = now_i + TickW'((arm.delay == '0) ? TimerDelayW'(1) : arm.delay);
        if (!arm.cancel) begin
          by_tick[expiry[arm_entry]].push_back('{entry: arm_entry, gen: gen[arm_entry]});
        end
      end

      while (due_list.size() != 0 && !(armed[due_list[0].entry]
                                        && gen[due_list[0].entry] == due_list[0].gen)) begin
        void'(due_list.pop_front());
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_leaves_due :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) !early)
  else $error("%m: a_leaves_due");

  a_delivery_bound :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) !applies || worst <= Bound)
  else $error("%m: a_delivery_bound, a timer due %0d cycles ago", worst);

endmodule

bind bpdc_tmr_buckets bpdc_tmr_delivery_sva #(
    .NUM_STREAMS(NUM_STREAMS),
    .BUCKETS    (BUCKETS)
) u_delivery_sva (
    .clk_i         (clk_i),
    .rst_n_i       (rst_n_i),
    .tick_length_i (tick_length),
    .rx_arm_valid_i(rx_arm_valid_i),
    .rx_arm_ready_o(rx_arm_ready_o),
    .rx_arm_i      (rx_arm_i),
    .tx_arm_valid_i(tx_arm_valid_i),
    .tx_arm_ready_o(tx_arm_ready_o),
    .tx_arm_i      (tx_arm_i),
    .now_i         (now_q),
    .sent_i        (exp_push_rx || exp_push_tx),
    .sent_exp_i    (exp_word),
    .stalled_i     (state_q == SEQ_SCAN_CHECK && expire_now && !exp_room)
);
