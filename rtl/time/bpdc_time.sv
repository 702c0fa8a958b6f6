// =============================================================================
// bpdc_time.sv : time unit
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_time
  import bpdc_pkg::*;
  import bpdc_time_pkg::*;
(
    input  logic            clk_core_i,
    input  logic            rst_core_n_i,
    input  logic            clk_mac_i,
    input  logic            rst_mac_n_i,
    input  logic            phc_cmd_valid_i,
    input  bpdc_phc_cmd_t   phc_cmd_i,
    input  bpdc_phc_inc_t   phc_inc_i,
    output bpdc_phc_t       phc_o,
    output logic            phc_step_o,
    output bpdc_tstamp_t    mac_time_o,
    input  bpdc_cfg_pps_t   cfg_pps_i,
    input  logic            pps_i,
    output logic            pps_o,
    output logic            pps_cap_valid_o,
    output bpdc_tstamp_t    pps_cap_o,
    input  logic            ets_valid_i,
    input  bpdc_egress_ts_t ets_i,
    output logic            ets_rd_valid_o,
    output bpdc_egress_ts_t ets_rd_o,
    input  logic            ets_pop_i
);

  localparam int unsigned SnapDepth = 4;
  localparam int unsigned EtsDepth = 16;
  localparam int unsigned PpsOnNs = 100_000_000;

  // ===========================================================================
  // PHC
  // ===========================================================================

  bpdc_phc_t phc;

  bpdc_time_phc u_phc (
      .clk_i      (clk_core_i),
      .rst_n_i    (rst_core_n_i),
      .cmd_valid_i(phc_cmd_valid_i),
      .cmd_i      (phc_cmd_i),
      .inc_i      (phc_inc_i),
      .phc_o      (phc),
      .step_o     (phc_step_o)
  );

  assign phc_o = phc;

  // ===========================================================================
  // Shadow counter
  // ===========================================================================

  logic  snap_req;
  logic  snap_push;
  snap_t snap_wdata;
  snap_t snap_rdata;
  logic  snap_empty;
  logic  snap_pop;

  bpdc_time_snap u_snap (
      .clk_i  (clk_core_i),
      .rst_n_i(rst_core_n_i),
      .phc_i  (phc),
      .inc_i  (phc_inc_i),
      .req_i  (snap_req),
      .push_o (snap_push),
      .snap_o (snap_wdata)
  );

  // Full and the peer flags are left open, because one request is
  // outstanding at a time and the shadow's timeout covers a response lost to
  // a reset
  /* verilator lint_off PINCONNECTEMPTY */
  bpdc_fifo_async #(
      .WIDTH  ($bits(snap_t)),
      .DEPTH  (SnapDepth),
      .WR_HOLD(CdcHoldCore),
      .RD_HOLD(CdcHoldMac)
  ) u_snap_fifo (
      .wr_clk_i     (clk_core_i),
      .wr_rst_n_i   (rst_core_n_i),
      .push_i       (snap_push),
      .wdata_i      (snap_wdata),
      .full_o       (),
      .wr_peer_rst_o(),
      .rd_clk_i     (clk_mac_i),
      .rd_rst_n_i   (rst_mac_n_i),
      .pop_i        (snap_pop),
      .rdata_o      (snap_rdata),
      .empty_o      (snap_empty),
      .rd_peer_rst_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  bpdc_time_shadow u_shadow (
      .clk_i       (clk_mac_i),
      .rst_n_i     (rst_mac_n_i),
      .req_o       (snap_req),
      .snap_valid_i(!snap_empty),
      .snap_i      (snap_rdata),
      .snap_pop_o  (snap_pop),
      .time_o      (mac_time_o)
  );

  // ===========================================================================
  // Pulse per second
  // ===========================================================================

  logic               pps_sync;
  logic               pps_prev_q;
  logic               pps_out_q;
  logic         [3:0] cap_stage_q;
  bpdc_tstamp_t       phc_d1_q;
  bpdc_tstamp_t       phc_d2_q;
  bpdc_tstamp_t       cap_phc_q;
  bpdc_tstamp_t       pps_cap_q;

  bpdc_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_pps_sync (
      .clk_i  (clk_core_i),
      .rst_n_i(rst_core_n_i),
      .d_i    (pps_i),
      .q_o    (pps_sync)
  );

  always_ff @(posedge clk_core_i or negedge rst_core_n_i) begin
    if (!rst_core_n_i) begin
      pps_prev_q  <= 1'b0;
      pps_out_q   <= 1'b0;
      cap_stage_q <= '0;
    end else begin
      pps_prev_q  <= pps_sync;
      pps_out_q   <= cfg_pps_i.pps_out_en && (phc.ns < NsW'(PpsOnNs));
      cap_stage_q <= {cap_stage_q[2:0], pps_sync && !pps_prev_q && cfg_pps_i.pps_cap_en};
    end
  end

  // The edge is seen two cycles after pps_i rose, so the capture takes the
  // PHC from two cycles back. A step or an increment change in between does
  // not move the captured value.
  always_ff @(posedge clk_core_i) begin
    phc_d1_q <= '{sec: phc.sec, ns: phc.ns};
    phc_d2_q <= phc_d1_q;

    if (pps_sync && !pps_prev_q) begin
      cap_phc_q <= phc_d2_q;
    end
    if (cap_stage_q[2]) begin
      pps_cap_q <= cap_phc_q;
    end
  end

  assign pps_o           = pps_out_q;
  assign pps_cap_valid_o = cap_stage_q[3];
  assign pps_cap_o       = pps_cap_q;

  // ===========================================================================
  // Egress timestamp FIFO
  // ===========================================================================

  // A stamp that finds the FIFO full is dropped
  logic ets_full;
  logic ets_empty;

  /* verilator lint_off PINCONNECTEMPTY */
  bpdc_fifo_async #(
      .WIDTH  ($bits(bpdc_egress_ts_t)),
      .DEPTH  (EtsDepth),
      .WR_HOLD(CdcHoldMac),
      .RD_HOLD(CdcHoldCore)
  ) u_ets_fifo (
      .wr_clk_i     (clk_mac_i),
      .wr_rst_n_i   (rst_mac_n_i),
      .push_i       (ets_valid_i && !ets_full),
      .wdata_i      (ets_i),
      .full_o       (ets_full),
      .wr_peer_rst_o(),
      .rd_clk_i     (clk_core_i),
      .rd_rst_n_i   (rst_core_n_i),
      .pop_i        (ets_pop_i && !ets_empty),
      .rdata_o      (ets_rd_o),
      .empty_o      (ets_empty),
      .rd_peer_rst_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign ets_rd_valid_o = !ets_empty;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_core_known, {pps_o, pps_cap_valid_o, ets_rd_valid_o}, clk_core_i,
                     rst_core_n_i)
  `BPDC_ASSERT_KNOWN(a_cap_known, pps_cap_valid_o ? pps_cap_o : '0, clk_core_i, rst_core_n_i)
  `BPDC_ASSERT(a_cap_ns_range, !pps_cap_valid_o || pps_cap_o.ns < NsW'(NsPerSec), clk_core_i,
               rst_core_n_i)
  `BPDC_COVER(c_pps_cap, pps_cap_valid_o, clk_core_i, rst_core_n_i)
  `BPDC_COVER(c_ets_full_drop, ets_valid_i && ets_full, clk_mac_i, rst_mac_n_i)

endmodule
