// =============================================================================
// bpdc_tmr_buckets.sv : bucketed wheel of transport timers
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_tmr_buckets
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 512,
    parameter int unsigned BUCKETS     = 1024
) (
    input  logic                 clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input  logic                 rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    input  logic          [15:0] tick_div_i,
    input  logic                 rx_arm_valid_i,
    output logic                 rx_arm_ready_o,
    input  bpdc_tmr_arm_t        rx_arm_i,
    output logic                 rx_exp_valid_o,
    input  logic                 rx_exp_ready_i,
    output bpdc_tmr_exp_t        rx_exp_o,
    input  logic                 tx_arm_valid_i,
    output logic                 tx_arm_ready_o,
    input  bpdc_tmr_arm_t        tx_arm_i,
    output logic                 tx_exp_valid_o,
    input  logic                 tx_exp_ready_i,
    output bpdc_tmr_exp_t        tx_exp_o
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned StreamIdW = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam int unsigned EntryW = 2 + StreamIdW;
  localparam int unsigned Entries = 1 << EntryW;
  localparam int unsigned BucketW = $clog2(BUCKETS);
  localparam int unsigned TickW = TimerDelayW + 2;
  localparam int unsigned SweepW = (EntryW > BucketW) ? EntryW : BucketW;
  localparam int unsigned ExpDepth = 4;

  typedef struct packed {
    logic              valid;
    logic [EntryW-1:0] entry;
  } link_t;

  typedef struct packed {
    logic             armed;
    logic [TickW-1:0] expiry;
  } info_t;

  // ===========================================================================
  // Sequencer states
  // ===========================================================================

  typedef enum logic [3:0] {
    SEQ_SWEEP      = 4'd0,
    SEQ_IDLE       = 4'd1,
    SEQ_ARM_READ   = 4'd2,
    SEQ_ARM_UNLINK = 4'd3,
    SEQ_ARM_HEAD   = 4'd4,
    SEQ_ARM_LINK   = 4'd5,
    SEQ_ARM_FIX    = 4'd6,
    SEQ_SCAN_HEAD  = 4'd7,
    SEQ_SCAN_FIRST = 4'd8,
    SEQ_SCAN_READ  = 4'd9,
    SEQ_SCAN_CHECK = 4'd10
  } seq_state_e;

  seq_state_e state_q;

  // ===========================================================================
  // Tick
  // ===========================================================================

  // An empty bucket takes three cycles to scan, so a tick is never shorter
  // than MinTick cycles whatever the register holds
  localparam logic [15:0] MinTick = 16'd16;

  logic [15:0] tick_length;

  assign tick_length = (tick_div_i < MinTick) ? MinTick : tick_div_i;

  logic [     15:0] divider_q;
  logic [TickW-1:0] now_q;
  logic [TickW-1:0] now_next_q;
  logic [TickW-1:0] scan_tick_q;
  logic             scan_due;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      divider_q  <= '0;
      now_q      <= '0;
      now_next_q <= TickW'(1);
    end else if (state_q == SEQ_SWEEP) begin
      divider_q <= '0;
    end else if (divider_q + 16'd1 >= tick_length) begin
      divider_q  <= '0;
      now_q      <= now_next_q;
      now_next_q <= now_next_q + TickW'(1);
    end else begin
      divider_q <= divider_q + 16'd1;
    end
  end

  // The scan may fall behind the tick while a bucket is long, and it then
  // catches up bucket by bucket
  assign scan_due = (scan_tick_q != now_next_q);

  // ===========================================================================
  // RAMs
  // ===========================================================================

  logic                heads_we;
  logic  [BucketW-1:0] heads_waddr;
  link_t               heads_wdata;
  logic                heads_re;
  logic  [BucketW-1:0] heads_raddr;
  link_t               heads_rdata;
  logic                next_we;
  logic  [ EntryW-1:0] next_waddr;
  link_t               next_wdata;
  logic                prev_we;
  logic  [ EntryW-1:0] prev_waddr;
  link_t               prev_wdata;
  logic                info_we;
  logic  [ EntryW-1:0] info_waddr;
  info_t               info_wdata;
  logic                entry_re;
  logic  [ EntryW-1:0] entry_raddr;
  link_t               next_rdata;
  link_t               prev_rdata;
  info_t               info_rdata;

  bpdc_ram_1r1w #(
      .DEPTH(BUCKETS),
      .WIDTH($bits(link_t))
  ) u_heads (
      .clk_i  (clk_i),
      .we_i   (heads_we),
      .waddr_i(heads_waddr),
      .wdata_i(heads_wdata),
      .re_i   (heads_re),
      .raddr_i(heads_raddr),
      .rdata_o(heads_rdata)
  );

  bpdc_ram_1r1w #(
      .DEPTH(Entries),
      .WIDTH($bits(link_t))
  ) u_next (
      .clk_i  (clk_i),
      .we_i   (next_we),
      .waddr_i(next_waddr),
      .wdata_i(next_wdata),
      .re_i   (entry_re),
      .raddr_i(entry_raddr),
      .rdata_o(next_rdata)
  );

  bpdc_ram_1r1w #(
      .DEPTH(Entries),
      .WIDTH($bits(link_t))
  ) u_prev (
      .clk_i  (clk_i),
      .we_i   (prev_we),
      .waddr_i(prev_waddr),
      .wdata_i(prev_wdata),
      .re_i   (entry_re),
      .raddr_i(entry_raddr),
      .rdata_o(prev_rdata)
  );

  bpdc_ram_1r1w #(
      .DEPTH(Entries),
      .WIDTH($bits(info_t))
  ) u_info (
      .clk_i  (clk_i),
      .we_i   (info_we),
      .waddr_i(info_waddr),
      .wdata_i(info_wdata),
      .re_i   (entry_re),
      .raddr_i(entry_raddr),
      .rdata_o(info_rdata)
  );

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  logic          [     SweepW-1:0] sweep_q;
  logic                            scanning_q;
  link_t                           cursor_q;
  logic          [     EntryW-1:0] arm_entry_q;
  logic                            arm_cancel_q;
  logic          [      TickW-1:0] arm_expiry_q;
  logic                            pick_tx_q;
  logic                            take_rx;
  logic                            take_tx;
  logic                            rx_exp_full;
  logic                            tx_exp_full;
  logic                            exp_push_rx;
  logic                            exp_push_tx;
  bpdc_tmr_exp_t                   exp_word;
  logic                            expire_now;
  logic                            exp_room;
  logic          [     EntryW-1:0] scan_entry;
  logic          [TimerDelayW-1:0] arm_delay;
  logic          [TimerDelayW-1:0] arm_delay_q;
  bpdc_tmr_arm_t                   arm_word;

  // A re-armed entry that the scan was about to visit is stepped over
  link_t                           cursor_after_arm;

  assign cursor_after_arm = (scanning_q && cursor_q.valid && cursor_q.entry == arm_entry_q
                            && info_rdata.armed) ? next_rdata : cursor_q;

  // After an arm the scan gets one step before the next arm, so a stream of
  // arms cannot hold expiries back. The two arm ports take turns.
  logic scan_turn_q;

  always_comb begin
    take_rx = 1'b0;
    take_tx = 1'b0;
    if ((state_q == SEQ_IDLE && !(scan_turn_q && scan_due))
        || (state_q == SEQ_SCAN_READ && !scan_turn_q)) begin
      if (tx_arm_valid_i && (pick_tx_q || !rx_arm_valid_i)) begin
        take_tx = 1'b1;
      end else if (rx_arm_valid_i) begin
        take_rx = 1'b1;
      end
    end
  end

  assign rx_arm_ready_o = take_rx;
  assign tx_arm_ready_o = take_tx;
  assign arm_word = take_tx ? tx_arm_i : rx_arm_i;
  assign arm_delay = (arm_word.delay == '0) ? TimerDelayW'(1) : arm_word.delay;

  assign scan_entry = cursor_q.entry;
  assign expire_now = info_rdata.armed && (info_rdata.expiry == scan_tick_q);
  assign exp_word = '{
          kind: bpdc_tmr_kind_e'(scan_entry[EntryW-1-:2]),
          id: TimerIdW'(scan_entry[StreamIdW-1:0])
      };
  assign exp_room = (exp_word.kind == TMR_RETX) ? !tx_exp_full : !rx_exp_full;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q      <= SEQ_SWEEP;
      scan_turn_q  <= 1'b0;
      sweep_q      <= '0;
      scanning_q   <= 1'b0;
      scan_tick_q  <= TickW'(1);
      cursor_q     <= '0;
      pick_tx_q    <= 1'b0;
      arm_entry_q  <= '0;
      arm_cancel_q <= 1'b0;
      arm_expiry_q <= '0;
      arm_delay_q  <= '0;
    end else begin
      unique case (state_q)
        SEQ_SWEEP: begin
          sweep_q <= sweep_q + SweepW'(1);
          if (sweep_q == '1) state_q <= SEQ_IDLE;
        end

        SEQ_IDLE, SEQ_SCAN_READ: begin
          if (take_rx || take_tx) begin
            scan_turn_q  <= 1'b1;
            scanning_q   <= (state_q == SEQ_SCAN_READ);
            pick_tx_q    <= take_rx;
            arm_entry_q  <= {arm_word.kind, StreamIdW'(arm_word.id)};
            arm_cancel_q <= arm_word.cancel;
            arm_expiry_q <= now_q;
            arm_delay_q  <= arm_delay;
            state_q      <= SEQ_ARM_READ;
          end else if (state_q == SEQ_SCAN_READ) begin
            state_q <= SEQ_SCAN_CHECK;
          end else if (scan_due) begin
            state_q <= SEQ_SCAN_HEAD;
          end
        end

        // The expiry holds the tick of the arm until the delay is added
        // here, before the bucket read of SEQ_ARM_HEAD
        SEQ_ARM_READ: begin
          arm_expiry_q <= arm_expiry_q + TickW'(arm_delay_q);
          state_q      <= SEQ_ARM_UNLINK;
        end
        SEQ_ARM_UNLINK: begin
          cursor_q <= cursor_after_arm;
          if (arm_cancel_q) begin
            state_q <= (scanning_q && cursor_after_arm.valid) ? SEQ_SCAN_READ : SEQ_IDLE;
          end else begin
            state_q <= SEQ_ARM_HEAD;
          end
        end
        SEQ_ARM_HEAD: state_q <= SEQ_ARM_LINK;
        SEQ_ARM_LINK: state_q <= SEQ_ARM_FIX;
        // A scan whose list ended under an arm starts its bucket again,
        // which only revisits entries that are not due
        SEQ_ARM_FIX:  state_q <= (scanning_q && cursor_q.valid) ? SEQ_SCAN_READ : SEQ_IDLE;

        SEQ_SCAN_HEAD: state_q <= SEQ_SCAN_FIRST;
        SEQ_SCAN_FIRST: begin
          scan_turn_q <= 1'b0;
          cursor_q    <= heads_rdata;
          if (heads_rdata.valid) begin
            state_q <= SEQ_SCAN_READ;
          end else begin
            scan_tick_q <= scan_tick_q + TickW'(1);
            state_q     <= SEQ_IDLE;
          end
        end
        SEQ_SCAN_CHECK: begin
          scan_turn_q <= 1'b0;
          if (!expire_now || exp_room) begin
            cursor_q <= next_rdata;
            if (!next_rdata.valid) begin
              scan_tick_q <= scan_tick_q + TickW'(1);
              state_q     <= SEQ_IDLE;
            end else begin
              state_q <= SEQ_SCAN_READ;
            end
          end
        end

        default: state_q <= SEQ_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // RAM accesses of each step
  // ===========================================================================

  logic               unlink;
  logic [BucketW-1:0] unlink_bucket;

  // The neighbours of the entry just read, or its bucket head, skip it
  assign unlink = (state_q == SEQ_ARM_UNLINK && info_rdata.armed)
                || (state_q == SEQ_SCAN_CHECK && expire_now && exp_room);
  assign unlink_bucket = info_rdata.expiry[BucketW-1:0];

  always_comb begin
    heads_re    = 1'b0;
    heads_raddr = scan_tick_q[BucketW-1:0];
    entry_re    = 1'b0;
    entry_raddr = scan_entry;
    heads_we    = 1'b0;
    heads_waddr = unlink_bucket;
    heads_wdata = next_rdata;
    next_we     = 1'b0;
    next_waddr  = prev_rdata.entry;
    next_wdata  = next_rdata;
    prev_we     = 1'b0;
    prev_waddr  = next_rdata.entry;
    prev_wdata  = prev_rdata;
    info_we     = 1'b0;
    info_waddr  = arm_entry_q;
    info_wdata  = '0;
    exp_push_rx = 1'b0;
    exp_push_tx = 1'b0;

    unique case (state_q)
      SEQ_SWEEP: begin
        heads_we    = (32'(sweep_q) < BUCKETS);
        heads_waddr = BucketW'(sweep_q);
        heads_wdata = '0;
        info_we     = (32'(sweep_q) < Entries);
        info_waddr  = EntryW'(sweep_q);
        info_wdata  = '0;
      end

      SEQ_ARM_READ: begin
        entry_re    = 1'b1;
        entry_raddr = arm_entry_q;
      end

      SEQ_SCAN_HEAD: heads_re = 1'b1;

      SEQ_SCAN_READ: begin
        entry_re = !(take_rx || take_tx);
      end

      SEQ_ARM_HEAD: begin
        heads_re    = 1'b1;
        heads_raddr = arm_expiry_q[BucketW-1:0];
      end

      SEQ_ARM_LINK: begin
        // Insert at the head of the new bucket
        heads_we          = 1'b1;
        heads_waddr       = arm_expiry_q[BucketW-1:0];
        heads_wdata       = '{valid: 1'b1, entry: arm_entry_q};
        next_we           = 1'b1;
        next_waddr        = arm_entry_q;
        next_wdata        = heads_rdata;
        prev_we           = heads_rdata.valid;
        prev_waddr        = heads_rdata.entry;
        prev_wdata        = '{valid: 1'b1, entry: arm_entry_q};
        info_we           = 1'b1;
        info_waddr        = arm_entry_q;
        info_wdata.armed  = 1'b1;
        info_wdata.expiry = arm_expiry_q;
      end

      SEQ_ARM_FIX: begin
        prev_we    = 1'b1;
        prev_waddr = arm_entry_q;
        prev_wdata = '0;
      end

      default: ;
    endcase

    if (unlink) begin
      if (prev_rdata.valid) begin
        next_we    = 1'b1;
        next_waddr = prev_rdata.entry;
        next_wdata = next_rdata;
      end else begin
        heads_we    = 1'b1;
        heads_waddr = unlink_bucket;
        heads_wdata = next_rdata;
      end
      prev_we    = next_rdata.valid;
      prev_waddr = next_rdata.entry;
      prev_wdata = prev_rdata;
      info_we    = 1'b1;
      info_waddr = (state_q == SEQ_SCAN_CHECK) ? scan_entry : arm_entry_q;
      info_wdata = '0;
      if (state_q == SEQ_SCAN_CHECK) begin
        exp_push_tx = (exp_word.kind == TMR_RETX);
        exp_push_rx = (exp_word.kind != TMR_RETX);
      end
    end else if (state_q == SEQ_ARM_UNLINK && arm_cancel_q) begin
      info_we    = 1'b1;
      info_waddr = arm_entry_q;
      info_wdata = '0;
    end
  end

  // ===========================================================================
  // Expiry queues
  // ===========================================================================

  logic                          rx_exp_empty;
  logic                          tx_exp_empty;
  // The queues' flags are enough here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(ExpDepth+1)-1:0] rx_exp_count;
  logic [$clog2(ExpDepth+1)-1:0] tx_exp_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bpdc_fifo_sync #(
      .WIDTH($bits(bpdc_tmr_exp_t)),
      .DEPTH(ExpDepth)
  ) u_rx_exp (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (exp_push_rx),
      .wdata_i(exp_word),
      .full_o (rx_exp_full),
      .pop_i  (rx_exp_valid_o && rx_exp_ready_i),
      .rdata_o(rx_exp_o),
      .empty_o(rx_exp_empty),
      .count_o(rx_exp_count)
  );

  bpdc_fifo_sync #(
      .WIDTH($bits(bpdc_tmr_exp_t)),
      .DEPTH(ExpDepth)
  ) u_tx_exp (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (exp_push_tx),
      .wdata_i(exp_word),
      .full_o (tx_exp_full),
      .pop_i  (tx_exp_valid_o && tx_exp_ready_i),
      .rdata_o(tx_exp_o),
      .empty_o(tx_exp_empty),
      .count_o(tx_exp_count)
  );

  assign rx_exp_valid_o = !rx_exp_empty;
  assign tx_exp_valid_o = !tx_exp_empty;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_state_known, state_q, clk_i, rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_rx_exp, rx_exp_valid_o, rx_exp_ready_i, rx_exp_o, clk_i, rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_tx_exp, tx_exp_valid_o, tx_exp_ready_i, tx_exp_o, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_rx_exp_fifo, exp_push_rx, rx_exp_full, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_tx_exp_fifo, exp_push_tx, tx_exp_full, clk_i, rst_n_i)
  `BPDC_ASSERT(a_arm_id_range, !(take_rx || take_tx) || 32'(arm_word.id) < NUM_STREAMS, clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_now_next, now_next_q == now_q + TickW'(1), clk_i, rst_n_i)
  `BPDC_ASSERT(a_one_arm, !(take_rx && take_tx), clk_i, rst_n_i)
  `BPDC_ASSERT(a_scan_not_behind, now_q + TickW'(1) - scan_tick_q <= TickW'(BUCKETS), clk_i,
               rst_n_i)

endmodule
