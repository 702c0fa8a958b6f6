// =============================================================================
// bpdc_top_gate.sv : synthesized top under the testbench's name
// =============================================================================

`timescale 1ps / 1ps

// The netlist's top is renamed bpdc_top_netlist, so the testbench instantiates
// this shell unchanged. The sizes are fixed in the netlist, and the shell
// refuses a testbench that names others.
module bpdc_top
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 64,
    parameter int unsigned WINDOW      = 64,
    parameter int unsigned NUM_RECORDS = 1024,
    parameter int unsigned NUM_PHASORS = 12,
    parameter int unsigned RETX_BYTES  = 65536,
    parameter int unsigned TX_ENTRIES  = 128
) (
    input  logic                clk_core_i,
    input  logic                rst_core_n_i,
    input  logic                clk_mac_i,
    input  logic                rst_mac_n_i,
    input  logic                rx_tvalid_i,
    input  logic [   DataW-1:0] rx_tdata_i,
    input  logic [   KeepW-1:0] rx_tkeep_i,
    input  logic                rx_tlast_i,
    input  logic                rx_tuser_i,
    output logic                tx_tvalid_o,
    output logic [   DataW-1:0] tx_tdata_o,
    output logic [   KeepW-1:0] tx_tkeep_o,
    output logic                tx_tlast_o,
    output logic                tx_tuser_o,
    input  logic                tx_tready_i,
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,
    output logic                irq_o,
    input  logic                pps_i,
    output logic                pps_o
);

  // ===========================================================================
  // Netlist
  // ===========================================================================

  bpdc_top_netlist u_netlist (
      .clk_core_i  (clk_core_i),
      .rst_core_n_i(rst_core_n_i),
      .clk_mac_i   (clk_mac_i),
      .rst_mac_n_i (rst_mac_n_i),
      .rx_tvalid_i (rx_tvalid_i),
      .rx_tdata_i  (rx_tdata_i),
      .rx_tkeep_i  (rx_tkeep_i),
      .rx_tlast_i  (rx_tlast_i),
      .rx_tuser_i  (rx_tuser_i),
      .tx_tvalid_o (tx_tvalid_o),
      .tx_tdata_o  (tx_tdata_o),
      .tx_tkeep_o  (tx_tkeep_o),
      .tx_tlast_o  (tx_tlast_o),
      .tx_tuser_o  (tx_tuser_o),
      .tx_tready_i (tx_tready_i),
      .psel_i      (psel_i),
      .penable_i   (penable_i),
      .pwrite_i    (pwrite_i),
      .paddr_i     (paddr_i),
      .pwdata_i    (pwdata_i),
      .pstrb_i     (pstrb_i),
      .pprot_i     (pprot_i),
      .prdata_o    (prdata_o),
      .pready_o    (pready_o),
      .pslverr_o   (pslverr_o),
      .irq_o       (irq_o),
      .pps_i       (pps_i),
      .pps_o       (pps_o)
  );

  // ===========================================================================
  // Sizes
  // ===========================================================================

  initial begin
    if (NUM_STREAMS != `BPDC_GATE_NUM_STREAMS || WINDOW != `BPDC_GATE_WINDOW ||
        NUM_RECORDS != `BPDC_GATE_NUM_RECORDS || NUM_PHASORS != `BPDC_GATE_NUM_PHASORS ||
        RETX_BYTES != `BPDC_GATE_RETX_BYTES || TX_ENTRIES != `BPDC_GATE_TX_ENTRIES) begin
      $fatal(1, "gate: testbench sizes differ from the netlist's");
    end
  end

  // ===========================================================================
  // Control outputs from reset on
  // ===========================================================================

  // The cells start at X. Every control output must be known from the first
  // edge of its clock after its reset was asserted, in reset and after it.
  logic core_reset_seen = 1'b0;
  logic mac_reset_seen = 1'b0;
  longint core_edges = 0;
  longint mac_edges = 0;
  longint core_edges_out_of_reset = 0;
  int faults = 0;

  always @(posedge clk_core_i) begin
    if (core_reset_seen) begin
      core_edges++;
      if (rst_core_n_i === 1'b1) core_edges_out_of_reset++;
      if ($isunknown({pready_o, pslverr_o, irq_o, pps_o})) begin
        faults++;
        $error("gate: core control output unknown (pready %b pslverr %b irq %b pps %b)", pready_o,
               pslverr_o, irq_o, pps_o);
      end
    end
    if (rst_core_n_i === 1'b0) core_reset_seen <= 1'b1;
  end

  always @(posedge clk_mac_i) begin
    if (mac_reset_seen) begin
      mac_edges++;
      if ($isunknown(tx_tvalid_o)) begin
        faults++;
        $error("gate: tx_tvalid_o unknown");
      end
    end
    if (rst_mac_n_i === 1'b0) mac_reset_seen <= 1'b1;
  end

  final begin
    $display(
        "gate: control outputs checked on %0d core edges (%0d out of reset) and %0d MAC edges, %0d unknown",
        core_edges, core_edges_out_of_reset, mac_edges, faults);
    if (core_edges_out_of_reset == 0 || mac_edges == 0) begin
      $display("gate: FAIL, the check never ran out of reset");
    end
  end

endmodule
