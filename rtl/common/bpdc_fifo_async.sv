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

  // A reset clears a pointer and its up flag at the same instant. The extra
  // pointer stage makes the other side see the flag fall no later than the
  // first sample that mixes old and new pointer bits.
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

  // A reset clears only its own side at once. The other side sees it
  // through the synchronized up and down flags, and no other flop there
  // reads anything the reset changes. A side sets its up flag only once the
  // other side's down flag shows the reset was seen, so no reset is missed
  // however short. It runs while it is up and sees the other side up and no
  // longer down.
  logic wr_up_q;
  logic wr_down_q;
  logic wr_peer_up;
  logic wr_peer_down;
  logic wr_active;
  logic rd_up_q;
  logic rd_down_q;
  logic rd_peer_up;
  logic rd_peer_down;
  logic rd_active;

  always_ff @(posedge wr_clk_i or negedge wr_rst_n_i) begin
    if (!wr_rst_n_i) begin
      wr_up_q   <= 1'b0;
      wr_down_q <= 1'b1;
    end else begin
      if (wr_peer_down) begin
        wr_up_q <= 1'b1;
      end
      wr_down_q <= !wr_peer_up;
    end
  end

  always_ff @(posedge rd_clk_i or negedge rd_rst_n_i) begin
    if (!rd_rst_n_i) begin
      rd_up_q   <= 1'b0;
      rd_down_q <= 1'b1;
    end else begin
      if (rd_peer_down) begin
        rd_up_q <= 1'b1;
      end
      rd_down_q <= !rd_peer_up;
    end
  end

  // The flags from the peer reset to 0, so a side fresh out of reset waits
  // for the peer's own word that it has seen the reset
  bpdc_sync #(
      .WIDTH (2),
      .STAGES(FlagStages)
  ) u_rd_flags_to_wr (
      .clk_i  (wr_clk_i),
      .rst_n_i(wr_rst_n_i),
      .d_i    ({rd_up_q, rd_down_q}),
      .q_o    ({wr_peer_up, wr_peer_down})
  );

  bpdc_sync #(
      .WIDTH (2),
      .STAGES(FlagStages)
  ) u_wr_flags_to_rd (
      .clk_i  (rd_clk_i),
      .rst_n_i(rd_rst_n_i),
      .d_i    ({wr_up_q, wr_down_q}),
      .q_o    ({rd_peer_up, rd_peer_down})
  );

  assign wr_active     = wr_up_q && wr_peer_up && !wr_peer_down;
  assign rd_active     = rd_up_q && rd_peer_up && !rd_peer_down;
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

  `BPDC_ASSERT_NO_OVERFLOW(a_no_push_full, push_i, full_o, wr_clk_i, wr_rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_no_pop_empty, pop_i, empty_o, rd_clk_i, rd_rst_n_i)
  `BPDC_ASSERT(a_wr_gray_step, !$past(wr_active) || $onehot0(wr_gray_q ^ $past(wr_gray_q)),
               wr_clk_i, wr_rst_n_i)
  `BPDC_ASSERT(a_rd_gray_step, !$past(rd_active) || $onehot0(rd_gray_q ^ $past(rd_gray_q)),
               rd_clk_i, rd_rst_n_i)
  `BPDC_ASSERT(a_wr_idle_cleared, $past(wr_active) || wr_bin_q == '0, wr_clk_i, wr_rst_n_i)
  `BPDC_ASSERT(a_rd_idle_cleared, $past(rd_active) || rd_bin_q == '0, rd_clk_i, rd_rst_n_i)

  // Handshake order
  `BPDC_ASSERT(a_wr_up_after_down, !$rose(wr_up_q) || $past(wr_peer_down), wr_clk_i, wr_rst_n_i)
  `BPDC_ASSERT(a_rd_up_after_down, !$rose(rd_up_q) || $past(rd_peer_down), rd_clk_i, rd_rst_n_i)
  `BPDC_ASSERT(a_wr_up_kept, !$past(wr_up_q) || wr_up_q, wr_clk_i, wr_rst_n_i)
  `BPDC_ASSERT(a_rd_up_kept, !$past(rd_up_q) || rd_up_q, rd_clk_i, rd_rst_n_i)
  `BPDC_ASSERT(a_wr_down_cleared, !wr_down_q || wr_bin_q == '0, wr_clk_i, wr_rst_n_i)
  `BPDC_ASSERT(a_rd_down_cleared, !rd_down_q || rd_bin_q == '0, rd_clk_i, rd_rst_n_i)
  `BPDC_ASSERT(a_wr_active_up, !wr_active || wr_up_q, wr_clk_i, wr_rst_n_i)
  `BPDC_ASSERT(a_rd_active_up, !rd_active || rd_up_q, rd_clk_i, rd_rst_n_i)
  `BPDC_ASSERT(a_wr_gray_match, wr_gray_q == to_gray(wr_bin_q), wr_clk_i, wr_rst_n_i)
  `BPDC_ASSERT(a_rd_gray_match, rd_gray_q == to_gray(rd_bin_q), rd_clk_i, rd_rst_n_i)
  `BPDC_ASSERT_KNOWN(a_wr_known, {full_o, wr_peer_rst_o}, wr_clk_i, wr_rst_n_i)
  `BPDC_ASSERT_KNOWN(a_rd_known, {empty_o, rd_peer_rst_o}, rd_clk_i, rd_rst_n_i)
  `BPDC_ASSERT(a_rdata_known, empty_o || !$isunknown(rdata_o), rd_clk_i, rd_rst_n_i)
  `BPDC_COVER(c_full, full_o, wr_clk_i, wr_rst_n_i)
  `BPDC_COVER(c_wr_peer_rst, wr_peer_rst_o, wr_clk_i, wr_rst_n_i)
  `BPDC_COVER(c_rd_peer_rst, rd_peer_rst_o, rd_clk_i, rd_rst_n_i)
  `BPDC_COVER(c_wr_up_peer_live, $rose(wr_up_q) && wr_peer_up, wr_clk_i, wr_rst_n_i)
  `BPDC_COVER(c_rd_up_peer_live, $rose(rd_up_q) && rd_peer_up, rd_clk_i, rd_rst_n_i)

endmodule
