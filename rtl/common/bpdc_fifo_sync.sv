// =============================================================================
// bpdc_fifo_sync.sv : synchronous first-word fall-through FIFO
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_fifo_sync #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 16,
    parameter  bit          HEAD_Q = 1'b0,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic              clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input  logic              rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    input  logic              push_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic              full_o,
    input  logic              pop_i,
    output logic [ WIDTH-1:0] rdata_o,
    output logic              empty_o,
    output logic [CountW-1:0] count_o
);

  localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned MaxBits = 4096;

  logic              do_push;
  logic              do_pop;
  logic [ AddrW-1:0] wr_addr_q;
  logic [CountW-1:0] count_q;

  assign full_o  = (count_q == CountW'(DEPTH));
  assign count_o = count_q;
  assign do_push = push_i && !full_o;
  assign do_pop  = pop_i && !empty_o;

  function automatic logic [AddrW-1:0] next_addr(input logic [AddrW-1:0] addr);
    return (32'(addr) == DEPTH - 1) ? '0 : addr + AddrW'(1);
  endfunction

  // ===========================================================================
  // Occupancy and write pointer
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      count_q   <= '0;
      wr_addr_q <= '0;
    end else begin
      count_q <= count_q + CountW'(do_push) - CountW'(do_pop);
      if (do_push) begin
        wr_addr_q <= next_addr(wr_addr_q);
      end
    end
  end

  if (HEAD_Q && WIDTH * DEPTH > MaxBits) begin : g_bad_head
    $error("HEAD_Q needs register storage");
  end

  if (WIDTH * DEPTH <= MaxBits) begin : g_flops

    // =========================================================================
    // Register storage
    // =========================================================================

    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [AddrW-1:0] rd_addr_q;

    always_ff @(posedge clk_i) begin
      if (do_push) begin
        mem_q[wr_addr_q] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        rd_addr_q <= '0;
      end else if (do_pop) begin
        rd_addr_q <= next_addr(rd_addr_q);
      end
    end

    assign empty_o = (count_q == '0);

    if (HEAD_Q) begin : g_head

      // The head is copied into a register every cycle, so rdata_o leaves a
      // flop and the reader sees no read mux. Both candidate entries are read
      // ahead and the late pop picks between them.
      logic [WIDTH-1:0] head_q;
      logic [AddrW-1:0] rd_next;

      assign rd_next = do_pop ? next_addr(rd_addr_q) : rd_addr_q;

      always_ff @(posedge clk_i) begin
        if (do_push && wr_addr_q == rd_next) begin
          head_q <= wdata_i;
        end else if (do_pop) begin
          head_q <= mem_q[next_addr(rd_addr_q)];
        end else begin
          head_q <= mem_q[rd_addr_q];
        end
      end

      assign rdata_o = head_q;

      `BPDC_ASSERT(a_head, empty_o || head_q == mem_q[rd_addr_q], clk_i, rst_n_i)

    end else begin : g_read

      assign rdata_o = mem_q[rd_addr_q];

    end

  end else begin : g_ram

    // =========================================================================
    // RAM storage with a two-entry output stage
    // =========================================================================

    logic [ AddrW-1:0] ram_rd_addr_q;
    logic [CountW-1:0] ram_count_q;
    logic              in_flight_q;
    logic [       1:0] out_count_q;
    logic [ WIDTH-1:0] out_q         [2];
    logic [ WIDTH-1:0] ram_rdata;
    logic              ram_re;
    logic [       1:0] out_after_pop;

    // Issue a read only while the output stage will have room when it lands
    assign out_after_pop = out_count_q + 2'(in_flight_q) - 2'(do_pop);
    assign ram_re        = (ram_count_q != '0) && (out_after_pop < 2'd2);

    bpdc_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_n_i(rst_n_i),
        .we_i   (do_push),
        .waddr_i(wr_addr_q),
        .wdata_i(wdata_i),
        .re_i   (ram_re),
        .raddr_i(ram_rd_addr_q),
        .rdata_o(ram_rdata)
    );

    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        ram_rd_addr_q <= '0;
        ram_count_q   <= '0;
        in_flight_q   <= 1'b0;
        out_count_q   <= '0;
      end else begin
        ram_count_q <= ram_count_q + CountW'(do_push) - CountW'(ram_re);
        in_flight_q <= ram_re;
        out_count_q <= out_after_pop;
        if (ram_re) begin
          ram_rd_addr_q <= next_addr(ram_rd_addr_q);
        end
      end
    end

    // Output stage shift and fill
    always_ff @(posedge clk_i) begin
      if (do_pop) begin
        out_q[0] <= out_q[1];
      end
      if (in_flight_q) begin
        if (out_count_q - 2'(do_pop) == 2'd0) begin
          out_q[0] <= ram_rdata;
        end else begin
          out_q[1] <= ram_rdata;
        end
      end
    end

    // A word shows at the head two cycles after its push, so count_o can be
    // nonzero while empty_o is still asserted.
    assign rdata_o = out_q[0];
    assign empty_o = (out_count_q == '0);

    `BPDC_ASSERT(a_out_stage, out_count_q <= 2'd2, clk_i, rst_n_i)
    `BPDC_ASSERT(a_count_split,
                 count_q == ram_count_q + CountW'(in_flight_q) + CountW'(out_count_q), clk_i,
                 rst_n_i)

  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_NO_OVERFLOW(a_no_push_full, push_i, full_o, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_no_pop_empty, pop_i, empty_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_count_range, 32'(count_q) <= DEPTH, clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_flags_known, {full_o, empty_o, count_o}, clk_i, rst_n_i)
  `BPDC_ASSERT(a_rdata_known, empty_o || !$isunknown(rdata_o), clk_i, rst_n_i)
  `BPDC_COVER(c_full, full_o, clk_i, rst_n_i)

endmodule
