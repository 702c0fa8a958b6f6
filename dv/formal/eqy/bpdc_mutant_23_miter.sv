// =============================================================================
// bpdc_mutant_23_miter.sv : MAC transmit side against its mutated copy
// =============================================================================

module bpdc_mutant_23_miter
  import bpdc_pkg::*;
#(
    localparam int unsigned FifoW = DataW + KeepW + 2
) (
    input logic                     clk_i,
    input logic                     rst_n_i,
    input logic                     fifo_empty_i,
    input logic         [FifoW-1:0] fifo_rdata_i,
    input logic                     core_rst_i,
    input logic                     tx_tready_i,
    input bpdc_tstamp_t             mac_time_i,
    input logic                     abort_ack_i
);

  // ===========================================================================
  // Both copies on the same inputs
  // ===========================================================================

  logic                        gold_fifo_pop;
  logic                        gold_tx_tvalid;
  logic            [DataW-1:0] gold_tx_tdata;
  logic            [KeepW-1:0] gold_tx_tkeep;
  logic                        gold_tx_tlast;
  logic                        gold_tx_tuser;
  logic                        gold_ets_valid;
  bpdc_egress_ts_t             gold_ets;
  logic                        gold_abort_req;
  logic                        gate_fifo_pop;
  logic                        gate_tx_tvalid;
  logic            [DataW-1:0] gate_tx_tdata;
  logic            [KeepW-1:0] gate_tx_tkeep;
  logic                        gate_tx_tlast;
  logic                        gate_tx_tuser;
  logic                        gate_ets_valid;
  bpdc_egress_ts_t             gate_ets;
  logic                        gate_abort_req;

  bpdc_tx_mac_side u_gold (
      .clk_i       (clk_i),
      .rst_n_i     (rst_n_i),
      .fifo_empty_i(fifo_empty_i),
      .fifo_rdata_i(fifo_rdata_i),
      .fifo_pop_o  (gold_fifo_pop),
      .core_rst_i  (core_rst_i),
      .tx_tvalid_o (gold_tx_tvalid),
      .tx_tdata_o  (gold_tx_tdata),
      .tx_tkeep_o  (gold_tx_tkeep),
      .tx_tlast_o  (gold_tx_tlast),
      .tx_tuser_o  (gold_tx_tuser),
      .tx_tready_i (tx_tready_i),
      .mac_time_i  (mac_time_i),
      .ets_valid_o (gold_ets_valid),
      .ets_o       (gold_ets),
      .abort_req_o (gold_abort_req),
      .abort_ack_i (abort_ack_i)
  );

  bpdc_tx_mac_side_mutant u_gate (
      .clk_i       (clk_i),
      .rst_n_i     (rst_n_i),
      .fifo_empty_i(fifo_empty_i),
      .fifo_rdata_i(fifo_rdata_i),
      .fifo_pop_o  (gate_fifo_pop),
      .core_rst_i  (core_rst_i),
      .tx_tvalid_o (gate_tx_tvalid),
      .tx_tdata_o  (gate_tx_tdata),
      .tx_tkeep_o  (gate_tx_tkeep),
      .tx_tlast_o  (gate_tx_tlast),
      .tx_tuser_o  (gate_tx_tuser),
      .tx_tready_i (tx_tready_i),
      .mac_time_i  (mac_time_i),
      .ets_valid_o (gate_ets_valid),
      .ets_o       (gate_ets),
      .abort_req_o (gate_abort_req),
      .abort_ack_i (abort_ack_i)
  );

  // ===========================================================================
  // State relation
  // ===========================================================================

  // Every register matches, but for the frame end flag, which may differ only
  // while the end beat register holds zero. No stamp is valid then, because
  // each message kind needs an end beat of five or more.
  logic same_state;

  always_comb begin
    same_state = (u_gold.tx_tvalid_o == u_gate.tx_tvalid_o)
              && (u_gold.tx_tdata_o == u_gate.tx_tdata_o)
              && (u_gold.tx_tkeep_o == u_gate.tx_tkeep_o)
              && (u_gold.tx_tlast_o == u_gate.tx_tlast_o)
              && (u_gold.tx_tuser_o == u_gate.tx_tuser_o)
              && (u_gold.open_q == u_gate.open_q)
              && (u_gold.first_q == u_gate.first_q)
              && (u_gold.cut_q == u_gate.cut_q)
              && (u_gold.abort_pending_q == u_gate.abort_pending_q)
              && (u_gold.abort_req_o == u_gate.abort_req_o)
              && (u_gold.beat_q == u_gate.beat_q)
              && (u_gold.ether_q == u_gate.ether_q)
              && (u_gold.ip_first_q == u_gate.ip_first_q)
              && (u_gold.proto4_q == u_gate.proto4_q)
              && (u_gold.next6_q == u_gate.next6_q)
              && (u_gold.port4_q == u_gate.port4_q)
              && (u_gold.port6_q == u_gate.port6_q)
              && (u_gold.type2_q == u_gate.type2_q)
              && (u_gold.type4_q == u_gate.type4_q)
              && (u_gold.type6_q == u_gate.type6_q)
              && (u_gold.seq2_q == u_gate.seq2_q)
              && (u_gold.seq4_q == u_gate.seq4_q)
              && (u_gold.seq6_q == u_gate.seq6_q)
              && (u_gold.stamp_q == u_gate.stamp_q)
              && (u_gold.end_beat_q == u_gate.end_beat_q)
              && ((u_gold.frame_end_q == u_gate.frame_end_q) || (u_gold.end_beat_q == '0));
  end

`include "bpdc_miter_init.svh"

  // ===========================================================================
  // Equivalence
  // ===========================================================================

  always_comb begin
    a_state : assert (same_state);
    a_fifo_pop : assert (gold_fifo_pop == gate_fifo_pop);
    a_tx_tvalid : assert (gold_tx_tvalid == gate_tx_tvalid);
    a_tx_tdata : assert (gold_tx_tdata == gate_tx_tdata);
    a_tx_tkeep : assert (gold_tx_tkeep == gate_tx_tkeep);
    a_tx_tlast : assert (gold_tx_tlast == gate_tx_tlast);
    a_tx_tuser : assert (gold_tx_tuser == gate_tx_tuser);
    a_ets_valid : assert (gold_ets_valid == gate_ets_valid);
    a_ets : assert (gold_ets == gate_ets);
    a_abort_req : assert (gold_abort_req == gate_abort_req);
  end

endmodule
