// =============================================================================
// bpdc_top.sv : Bhilai-PDC top level
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_top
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
    output logic             tx_tvalid_o,
    output logic [DataW-1:0] tx_tdata_o,
    output logic [KeepW-1:0] tx_tkeep_o,
    output logic             tx_tlast_o,
    output logic             tx_tuser_o,
    input  logic             tx_tready_i,

    // APB4 slave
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

    // Interrupt and pulse per second
    output logic irq_o,
    input  logic pps_i,
    output logic pps_o
);

  // ===========================================================================
  // Build checks
  // ===========================================================================

  if (NUM_STREAMS < 4 || NUM_STREAMS > MaxStreams) begin : g_bad_streams
    $error("NUM_STREAMS out of range");
  end
  if (WINDOW < 8 || WINDOW > MaxWindow) begin : g_bad_window
    $error("WINDOW out of range");
  end
  if (NUM_RECORDS < 16 || NUM_RECORDS > MaxRecords) begin : g_bad_records
    $error("NUM_RECORDS out of range");
  end
  if (NUM_PHASORS < 4 || NUM_PHASORS > MaxPhasors) begin : g_bad_phasors
    $error("NUM_PHASORS out of range");
  end

  // ===========================================================================
  // Reset synchronizers
  // ===========================================================================

  logic rst_core_n;
  logic rst_mac_n;

  bpdc_rst_sync u_rst_sync_core (
      .clk_i  (clk_core_i),
      .rst_n_i(rst_core_n_i),
      .rst_n_o(rst_core_n)
  );

  bpdc_rst_sync u_rst_sync_mac (
      .clk_i  (clk_mac_i),
      .rst_n_i(rst_mac_n_i),
      .rst_n_o(rst_mac_n)
  );

  // Three release registers per unit behind the core synchronizer. The
  // first two are placed on the way to the unit and the last among the
  // unit's own loads, so the release crosses the die in three cycles. Every
  // unit leaves reset on the same edge, three cycles after the synchronizer.
  // The record array's group stages and the free list's sweep, pointers and
  // counts lie far apart on the die, so each group gets registers of its
  // own, apart from the record store's other logic.
  localparam int unsigned RstTime = 0;
  localparam int unsigned RstRxParser = 1;
  localparam int unsigned RstCrypto = 2;
  localparam int unsigned RstTimerWheel = 3;
  localparam int unsigned RstRxTransport = 4;
  localparam int unsigned RstRecordStore = 5;
  localparam int unsigned RstAligner = 6;
  localparam int unsigned RstSubst = 7;
  localparam int unsigned RstOutBuilder = 8;
  localparam int unsigned RstTxTransport = 9;
  localparam int unsigned RstTxPath = 10;
  localparam int unsigned RstCtrl = 11;
  localparam int unsigned RstRecordArray = 12;
  localparam int unsigned RstRecordFree = 13;
  localparam int unsigned RstRecordFreeW = 3;
  localparam int unsigned RstUnits = 16;

  logic [RstUnits-1:0] rst_unit_n;

  for (genvar u = 0; u < RstUnits; u++) begin : g_rst_unit
    logic hop_n;
    logic mid_n;

    bpdc_rst_stage u_rst_hop (
        .clk_i  (clk_core_i),
        .rst_n_i(rst_core_n),
        .rst_n_o(hop_n)
    );

    bpdc_rst_stage u_rst_mid (
        .clk_i  (clk_core_i),
        .rst_n_i(hop_n),
        .rst_n_o(mid_n)
    );

    bpdc_rst_stage u_rst_stage (
        .clk_i  (clk_core_i),
        .rst_n_i(mid_n),
        .rst_n_o(rst_unit_n[u])
    );
  end

  // ===========================================================================
  // Configuration and events
  // ===========================================================================

  bpdc_cfg_glb_t                     cfg_glb;
  bpdc_cfg_net_t                     cfg_net;
  bpdc_cfg_slot_t                    cfg_slot;
  bpdc_cfg_tmr_t                     cfg_tmr;
  logic            [TimerDelayW-1:0] slot_ticks;
  bpdc_cfg_out_t                     cfg_out;
  bpdc_cfg_epoch_t                   cfg_epoch;
  bpdc_cfg_pps_t                     cfg_pps;
  bpdc_cfg_dest_t  [    NumDest-1:0] cfg_dest;
  logic                              epoch_wr;
  logic            [            1:0] ecc_mode;
  logic            [   WordIdxW-1:0] ecc_word;
  logic                              ecc_done;

  logic            [     NumCnt-1:0] cnt_rx_parser;
  logic            [     NumCnt-1:0] cnt_crypto;
  logic            [     NumCnt-1:0] cnt_rx_transport;
  logic            [     NumCnt-1:0] cnt_align_path;
  logic            [     NumCnt-1:0] cnt_tx_transport;
  logic            [     NumCnt-1:0] cnt_tx_path;
  logic            [     NumCnt-1:0] cnt_evt;

  logic            [     NumIrq-1:0] irq_align_path;
  logic            [     NumIrq-1:0] irq_tx_transport;
  logic            [     NumIrq-1:0] irq_tx_path;
  logic            [     NumIrq-1:0] irq_evt;

  // Every unit drives only its own counter and interrupt bits
  assign cnt_evt = cnt_rx_parser | cnt_crypto | cnt_rx_transport | cnt_align_path
                 | cnt_tx_transport | cnt_tx_path;
  assign irq_evt = irq_align_path | irq_tx_transport | irq_tx_path;

  // ===========================================================================
  // Time
  // ===========================================================================

  logic            phc_cmd_valid;
  bpdc_phc_cmd_t   phc_cmd;
  bpdc_phc_inc_t   phc_inc;
  bpdc_phc_t       phc;
  logic            phc_step;
  bpdc_tstamp_t    mac_time;
  logic            pps_cap_valid;
  bpdc_tstamp_t    pps_cap;
  logic            ets_valid;
  bpdc_egress_ts_t ets;
  logic            ets_rd_valid;
  bpdc_egress_ts_t ets_rd;
  logic            ets_pop;

  bpdc_time u_time (
      .clk_core_i     (clk_core_i),
      .rst_core_n_i   (rst_unit_n[RstTime]),
      .clk_mac_i      (clk_mac_i),
      .rst_mac_n_i    (rst_mac_n),
      .phc_cmd_valid_i(phc_cmd_valid),
      .phc_cmd_i      (phc_cmd),
      .phc_inc_i      (phc_inc),
      .phc_o          (phc),
      .phc_step_o     (phc_step),
      .mac_time_o     (mac_time),
      .cfg_pps_i      (cfg_pps),
      .pps_i          (pps_i),
      .pps_o          (pps_o),
      .pps_cap_valid_o(pps_cap_valid),
      .pps_cap_o      (pps_cap),
      .ets_valid_i    (ets_valid),
      .ets_i          (ets),
      .ets_rd_valid_o (ets_rd_valid),
      .ets_rd_o       (ets_rd),
      .ets_pop_i      (ets_pop)
  );

  // ===========================================================================
  // Receive parser
  // ===========================================================================

  logic            tp_valid;
  bpdc_tp_beat_t   tp_beat;
  bpdc_peer_t      tp_peer;
  logic            hrx_valid;
  bpdc_host_beat_t hrx_beat;

  bpdc_rx_parser u_rx_parser (
      .clk_mac_i   (clk_mac_i),
      .rst_mac_n_i (rst_mac_n),
      .clk_core_i  (clk_core_i),
      .rst_core_n_i(rst_unit_n[RstRxParser]),
      .rx_tvalid_i (rx_tvalid_i),
      .rx_tdata_i  (rx_tdata_i),
      .rx_tkeep_i  (rx_tkeep_i),
      .rx_tlast_i  (rx_tlast_i),
      .rx_tuser_i  (rx_tuser_i),
      .mac_time_i  (mac_time),
      .cfg_net_i   (cfg_net),
      .tp_valid_o  (tp_valid),
      .tp_beat_o   (tp_beat),
      .tp_peer_o   (tp_peer),
      .hrx_valid_o (hrx_valid),
      .hrx_beat_o  (hrx_beat),
      .cnt_evt_o   (cnt_rx_parser)
  );

  // ===========================================================================
  // Crypto
  // ===========================================================================

  logic                     key_wr_valid;
  bpdc_key_wr_t             key_wr;
  logic                     rxd_valid;
  logic                     rxd_ready;
  bpdc_rx_pkt_t             rxd_pkt;
  logic                     verdict_valid;
  bpdc_rx_verdict_t         verdict;
  logic                     rec_wr_valid;
  logic                     rec_wr_ready;
  bpdc_rec_wr_t             rec_wr;
  logic                     rxc_valid;
  logic                     rxc_ready;
  bpdc_rx_pkt_t             rxc_pkt;
  logic                     seal_in_valid;
  logic                     seal_in_ready;
  bpdc_seal_beat_t          seal_in_beat;
  bpdc_seal_ctx_t           seal_in_ctx;
  logic                     seal_out_valid;
  logic                     seal_out_ready;
  bpdc_seal_beat_t          seal_out_beat;
  logic                     seal_out_fail;
  logic                     key_busy;
  logic                     ctl_seal_valid;
  logic                     ctl_seal_ready;
  bpdc_thdr_t               ctl_seal_hdr;
  bpdc_seal_ctx_t           ctl_seal_ctx;
  logic                     ctl_tag_valid;
  logic                     ctl_tag_ready;
  logic             [127:0] ctl_tag;
  logic                     ctl_tag_fail;

  bpdc_crypto #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_crypto (
      .clk_i           (clk_core_i),
      .rst_n_i         (rst_unit_n[RstCrypto]),
      .cfg_glb_i       (cfg_glb),
      .cfg_dest_i      (cfg_dest),
      .key_wr_valid_i  (key_wr_valid),
      .key_wr_i        (key_wr),
      .key_busy_o      (key_busy),
      .tp_valid_i      (tp_valid),
      .tp_beat_i       (tp_beat),
      .tp_peer_i       (tp_peer),
      .rxd_valid_o     (rxd_valid),
      .rxd_ready_i     (rxd_ready),
      .rxd_pkt_o       (rxd_pkt),
      .verdict_valid_i (verdict_valid),
      .verdict_i       (verdict),
      .rec_wr_valid_o  (rec_wr_valid),
      .rec_wr_ready_i  (rec_wr_ready),
      .rec_wr_o        (rec_wr),
      .rxc_valid_o     (rxc_valid),
      .rxc_ready_i     (rxc_ready),
      .rxc_pkt_o       (rxc_pkt),
      .seal_in_valid_i (seal_in_valid),
      .seal_in_ready_o (seal_in_ready),
      .seal_in_beat_i  (seal_in_beat),
      .seal_in_ctx_i   (seal_in_ctx),
      .seal_out_valid_o(seal_out_valid),
      .seal_out_ready_i(seal_out_ready),
      .seal_out_beat_o (seal_out_beat),
      .seal_out_fail_o (seal_out_fail),
      .ctl_seal_valid_i(ctl_seal_valid),
      .ctl_seal_ready_o(ctl_seal_ready),
      .ctl_seal_hdr_i  (ctl_seal_hdr),
      .ctl_seal_ctx_i  (ctl_seal_ctx),
      .ctl_tag_valid_o (ctl_tag_valid),
      .ctl_tag_ready_i (ctl_tag_ready),
      .ctl_tag_o       (ctl_tag),
      .ctl_tag_fail_o  (ctl_tag_fail),
      .cnt_evt_o       (cnt_crypto)
  );

  // ===========================================================================
  // Timer wheel
  // ===========================================================================

  logic                 close_valid;
  logic                 close_ready;
  bpdc_close_t          close_evt;
  logic                 rt_deadline;
  logic          [23:0] rt_slack_ns;
  logic                 rx_tmr_arm_valid;
  logic                 rx_tmr_arm_ready;
  bpdc_tmr_arm_t        rx_tmr_arm;
  logic                 rx_tmr_exp_valid;
  logic                 rx_tmr_exp_ready;
  bpdc_tmr_exp_t        rx_tmr_exp;
  logic                 tx_tmr_arm_valid;
  logic                 tx_tmr_arm_ready;
  bpdc_tmr_arm_t        tx_tmr_arm;
  logic                 tx_tmr_exp_valid;
  logic                 tx_tmr_exp_ready;
  bpdc_tmr_exp_t        tx_tmr_exp;

  bpdc_timer_wheel #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_timer_wheel (
      .clk_i             (clk_core_i),
      .rst_n_i           (rst_unit_n[RstTimerWheel]),
      .cfg_glb_i         (cfg_glb),
      .cfg_slot_i        (cfg_slot),
      .cfg_tmr_i         (cfg_tmr),
      .phc_i             (phc),
      .close_valid_o     (close_valid),
      .close_ready_i     (close_ready),
      .close_o           (close_evt),
      .rt_deadline_o     (rt_deadline),
      .rt_slack_ns_o     (rt_slack_ns),
      .rx_tmr_arm_valid_i(rx_tmr_arm_valid),
      .rx_tmr_arm_ready_o(rx_tmr_arm_ready),
      .rx_tmr_arm_i      (rx_tmr_arm),
      .rx_tmr_exp_valid_o(rx_tmr_exp_valid),
      .rx_tmr_exp_ready_i(rx_tmr_exp_ready),
      .rx_tmr_exp_o      (rx_tmr_exp),
      .tx_tmr_arm_valid_i(tx_tmr_arm_valid),
      .tx_tmr_arm_ready_o(tx_tmr_arm_ready),
      .tx_tmr_arm_i      (tx_tmr_arm),
      .tx_tmr_exp_valid_o(tx_tmr_exp_valid),
      .tx_tmr_exp_ready_i(tx_tmr_exp_ready),
      .tx_tmr_exp_o      (tx_tmr_exp)
  );

  // ===========================================================================
  // Receive transport
  // ===========================================================================

  logic          [NUM_STREAMS-1:0] stream_en;
  logic          [NUM_STREAMS-1:0] stream_tx_phase;
  logic          [NUM_STREAMS-1:0] stream_drained;
  logic                            align_sweep;
  logic                            stream_reset_valid;
  logic          [    StreamW-1:0] stream_reset;
  logic                            resv_valid;
  logic          [  RecCountW-1:0] resv_count;
  logic                            resv_ok;
  logic                            ctl_valid;
  logic                            ctl_ready;
  bpdc_ctl_pkt_t                   ctl_pkt;

  bpdc_rx_transport #(
      .NUM_STREAMS(NUM_STREAMS),
      .WINDOW     (WINDOW)
  ) u_rx_transport (
      .clk_i               (clk_core_i),
      .rst_n_i             (rst_unit_n[RstRxTransport]),
      .cfg_tmr_i           (cfg_tmr),
      .slot_ticks_i        (slot_ticks),
      .cfg_epoch_i         (cfg_epoch),
      .stream_en_i         (stream_en),
      .stream_tx_phase_i   (stream_tx_phase),
      .clear_en_i          (cfg_glb.clear_en),
      .stream_reset_valid_i(stream_reset_valid),
      .stream_reset_i      (stream_reset),
      .rxd_valid_i         (rxd_valid),
      .rxd_ready_o         (rxd_ready),
      .rxd_pkt_i           (rxd_pkt),
      .verdict_valid_o     (verdict_valid),
      .verdict_o           (verdict),
      .resv_valid_o        (resv_valid),
      .resv_count_o        (resv_count),
      .resv_ok_i           (resv_ok),
      .tmr_arm_valid_o     (rx_tmr_arm_valid),
      .tmr_arm_ready_i     (rx_tmr_arm_ready),
      .tmr_arm_o           (rx_tmr_arm),
      .tmr_exp_valid_i     (rx_tmr_exp_valid),
      .tmr_exp_ready_o     (rx_tmr_exp_ready),
      .tmr_exp_i           (rx_tmr_exp),
      .ctl_valid_o         (ctl_valid),
      .ctl_ready_i         (ctl_ready),
      .ctl_pkt_o           (ctl_pkt),
      .cnt_evt_o           (cnt_rx_transport)
  );

  // ===========================================================================
  // Record store, aligner, substitution and output builder
  // ===========================================================================

  logic                         seg_valid;
  logic                         seg_ready;
  bpdc_seg_beat_t               seg_beat;
  bpdc_seg_meta_t               seg_meta;
  logic                         seg_idle;
  logic                         seg_sealed;
  logic                         ctl_hold;
  logic                         st_unbound;
  logic           [NumDest-1:0] st_dest_en;

  always_comb begin
    for (int d = 0; d < NumDest; d++) begin
      st_dest_en[d] = cfg_dest[d].enable && cfg_dest[d].settled_en;
    end
  end

  bpdc_align_path #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_RECORDS(NUM_RECORDS),
      .NUM_PHASORS(NUM_PHASORS)
  ) u_align_path (
      .clk_i               (clk_core_i),
      .rst_record_store_n_i(rst_unit_n[RstRecordStore]),
      .rst_record_free_n_i (rst_unit_n[RstRecordFree+:RstRecordFreeW]),
      .rst_record_array_n_i(rst_unit_n[RstRecordArray]),
      .rst_aligner_n_i     (rst_unit_n[RstAligner]),
      .rst_subst_n_i       (rst_unit_n[RstSubst]),
      .rst_out_builder_n_i (rst_unit_n[RstOutBuilder]),
      .cfg_glb_i           (cfg_glb),
      .cfg_slot_i          (cfg_slot),
      .cfg_out_i           (cfg_out),
      .rt_deadline_i       (rt_deadline),
      .rt_slack_ns_i       (rt_slack_ns),
      .phc_i               (phc),
      .stream_en_i         (stream_en),
      .stream_drained_o    (stream_drained),
      .sweep_o             (align_sweep),
      .resv_valid_i        (resv_valid),
      .resv_count_i        (resv_count),
      .resv_ok_o           (resv_ok),
      .rec_wr_valid_i      (rec_wr_valid),
      .rec_wr_ready_o      (rec_wr_ready),
      .rec_wr_i            (rec_wr),
      .close_valid_i       (close_valid),
      .close_ready_o       (close_ready),
      .close_i             (close_evt),
      .seg_valid_o         (seg_valid),
      .seg_ready_i         (seg_ready),
      .seg_beat_o          (seg_beat),
      .seg_meta_o          (seg_meta),
      .seg_idle_i          (seg_idle),
      .seg_sealed_i        (seg_sealed),
      .ctl_hold_o          (ctl_hold),
      .st_dest_en_i        (st_dest_en),
      .st_unbound_o        (st_unbound),
      .ecc_mode_i          (ecc_mode),
      .ecc_word_i          (ecc_word),
      .ecc_inject_done_o   (ecc_done),
      .cnt_evt_o           (cnt_align_path),
      .irq_evt_o           (irq_align_path)
  );

  // ===========================================================================
  // Transmit transport
  // ===========================================================================

  logic                                         seq_req_valid;
  bpdc_seq_req_t                                seq_req;
  logic                                         seq_gnt;
  bpdc_seq_rsp_t                                seq_rsp;
  logic                                         seq_skip;
  logic          [NumDest-1:0]                  app_valid;
  logic          [NumDest-1:0][     10:0]       app_word;
  logic          [NumDest-1:0][DataW-1:0]       app_data;
  logic          [NumDest-1:0]                  app_done_valid;
  logic          [NumDest-1:0][     13:0]       app_done_bytes;
  logic          [NumDest-1:0]                  app_done_cancel;
  logic          [NumDest-1:0][      1:0]       ring_valid;
  logic          [NumDest-1:0][      1:0][13:0] ring_bytes;
  logic                                         take_valid;
  logic          [  DestW-1:0]                  take_dest;
  logic                                         take_class;
  logic                                         retx_rd_valid;
  logic          [  DataW-1:0]                  retx_rd_data;
  logic          [  KeepW-1:0]                  retx_rd_keep;
  logic                                         retx_rd_last;
  logic                                         retx_rd_cut;
  logic                                         retx_rd_ready;
  logic          [NumDest-1:0]                  dest_sent;

  bpdc_tx_transport #(
      .WINDOW    (WINDOW),
      .RETX_BYTES(RETX_BYTES),
      .TX_ENTRIES(TX_ENTRIES)
  ) u_tx_transport (
      .clk_i            (clk_core_i),
      .rst_n_i          (rst_unit_n[RstTxTransport]),
      .cfg_glb_i        (cfg_glb),
      .cfg_dest_i       (cfg_dest),
      .cfg_epoch_i      (cfg_epoch),
      .cfg_tmr_i        (cfg_tmr),
      .epoch_wr_i       (epoch_wr),
      .seq_req_valid_i  (seq_req_valid),
      .seq_req_i        (seq_req),
      .seq_gnt_o        (seq_gnt),
      .seq_rsp_o        (seq_rsp),
      .seq_skip_o       (seq_skip),
      .app_valid_i      (app_valid),
      .app_word_i       (app_word),
      .app_data_i       (app_data),
      .app_done_valid_i (app_done_valid),
      .app_done_bytes_i (app_done_bytes),
      .app_done_cancel_i(app_done_cancel),
      .offer_valid_o    (ring_valid),
      .offer_bytes_o    (ring_bytes),
      .take_valid_i     (take_valid),
      .take_dest_i      (take_dest),
      .take_class_i     (take_class),
      .rd_valid_o       (retx_rd_valid),
      .rd_data_o        (retx_rd_data),
      .rd_keep_o        (retx_rd_keep),
      .rd_last_o        (retx_rd_last),
      .rd_cut_o         (retx_rd_cut),
      .rd_ready_i       (retx_rd_ready),
      .rxc_valid_i      (rxc_valid),
      .rxc_ready_o      (rxc_ready),
      .rxc_pkt_i        (rxc_pkt),
      .tmr_arm_valid_o  (tx_tmr_arm_valid),
      .tmr_arm_ready_i  (tx_tmr_arm_ready),
      .tmr_arm_o        (tx_tmr_arm),
      .tmr_exp_valid_i  (tx_tmr_exp_valid),
      .tmr_exp_ready_o  (tx_tmr_exp_ready),
      .tmr_exp_i        (tx_tmr_exp),
      .cnt_evt_o        (cnt_tx_transport),
      .irq_evt_o        (irq_tx_transport)
  );

  // ===========================================================================
  // Transmit path
  // ===========================================================================

  logic               htx_valid;
  logic               htx_ready;
  bpdc_host_tx_beat_t htx_beat;

  bpdc_tx_path #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_tx_path (
      .clk_core_i       (clk_core_i),
      .rst_core_n_i     (rst_unit_n[RstTxPath]),
      .clk_mac_i        (clk_mac_i),
      .rst_mac_n_i      (rst_mac_n),
      .cfg_glb_i        (cfg_glb),
      .cfg_net_i        (cfg_net),
      .cfg_dest_i       (cfg_dest),
      .rt_deadline_i    (rt_deadline),
      .rt_slack_ns_i    (rt_slack_ns),
      .seg_valid_i      (seg_valid),
      .seg_ready_o      (seg_ready),
      .seg_beat_i       (seg_beat),
      .seg_meta_i       (seg_meta),
      .seg_idle_o       (seg_idle),
      .seg_sealed_o     (seg_sealed),
      .ctl_hold_i       (ctl_hold),
      .st_unbound_i     (st_unbound),
      .seq_req_valid_o  (seq_req_valid),
      .seq_req_o        (seq_req),
      .seq_gnt_i        (seq_gnt),
      .seq_rsp_i        (seq_rsp),
      .seq_skip_i       (seq_skip),
      .app_valid_o      (app_valid),
      .app_word_o       (app_word),
      .app_data_o       (app_data),
      .app_done_valid_o (app_done_valid),
      .app_done_bytes_o (app_done_bytes),
      .app_done_cancel_o(app_done_cancel),
      .ring_valid_i     (ring_valid),
      .ring_bytes_i     (ring_bytes),
      .take_valid_o     (take_valid),
      .take_dest_o      (take_dest),
      .take_class_o     (take_class),
      .rd_valid_i       (retx_rd_valid),
      .rd_data_i        (retx_rd_data),
      .rd_keep_i        (retx_rd_keep),
      .rd_last_i        (retx_rd_last),
      .rd_cut_i         (retx_rd_cut),
      .rd_ready_o       (retx_rd_ready),
      .ctl_valid_i      (ctl_valid),
      .ctl_ready_o      (ctl_ready),
      .ctl_pkt_i        (ctl_pkt),
      .htx_valid_i      (htx_valid),
      .htx_ready_o      (htx_ready),
      .htx_beat_i       (htx_beat),
      .seal_in_valid_o  (seal_in_valid),
      .seal_in_ready_i  (seal_in_ready),
      .seal_in_beat_o   (seal_in_beat),
      .seal_in_ctx_o    (seal_in_ctx),
      .seal_out_valid_i (seal_out_valid),
      .seal_out_ready_o (seal_out_ready),
      .seal_out_beat_i  (seal_out_beat),
      .seal_out_fail_i  (seal_out_fail),
      .ctl_seal_valid_o (ctl_seal_valid),
      .ctl_seal_ready_i (ctl_seal_ready),
      .ctl_seal_hdr_o   (ctl_seal_hdr),
      .ctl_seal_ctx_o   (ctl_seal_ctx),
      .ctl_tag_valid_i  (ctl_tag_valid),
      .ctl_tag_ready_o  (ctl_tag_ready),
      .ctl_tag_i        (ctl_tag),
      .ctl_tag_fail_i   (ctl_tag_fail),
      .mac_time_i       (mac_time),
      .ets_valid_o      (ets_valid),
      .ets_o            (ets),
      .tx_tvalid_o      (tx_tvalid_o),
      .tx_tdata_o       (tx_tdata_o),
      .tx_tkeep_o       (tx_tkeep_o),
      .tx_tlast_o       (tx_tlast_o),
      .tx_tuser_o       (tx_tuser_o),
      .tx_tready_i      (tx_tready_i),
      .dest_sent_o      (dest_sent),
      .cnt_evt_o        (cnt_tx_path),
      .irq_evt_o        (irq_tx_path)
  );

  // ===========================================================================
  // Control
  // ===========================================================================

  bpdc_ctrl #(
      .NUM_STREAMS(NUM_STREAMS),
      .WINDOW     (WINDOW),
      .NUM_RECORDS(NUM_RECORDS),
      .NUM_PHASORS(NUM_PHASORS)
  ) u_ctrl (
      .clk_i               (clk_core_i),
      .rst_n_i             (rst_unit_n[RstCtrl]),
      .psel_i              (psel_i),
      .penable_i           (penable_i),
      .pwrite_i            (pwrite_i),
      .paddr_i             (paddr_i),
      .pwdata_i            (pwdata_i),
      .pstrb_i             (pstrb_i),
      .pprot_i             (pprot_i),
      .prdata_o            (prdata_o),
      .pready_o            (pready_o),
      .pslverr_o           (pslverr_o),
      .irq_o               (irq_o),
      .cfg_glb_o           (cfg_glb),
      .cfg_net_o           (cfg_net),
      .cfg_slot_o          (cfg_slot),
      .cfg_tmr_o           (cfg_tmr),
      .slot_ticks_o        (slot_ticks),
      .cfg_out_o           (cfg_out),
      .cfg_epoch_o         (cfg_epoch),
      .cfg_pps_o           (cfg_pps),
      .cfg_dest_o          (cfg_dest),
      .epoch_wr_o          (epoch_wr),
      .ecc_mode_o          (ecc_mode),
      .ecc_word_o          (ecc_word),
      .ecc_done_i          (ecc_done),
      .phc_cmd_valid_o     (phc_cmd_valid),
      .phc_cmd_o           (phc_cmd),
      .phc_inc_o           (phc_inc),
      .phc_i               (phc),
      .phc_step_i          (phc_step),
      .pps_cap_valid_i     (pps_cap_valid),
      .pps_cap_i           (pps_cap),
      .ets_rd_valid_i      (ets_rd_valid),
      .ets_rd_i            (ets_rd),
      .ets_pop_o           (ets_pop),
      .stream_en_o         (stream_en),
      .stream_tx_phase_o   (stream_tx_phase),
      .stream_drained_i    (stream_drained),
      .align_sweep_i       (align_sweep),
      .stream_reset_valid_o(stream_reset_valid),
      .stream_reset_o      (stream_reset),
      .key_wr_valid_o      (key_wr_valid),
      .key_wr_o            (key_wr),
      .key_busy_i          (key_busy),
      .hrx_valid_i         (hrx_valid),
      .hrx_beat_i          (hrx_beat),
      .htx_valid_o         (htx_valid),
      .htx_ready_i         (htx_ready),
      .htx_beat_o          (htx_beat),
      .cnt_evt_i           (cnt_evt),
      .dest_sent_i         (dest_sent),
      .irq_evt_i           (irq_evt)
  );

endmodule
