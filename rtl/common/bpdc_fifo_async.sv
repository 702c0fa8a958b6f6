// =============================================================================
// bpdc_fifo_async.sv : dual-clock first-word fall-through FIFO
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_fifo_async #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 16
) (
    // Write side
    input  logic             wr_clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input  logic             wr_rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             push_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic             full_o,
    output logic             wr_peer_rst_o,

    // Read side
    input  logic             rd_clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rd_rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             pop_i,
    output logic [WIDTH-1:0] rdata_o,
    output logic             empty_o,
    output logic             rd_peer_rst_o
);

  localparam int unsigned AddrW = $clog2(DEPTH);
  localparam int unsigned PtrW = AddrW + 1;

  function automatic logic [PtrW-1:0] to_gray(input logic [PtrW-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic logic [PtrW-1:0] from_gray(input logic [PtrW-1:0] gray);
    logic [PtrW-1:0] bin;
    bin[PtrW-1] = gray[PtrW-1];
    for (int b = PtrW - 2; b >= 0; b--) begin
      bin[b] = bin[b+1] ^ gray[b];
    end
    return bin;
  endfunction

  // ===========================================================================
  // Reset handshake
  // ===========================================================================

  // Either reset clears both live flags at once, so a reset pulse shorter
  // than a peer clock period is never missed. Each side then waits for the
  // other side's live flag, which rises only after that side has cleared its
  // pointer, so neither side ever compares against a stale pointer.
  logic both_rst_n;
  logic wr_live;
  logic rd_live;
  logic wr_peer_live;
  logic rd_peer_live;
  logic wr_active;
  logic rd_active;

  assign both_rst_n = wr_rst_n_i & rd_rst_n_i;

  bpdc_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_wr_live_sync (
      .clk_i  (wr_clk_i),
      .rst_n_i(both_rst_n),
      .d_i    (1'b1),
      .q_o    (wr_live)
  );

  bpdc_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_rd_live_sync (
      .clk_i  (rd_clk_i),
      .rst_n_i(both_rst_n),
      .d_i    (1'b1),
      .q_o    (rd_live)
  );

  bpdc_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_rd_live_to_wr (
      .clk_i  (wr_clk_i),
      .rst_n_i(both_rst_n),
      .d_i    (rd_live),
      .q_o    (wr_peer_live)
  );

  bpdc_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_wr_live_to_rd (
      .clk_i  (rd_clk_i),
      .rst_n_i(both_rst_n),
      .d_i    (wr_live),
      .q_o    (rd_peer_live)
  );

  assign wr_active     = wr_live && wr_peer_live;
  assign rd_active     = rd_live && rd_peer_live;
  assign wr_peer_rst_o = !wr_active;
  assign rd_peer_rst_o = !rd_active;

  // ===========================================================================
  // Write side
  // ===========================================================================

  logic [ PtrW-1:0] wr_bin_q;
  logic [ PtrW-1:0] wr_gray_q;
  logic [ PtrW-1:0] wr_rd_gray;
  logic [ PtrW-1:0] wr_rd_bin;
  logic             do_push;
  logic [WIDTH-1:0] mem_q      [DEPTH];
  logic [ PtrW-1:0] rd_bin_q;
  logic [ PtrW-1:0] rd_gray_q;
  logic [ PtrW-1:0] rd_wr_gray;
  logic             do_pop;

  assign wr_rd_bin = from_gray(wr_rd_gray);
  assign full_o    = wr_active && (wr_bin_q - wr_rd_bin == PtrW'(DEPTH));
  assign do_push   = push_i && wr_active && !full_o;

  always_ff @(posedge wr_clk_i or negedge wr_rst_n_i) begin
    if (!wr_rst_n_i) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else if (!wr_live) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else if (do_push) begin
      wr_bin_q  <= wr_bin_q + PtrW'(1);
      wr_gray_q <= to_gray(wr_bin_q + PtrW'(1));
    end
  end

  always_ff @(posedge wr_clk_i) begin
    if (do_push) begin
      mem_q[wr_bin_q[AddrW-1:0]] <= wdata_i;
    end
  end

  bpdc_sync #(
      .WIDTH (PtrW),
      .STAGES(2)
  ) u_rd_ptr_to_wr (
      .clk_i  (wr_clk_i),
      .rst_n_i(wr_rst_n_i),
      .d_i    (rd_gray_q),
      .q_o    (wr_rd_gray)
  );

  // ===========================================================================
  // Read side
  // ===========================================================================


  assign empty_o = !rd_active || (rd_gray_q == rd_wr_gray);
  assign do_pop  = pop_i && !empty_o;
  assign rdata_o = mem_q[rd_bin_q[AddrW-1:0]];

  always_ff @(posedge rd_clk_i or negedge rd_rst_n_i) begin
    if (!rd_rst_n_i) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else if (!rd_live) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else if (do_pop) begin
      rd_bin_q  <= rd_bin_q + PtrW'(1);
      rd_gray_q <= to_gray(rd_bin_q + PtrW'(1));
    end
  end

  bpdc_sync #(
      .WIDTH (PtrW),
      .STAGES(2)
  ) u_wr_ptr_to_rd (
      .clk_i  (rd_clk_i),
      .rst_n_i(rd_rst_n_i),
      .d_i    (wr_gray_q),
      .q_o    (rd_wr_gray)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("bpdc_fifo_async needs a power-of-two DEPTH");
  end

  `BPDC_ASSERT_NO_OVERFLOW(a_no_push_full, push_i, full_o, wr_clk_i, wr_rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_no_pop_empty, pop_i, empty_o, rd_clk_i, rd_rst_n_i)
  `BPDC_ASSERT(a_wr_gray_step, !$past(wr_live) || $onehot0(wr_gray_q ^ $past(wr_gray_q)), wr_clk_i,
               wr_rst_n_i)
  `BPDC_ASSERT(a_rd_gray_step, !$past(rd_live) || $onehot0(rd_gray_q ^ $past(rd_gray_q)), rd_clk_i,
               rd_rst_n_i)
  `BPDC_ASSERT(a_wr_gray_match, wr_gray_q == to_gray(wr_bin_q), wr_clk_i, wr_rst_n_i)
  `BPDC_ASSERT(a_rd_gray_match, rd_gray_q == to_gray(rd_bin_q), rd_clk_i, rd_rst_n_i)
  `BPDC_ASSERT_KNOWN(a_wr_known, {full_o, wr_peer_rst_o}, wr_clk_i, wr_rst_n_i)
  `BPDC_ASSERT_KNOWN(a_rd_known, {empty_o, rd_peer_rst_o}, rd_clk_i, rd_rst_n_i)
  `BPDC_ASSERT(a_rdata_known, empty_o || !$isunknown(rdata_o), rd_clk_i, rd_rst_n_i)
  `BPDC_COVER(c_full, full_o, wr_clk_i, wr_rst_n_i)
  `BPDC_COVER(c_wr_peer_rst, wr_peer_rst_o, wr_clk_i, wr_rst_n_i)
  `BPDC_COVER(c_rd_peer_rst, rd_peer_rst_o, rd_clk_i, rd_rst_n_i)

endmodule
