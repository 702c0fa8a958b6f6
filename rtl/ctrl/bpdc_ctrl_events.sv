// =============================================================================
// bpdc_ctrl_events.sv : event counters and interrupt status
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_ctrl_events
  import bpdc_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n_i,
    /* verilator lint_on SYNCASYNCNET */

    // Register access
    input  logic [ApbAddrW-1:0] addr_i,
    input  logic [ApbAddrW-1:0] raddr_i,
    input  logic                write_i,
    // Only the low bits carry interrupt flags
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ApbDataW-1:0] wdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                commit_i,
    output logic                hit_o,
    output logic                wr_ok_o,
    output logic [ApbDataW-1:0] rdata_o,

    // Counter events
    input logic [NumCnt-1:0] cnt_evt_i,
    input logic              hrx_drop_i,

    // Interrupt sources
    input  logic [NumIrq-1:0] irq_evt_i,
    input  logic              hrx_avail_i,
    input  logic              ets_avail_i,
    input  logic              pps_cap_valid_i,
    output logic              irq_o
);

  localparam int unsigned CntW = $clog2(NumCnt);

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [NumCnt-1:0]       count_evt_q;
  logic                    drop_evt_q;
  logic [NumCnt-1:0][15:0] count_low_q;
  logic [NumCnt-1:0][15:0] count_high_q;
  logic [NumCnt-1:0]       low_wrap;

  // Events are registered before the incrementers. Each counter is two
  // 16-bit halves, and the high half steps in the same cycle as the low half
  // wraps, so no 32-bit carry chain is built and a read needs no adder.
  always_comb begin
    for (int i = 0; i < NumCnt; i++) begin
      // The host queue's own drops share a counter with an input bit, and
      // both can pulse in one cycle
      if (i == int'(CNT_RX_HOST_DROP)) begin
        low_wrap[i] = (17'(count_low_q[i]) + 17'(count_evt_q[i]) + 17'(drop_evt_q)) > 17'hFFFF;
      end else begin
        low_wrap[i] = count_evt_q[i] && (count_low_q[i] == 16'hFFFF);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      count_evt_q  <= '0;
      drop_evt_q   <= 1'b0;
      count_low_q  <= '0;
      count_high_q <= '0;
    end else begin
      count_evt_q <= cnt_evt_i;
      drop_evt_q  <= hrx_drop_i;
      for (int i = 0; i < NumCnt; i++) begin
        if (i == int'(CNT_RX_HOST_DROP)) begin
          count_low_q[i] <= count_low_q[i] + 16'(count_evt_q[i]) + 16'(drop_evt_q);
        end else if (count_evt_q[i]) begin
          count_low_q[i] <= count_low_q[i] + 16'd1;
        end
        if (low_wrap[i]) begin
          count_high_q[i] <= count_high_q[i] + 16'd1;
        end
      end
    end
  end

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  logic [NumIrq-1:0] status_q;
  logic [NumIrq-1:0] enable_q;
  logic [NumIrq-1:0] irq_set;
  logic [NumIrq-1:0] irq_clear;
  logic              hrx_avail_q;
  logic              ets_avail_q;
  logic              irq_q;
  logic              wr;

  assign wr = commit_i && write_i;

  always_comb begin
    irq_set                = irq_evt_i;
    irq_set[IRQ_HOST_RX]   = irq_evt_i[IRQ_HOST_RX] || (hrx_avail_i && !hrx_avail_q);
    irq_set[IRQ_EGRESS_TS] = irq_evt_i[IRQ_EGRESS_TS] || (ets_avail_i && !ets_avail_q);
    irq_set[IRQ_PPS]       = irq_evt_i[IRQ_PPS] || pps_cap_valid_i;
    irq_clear              = (wr && addr_i == RegIrqStatus) ? wdata_i[NumIrq-1:0] : '0;
  end

  // A status bit set in the cycle of its clear stays set
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      status_q    <= '0;
      enable_q    <= '0;
      hrx_avail_q <= 1'b0;
      ets_avail_q <= 1'b0;
      irq_q       <= 1'b0;
    end else begin
      status_q    <= (status_q & ~irq_clear) | irq_set;
      hrx_avail_q <= hrx_avail_i;
      ets_avail_q <= ets_avail_i;
      irq_q       <= |(status_q & enable_q);
      if (wr && addr_i == RegIrqEnable) begin
        enable_q <= wdata_i[NumIrq-1:0];
      end
    end
  end

  assign irq_o = irq_q;

  // ===========================================================================
  // Read data and access rules
  // ===========================================================================

  logic            in_cnt;
  logic            read_in_cnt;
  logic [CntW-1:0] read_index;

  assign in_cnt      = (addr_i >= RegCntBase) && (32'(addr_i) < 32'(RegCntBase) + 4 * NumCnt)
                     && (addr_i[1:0] == 2'b00);
  assign read_in_cnt = (raddr_i >= RegCntBase) && (32'(raddr_i) < 32'(RegCntBase) + 4 * NumCnt)
                     && (raddr_i[1:0] == 2'b00);
  assign read_index = raddr_i[2+:CntW];

  // Access rules
  always_comb begin
    hit_o   = 1'b1;
    wr_ok_o = 1'b1;
    if (in_cnt) begin
      wr_ok_o = 1'b0;
    end else if (addr_i != RegIrqStatus && addr_i != RegIrqEnable) begin
      hit_o = 1'b0;
    end
  end

  // Read data
  always_comb begin
    rdata_o = '0;
    if (read_in_cnt) begin
      rdata_o = {count_high_q[read_index], count_low_q[read_index]};
    end else begin
      unique case (raddr_i)
        RegIrqStatus: rdata_o = {{(ApbDataW - NumIrq) {1'b0}}, status_q};
        RegIrqEnable: rdata_o = {{(ApbDataW - NumIrq) {1'b0}}, enable_q};
        default:      ;
      endcase
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT(a_irq_level, irq_q == $past(|(status_q & enable_q)), clk_i, rst_n_i)
  `BPDC_ASSERT(a_set_wins, $past(irq_set[IRQ_PPS]) |-> status_q[IRQ_PPS], clk_i, rst_n_i)
  for (genvar i = 0; i < NumCnt; i++) begin : g_count_checks
    `BPDC_ASSERT(a_carry_wrap, $past(low_wrap[i]) |-> count_low_q[i] <= 16'd1, clk_i, rst_n_i)
  end
  `BPDC_ASSERT_KNOWN(a_evt_known, {cnt_evt_i, irq_evt_i, hrx_drop_i}, clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_n_i)

endmodule
