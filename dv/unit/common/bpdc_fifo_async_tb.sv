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
  localparam longint Watchdog = 2_000_000_000;

  int unsigned passed;
  int unsigned failed;

  // ===========================================================================
  // Clocks
  // ===========================================================================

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
        .WIDTH(Width),
        .DEPTH(DEPTH)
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

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  logic        [Width-1:0] expected       [2] [$];
  int unsigned             pushed         [2];
  int unsigned             popped         [2];
  int unsigned             popped_at_reset[2];
  bit                      done           [2];

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  // Writer of one path: random pushes, counted only when accepted
  task automatic writer(input int p);
    int unsigned serial;
    serial = 0;
    forever begin
      @(posedge wr_clk[p]);
      if (wr_rst_n[p] && push[p] && !full[p] && !wr_peer_rst[p]) begin
        expected[p].push_back(wdata[p]);
        pushed[p]++;
      end
      #1;
      if (done[p]) begin
        push_want[p] = 1'b0;
      end else begin
        push_want[p] = ($urandom_range(0, 3) != 0);
        wdata[p] = {p[3:0], serial[27:0]};
        serial++;
      end
    end
  endtask

  // Reader of one path: random pops, each checked against the queue
  task automatic reader(input int p);
    logic [Width-1:0] want;
    forever begin
      @(posedge rd_clk[p]);
      if (rd_rst_n[p] && pop[p] && !empty[p]) begin
        if (expected[p].size() == 0) begin
          check(1'b0, $sformatf("path %0d popped %h from an empty model", p, rdata[p]));
        end else begin
          want = expected[p].pop_front();
          check(rdata[p] === want, $sformatf("path %0d read %h, expected %h", p, rdata[p], want));
        end
        popped[p]++;
      end
      #1;
      pop_want[p] = ($urandom_range(0, 2) != 0);
    end
  endtask

  // A reset of either side loses every word not yet popped
  task automatic reset_side(input int p, input bit write_side);
    int unsigned cycles;
    cycles = $urandom_range(0, 1) ? 1 : $urandom_range(2, 24);
    popped_at_reset[p] = popped[p];
    if (write_side) begin
      @(negedge wr_clk[p]);
      wr_rst_n[p] = 1'b0;
      expected[p].delete();
      repeat (cycles) @(posedge wr_clk[p]);
      #1;
      wr_rst_n[p] = 1'b1;
    end else begin
      @(negedge rd_clk[p]);
      rd_rst_n[p] = 1'b0;
      expected[p].delete();
      repeat (cycles) @(posedge rd_clk[p]);
      #1;
      rd_rst_n[p] = 1'b1;
    end
  endtask

  // ===========================================================================
  // Reset sequences of both sides
  // ===========================================================================

  // With +reset_sequences the two paths run the reset sequences below under
  // random traffic. A word is expected only if it was pushed while the write
  // side was out of reset, the peer flag low and the FIFO not full. Any reset
  // loses every word not yet popped.
  bit               sequences;
  logic [Width-1:0] seq_model          [2] [$];
  int               seq_pushed         [2];
  int               seq_popped         [2];
  int               seq_errors         [2];
  logic [Width-1:0] seq_next           [2];
  bit               seq_traffic = 1'b1;
  bit               seq_started = 1'b0;

  for (genvar p = 0; p < 2; p++) begin : g_traffic
    always @(negedge wr_rst_n[p] or negedge rd_rst_n[p]) if (sequences) seq_model[p].delete();

    always @(posedge wr_clk[p])
      if (sequences) begin
        if (wr_rst_n[p] && rd_rst_n[p] && push[p] && !full[p] && !wr_peer_rst[p]) begin
          seq_model[p].push_back(wdata[p]);
          seq_pushed[p]++;
        end
        // The flags are checked once the first edges have applied the reset,
        // because the random start state sees no reset edge at time 0
        if (seq_started && !rd_rst_n[p] && !wr_peer_rst[p]) begin
          seq_errors[p]++;
          $display("ERROR path %0d: write side sees the read side live during its reset", p);
        end
        #(100);
        push_want[p] = seq_traffic && ($urandom_range(0, 2) != 0);
        if (push_want[p]) begin
          wdata[p] = seq_next[p];
          seq_next[p]++;
        end
      end

    always @(posedge rd_clk[p])
      if (sequences) begin
        if (rd_rst_n[p] && wr_rst_n[p] && pop[p] && !empty[p]) begin
          if (seq_model[p].size() == 0) begin
            seq_errors[p]++;
            $display("ERROR path %0d: seq_popped %h with nothing seq_pushed", p, rdata[p]);
          end else if (rdata[p] != seq_model[p][0]) begin
            seq_errors[p]++;
            $display("ERROR path %0d: seq_popped %h, want %h", p, rdata[p], seq_model[p][0]);
            void'(seq_model[p].pop_front());
          end else begin
            void'(seq_model[p].pop_front());
            seq_popped[p]++;
          end
        end
        if (seq_started && (!wr_rst_n[p] || !rd_rst_n[p]) && !empty[p]) begin
          seq_errors[p]++;
          $display("ERROR path %0d: not empty during a reset", p);
        end
        if (seq_started && !wr_rst_n[p] && !rd_peer_rst[p]) begin
          seq_errors[p]++;
          $display("ERROR path %0d: read side sees the write side live during its reset", p);
        end
        #(100);
        pop_want[p] = ($urandom_range(0, 3) != 0);
      end
  end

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
  // period of the slow side, and release on the side's own edge as its reset
  // synchronizer does
  function automatic void steps_of(input seq_e seq, output step_t steps[$]);
    case (seq)
      SEQ_WRITE_ONLY:        steps = '{'{0, 1, 0, 20000}, '{1, 1, 0, 0}};
      SEQ_READ_ONLY:         steps = '{'{1, 0, 0, 20000}, '{1, 1, 0, 0}};
      SEQ_WRITE_THEN_READ:
      steps = '{'{0, 1, 0, 7300}, '{0, 0, 0, 9100}, '{1, 0, 0, 11900}, '{1, 1, 0, 0}};
      SEQ_READ_THEN_WRITE:
      steps = '{'{1, 0, 0, 5200}, '{0, 0, 0, 13700}, '{0, 1, 0, 3300}, '{1, 1, 0, 0}};
      SEQ_WRITE_INSIDE_READ:
      steps = '{'{1, 0, 0, 4100}, '{0, 0, 0, 2200}, '{1, 0, 0, 15500}, '{1, 1, 0, 0}};
      SEQ_BOTH_AT_ONCE:      steps = '{'{0, 0, 0, 17000}, '{1, 1, 0, 0}};
      SEQ_SHORT_WRITE:       steps = '{'{0, 1, 2, 50}, '{1, 1, 0, 0}};
      default:               steps = '{'{1, 0, 2, 50}, '{1, 1, 0, 0}};
    endcase
  endfunction

  task automatic apply(input int p, input seq_e seq);
    step_t steps[$];
    steps_of(seq, steps);
    foreach (steps[i]) begin
      wr_rst_n[p] = steps[i].wr_n;
      rd_rst_n[p] = steps[i].rd_n;
      repeat (steps[i].edges) begin
        if (!steps[i].wr_n) @(posedge wr_clk[p]);
        else @(posedge rd_clk[p]);
      end
      if (steps[i].delay != 0) #(steps[i].delay);
    end
  endtask

  // Cycles of each clock from the later release until both peer flags clear
  task automatic handshake(input int p, input string what);
    int cycles;
    cycles = 0;
    while ((wr_peer_rst[p] || rd_peer_rst[p]) && cycles < 100) begin
      @(posedge wr_clk[p] or posedge rd_clk[p]);
      cycles++;
    end
    check(cycles < 100, $sformatf("path %0d %s: peer flags clear", p, what));
  endtask

  task automatic run_sequences();
    wr_rst_n = '0;
    rd_rst_n = '0;
    for (int p = 0; p < 2; p++) begin
      seq_next[p]   = 32'(p) << 28;
      seq_pushed[p] = 0;
      seq_popped[p] = 0;
      seq_errors[p] = 0;
    end
    #(10000);
    seq_started = 1'b1;
    #(10000);
    wr_rst_n = '1;
    rd_rst_n = '1;
    #(200000);

    for (int round = 0; round < 3; round++) begin
      for (int s = 0; s <= int'(SEQ_SHORT_READ); s++) begin
        for (int p = 0; p < 2; p++) begin
          int   popped_before;
          seq_e seq;
          seq = seq_e'(s);
          popped_before = seq_popped[p];
          #($urandom_range(0, 9) * 370);
          apply(p, seq);
          handshake(p, seq.name());
          #(300000);
          check(seq_popped[p] > popped_before, $sformatf(
                "path %0d %s: traffic resumes", p, seq.name()));
        end
      end
    end

    seq_traffic = 1'b0;
    #(200000);
    for (int p = 0; p < 2; p++) begin
      check(seq_errors[p] == 0, $sformatf(
            "path %0d: %0d scoreboard errors, %0d words popped", p, seq_errors[p], seq_popped[p]));
      check(seq_model[p].size() == 0, $sformatf(
            "path %0d: %0d words never arrived", p, seq_model[p].size()));
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    push_want = '0;
    pop_want = '0;
    wr_rst_n = '0;
    rd_rst_n = '0;
    passed = 0;
    failed = 0;
    sequences = $test$plusargs("reset_sequences");
    if (sequences) begin
      run_sequences();
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "bpdc_fifo_async_tb failed");
      $finish;
    end
    for (int p = 0; p < 2; p++) begin
      pushed[p] = 0;
      popped[p] = 0;
      done[p]   = 1'b0;
      wdata[p]  = '0;
    end

    #(20_000);
    @(posedge fast_clk);
    #1;
    wr_rst_n[0] = 1'b1;
    rd_rst_n[1] = 1'b1;
    @(posedge slow_clk);
    #1;
    wr_rst_n[1] = 1'b1;
    rd_rst_n[0] = 1'b1;

    fork
      writer(0);
      writer(1);
      reader(0);
      reader(1);
    join_none

    // Resets of each side alone in mid-traffic
    for (int r = 0; r < Resets; r++) begin
      for (int p = 0; p < 2; p++) begin
        repeat ($urandom_range(200, 600)) @(posedge slow_clk);
        reset_side(p, r[0]);
        repeat (400) @(posedge slow_clk);
        check(popped[p] > popped_at_reset[p], $sformatf(
              "path %0d made no progress after reset %0d", p, r));
      end
    end

    // Run out the remaining words and drain
    wait (pushed[0] >= Words && pushed[1] >= Words);
    done[0] = 1'b1;
    done[1] = 1'b1;
    repeat (100) @(posedge slow_clk);
    for (int p = 0; p < 2; p++) begin
      check(expected[p].size() == 0, $sformatf(
            "path %0d left %0d words unread", p, expected[p].size()));
      check(empty[p] && !full[p], $sformatf("path %0d flags wrong after drain", p));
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
