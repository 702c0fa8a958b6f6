// =============================================================================
// bpdc_fifo_async_tb.sv : dual-clock FIFO testbench
// =============================================================================

`timescale 1ps / 1ps

module bpdc_fifo_async_tb #(
    parameter int unsigned DEPTH = 16
);

  localparam int unsigned Width = 32;
  localparam int unsigned FastHalf = 1042;  // 480 MHz
  localparam int unsigned SlowHalf = 3200;  // 156.25 MHz
  localparam int unsigned Words = 20000;
  localparam int unsigned Resets = 40;
  localparam int unsigned Phases = 600;
  localparam longint Watchdog = 64'd4_000_000_000;

  // A side must show a reset of its peer at the latest on this edge of its
  // own clock after the assertion: two flag stages plus one edge that may
  // fall in the setup window
  localparam int unsigned SeenBy = 4;

  // Releases follow the side's own edge, as its reset synchronizer does
  localparam int unsigned ReleaseDelay = 20;

  int unsigned passed;
  int unsigned failed;

  // ===========================================================================
  // Clocks
  // ===========================================================================

  // Fast edges fall on even and slow edges on odd picoseconds, so a reset
  // moved by an even offset from an edge of one clock never meets an edge of
  // the other exactly
  logic fast_clk;
  logic slow_clk;

  initial begin
    fast_clk = 1'b0;
    forever #(FastHalf) fast_clk = ~fast_clk;
  end

  initial begin
    slow_clk = 1'b0;
    #(777);
    forever #(SlowHalf) slow_clk = ~slow_clk;
  end

  // ===========================================================================
  // One direction under test
  // ===========================================================================

  // Path 0 writes on the fast clock and reads on the slow one, path 1 the
  // reverse.
  logic [1:0] wr_clk;
  logic [1:0] rd_clk;
  logic [1:0] wr_rst_n;
  logic [1:0] rd_rst_n;
  logic [1:0] push;
  logic [1:0] pop;
  logic [1:0] push_want;
  logic [1:0] pop_want;
  logic [1:0] full;
  logic [1:0] empty;
  logic [1:0] wr_peer_rst;
  logic [1:0] rd_peer_rst;
  logic [Width-1:0] wdata[2];
  logic [Width-1:0] rdata[2];

  assign wr_clk = {slow_clk, fast_clk};
  assign rd_clk = {fast_clk, slow_clk};

  // Requests are gated by the flags as a first-word fall-through user would
  assign push   = push_want & ~full;
  assign pop    = pop_want & ~empty;

  for (genvar p = 0; p < 2; p++) begin : g_path
    bpdc_fifo_async #(
        .WIDTH  (Width),
        .DEPTH  (DEPTH),
        .WR_HOLD(p == 0 ? bpdc_pkg::CdcHoldCore : bpdc_pkg::CdcHoldMac),
        .RD_HOLD(p == 0 ? bpdc_pkg::CdcHoldMac : bpdc_pkg::CdcHoldCore)
    ) u_dut (
        .wr_clk_i     (wr_clk[p]),
        .wr_rst_n_i   (wr_rst_n[p]),
        .push_i       (push[p]),
        .wdata_i      (wdata[p]),
        .full_o       (full[p]),
        .wr_peer_rst_o(wr_peer_rst[p]),
        .rd_clk_i     (rd_clk[p]),
        .rd_rst_n_i   (rd_rst_n[p]),
        .pop_i        (pop[p]),
        .rdata_o      (rdata[p]),
        .empty_o      (empty[p]),
        .rd_peer_rst_o(rd_peer_rst[p])
    );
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
  // Reset drivers
  // ===========================================================================

  // Every reset goes through these tasks, which note the time of each
  // assertion before they drive it
  time         wr_rst_at  [2];
  time         rd_rst_at  [2];
  time         wr_free_at [2];
  time         rd_free_at [2];
  int          wr_pulses  [2];
  int          rd_pulses  [2];
  time         wr_edge_at [2];
  time         rd_edge_at [2];
  bit          rules;
  int unsigned rule_errors[2];
  bit          wr_owes    [2];
  bit          rd_owes    [2];
  int unsigned wr_edges   [2];
  int unsigned rd_edges   [2];
  int unsigned missed     [2];

  task automatic assert_wr(input int p);
    wr_rst_at[p] = $time;
    rd_owes[p]   = 1'b1;
    rd_edges[p]  = 0;
    wr_pulses[p]++;
    wr_gone(p);
    wr_rst_n[p] = 1'b0;
  endtask

  task automatic assert_rd(input int p);
    rd_rst_at[p] = $time;
    wr_owes[p]   = 1'b1;
    wr_edges[p]  = 0;
    rd_pulses[p]++;
    rd_gone(p);
    rd_rst_n[p] = 1'b0;
  endtask

  task automatic release_wr(input int p, input int unsigned edges);
    repeat (edges) @(posedge wr_clk[p]);
    #(ReleaseDelay);
    wr_free_at[p] = $time;
    wr_rst_n[p]   = 1'b1;
  endtask

  task automatic release_rd(input int p, input int unsigned edges);
    repeat (edges) @(posedge rd_clk[p]);
    #(ReleaseDelay);
    rd_free_at[p] = $time;
    rd_rst_n[p]   = 1'b1;
  endtask

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  // Every accepted word waits here until it is popped or a reset takes it.
  // A write reset takes the words behind it only once the read side shows
  // it, because the read side may pop them until then. A read reset takes
  // them at once, and a word the write side takes after a read reset dies
  // when the write side shows that reset. Each pop must be the oldest live
  // word, whole, so a lost, repeated or mixed word fails.
  typedef struct {
    logic [Width-1:0] data;
    bit               write_reset;
  } entry_t;

  entry_t                  model        [2] [$];
  int unsigned             taken        [2];
  int unsigned             delivered    [2];
  int unsigned             dropped      [2];
  bit                      traffic;
  bit                      draining;
  logic        [Width-1:0] serial       [2];
  int unsigned             push_percent;
  int unsigned             pop_percent;

  function automatic void wr_gone(input int p);
    for (int i = 0; i < model[p].size(); i++) model[p][i].write_reset = 1'b1;
  endfunction

  function automatic void rd_gone(input int p);
    dropped[p] += model[p].size();
    model[p].delete();
  endfunction

  function automatic void drop_where(input int p, input bit write_reset);
    entry_t kept[$];
    for (int i = 0; i < model[p].size(); i++) begin
      if (model[p][i].write_reset == write_reset) dropped[p]++;
      else kept.push_back(model[p][i]);
    end
    model[p] = kept;
  endfunction

  for (genvar p = 0; p < 2; p++) begin : g_board
    // Write side: the pointer clears on every edge that shows the peer flag
    always @(posedge wr_clk[p]) begin
      if (wr_rst_n[p] && wr_peer_rst[p]) begin
        drop_where(p, 1'b0);
      end
      if (wr_rst_n[p] && push[p] && !full[p] && !wr_peer_rst[p]) begin
        model[p].push_back('{data: wdata[p], write_reset: 1'b0});
        taken[p]++;
      end
      #(100);
      push_want[p] = traffic && !draining && ($urandom_range(1, 100) <= push_percent);
      if (push_want[p]) begin
        wdata[p]  = serial[p];
        serial[p] = serial[p] + 1;
      end
    end

    // Read side: an edge that shows the peer flag ends the words of a
    // write reset
    always @(posedge rd_clk[p]) begin
      if (!rd_rst_n[p] || rd_peer_rst[p]) begin
        drop_where(p, 1'b1);
      end
      if (rd_rst_n[p] && pop[p] && !empty[p]) begin
        int found;
        found = -1;
        for (int i = 0; i < model[p].size(); i++)
        if (found < 0 && model[p][i].data === rdata[p]) found = i;
        if (found < 0) begin
          check(1'b0, $sformatf("path %0d popped %h, which is not a live word", p, rdata[p]));
        end else begin
          check(found == 0, $sformatf("path %0d popped %h past %0d live words", p, rdata[p], found
                ));
          repeat (found + 1) void'(model[p].pop_front());
          delivered[p]++;
        end
      end
      #(100);
      pop_want[p] = traffic && ($urandom_range(1, 100) <= pop_percent);
    end
  end

  // ===========================================================================
  // Flag rules
  // ===========================================================================

  // A side's flags change only on an edge of its own clock or when its own
  // reset asserts. While its own reset is asserted it shows the peer in
  // reset and takes nothing. Every assertion of the peer's reset, however
  // short, is shown by the SeenBy-th edge, and it is shown for as long as
  // the peer stays in reset past that edge.

  task automatic rule(input int p, input bit ok, input string what);
    if (!ok) begin
      rule_errors[p]++;
      if (rule_errors[p] <= 10) $display("ERROR path %0d at %0t: %s", p, $time, what);
    end
  endtask

  // An edge in the same step as the peer's assertion sampled the flags
  // before it, so it is not counted
  for (genvar p = 0; p < 2; p++) begin : g_rules
    always @(posedge wr_clk[p]) begin
      wr_edge_at[p] = $time;
      if (rules && rd_rst_at[p] != $time) begin
        if (!wr_rst_n[p] && wr_rst_at[p] != $time) begin
          rule(p, wr_peer_rst[p] && !full[p], "write side in reset shows no peer reset");
        end
        if (!wr_rst_n[p] || wr_peer_rst[p]) wr_owes[p] = 1'b0;
        wr_edges[p]++;
        if (wr_edges[p] == SeenBy && wr_owes[p]) missed[p]++;
        rule(p, wr_edges[p] != SeenBy || !wr_owes[p], "write side missed a read reset");
        rule(p, wr_edges[p] < SeenBy || rd_rst_n[p] || wr_peer_rst[p],
             "write side shows the read side live in its reset");
      end
    end

    always @(posedge rd_clk[p]) begin
      rd_edge_at[p] = $time;
      if (rules && wr_rst_at[p] != $time) begin
        if (!rd_rst_n[p] && rd_rst_at[p] != $time) begin
          rule(p, rd_peer_rst[p] && empty[p], "read side in reset shows no peer reset");
        end
        if (!rd_rst_n[p] || rd_peer_rst[p]) rd_owes[p] = 1'b0;
        rd_edges[p]++;
        if (rd_edges[p] == SeenBy && rd_owes[p]) missed[p]++;
        rule(p, rd_edges[p] != SeenBy || !rd_owes[p], "read side missed a write reset");
        rule(p, rd_edges[p] < SeenBy || wr_rst_n[p] || rd_peer_rst[p],
             "read side shows the write side live in its reset");
      end
    end

    always @(full[p] or wr_peer_rst[p]) begin
      if (rules) begin
        rule(p, $time == wr_edge_at[p] || $time == wr_rst_at[p], $sformatf(
             "write flags changed off the write clock (full %b, peer reset %b)",
             full[p],
             wr_peer_rst[p]
             ));
      end
    end

    always @(empty[p] or rd_peer_rst[p]) begin
      if (rules) begin
        rule(p, $time == rd_edge_at[p] || $time == rd_rst_at[p], $sformatf(
             "read flags changed off the read clock (empty %b, peer reset %b)",
             empty[p],
             rd_peer_rst[p]
             ));
      end
    end
  end

  // ===========================================================================
  // Common steps
  // ===========================================================================

  // Time from the later release until both peer flags clear, at most
  // eleven MAC cycles for resets of any length
  localparam time MacPeriod = 2 * SlowHalf;
  localparam time Bound = 11 * MacPeriod;

  time longest_handshake[2];

  task automatic handshake(input int p, input string what);
    int  cycles;
    time from;
    time took;
    cycles = 0;
    from   = wr_free_at[p] > rd_free_at[p] ? wr_free_at[p] : rd_free_at[p];
    while ((wr_peer_rst[p] || rd_peer_rst[p]) && cycles < 100) begin
      @(posedge wr_clk[p] or posedge rd_clk[p]);
      cycles++;
    end
    took = $time - from;
    check(cycles < 100, $sformatf("path %0d %s: peer flags clear", p, what));
    check(took <= Bound, $sformatf("path %0d %s: handshake took %0d ps", p, what, took));
    if (took > longest_handshake[p]) longest_handshake[p] = took;
  endtask

  // Both resets from power-up, with the registers in a random state
  task automatic power_up();
    for (int p = 0; p < 2; p++) begin
      serial[p]    = 32'(p) << 28;
      wdata[p]     = '0;
      taken[p]     = 0;
      delivered[p] = 0;
      dropped[p]   = 0;
    end
    assert_wr(0);
    assert_wr(1);
    assert_rd(0);
    assert_rd(1);
    #(20_000);
    rules = 1'b1;
    fork
      release_wr(0, 1);
      release_wr(1, 1);
      release_rd(0, 1);
      release_rd(1, 1);
    join
    handshake(0, "power-up");
    handshake(1, "power-up");
  endtask

  // Stop the writers, let the readers empty both paths, check the end state
  task automatic drain();
    draining = 1'b1;
    repeat (200) @(posedge slow_clk);
    for (int p = 0; p < 2; p++) begin
      check(model[p].size() == 0, $sformatf("path %0d left %0d words unread", p, model[p].size()));
      check(empty[p] && !full[p], $sformatf("path %0d flags wrong after drain", p));
      check(rule_errors[p] == 0, $sformatf("path %0d: %0d flag rule errors", p, rule_errors[p]));
      $display(
          "path %0d: %0d words taken, %0d delivered, %0d lost to %0d write and %0d read resets", p,
          taken[p], delivered[p], dropped[p], wr_pulses[p], rd_pulses[p]);
      $display("path %0d: longest handshake %0d ps after the later release", p,
               longest_handshake[p]);
    end
  endtask

  // ===========================================================================
  // Resets of one side alone in traffic
  // ===========================================================================

  task automatic run_traffic();
    push_percent = 75;
    pop_percent  = 67;
    traffic      = 1'b1;
    power_up();

    for (int r = 0; r < Resets; r++) begin
      for (int p = 0; p < 2; p++) begin
        int unsigned resumed_from;
        int unsigned edges;
        repeat ($urandom_range(200, 600)) @(posedge slow_clk);
        resumed_from = delivered[p];
        edges = $urandom_range(0, 1) ? 1 : $urandom_range(2, 24);
        if (r[0]) begin
          @(negedge wr_clk[p]);
          assert_wr(p);
          release_wr(p, edges);
        end else begin
          @(negedge rd_clk[p]);
          assert_rd(p);
          release_rd(p, edges);
        end
        repeat (400) @(posedge slow_clk);
        check(delivered[p] > resumed_from, $sformatf(
              "path %0d made no progress after reset %0d", p, r));
      end
    end

    wait (taken[0] >= Words && taken[1] >= Words);
    drain();
  endtask

  // ===========================================================================
  // Reset sequences of both sides
  // ===========================================================================

  typedef enum int {
    SEQ_WRITE_ONLY,
    SEQ_READ_ONLY,
    SEQ_WRITE_THEN_READ,
    SEQ_READ_THEN_WRITE,
    SEQ_WRITE_INSIDE_READ,
    SEQ_BOTH_AT_ONCE,
    SEQ_SHORT_WRITE,
    SEQ_SHORT_READ
  } seq_e;

  // One step of a sequence sets both resets, waits for edges of the clock of
  // the side it holds in reset, then for a delay in ps
  typedef struct {
    bit          wr_n;
    bit          rd_n;
    int unsigned edges;
    int unsigned delay;
  } step_t;

  // The short sequences last two cycles of the fast side, shorter than one
  // period of the slow side
  function automatic void steps_of(input seq_e seq, output step_t steps[$]);
    case (seq)
      SEQ_WRITE_ONLY: steps = '{'{0, 1, 0, 20000}, '{1, 1, 0, 0}};
      SEQ_READ_ONLY: steps = '{'{1, 0, 0, 20000}, '{1, 1, 0, 0}};
      SEQ_WRITE_THEN_READ:
      steps = '{'{0, 1, 0, 7300}, '{0, 0, 0, 9100}, '{1, 0, 0, 11900}, '{1, 1, 0, 0}};
      SEQ_READ_THEN_WRITE:
      steps = '{'{1, 0, 0, 5200}, '{0, 0, 0, 13700}, '{0, 1, 0, 3300}, '{1, 1, 0, 0}};
      SEQ_WRITE_INSIDE_READ:
      steps = '{'{1, 0, 0, 4100}, '{0, 0, 0, 2200}, '{1, 0, 0, 15500}, '{1, 1, 0, 0}};
      SEQ_BOTH_AT_ONCE: steps = '{'{0, 0, 0, 17000}, '{1, 1, 0, 0}};
      SEQ_SHORT_WRITE: steps = '{'{0, 1, 2, 0}, '{1, 1, 0, 0}};
      default: steps = '{'{1, 0, 2, 0}, '{1, 1, 0, 0}};
    endcase
  endfunction

  // A release lands just after an edge of the side's own clock
  task automatic apply(input int p, input seq_e seq);
    step_t steps[$];
    steps_of(seq, steps);
    foreach (steps[i]) begin
      if (wr_rst_n[p] && !steps[i].wr_n) assert_wr(p);
      if (rd_rst_n[p] && !steps[i].rd_n) assert_rd(p);
      if (!wr_rst_n[p] && steps[i].wr_n) release_wr(p, 1);
      if (!rd_rst_n[p] && steps[i].rd_n) release_rd(p, 1);
      repeat (steps[i].edges) begin
        if (!steps[i].wr_n) @(posedge wr_clk[p]);
        else @(posedge rd_clk[p]);
      end
      if (steps[i].delay != 0) #(steps[i].delay);
    end
  endtask

  task automatic run_sequences();
    push_percent = 67;
    pop_percent  = 75;
    traffic      = 1'b1;
    power_up();
    #(200000);

    for (int round = 0; round < 3; round++) begin
      for (int s = 0; s <= int'(SEQ_SHORT_READ); s++) begin
        for (int p = 0; p < 2; p++) begin
          int unsigned resumed_from;
          seq_e        seq;
          seq    = seq_e'(s);
          resumed_from = delivered[p];
          #($urandom_range(0, 9) * 370);
          apply(p, seq);
          handshake(p, seq.name());
          #(300000);
          check(delivered[p] > resumed_from, $sformatf("path %0d %s: traffic resumes", p, seq.name()
                ));
        end
      end
    end

    drain();
  endtask

  // ===========================================================================
  // Reset phases against the other clock
  // ===========================================================================

  // Each round asserts one or both resets of a path at a chosen offset from
  // an edge of the other side's clock, from far before it to just after it,
  // so assertions land in every part of the peer's cycle and in its setup
  // window. Pulses last from one own edge up, and the second reset follows
  // the first by a sub-cycle or multi-cycle gap in either order.
  localparam int Offsets[16] = '{
      -400,
      -160,
      -100,
      -60,
      -40,
      -20,
      -10,
      -4,
      -2,
      0,
      2,
      4,
      10,
      40,
      160,
      900
  };

  typedef enum int {
    PH_WRITE,
    PH_READ,
    PH_WRITE_THEN_READ,
    PH_READ_THEN_WRITE
  } phase_e;

  int unsigned near_edge[2];

  // Wait for an edge of the given clock of path p, then for the offset; a
  // negative offset aims before the following edge
  task automatic aim(input int p, input bit at_write_clock, input int offset);
    bit          slow;
    int unsigned period;
    slow   = at_write_clock ? p == 1 : p == 0;
    period = slow ? 2 * SlowHalf : 2 * FastHalf;
    if (at_write_clock) @(posedge wr_clk[p]);
    else @(posedge rd_clk[p]);
    if (offset < 0) #(period + offset);
    else if (offset > 0) #(offset);
    if (offset >= -100 && offset <= 10) near_edge[p]++;
  endtask

  // Pulse lengths in own edges: mostly the shortest, some longer
  function automatic int unsigned pulse_edges();
    int unsigned pick;
    pick = $urandom_range(0, 9);
    if (pick < 4) return 1;
    if (pick < 7) return $urandom_range(2, 4);
    return $urandom_range(5, 30);
  endfunction

  task automatic run_phases();
    push_percent = 70;
    pop_percent  = 70;
    traffic      = 1'b1;
    power_up();
    #(100_000);

    for (int round = 0; round < Phases; round++) begin
      for (int p = 0; p < 2; p++) begin
        phase_e      kind;
        int          offset;
        int unsigned gap;
        int unsigned wr_len;
        int unsigned rd_len;
        int unsigned resumed_from;

        kind   = phase_e'($urandom_range(0, 3));
        offset = Offsets[$urandom_range(0, 15)];
        if ($urandom_range(0, 3) == 0) offset = 2 * $urandom_range(0, 3000);
        gap = 2 * ($urandom_range(0, 1) ? $urandom_range(1, 1500) : $urandom_range(1, 8000)) + 1;
        wr_len = pulse_edges();
        rd_len = pulse_edges();
        resumed_from = delivered[p];

        // The write reset is aimed at the read clock and the read reset at the
        // write clock. The gap to the second reset is odd, so it lands off the
        // edges of its own clock.
        case (kind)
          PH_WRITE: begin
            aim(p, 1'b0, offset);
            assert_wr(p);
            release_wr(p, wr_len);
          end
          PH_READ: begin
            aim(p, 1'b1, offset);
            assert_rd(p);
            release_rd(p, rd_len);
          end
          PH_WRITE_THEN_READ: begin
            aim(p, 1'b0, offset);
            assert_wr(p);
            fork
              release_wr(p, wr_len);
              begin
                #(gap);
                if (rd_rst_n[p]) begin
                  assert_rd(p);
                  release_rd(p, rd_len);
                end
              end
            join
          end
          default: begin
            aim(p, 1'b1, offset);
            assert_rd(p);
            fork
              release_rd(p, rd_len);
              begin
                #(gap);
                if (wr_rst_n[p]) begin
                  assert_wr(p);
                  release_wr(p, wr_len);
                end
              end
            join
          end
        endcase

        handshake(p, kind.name());
        repeat ($urandom_range(20, 120)) @(posedge slow_clk);
        check(delivered[p] > resumed_from, $sformatf(
              "path %0d round %0d %s: traffic resumes", p, round, kind.name()));
      end
    end

    for (int p = 0; p < 2; p++) begin
      check(near_edge[p] > Phases / 4, $sformatf(
            "path %0d: %0d assertions near a peer edge", p, near_edge[p]));
      check(missed[p] == 0, $sformatf("path %0d: %0d resets missed", p, missed[p]));
    end
    drain();
  endtask

  // ===========================================================================
  // Reset just after a side's own request rose
  // ===========================================================================

  // A side is reset again a few peer edges after its request rose, before
  // the peer has answered it, or a few edges after a reset of the peer,
  // while the peer is still starting. The assertion is placed just ahead of
  // a peer edge. The peer's synchronizer, or the model of it, may then keep
  // the request from before the reset, so the peer raises its acknowledge
  // once more after the side has already sampled it low in its hold. The probes below count that
  // low-then-high sequence during the hold and the hold ending on a high
  // acknowledge.
  localparam int unsigned Restarts = 400;

  logic        [1:0] wr_req_seen;
  logic        [1:0] rd_req_seen;
  logic        [1:0] wr_held_seen;
  logic        [1:0] rd_held_seen;
  logic        [1:0] wr_ack_low_seen;
  logic        [1:0] rd_ack_low_seen;

  int unsigned       wr_stale_rises  [2];
  int unsigned       rd_stale_rises  [2];
  int unsigned       wr_held_on_ack  [2];
  int unsigned       rd_held_on_ack  [2];
  bit                wr_saw_low      [2];
  bit                rd_saw_low      [2];

  // The first edge with the hold ended acts on the sample taken two own
  // edges earlier. The cover points of a hold ending on a high acknowledge
  // need that sample to come before the peer's acknowledge fell, so the
  // smallest time from the fall to the sample is kept.
  time               wr_ack_fell_at  [2];
  time               rd_ack_fell_at  [2];
  time               wr_hold_margin  [2];
  time               rd_hold_margin  [2];
  bit                wr_held_before  [2];
  bit                rd_held_before  [2];

  for (genvar p = 0; p < 2; p++) begin : g_probe
    assign wr_req_seen[p]     = g_path[p].u_dut.wr_req_q;
    assign rd_req_seen[p]     = g_path[p].u_dut.rd_req_q;
    assign wr_held_seen[p]    = g_path[p].u_dut.wr_held;
    assign rd_held_seen[p]    = g_path[p].u_dut.rd_held;
    assign wr_ack_low_seen[p] = g_path[p].u_dut.wr_peer_ack_n;
    assign rd_ack_low_seen[p] = g_path[p].u_dut.rd_peer_ack_n;

    always @(posedge g_path[p].u_dut.rd_ack_n_q) wr_ack_fell_at[p] = $time;
    always @(posedge g_path[p].u_dut.wr_ack_n_q) rd_ack_fell_at[p] = $time;

    always @(posedge wr_clk[p]) begin
      if (wr_held_seen[p] && !wr_held_before[p] && wr_ack_fell_at[p] > wr_rst_at[p]) begin
        time since;
        since = $time - 2 * (p == 0 ? 2 * FastHalf : 2 * SlowHalf) - wr_ack_fell_at[p];
        if (since < wr_hold_margin[p]) wr_hold_margin[p] = since;
      end
      wr_held_before[p] = wr_held_seen[p];
    end

    always @(posedge rd_clk[p]) begin
      if (rd_held_seen[p] && !rd_held_before[p] && rd_ack_fell_at[p] > rd_rst_at[p]) begin
        time since;
        since = $time - 2 * (p == 0 ? 2 * SlowHalf : 2 * FastHalf) - rd_ack_fell_at[p];
        if (since < rd_hold_margin[p]) rd_hold_margin[p] = since;
      end
      rd_held_before[p] = rd_held_seen[p];
    end

    always @(posedge wr_clk[p] or negedge wr_rst_n[p]) begin
      if (!wr_rst_n[p]) begin
        wr_saw_low[p] = 1'b0;
      end else if (!wr_req_seen[p]) begin
        if (wr_held_seen[p] && !wr_ack_low_seen[p]) wr_held_on_ack[p]++;
        if (!wr_held_seen[p] && wr_ack_low_seen[p]) wr_saw_low[p] = 1'b1;
        if (!wr_held_seen[p] && !wr_ack_low_seen[p] && wr_saw_low[p]) begin
          wr_stale_rises[p]++;
          wr_saw_low[p] = 1'b0;
        end
      end
    end

    always @(posedge rd_clk[p] or negedge rd_rst_n[p]) begin
      if (!rd_rst_n[p]) begin
        rd_saw_low[p] = 1'b0;
      end else if (!rd_req_seen[p]) begin
        if (rd_held_seen[p] && !rd_ack_low_seen[p]) rd_held_on_ack[p]++;
        if (!rd_held_seen[p] && rd_ack_low_seen[p]) rd_saw_low[p] = 1'b1;
        if (!rd_held_seen[p] && !rd_ack_low_seen[p] && rd_saw_low[p]) begin
          rd_stale_rises[p]++;
          rd_saw_low[p] = 1'b0;
        end
      end
    end
  end

  // Start one side, or its peer when peer_first is set, let the given number
  // of peer edges pass after the side's request rose or after the peer's
  // release, and reset the side offset ps ahead of the next peer edge
  task automatic restart(input int p, input bit write_side, input bit peer_first,
                         input int unsigned edges, input int unsigned offset);
    bit          slow;
    int unsigned period;
    slow   = write_side ? p == 0 : p == 1;
    period = slow ? 2 * SlowHalf : 2 * FastHalf;

    if (write_side) begin
      if (peer_first) begin
        assert_rd(p);
        release_rd(p, 1);
      end else begin
        assert_wr(p);
        release_wr(p, 1);
        @(posedge wr_req_seen[p]);
      end
      repeat (edges) @(posedge rd_clk[p]);
      @(posedge rd_clk[p]);
      #(period - offset);
      assert_wr(p);
      release_wr(p, 1);
    end else begin
      if (peer_first) begin
        assert_wr(p);
        release_wr(p, 1);
      end else begin
        assert_rd(p);
        release_rd(p, 1);
        @(posedge rd_req_seen[p]);
      end
      repeat (edges) @(posedge wr_clk[p]);
      @(posedge wr_clk[p]);
      #(period - offset);
      assert_rd(p);
      release_rd(p, 1);
    end
  endtask

  task automatic run_restarts();
    push_percent = 70;
    pop_percent  = 70;
    traffic      = 1'b1;
    power_up();
    #(100_000);

    for (int round = 0; round < Restarts; round++) begin
      for (int p = 0; p < 2; p++) begin
        bit          write_side;
        int unsigned edges;
        int unsigned offset;
        int unsigned resumed_from;
        write_side   = round[0];
        edges        = $urandom_range(0, 3);
        offset       = 2 * $urandom_range(1, 50);
        resumed_from = delivered[p];
        restart(p, write_side, round[1], edges, offset);
        handshake(p, write_side ? "write restart" : "read restart");
        repeat ($urandom_range(20, 80)) @(posedge slow_clk);
        check(delivered[p] > resumed_from, $sformatf(
              "path %0d round %0d: traffic resumes after a restart", p, round));
      end
    end

    // The core side samples its peer early enough in its hold to see the
    // repeated acknowledge, the MAC side's first sample comes after it
    check(wr_stale_rises[0] > 0, $sformatf(
          "path 0 write side saw %0d repeated acknowledges in its hold", wr_stale_rises[0]));
    check(rd_stale_rises[1] > 0, $sformatf(
          "path 1 read side saw %0d repeated acknowledges in its hold", rd_stale_rises[1]));
    for (int p = 0; p < 2; p++) begin
      $display("path %0d: repeated acknowledges in the hold %0d write, %0d read", p,
               wr_stale_rises[p], rd_stale_rises[p]);
      $display("path %0d: holds ended on a high acknowledge %0d write, %0d read", p,
               wr_held_on_ack[p], rd_held_on_ack[p]);
      $display("path %0d: hold margin %0d ps write, %0d ps read", p, wr_hold_margin[p],
               rd_hold_margin[p]);
      check(missed[p] == 0, $sformatf("path %0d: %0d resets missed", p, missed[p]));
    end
    drain();
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    push_want = '0;
    pop_want = '0;
    wr_rst_n = '1;
    rd_rst_n = '1;
    passed = 0;
    failed = 0;
    rules = 1'b0;
    traffic = 1'b0;
    draining = 1'b0;
    for (int p = 0; p < 2; p++) begin
      wr_pulses[p]         = 0;
      rd_pulses[p]         = 0;
      rule_errors[p]       = 0;
      missed[p]            = 0;
      near_edge[p]         = 0;
      wr_rst_at[p]         = 0;
      rd_rst_at[p]         = 0;
      wr_free_at[p]        = 0;
      rd_free_at[p]        = 0;
      longest_handshake[p] = 0;
      wr_stale_rises[p]    = 0;
      rd_stale_rises[p]    = 0;
      wr_held_on_ack[p]    = 0;
      rd_held_on_ack[p]    = 0;
      wr_ack_fell_at[p]    = 0;
      rd_ack_fell_at[p]    = 0;
      wr_hold_margin[p]    = Watchdog;
      rd_hold_margin[p]    = Watchdog;
      wr_held_before[p]    = 1'b0;
      rd_held_before[p]    = 1'b0;
    end

    if ($test$plusargs("reset_restarts")) begin
      run_restarts();
    end else if ($test$plusargs("reset_phases")) begin
      run_phases();
    end else if ($test$plusargs("reset_sequences")) begin
      run_sequences();
    end else begin
      run_traffic();
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "bpdc_fifo_async_tb failed");
    end
    $finish;
  end

  initial begin
    #(Watchdog);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog expired");
  end

endmodule
