// =============================================================================
// bpdc_fifo_async.sv : dual-clock first-word fall-through FIFO
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_fifo_async #(
    parameter int unsigned WIDTH   = 64,
    parameter int unsigned DEPTH   = 16,
    // Cycles of a side's own clock between its release and its request
    parameter int unsigned WR_HOLD = 15,
    parameter int unsigned RD_HOLD = 15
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

  // A reset clears a pointer and its request at the same instant. The extra
  // pointer stage makes the other side see the request fall no later than
  // the first sample that mixes old and new pointer bits.
  localparam int unsigned FlagStages = 2;
  localparam int unsigned PtrStages = FlagStages + 1;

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

  // Each side sends a four-phase request and an acknowledge of the peer's
  // request. A reset clears only its own side. A side runs while its request
  // and acknowledge are set and it sees both of the peer's set.
  //
  // The peer's synchronizer can still carry a request from before a reset,
  // which raises its acknowledge once more until its fourth edge after the
  // reset. The request therefore stays low for a hold that covers four peer
  // edges and two own samples, and rises only on a low acknowledge after it.
  // The acknowledge crosses active-low, so a side fresh out of reset sees it
  // high until its own samples show otherwise.
  localparam int unsigned WrHoldW = $clog2(WR_HOLD + 1);
  localparam int unsigned RdHoldW = $clog2(RD_HOLD + 1);

  logic [WrHoldW-1:0] wr_hold_q;
  logic               wr_held;
  logic               wr_req_q;
  logic               wr_ack_n_q;
  logic               wr_peer_req;
  logic               wr_peer_ack_n;
  logic               wr_active;
  logic [RdHoldW-1:0] rd_hold_q;
  logic               rd_held;
  logic               rd_req_q;
  logic               rd_ack_n_q;
  logic               rd_peer_req;
  logic               rd_peer_ack_n;
  logic               rd_active;

  assign wr_held = wr_hold_q == WrHoldW'(WR_HOLD);
  assign rd_held = rd_hold_q == RdHoldW'(RD_HOLD);

  always_ff @(posedge wr_clk_i or negedge wr_rst_n_i) begin
    if (!wr_rst_n_i) begin
      wr_hold_q  <= '0;
      wr_req_q   <= 1'b0;
      wr_ack_n_q <= 1'b1;
    end else begin
      if (!wr_held) begin
        wr_hold_q <= wr_hold_q + WrHoldW'(1);
      end
      if (wr_held && wr_peer_ack_n) begin
        wr_req_q <= 1'b1;
      end
      wr_ack_n_q <= !wr_peer_req;
    end
  end

  always_ff @(posedge rd_clk_i or negedge rd_rst_n_i) begin
    if (!rd_rst_n_i) begin
      rd_hold_q  <= '0;
      rd_req_q   <= 1'b0;
      rd_ack_n_q <= 1'b1;
    end else begin
      if (!rd_held) begin
        rd_hold_q <= rd_hold_q + RdHoldW'(1);
      end
      if (rd_held && rd_peer_ack_n) begin
        rd_req_q <= 1'b1;
      end
      rd_ack_n_q <= !rd_peer_req;
    end
  end

  bpdc_sync #(
      .WIDTH (2),
      .STAGES(FlagStages)
  ) u_rd_flags_to_wr (
      .clk_i  (wr_clk_i),
      .rst_n_i(wr_rst_n_i),
      .d_i    ({rd_req_q, rd_ack_n_q}),
      .q_o    ({wr_peer_req, wr_peer_ack_n})
  );

  bpdc_sync #(
      .WIDTH (2),
      .STAGES(FlagStages)
  ) u_wr_flags_to_rd (
      .clk_i  (rd_clk_i),
      .rst_n_i(rd_rst_n_i),
      .d_i    ({wr_req_q, wr_ack_n_q}),
      .q_o    ({rd_peer_req, rd_peer_ack_n})
  );

  assign wr_active     = wr_req_q && !wr_ack_n_q && wr_peer_req && !wr_peer_ack_n;
  assign rd_active     = rd_req_q && !rd_ack_n_q && rd_peer_req && !rd_peer_ack_n;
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
    end else if (!wr_active) begin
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
      .STAGES(PtrStages)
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
    end else if (!rd_active) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else if (do_pop) begin
      rd_bin_q  <= rd_bin_q + PtrW'(1);
      rd_gray_q <= to_gray(rd_bin_q + PtrW'(1));
    end
  end

  bpdc_sync #(
      .WIDTH (PtrW),
      .STAGES(PtrStages)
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

  if (WR_HOLD < 3 || RD_HOLD < 3) begin : g_bad_hold
    $error("bpdc_fifo_async needs a hold of at least three cycles");
  end

  `BPDC_ASSERT_NO_OVERFLOW(a_no_push_full, push_i, full_o, wr_clk_i, wr_rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_no_pop_empty, pop_i, empty_o, rd_clk_i, rd_rst_n_i)
  `BPDC_ASSERT(a_wr_gray_step, !$past(wr_active) || $onehot0(wr_gray_q ^ $past(wr_gray_q)),
               wr_clk_i, wr_rst_n_i)
  `BPDC_ASSERT(a_rd_gray_step, !$past(rd_active) || $onehot0(rd_gray_q ^ $past(rd_gray_q)),
               rd_clk_i, rd_rst_n_i)
  `BPDC_ASSERT(a_wr_idle_cleared, $past(wr_active) || wr_bin_q == '0, wr_clk_i, wr_rst_n_i)
  `BPDC_ASSERT(a_rd_idle_cleared, $past(rd_active) || rd_bin_q == '0, rd_clk_i, rd_rst_n_i)

  // Handshake order
  `BPDC_ASSERT(a_wr_req_after_hold, !$rose(wr_req_q) || $past(wr_held && wr_peer_ack_n), wr_clk_i,
               wr_rst_n_i)
  `BPDC_ASSERT(a_rd_req_after_hold, !$rose(rd_req_q) || $past(rd_held && rd_peer_ack_n), rd_clk_i,
               rd_rst_n_i)
  `BPDC_ASSERT(a_wr_req_kept, !$past(wr_req_q) || wr_req_q, wr_clk_i, wr_rst_n_i)
  `BPDC_ASSERT(a_rd_req_kept, !$past(rd_req_q) || rd_req_q, rd_clk_i, rd_rst_n_i)
  `BPDC_ASSERT(a_wr_idle_ptr_cleared, (wr_req_q && !wr_ack_n_q) || wr_bin_q == '0, wr_clk_i,
               wr_rst_n_i)
  `BPDC_ASSERT(a_rd_idle_ptr_cleared, (rd_req_q && !rd_ack_n_q) || rd_bin_q == '0, rd_clk_i,
               rd_rst_n_i)
  `BPDC_ASSERT(a_wr_gray_match, wr_gray_q == to_gray(wr_bin_q), wr_clk_i, wr_rst_n_i)
  `BPDC_ASSERT(a_rd_gray_match, rd_gray_q == to_gray(rd_bin_q), rd_clk_i, rd_rst_n_i)
  `BPDC_ASSERT_KNOWN(a_wr_known, {full_o, wr_peer_rst_o}, wr_clk_i, wr_rst_n_i)
  `BPDC_ASSERT_KNOWN(a_rd_known, {empty_o, rd_peer_rst_o}, rd_clk_i, rd_rst_n_i)
  `BPDC_ASSERT(a_rdata_known, empty_o || !$isunknown(rdata_o), rd_clk_i, rd_rst_n_i)
  `BPDC_COVER(c_full, full_o, wr_clk_i, wr_rst_n_i)
  `BPDC_COVER(c_wr_peer_rst, wr_peer_rst_o, wr_clk_i, wr_rst_n_i)
  `BPDC_COVER(c_rd_peer_rst, rd_peer_rst_o, rd_clk_i, rd_rst_n_i)
  `BPDC_COVER(c_wr_req_peer_live, $rose(wr_req_q) && wr_peer_req, wr_clk_i, wr_rst_n_i)
  `BPDC_COVER(c_rd_req_peer_live, $rose(rd_req_q) && rd_peer_req, rd_clk_i, rd_rst_n_i)
  `BPDC_COVER(c_wr_held_peer_ack, wr_held && !wr_req_q && !wr_peer_ack_n, wr_clk_i, wr_rst_n_i)
  `BPDC_COVER(c_rd_held_peer_ack, rd_held && !rd_req_q && !rd_peer_ack_n, rd_clk_i, rd_rst_n_i)

endmodule
