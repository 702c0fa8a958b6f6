// =============================================================================
// bpdc_common_probe_tb.sv : asynchronous FIFO resets and peer flags
// =============================================================================

`timescale 1ns / 1ps

module bpdc_common_probe_tb;

  localparam int unsigned Width = 32;
  localparam int unsigned Depth = 8;
  localparam int unsigned NumPaths = 2;
  localparam int unsigned HandshakeCycles = 8;
  localparam real WatchdogNs = 400_000.0;

  // Path 0 writes at 480 MHz and reads at 156.25 MHz, path 1 the reverse
  localparam real WrHalf[NumPaths] = '{1.0417, 3.2};
  localparam real RdHalf[NumPaths] = '{3.2, 1.0417};

  // ===========================================================================
  // Clocks, resets and the FIFOs
  // ===========================================================================

  logic [NumPaths-1:0]            wr_clk = '0;
  logic [NumPaths-1:0]            rd_clk = '0;
  logic [NumPaths-1:0]            wr_rst_n;
  logic [NumPaths-1:0]            rd_rst_n;
  logic [NumPaths-1:0]            push;
  logic [NumPaths-1:0]            push_want = '0;
  logic [NumPaths-1:0][Width-1:0] wdata = '0;
  logic [NumPaths-1:0]            full;
  logic [NumPaths-1:0]            wr_peer_rst;
  logic [NumPaths-1:0]            pop;
  logic [NumPaths-1:0]            pop_want = '0;
  logic [NumPaths-1:0][Width-1:0] rdata;
  logic [NumPaths-1:0]            empty;
  logic [NumPaths-1:0]            rd_peer_rst;

  for (genvar p = 0; p < NumPaths; p++) begin : g_path
    initial begin
      #(0.3 + 0.7 * p);
      forever #(WrHalf[p]) wr_clk[p] = !wr_clk[p];
    end

    initial begin
      #(0.9 + 0.4 * p);
      forever #(RdHalf[p]) rd_clk[p] = !rd_clk[p];
    end

    // Requests are gated by the flags as a first-word fall-through user does
    assign push[p] = push_want[p] && !full[p];
    assign pop[p]  = pop_want[p] && !empty[p];

    bpdc_fifo_async #(
        .WIDTH(Width),
        .DEPTH(Depth)
    ) u_fifo (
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
  // Results
  // ===========================================================================

  int passed = 0;
  int failed = 0;
  int errors[NumPaths];

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL @%0t: %s", $realtime, what);
    end
  endtask

  // ===========================================================================
  // Traffic and scoreboard
  // ===========================================================================

  // A word is expected only if it was pushed while the write side was out of
  // reset, the peer flag low and the FIFO not full. Any reset loses every
  // word not yet popped.
  logic [Width-1:0] model          [NumPaths] [$];
  int               pushed         [NumPaths];
  int               popped         [NumPaths];
  logic [Width-1:0] next_word      [NumPaths];
  bit               traffic = 1'b1;
  bit               started = 1'b0;

  for (genvar p = 0; p < NumPaths; p++) begin : g_traffic
    always @(negedge wr_rst_n[p] or negedge rd_rst_n[p]) model[p].delete();

    always @(posedge wr_clk[p]) begin
      if (wr_rst_n[p] && rd_rst_n[p] && push[p] && !full[p] && !wr_peer_rst[p]) begin
        model[p].push_back(wdata[p]);
        pushed[p]++;
      end
      // The flags are checked once the first edges have applied the reset,
      // because the random start state sees no reset edge at time 0
      if (started && !rd_rst_n[p] && !wr_peer_rst[p]) begin
        errors[p]++;
        $display("ERROR path %0d: write side sees the read side live during its reset", p);
      end
      #0.1;
      push_want[p] = traffic && ($urandom_range(0, 2) != 0);
      if (push_want[p]) begin
        wdata[p] = next_word[p];
        next_word[p]++;
      end
    end

    always @(posedge rd_clk[p]) begin
      if (rd_rst_n[p] && wr_rst_n[p] && pop[p] && !empty[p]) begin
        if (model[p].size() == 0) begin
          errors[p]++;
          $display("ERROR path %0d: popped %h with nothing pushed", p, rdata[p]);
        end else if (rdata[p] != model[p][0]) begin
          errors[p]++;
          $display("ERROR path %0d: popped %h, want %h", p, rdata[p], model[p][0]);
          void'(model[p].pop_front());
        end else begin
          void'(model[p].pop_front());
          popped[p]++;
        end
      end
      if (started && (!wr_rst_n[p] || !rd_rst_n[p]) && !empty[p]) begin
        errors[p]++;
        $display("ERROR path %0d: not empty during a reset", p);
      end
      if (started && !wr_rst_n[p] && !rd_peer_rst[p]) begin
        errors[p]++;
        $display("ERROR path %0d: read side sees the write side live during its reset", p);
      end
      #0.1;
      pop_want[p] = ($urandom_range(0, 3) != 0);
    end
  end

  // ===========================================================================
  // Reset sequences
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

  task automatic apply(input int p, input seq_e seq);
    case (seq)
      SEQ_WRITE_ONLY: begin
        wr_rst_n[p] = 1'b0;
        #20;
        wr_rst_n[p] = 1'b1;
      end
      SEQ_READ_ONLY: begin
        rd_rst_n[p] = 1'b0;
        #20;
        rd_rst_n[p] = 1'b1;
      end
      SEQ_WRITE_THEN_READ: begin
        wr_rst_n[p] = 1'b0;
        #7.3;
        rd_rst_n[p] = 1'b0;
        #9.1;
        wr_rst_n[p] = 1'b1;
        #11.9;
        rd_rst_n[p] = 1'b1;
      end
      SEQ_READ_THEN_WRITE: begin
        rd_rst_n[p] = 1'b0;
        #5.2;
        wr_rst_n[p] = 1'b0;
        #13.7;
        rd_rst_n[p] = 1'b1;
        #3.3;
        wr_rst_n[p] = 1'b1;
      end
      SEQ_WRITE_INSIDE_READ: begin
        rd_rst_n[p] = 1'b0;
        #4.1;
        wr_rst_n[p] = 1'b0;
        #2.2;
        wr_rst_n[p] = 1'b1;
        #15.5;
        rd_rst_n[p] = 1'b1;
      end
      SEQ_BOTH_AT_ONCE: begin
        wr_rst_n[p] = 1'b0;
        rd_rst_n[p] = 1'b0;
        #17;
        wr_rst_n[p] = 1'b1;
        rd_rst_n[p] = 1'b1;
      end
      // Two cycles of the fast side, shorter than one period of the slow side,
      // asserted at any time and released on the side's own edge as its reset
      // synchronizer does
      SEQ_SHORT_WRITE: begin
        wr_rst_n[p] = 1'b0;
        repeat (2) @(posedge wr_clk[p]);
        #0.05;
        wr_rst_n[p] = 1'b1;
      end
      default: begin
        rd_rst_n[p] = 1'b0;
        repeat (2) @(posedge rd_clk[p]);
        #0.05;
        rd_rst_n[p] = 1'b1;
      end
    endcase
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

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    wr_rst_n = '0;
    rd_rst_n = '0;
    for (int p = 0; p < NumPaths; p++) begin
      next_word[p] = 32'(p) << 28;
      pushed[p] = 0;
      popped[p] = 0;
      errors[p] = 0;
    end
    #10;
    started = 1'b1;
    #10;
    wr_rst_n = '1;
    rd_rst_n = '1;
    #200;

    for (int round = 0; round < 3; round++) begin
      for (int s = 0; s <= int'(SEQ_SHORT_READ); s++) begin
        for (int p = 0; p < NumPaths; p++) begin
          int   popped_before;
          seq_e seq;
          seq = seq_e'(s);
          popped_before = popped[p];
          #($urandom_range(0, 9) * 0.37);
          apply(p, seq);
          handshake(p, seq.name());
          #300;
          check(popped[p] > popped_before, $sformatf("path %0d %s: traffic resumes", p, seq.name()
                ));
        end
      end
    end

    traffic = 1'b0;
    #200;
    for (int p = 0; p < NumPaths; p++) begin
      check(errors[p] == 0, $sformatf(
            "path %0d: %0d scoreboard errors, %0d words popped", p, errors[p], popped[p]));
      check(model[p].size() == 0, $sformatf("path %0d: %0d words never arrived", p, model[p].size()
            ));
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "common probe failed");
    $finish;
  end

  initial begin
    #(WatchdogNs);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog expired");
  end

endmodule
