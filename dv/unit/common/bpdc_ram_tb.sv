// =============================================================================
// bpdc_ram_tb.sv : RAM wrapper read latency testbench
// =============================================================================

module bpdc_ram_tb #(
    parameter int unsigned READ_LATENCY = 1
);

  localparam int unsigned Depth = 64;
  localparam int unsigned Width = 40;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned Cycles = 20000;

  int unsigned passed;
  int unsigned failed;

  logic        clk;
  logic        rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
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
  // Devices under test
  // ===========================================================================

  logic             sp_en;
  logic             sp_we;
  logic [AddrW-1:0] sp_addr;
  logic [Width-1:0] sp_wdata;
  logic [Width-1:0] sp_rdata;

  logic             dp_we;
  logic [AddrW-1:0] dp_waddr;
  logic [Width-1:0] dp_wdata;
  logic             dp_re;
  logic [AddrW-1:0] dp_raddr;
  logic [Width-1:0] dp_rdata;

  bpdc_ram_sp #(
      .DEPTH       (Depth),
      .WIDTH       (Width),
      .READ_LATENCY(READ_LATENCY)
  ) u_sp (
      .clk_i  (clk),
      .rst_n_i(rst_n),
      .en_i   (sp_en),
      .we_i   (sp_we),
      .addr_i (sp_addr),
      .wdata_i(sp_wdata),
      .rdata_o(sp_rdata)
  );

  bpdc_ram_1r1w #(
      .DEPTH       (Depth),
      .WIDTH       (Width),
      .READ_LATENCY(READ_LATENCY)
  ) u_dp (
      .clk_i  (clk),
      .rst_n_i(rst_n),
      .we_i   (dp_we),
      .waddr_i(dp_waddr),
      .wdata_i(dp_wdata),
      .re_i   (dp_re),
      .raddr_i(dp_raddr),
      .rdata_o(dp_rdata)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // Each read is queued with its due cycle. Only words written since the start
  // are compared, because the contents are not reset.
  typedef struct {
    longint unsigned  due;
    logic [Width-1:0] data;
  } read_t;

  logic            [Width-1:0] sp_model   [Depth];
  logic            [Width-1:0] dp_model   [Depth];
  bit                          sp_known   [Depth];
  bit                          dp_known   [Depth];
  read_t                       sp_reads   [    $];
  read_t                       dp_reads   [    $];
  longint unsigned             cycle;
  int unsigned                 sp_checked;
  int unsigned                 dp_checked;
  int unsigned                 dp_same;

  task automatic drive(input int unsigned read_bias);
    @(negedge clk);
    sp_en    = ($urandom_range(0, 3) != 0);
    sp_we    = ($urandom_range(0, 99) >= read_bias);
    sp_addr  = AddrW'($urandom);
    sp_wdata = Width'({$urandom, $urandom});

    dp_we    = ($urandom_range(0, 99) >= read_bias);
    dp_waddr = AddrW'($urandom);
    dp_wdata = Width'({$urandom, $urandom});
    dp_re    = ($urandom_range(0, 99) < read_bias);
    // Aim some reads at the word written in the same cycle
    dp_raddr = ($urandom_range(0, 7) == 0) ? dp_waddr : AddrW'($urandom);
  endtask

  // Expected data leaves the queue in the cycle it is due
  task automatic sample ();
    @(posedge clk);
    cycle++;

    while (sp_reads.size() != 0 && sp_reads[0].due == cycle) begin
      read_t r = sp_reads.pop_front();
      check(sp_rdata === r.data, $sformatf(
            "single port read %h, expected %h at latency %0d", sp_rdata, r.data, READ_LATENCY));
      sp_checked++;
    end
    while (dp_reads.size() != 0 && dp_reads[0].due == cycle) begin
      read_t r = dp_reads.pop_front();
      check(dp_rdata === r.data, $sformatf(
            "1R1W read %h, expected %h at latency %0d", dp_rdata, r.data, READ_LATENCY));
      dp_checked++;
    end

    // Single port: a read sees every earlier write
    if (sp_en && !sp_we && sp_known[sp_addr]) begin
      sp_reads.push_back('{cycle + READ_LATENCY, sp_model[sp_addr]});
    end
    if (sp_en && sp_we) begin
      sp_model[sp_addr] = sp_wdata;
      sp_known[sp_addr] = 1'b1;
    end

    // 1R1W: a read of the word written in the same cycle returns the old data
    if (dp_re && dp_known[dp_raddr]) begin
      dp_reads.push_back('{cycle + READ_LATENCY, dp_model[dp_raddr]});
      if (dp_we && dp_waddr == dp_raddr) begin
        dp_same++;
      end
    end
    if (dp_we) begin
      dp_model[dp_waddr] = dp_wdata;
      dp_known[dp_waddr] = 1'b1;
    end
  endtask

  // ===========================================================================
  // Reset case
  // ===========================================================================

  // A write taken into the input stage when reset starts is dropped, and a
  // read in the second cycle after reset returns the word as it was before.
  // At latency 1 the write has reached the array by then. The enables stay
  // low in the cycle of the release, as the single-port wrapper requires.
  task automatic reset_case();
    int unsigned      addr;
    logic [Width-1:0] sp_expect;
    logic [Width-1:0] dp_expect;

    addr = 0;
    while (addr < Depth - 1 && !(sp_known[addr] && dp_known[addr])) begin
      addr++;
    end
    check(sp_known[addr] && dp_known[addr], "no word written by both ports");

    @(negedge clk);
    sp_en    = 1'b1;
    sp_we    = 1'b1;
    sp_addr  = AddrW'(addr);
    sp_wdata = ~sp_model[addr];
    dp_we    = 1'b1;
    dp_re    = 1'b0;
    dp_waddr = AddrW'(addr);
    dp_wdata = ~dp_model[addr];
    sp_expect = (READ_LATENCY >= 2) ? sp_model[addr] : sp_wdata;
    dp_expect = (READ_LATENCY >= 2) ? dp_model[addr] : dp_wdata;

    @(negedge clk);
    sp_en = 1'b0;
    sp_we = 1'b0;
    dp_we = 1'b0;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    sp_en    = 1'b1;
    sp_addr  = AddrW'(addr);
    dp_re    = 1'b1;
    dp_raddr = AddrW'(addr);
    @(negedge clk);
    sp_en = 1'b0;
    dp_re = 1'b0;
    repeat (READ_LATENCY - 1) @(negedge clk);
    check(sp_rdata === sp_expect, $sformatf(
          "single port read %h after reset, expected %h", sp_rdata, sp_expect));
    check(dp_rdata === dp_expect, $sformatf("1R1W read %h after reset, expected %h", dp_rdata,
                                            dp_expect));
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  initial begin
    passed     = 0;
    failed     = 0;
    cycle      = 0;
    sp_checked = 0;
    dp_checked = 0;
    dp_same    = 0;
    sp_en      = 1'b0;
    sp_we      = 1'b0;
    dp_we      = 1'b0;
    dp_re      = 1'b0;
    rst_n      = 1'b0;
    repeat (2) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Fill, then mixed traffic with phases of reads on every cycle
    for (int c = 0; c < Cycles; c++) begin
      if (c < 2 * Depth) begin
        drive(0);
      end else if ((c / 1000) % 2 == 0) begin
        drive(50);
      end else begin
        drive(100);
      end
      sample ();
    end

    // Drain the reads in flight
    repeat (READ_LATENCY + 1) begin
      drive(0);
      sample ();
    end

    check(sp_reads.size() == 0 && dp_reads.size() == 0, "reads left in flight");
    check(sp_checked > Cycles / 4, $sformatf("only %0d single port reads checked", sp_checked));
    check(dp_checked > Cycles / 4, $sformatf("only %0d 1R1W reads checked", dp_checked));
    check(dp_same > 100, $sformatf("only %0d reads of the word being written", dp_same));

    reset_case();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "bpdc_ram_tb failed");
    end
    $finish;
  end

  initial begin
    #(2_000_000);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog expired");
  end

endmodule
