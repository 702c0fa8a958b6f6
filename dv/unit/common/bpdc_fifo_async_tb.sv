// =============================================================================
// bpdc_fifo_async_tb.sv : dual-clock FIFO testbench
// =============================================================================

`timescale 1ps / 1ps

module bpdc_fifo_async_tb;

  localparam int unsigned Width = 32;
  localparam int unsigned Depth = 16;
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
        .DEPTH(Depth)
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
  // Sequence
  // ===========================================================================

  initial begin
    push_want = '0;
    pop_want = '0;
    wr_rst_n = '0;
    rd_rst_n = '0;
    passed = 0;
    failed = 0;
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
