// =============================================================================
// bpdc_lockstep.sv : reference top beside the top, ports compared
// =============================================================================

`timescale 1ps / 1ps

// The ports carry the names of the top's own ports, outputs included, so
// that the bind below connects them by name
module bpdc_lockstep
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 512,
    parameter int unsigned WINDOW      = 64,
    parameter int unsigned NUM_RECORDS = 16384,
    parameter int unsigned NUM_PHASORS = 12,
    parameter int unsigned RETX_BYTES  = 524288,
    parameter int unsigned TX_ENTRIES  = 1024
) (
    // Clocks and resets
    input logic clk_core_i,
    input logic rst_core_n_i,
    input logic clk_mac_i,
    input logic rst_mac_n_i,

    // MAC receive
    input logic             rx_tvalid_i,
    input logic [DataW-1:0] rx_tdata_i,
    input logic [KeepW-1:0] rx_tkeep_i,
    input logic             rx_tlast_i,
    input logic             rx_tuser_i,

    // MAC transmit
    input logic             tx_tvalid_o,
    input logic [DataW-1:0] tx_tdata_o,
    input logic [KeepW-1:0] tx_tkeep_o,
    input logic             tx_tlast_o,
    input logic             tx_tuser_o,
    input logic             tx_tready_i,

    // APB4 slave
    input logic                psel_i,
    input logic                penable_i,
    input logic                pwrite_i,
    input logic [ApbAddrW-1:0] paddr_i,
    input logic [ApbDataW-1:0] pwdata_i,
    input logic [         3:0] pstrb_i,
    input logic [         2:0] pprot_i,
    input logic [ApbDataW-1:0] prdata_o,
    input logic                pready_o,
    input logic                pslverr_o,

    // Interrupt and pulse per second
    input logic irq_o,
    input logic pps_i,
    input logic pps_o
);

  // ===========================================================================
  // Reference top
  // ===========================================================================

  logic                ref_tx_tvalid;
  logic [   DataW-1:0] ref_tx_tdata;
  logic [   KeepW-1:0] ref_tx_tkeep;
  logic                ref_tx_tlast;
  logic                ref_tx_tuser;
  logic [ApbDataW-1:0] ref_prdata;
  logic                ref_pready;
  logic                ref_pslverr;
  logic                ref_irq;
  logic                ref_pps;

  ref_bpdc_top #(
      .NUM_STREAMS(NUM_STREAMS),
      .WINDOW     (WINDOW),
      .NUM_RECORDS(NUM_RECORDS),
      .NUM_PHASORS(NUM_PHASORS),
      .RETX_BYTES (RETX_BYTES),
      .TX_ENTRIES (TX_ENTRIES)
  ) u_ref (
      .clk_core_i  (clk_core_i),
      .rst_core_n_i(rst_core_n_i),
      .clk_mac_i   (clk_mac_i),
      .rst_mac_n_i (rst_mac_n_i),
      .rx_tvalid_i (rx_tvalid_i),
      .rx_tdata_i  (rx_tdata_i),
      .rx_tkeep_i  (rx_tkeep_i),
      .rx_tlast_i  (rx_tlast_i),
      .rx_tuser_i  (rx_tuser_i),
      .tx_tvalid_o (ref_tx_tvalid),
      .tx_tdata_o  (ref_tx_tdata),
      .tx_tkeep_o  (ref_tx_tkeep),
      .tx_tlast_o  (ref_tx_tlast),
      .tx_tuser_o  (ref_tx_tuser),
      .tx_tready_i (tx_tready_i),
      .psel_i      (psel_i),
      .penable_i   (penable_i),
      .pwrite_i    (pwrite_i),
      .paddr_i     (paddr_i),
      .pwdata_i    (pwdata_i),
      .pstrb_i     (pstrb_i),
      .pprot_i     (pprot_i),
      .prdata_o    (ref_prdata),
      .pready_o    (ref_pready),
      .pslverr_o   (ref_pslverr),
      .irq_o       (ref_irq),
      .pps_i       (pps_i),
      .pps_o       (ref_pps)
  );

  // The reference's own assertions are turned off. A reference older than a
  // fix of an internal assertion would otherwise fail runs whose ports agree.
  initial $assertoff(0, u_ref);

  // ===========================================================================
  // Power-on reset of the reference
  // ===========================================================================

  // The testbench forces the top's reset synchronizers and release registers
  // high until the pins fall. The reference registers follow the top's own
  // until the first edge of their clock, when both are held in reset by the
  // pins, so the two tops leave power-on in the same state whatever order
  // the simulator gives the force and the pin edge.
  // A top that splits a unit's reset has more release registers than the
  // reference. All load the same value, so the ones both hold are compared.
  // The reference's release registers follow the top's for the whole run,
  // so a change in the reset distribution alone (a register more on the way
  // to each unit) moves both tops' units out of reset on the same edge, and
  // the units are compared cycle for cycle.
  localparam int TopRstUnits = $bits(bpdc_top.rst_unit_n);
  localparam int RefRstUnits = $bits(u_ref.rst_unit_n);
  localparam int RstUnits = (TopRstUnits < RefRstUnits) ? TopRstUnits : RefRstUnits;

  initial begin
    if (TopRstUnits != RefRstUnits) begin
      $display("lockstep: the reference has %0d release registers, the top %0d; %0d compared",
               RefRstUnits, TopRstUnits, RstUnits);
    end
    force u_ref.u_rst_sync_core.stage_q = bpdc_top.u_rst_sync_core.stage_q;
    @(posedge clk_core_i);
    release u_ref.u_rst_sync_core.stage_q;
  end

  initial begin
    force u_ref.u_rst_sync_mac.stage_q = bpdc_top.u_rst_sync_mac.stage_q;
    @(posedge clk_mac_i);
    release u_ref.u_rst_sync_mac.stage_q;
  end

  for (genvar unit = 0; unit < RstUnits; unit++) begin : g_power_on
    initial begin
      force u_ref.g_rst_unit[unit].u_rst_stage.stage_q =
          bpdc_top.g_rst_unit[unit].u_rst_stage.stage_q;
    end
  end

  // ===========================================================================
  // Comparison
  // ===========================================================================

  typedef enum int {
    PortTxTvalid,
    PortTxTdata,
    PortTxTkeep,
    PortTxTlast,
    PortTxTuser,
    PortPrdata,
    PortPready,
    PortPslverr,
    PortIrq,
    PortPps,
    PortRstUnit,
    NumPorts
  } port_e;

  localparam string PortName[NumPorts] = '{
      "tx_tvalid_o",
      "tx_tdata_o",
      "tx_tkeep_o",
      "tx_tlast_o",
      "tx_tuser_o",
      "prdata_o",
      "pready_o",
      "pslverr_o",
      "irq_o",
      "pps_o",
      "rst_unit_n"
  };

  typedef logic [63:0] value_t;

  string  ref_commit = "reference";
  string  planted_name = "";
  port_e  planted = NumPorts;
  value_t planted_q = '0;

  longint core_edges = 0;
  longint mac_edges = 0;
  longint checks = 0;
  longint mismatches = 0;

  // A planted port is compared against the reference one cycle of its clock
  // late, which must fail the run. Only the harness's own check uses it.
  initial begin
    void'($value$plusargs("lockstep_ref=%s", ref_commit));
    if ($value$plusargs("lockstep_plant=%s", planted_name)) begin
      for (int port = 0; port < NumPorts; port++) begin
        if (PortName[port] == planted_name) planted = port_e'(port);
      end
      if (planted == NumPorts) $fatal(1, "lockstep: no port %s to plant a delay on", planted_name);
      $display("lockstep: %s of the reference delayed by one cycle", planted_name);
    end
  end

  task automatic compare(port_e port, value_t top_value, value_t ref_value, bit rising);
    if (port == planted) ref_value = planted_q;
    checks++;
    if (top_value === ref_value) return;
    mismatches++;
    if (mismatches > 1) return;
    $error("lockstep: %s differs at %0t ps on the %s edge of %s (core cycle %0d): top %h, %s %h",
           PortName[port], $time, rising ? "rising" : "falling",
           port inside {[PortTxTvalid : PortTxTuser]} ? "clk_mac_i" : "clk_core_i", core_edges,
           top_value, ref_commit, ref_value);
    bpdc_tb.fail($sformatf("lockstep mismatch on %s", PortName[port]));
  endtask

  // Ports of the MAC clock come first in port_e, then those of the core clock
  task automatic compare_range(port_e first, port_e last, bit rising);
    for (int port = first; port <= last; port++) begin
      compare(port_e'(port), top_value(port_e'(port)), reference_value(port_e'(port)), rising);
    end
  endtask

  task automatic compare_core(bit rising);
    compare_range(PortPrdata, PortRstUnit, rising);
  endtask

  task automatic compare_mac(bit rising);
    compare_range(PortTxTvalid, PortTxTuser, rising);
  endtask

  function automatic value_t top_value(port_e port);
    case (port)
      PortTxTvalid: return value_t'(tx_tvalid_o);
      PortTxTdata:  return value_t'(tx_tdata_o);
      PortTxTkeep:  return value_t'(tx_tkeep_o);
      PortTxTlast:  return value_t'(tx_tlast_o);
      PortTxTuser:  return value_t'(tx_tuser_o);
      PortPrdata:   return value_t'(prdata_o);
      PortPready:   return value_t'(pready_o);
      PortPslverr:  return value_t'(pslverr_o);
      PortIrq:      return value_t'(irq_o);
      PortPps:      return value_t'(pps_o);
      PortRstUnit:  return value_t'(bpdc_top.rst_unit_n[RstUnits-1:0]);
      default:      return '0;
    endcase
  endfunction

  // Also the source of the planted port's delayed copy, taken at each
  // rising edge of its clock after that edge's comparison
  function automatic value_t reference_value(port_e port);
    case (port)
      PortTxTvalid: return value_t'(ref_tx_tvalid);
      PortTxTdata:  return value_t'(ref_tx_tdata);
      PortTxTkeep:  return value_t'(ref_tx_tkeep);
      PortTxTlast:  return value_t'(ref_tx_tlast);
      PortTxTuser:  return value_t'(ref_tx_tuser);
      PortPrdata:   return value_t'(ref_prdata);
      PortPready:   return value_t'(ref_pready);
      PortPslverr:  return value_t'(ref_pslverr);
      PortIrq:      return value_t'(ref_irq);
      PortPps:      return value_t'(ref_pps);
      PortRstUnit:  return value_t'(u_ref.rst_unit_n[RstUnits-1:0]);
      default:      return '0;
    endcase
  endfunction

  // Core clock ports
  always @(posedge clk_core_i) begin
    core_edges++;
    compare_core(1'b1);
    if (planted inside {[PortPrdata : PortRstUnit]}) planted_q = reference_value(planted);
  end

  always @(negedge clk_core_i) compare_core(1'b0);

  // MAC clock ports
  always @(posedge clk_mac_i) begin
    mac_edges++;
    compare_mac(1'b1);
    if (planted inside {[PortTxTvalid : PortTxTuser]}) planted_q = reference_value(planted);
  end

  always @(negedge clk_mac_i) compare_mac(1'b0);

  final begin
    $display("lockstep: %0d checks against %s over %0d core and %0d MAC cycles, %0d mismatches",
             checks, ref_commit, core_edges, mac_edges, mismatches);
  end

endmodule

bind bpdc_top bpdc_lockstep #(
    .NUM_STREAMS(NUM_STREAMS),
    .WINDOW     (WINDOW),
    .NUM_RECORDS(NUM_RECORDS),
    .NUM_PHASORS(NUM_PHASORS),
    .RETX_BYTES (RETX_BYTES),
    .TX_ENTRIES (TX_ENTRIES)
) u_lockstep (.*);
