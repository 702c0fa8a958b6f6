// =============================================================================
// bpdc_rx_parser.sv : receive parser
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_rx_parser
  import bpdc_pkg::*;
  import bpdc_rx_pkg::*;
(
    input  logic                         clk_mac_i,
    input  logic                         rst_mac_n_i,
    input  logic                         clk_core_i,
    input  logic                         rst_core_n_i,
    input  logic                         rx_tvalid_i,
    input  logic            [ DataW-1:0] rx_tdata_i,
    input  logic            [ KeepW-1:0] rx_tkeep_i,
    input  logic                         rx_tlast_i,
    input  logic                         rx_tuser_i,
    input  bpdc_tstamp_t                 mac_time_i,
    input  bpdc_cfg_net_t                cfg_net_i,
    output logic                         tp_valid_o,
    output bpdc_tp_beat_t                tp_beat_o,
    output bpdc_peer_t                   tp_peer_o,
    output logic                         hrx_valid_o,
    output bpdc_host_beat_t              hrx_beat_o,
    output logic            [NumCnt-1:0] cnt_evt_o
);

  localparam int unsigned CdcDepth = 8;
  localparam int unsigned HoldDepth = 16;
  localparam int unsigned FrameDepth = 4;

  // ===========================================================================
  // MAC side and clock crossing
  // ===========================================================================

  logic      mac_push;
  rx_entry_t mac_entry;
  logic      mac_full;
  logic      mac_peer_rst;
  logic      core_empty;
  rx_entry_t core_entry;
  logic      core_pop;
  logic      core_peer_rst;

  bpdc_rx_mac_side u_mac_side (
      .clk_i      (clk_mac_i),
      .rst_n_i    (rst_mac_n_i),
      .rx_tvalid_i(rx_tvalid_i),
      .rx_tdata_i (rx_tdata_i),
      .rx_tkeep_i (rx_tkeep_i),
      .rx_tlast_i (rx_tlast_i),
      .rx_tuser_i (rx_tuser_i),
      .mac_time_i (mac_time_i),
      .push_o     (mac_push),
      .entry_o    (mac_entry),
      .full_i     (mac_full),
      .peer_rst_i (mac_peer_rst)
  );

  bpdc_fifo_async #(
      .WIDTH  ($bits(rx_entry_t)),
      .DEPTH  (CdcDepth),
      .WR_HOLD(CdcHoldMac),
      .RD_HOLD(CdcHoldCore)
  ) u_cdc_fifo (
      .wr_clk_i     (clk_mac_i),
      .wr_rst_n_i   (rst_mac_n_i),
      .push_i       (mac_push),
      .wdata_i      (mac_entry),
      .full_o       (mac_full),
      .wr_peer_rst_o(mac_peer_rst),
      .rd_clk_i     (clk_core_i),
      .rd_rst_n_i   (rst_core_n_i),
      .pop_i        (core_pop),
      .rdata_o      (core_entry),
      .empty_o      (core_empty),
      .rd_peer_rst_o(core_peer_rst)
  );

  // ===========================================================================
  // Header parsing
  // ===========================================================================

  logic          beat_valid;
  rx_beat_t      beat;
  rx_regions_t   regions;
  rx_frame_end_t frame_end;
  logic          record_valid;
  rx_record_t    record;
  logic          fifo_drop;
  logic          reset_drop;

  bpdc_rx_header u_header (
      .clk_i          (clk_core_i),
      .rst_n_i        (rst_core_n_i),
      .cfg_net_i      (cfg_net_i),
      .fifo_empty_i   (core_empty),
      .fifo_rdata_i   (core_entry),
      .fifo_peer_rst_i(core_peer_rst),
      .fifo_pop_o     (core_pop),
      .beat_valid_o   (beat_valid),
      .beat_o         (beat),
      .regions_o      (regions),
      .frame_end_o    (frame_end),
      .record_valid_o (record_valid),
      .record_o       (record),
      .fifo_drop_o    (fifo_drop),
      .reset_drop_o   (reset_drop)
  );

  // ===========================================================================
  // Checksums
  // ===========================================================================

  logic                     verdict_valid;
  rx_verdict_t              verdict;
  logic        [NumCnt-1:0] csum_cnt;

  bpdc_rx_csum u_csum (
      .clk_i          (clk_core_i),
      .rst_n_i        (rst_core_n_i),
      .beat_valid_i   (beat_valid),
      .beat_i         (beat),
      .regions_i      (regions),
      .frame_end_i    (frame_end),
      .verdict_valid_o(verdict_valid),
      .verdict_o      (verdict),
      .cnt_evt_o      (csum_cnt)
  );

  // ===========================================================================
  // Hold FIFOs
  // ===========================================================================

  // The core side never stalls: beats leave at one per cycle once their
  // frame is classified, which is at most eight beats plus a few cycles
  // behind the input, so HoldDepth covers the longest wait
  logic        beat_full;
  logic        beat_empty;
  rx_beat_t    held_beat;
  logic        beat_pop;
  logic        record_full;
  logic        record_empty;
  rx_record_t  held_record;
  logic        record_pop;
  logic        verdict_full;
  logic        verdict_empty;
  rx_verdict_t held_verdict;
  logic        verdict_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  bpdc_fifo_sync #(
      .WIDTH($bits(rx_beat_t)),
      .DEPTH(HoldDepth)
  ) u_beat_fifo (
      .clk_i  (clk_core_i),
      .rst_n_i(rst_core_n_i),
      .push_i (beat_valid),
      .wdata_i(beat),
      .full_o (beat_full),
      .pop_i  (beat_pop),
      .rdata_o(held_beat),
      .empty_o(beat_empty),
      .count_o()
  );

  bpdc_fifo_sync #(
      .WIDTH($bits(rx_record_t)),
      .DEPTH(FrameDepth)
  ) u_record_fifo (
      .clk_i  (clk_core_i),
      .rst_n_i(rst_core_n_i),
      .push_i (record_valid),
      .wdata_i(record),
      .full_o (record_full),
      .pop_i  (record_pop),
      .rdata_o(held_record),
      .empty_o(record_empty),
      .count_o()
  );

  bpdc_fifo_sync #(
      .WIDTH($bits(rx_verdict_t)),
      .DEPTH(FrameDepth)
  ) u_verdict_fifo (
      .clk_i  (clk_core_i),
      .rst_n_i(rst_core_n_i),
      .push_i (verdict_valid),
      .wdata_i(verdict),
      .full_o (verdict_full),
      .pop_i  (verdict_pop),
      .rdata_o(held_verdict),
      .empty_o(verdict_empty),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Delivery
  // ===========================================================================

  bpdc_rx_align u_align (
      .clk_i          (clk_core_i),
      .rst_n_i        (rst_core_n_i),
      .beat_empty_i   (beat_empty),
      .beat_i         (held_beat),
      .beat_pop_o     (beat_pop),
      .record_empty_i (record_empty),
      .record_i       (held_record),
      .record_pop_o   (record_pop),
      .verdict_empty_i(verdict_empty),
      .verdict_i      (held_verdict),
      .verdict_pop_o  (verdict_pop),
      .tp_valid_o     (tp_valid_o),
      .tp_beat_o      (tp_beat_o),
      .tp_peer_o      (tp_peer_o),
      .hrx_valid_o    (hrx_valid_o),
      .hrx_beat_o     (hrx_beat_o)
  );

  // ===========================================================================
  // Counters
  // ===========================================================================

  always_comb begin
    cnt_evt_o                    = csum_cnt;
    cnt_evt_o[CNT_RX_FIFO_DROP]  = fifo_drop;
    cnt_evt_o[CNT_RX_RESET_DROP] = reset_drop;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_NO_OVERFLOW(a_beat_fifo, beat_valid, beat_full, clk_core_i, rst_core_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_record_fifo, record_valid, record_full, clk_core_i, rst_core_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_verdict_fifo, verdict_valid, verdict_full, clk_core_i, rst_core_n_i)
  `BPDC_ASSERT_KNOWN(a_cnt_known, cnt_evt_o, clk_core_i, rst_core_n_i)
  `BPDC_ASSERT(
      a_cnt_own_bits,
      (cnt_evt_o & ~((NumCnt'(1) << (CNT_RX_PTP + 1)) - NumCnt'(1)) & ~(NumCnt'(1) << CNT_RX_RESET_DROP)) == '0,
      clk_core_i, rst_core_n_i)

endmodule
