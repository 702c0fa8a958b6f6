// =============================================================================
// bpdc_fifo_sync_tb.sv : synchronous FIFO testbench
// =============================================================================

module bpdc_fifo_sync_tb;

  localparam int unsigned Width = 64;
  localparam int unsigned Cycles = 40000;

  // Register storage, an odd depth and RAM storage, then register storage
  // with the head in a register at both depths
  localparam int unsigned NumDut = 5;
  localparam int unsigned Depths[NumDut] = '{16, 12, 128, 16, 12};
  localparam bit HeadQ[NumDut] = '{1'b0, 1'b0, 1'b0, 1'b1, 1'b1};

  int unsigned passed;
  int unsigned failed;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic        [NumDut-1:0] push_want;
  logic        [NumDut-1:0] pop_want;
  logic        [NumDut-1:0] push;
  logic        [NumDut-1:0] pop;
  logic        [NumDut-1:0] full;
  logic        [NumDut-1:0] empty;
  logic        [ Width-1:0] wdata     [NumDut];
  logic        [ Width-1:0] rdata     [NumDut];
  int unsigned              count     [NumDut];

  assign push = push_want & ~full;
  assign pop  = pop_want & ~empty;

  for (genvar i = 0; i < NumDut; i++) begin : g_dut
    localparam int unsigned CountW = $clog2(Depths[i] + 1);
    logic [CountW-1:0] dut_count;

    bpdc_fifo_sync #(
        .WIDTH (Width),
        .DEPTH (Depths[i]),
        .HEAD_Q(HeadQ[i])
    ) u_dut (
        .clk_i  (clk),
        .rst_n_i(rst_n),
        .push_i (push[i]),
        .wdata_i(wdata[i]),
        .full_o (full[i]),
        .pop_i  (pop[i]),
        .rdata_o(rdata[i]),
        .empty_o(empty[i]),
        .count_o(dut_count)
    );

    assign count[i] = 32'(dut_count);
  end

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  logic        [Width-1:0] model     [NumDut][$];
  logic        [Width-1:0] want;
  int unsigned             fill_bias;

  initial begin
    passed    = 0;
    failed    = 0;
    rst_n     = 1'b0;
    push_want = '0;
    pop_want  = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int c = 0; c < Cycles; c++) begin
      // Alternate phases that fill and drain
      fill_bias = ((c / 2000) % 2 == 0) ? 3 : 1;
      @(negedge clk);
      for (int i = 0; i < NumDut; i++) begin
        push_want[i] = ($urandom_range(0, 3) < fill_bias);
        pop_want[i]  = ($urandom_range(0, 3) >= fill_bias);
        wdata[i]     = {$urandom, $urandom};
      end
      @(posedge clk);
      for (int i = 0; i < NumDut; i++) begin
        check(count[i] == model[i].size(), $sformatf(
              "fifo %0d count %0d, model %0d", i, count[i], model[i].size()));
        check(full[i] == (model[i].size() == Depths[i]), $sformatf("fifo %0d full flag", i));
        if (pop[i]) begin
          want = model[i].pop_front();
          check(rdata[i] === want, $sformatf("fifo %0d read %h, expected %h", i, rdata[i], want));
        end
        if (push[i]) begin
          model[i].push_back(wdata[i]);
        end
      end
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "bpdc_fifo_sync_tb failed");
    end
    $finish;
  end

  initial begin
    #(2_000_000);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog expired");
  end

endmodule
