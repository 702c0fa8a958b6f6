// =============================================================================
// bpdc_tx_path.sv : transmit path from segments to the MAC
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_tx_path
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 512
) (
    input logic                         clk_core_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic                         rst_core_n_i,
    /* verilator lint_on SYNCASYNCNET */
    input logic                         clk_mac_i,
    input logic                         rst_mac_n_i,
    // Only tx_en gates this unit
    /* verilator lint_off UNUSEDSIGNAL */
    input bpdc_cfg_glb_t                cfg_glb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input bpdc_cfg_net_t                cfg_net_i,
    input bpdc_cfg_dest_t [NumDest-1:0] cfg_dest_i,
    input logic                         rt_deadline_i,
    input logic           [       23:0] rt_slack_ns_i,

    // Segments from the output builder
    input  logic           seg_valid_i,
    output logic           seg_ready_o,
    input  bpdc_seg_beat_t seg_beat_i,
    input  bpdc_seg_meta_t seg_meta_i,

    // Sequence allocation
    output logic          seq_req_valid_o,
    output bpdc_seq_req_t seq_req_o,
    input  logic          seq_gnt_i,
    input  bpdc_seq_rsp_t seq_rsp_i,

    // Control packets from the receive transport
    input  logic          ctl_valid_i,
    output logic          ctl_ready_o,
    input  bpdc_ctl_pkt_t ctl_pkt_i,

    // Host and PTP frames
    input  logic               htx_valid_i,
    output logic               htx_ready_o,
    input  bpdc_host_tx_beat_t htx_beat_i,

    // Sealing service
    output logic                    seal_in_valid_o,
    input  logic                    seal_in_ready_i,
    output bpdc_seal_beat_t         seal_in_beat_o,
    output bpdc_seal_ctx_t          seal_in_ctx_o,
    input  logic                    seal_out_valid_i,
    output logic                    seal_out_ready_o,
    input  bpdc_seal_beat_t         seal_out_beat_i,
    input  logic                    seal_out_fail_i,
    output logic                    ctl_seal_valid_o,
    input  logic                    ctl_seal_ready_i,
    output bpdc_thdr_t              ctl_seal_hdr_o,
    output bpdc_seal_ctx_t          ctl_seal_ctx_o,
    input  logic                    ctl_tag_valid_i,
    output logic                    ctl_tag_ready_o,
    input  logic            [127:0] ctl_tag_i,
    input  logic                    ctl_tag_fail_i,

    // Egress stamps, MAC clock
    input  bpdc_tstamp_t    mac_time_i,
    output logic            ets_valid_o,
    output bpdc_egress_ts_t ets_o,

    // MAC transmit
    output logic             tx_tvalid_o,
    output logic [DataW-1:0] tx_tdata_o,
    output logic [KeepW-1:0] tx_tkeep_o,
    output logic             tx_tlast_o,
    output logic             tx_tuser_o,
    input  logic             tx_tready_i,

    output logic [NumCnt-1:0] cnt_evt_o,
    output logic [NumIrq-1:0] irq_evt_o
);

  localparam int unsigned FifoDepth = 16;
  localparam int unsigned FifoW = DataW + KeepW + 2;

  logic [NumDest-1:0] rt_dest_en;
  logic [NumDest-1:0] key_phase;

  always_comb begin
    for (int d = 0; d < NumDest; d++) begin
      rt_dest_en[d] = cfg_dest_i[d].enable && cfg_dest_i[d].rt_en;
      key_phase[d]  = cfg_dest_i[d].key_phase;
    end
  end

  // ===========================================================================
  // Segment buffers and sealer
  // ===========================================================================

  logic             slot_free;
  logic             alloc;
  logic [DestW-1:0] alloc_dest;
  logic             alloc_lead;
  logic             alloc_last_copy;
  logic             alloc_stale;
  logic [      2:0] seg_drop;

  bpdc_tx_segbuf #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_segbuf (
      .clk_i            (clk_core_i),
      .rst_n_i          (rst_core_n_i),
      .tx_en_i          (cfg_glb_i.tx_en),
      .clear_en_i       (cfg_glb_i.clear_en),
      .key_phase_i      (key_phase),
      .rt_dest_en_i     (rt_dest_en),
      .rt_deadline_i    (rt_deadline_i),
      .seg_valid_i      (seg_valid_i),
      .seg_ready_o      (seg_ready_o),
      .seg_beat_i       (seg_beat_i),
      .seg_meta_i       (seg_meta_i),
      .seq_req_valid_o  (seq_req_valid_o),
      .seq_req_o        (seq_req_o),
      .seq_gnt_i        (seq_gnt_i),
      .seq_rsp_i        (seq_rsp_i),
      .seal_in_valid_o  (seal_in_valid_o),
      .seal_in_ready_i  (seal_in_ready_i),
      .seal_in_beat_o   (seal_in_beat_o),
      .seal_in_ctx_o    (seal_in_ctx_o),
      .slot_free_i      (slot_free),
      .alloc_o          (alloc),
      .alloc_dest_o     (alloc_dest),
      .alloc_lead_o     (alloc_lead),
      .alloc_last_copy_o(alloc_last_copy),
      .alloc_stale_o    (alloc_stale),
      .drop_o           (seg_drop)
  );

  // ===========================================================================
  // Sealed packets
  // ===========================================================================

  logic             head_ready;
  logic             head_slot;
  logic [DestW-1:0] head_dest;
  logic             head_lead;
  logic             head_last_copy;
  logic [     11:0] head_words;
  logic [     31:0] head_sum;
  logic             start_rt;
  logic             pay_valid;
  logic             pay_ready;
  logic [DataW-1:0] pay_data;
  logic             pay_last;
  logic [      1:0] seal_drop;

  bpdc_tx_sealbuf u_sealbuf (
      .clk_i            (clk_core_i),
      .rst_n_i          (rst_core_n_i),
      .rt_deadline_i    (rt_deadline_i),
      .alloc_i          (alloc),
      .alloc_dest_i     (alloc_dest),
      .alloc_lead_i     (alloc_lead),
      .alloc_last_copy_i(alloc_last_copy),
      .alloc_stale_i    (alloc_stale),
      .slot_free_o      (slot_free),
      .seal_out_valid_i (seal_out_valid_i),
      .seal_out_ready_o (seal_out_ready_o),
      .seal_out_beat_i  (seal_out_beat_i),
      .seal_out_fail_i  (seal_out_fail_i),
      .head_ready_o     (head_ready),
      .head_slot_o      (head_slot),
      .head_dest_o      (head_dest),
      .head_lead_o      (head_lead),
      .head_last_copy_o (head_last_copy),
      .head_words_o     (head_words),
      .head_sum_o       (head_sum),
      .take_i           (start_rt),
      .pay_valid_o      (pay_valid),
      .pay_ready_i      (pay_ready),
      .pay_data_o       (pay_data),
      .pay_last_o       (pay_last),
      .drop_o           (seal_drop)
  );

  // ===========================================================================
  // Control packets
  // ===========================================================================

  logic                  ctl_staged;
  bpdc_ctl_pkt_t         ctl_pkt;
  logic          [ 31:0] ctl_sum;
  logic          [127:0] ctl_tag;
  logic                  start_ctl;

  bpdc_tx_ctlbuf u_ctlbuf (
      .clk_i       (clk_core_i),
      .rst_n_i     (rst_core_n_i),
      .ctl_valid_i (ctl_valid_i),
      .ctl_ready_o (ctl_ready_o),
      .ctl_pkt_i   (ctl_pkt_i),
      .seal_valid_o(ctl_seal_valid_o),
      .seal_ready_i(ctl_seal_ready_i),
      .seal_hdr_o  (ctl_seal_hdr_o),
      .seal_ctx_o  (ctl_seal_ctx_o),
      .tag_valid_i (ctl_tag_valid_i),
      .tag_ready_o (ctl_tag_ready_o),
      .tag_i       (ctl_tag_i),
      .tag_fail_i  (ctl_tag_fail_i),
      .ready_o     (ctl_staged),
      .pkt_o       (ctl_pkt),
      .sum_o       (ctl_sum),
      .tag_o       (ctl_tag),
      .take_i      (start_ctl)
  );

  // ===========================================================================
  // Scheduler
  // ===========================================================================

  logic framer_idle;
  logic start_htx;
  logic mac_rst;
  logic hold;

  bpdc_tx_sched #(
      .FIFO_DEPTH(FifoDepth)
  ) u_sched (
      .clk_i         (clk_core_i),
      .rst_n_i       (rst_core_n_i),
      .rt_dest_en_i  (rt_dest_en),
      .rt_deadline_i (rt_deadline_i),
      .rt_slack_ns_i (rt_slack_ns_i),
      .mac_rst_i     (mac_rst),
      .framer_idle_i (framer_idle),
      .rt_ready_i    (head_ready),
      .rt_slot_i     (head_slot),
      .rt_lead_i     (head_lead),
      .rt_last_copy_i(head_last_copy),
      .rt_words_i    (head_words),
      .rt_ipv6_i     (cfg_dest_i[head_dest].peer.ipv6),
      .ctl_ready_i   (ctl_staged),
      .ctl_ipv6_i    (ctl_pkt.peer.ipv6),
      .htx_valid_i   (htx_valid_i),
      .htx_hclass_i  (htx_beat_i.hclass),
      .start_rt_o    (start_rt),
      .start_ctl_o   (start_ctl),
      .start_htx_o   (start_htx),
      .hold_o        (hold)
  );

  // ===========================================================================
  // Framer
  // ===========================================================================

  logic             push;
  logic [FifoW-1:0] push_data;
  logic             fifo_full;
  logic             done;
  logic             done_dropped;
  logic             done_rt;
  logic             done_ctl;
  logic             done_ptp;

  bpdc_tx_framer u_framer (
      .clk_i         (clk_core_i),
      .rst_n_i       (rst_core_n_i),
      .cfg_net_i     (cfg_net_i),
      .cfg_dest_i    (cfg_dest_i),
      .start_rt_i    (start_rt),
      .start_ctl_i   (start_ctl),
      .start_htx_i   (start_htx),
      .idle_o        (framer_idle),
      .rt_dest_i     (head_dest),
      .rt_words_i    (head_words),
      .rt_sum_i      (head_sum),
      .rt_pay_valid_i(pay_valid),
      .rt_pay_ready_o(pay_ready),
      .rt_pay_data_i (pay_data),
      .rt_pay_last_i (pay_last),
      .ctl_pkt_i     (ctl_pkt),
      .ctl_sum_i     (ctl_sum),
      .ctl_tag_i     (ctl_tag),
      .htx_valid_i   (htx_valid_i),
      .htx_ready_o   (htx_ready_o),
      .htx_beat_i    (htx_beat_i),
      .push_o        (push),
      .push_data_o   (push_data),
      .fifo_full_i   (fifo_full),
      .mac_rst_i     (mac_rst),
      .done_o        (done),
      .done_dropped_o(done_dropped),
      .done_rt_o     (done_rt),
      .done_ctl_o    (done_ctl),
      .done_ptp_o    (done_ptp)
  );

  // ===========================================================================
  // Clock crossing
  // ===========================================================================

  logic             fifo_empty;
  logic [FifoW-1:0] fifo_rdata;
  logic             fifo_pop;
  logic             core_rst;

  bpdc_fifo_async #(
      .WIDTH(FifoW),
      .DEPTH(FifoDepth)
  ) u_fifo (
      .wr_clk_i     (clk_core_i),
      .wr_rst_n_i   (rst_core_n_i),
      .push_i       (push),
      .wdata_i      (push_data),
      .full_o       (fifo_full),
      .wr_peer_rst_o(mac_rst),
      .rd_clk_i     (clk_mac_i),
      .rd_rst_n_i   (rst_mac_n_i),
      .pop_i        (fifo_pop),
      .rdata_o      (fifo_rdata),
      .empty_o      (fifo_empty),
      .rd_peer_rst_o(core_rst)
  );

  // ===========================================================================
  // MAC side
  // ===========================================================================

  logic abort_req;
  logic abort_ack_q;
  logic abort_ack_mac;
  logic abort_req_core;

  bpdc_tx_mac_side u_mac_side (
      .clk_i       (clk_mac_i),
      .rst_n_i     (rst_mac_n_i),
      .fifo_empty_i(fifo_empty),
      .fifo_rdata_i(fifo_rdata),
      .fifo_pop_o  (fifo_pop),
      .core_rst_i  (core_rst),
      .mac_time_i  (mac_time_i),
      .tx_tvalid_o (tx_tvalid_o),
      .tx_tdata_o  (tx_tdata_o),
      .tx_tkeep_o  (tx_tkeep_o),
      .tx_tlast_o  (tx_tlast_o),
      .tx_tuser_o  (tx_tuser_o),
      .tx_tready_i (tx_tready_i),
      .ets_valid_o (ets_valid_o),
      .ets_o       (ets_o),
      .abort_req_o (abort_req),
      .abort_ack_i (abort_ack_mac)
  );

  // An abort happens while the core is in reset, so it is reported by a
  // level handshake and counted once the core side runs again
  bpdc_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_abort_req_sync (
      .clk_i  (clk_core_i),
      .rst_n_i(rst_core_n_i),
      .d_i    (abort_req),
      .q_o    (abort_req_core)
  );

  bpdc_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_abort_ack_sync (
      .clk_i  (clk_mac_i),
      .rst_n_i(rst_mac_n_i),
      .d_i    (abort_ack_q),
      .q_o    (abort_ack_mac)
  );

  always_ff @(posedge clk_core_i or negedge rst_core_n_i) begin
    if (!rst_core_n_i) begin
      abort_ack_q <= 1'b0;
    end else begin
      abort_ack_q <= abort_req_core;
    end
  end

  // ===========================================================================
  // Counters and interrupts
  // ===========================================================================

  logic [3:0] drop_pending_q;
  logic [3:0] drop_new;

  assign drop_new = {1'b0, seg_drop} + {2'b0, seal_drop};

  always_ff @(posedge clk_core_i or negedge rst_core_n_i) begin
    if (!rst_core_n_i) begin
      drop_pending_q <= '0;
    end else begin
      drop_pending_q <= drop_pending_q + drop_new - 4'(drop_pending_q != 4'd0);
    end
  end

  always_comb begin
    cnt_evt_o                    = '0;
    cnt_evt_o[CNT_TX_FRAMES]     = done && !done_dropped;
    cnt_evt_o[CNT_TX_RT]         = done && !done_dropped && done_rt;
    cnt_evt_o[CNT_TX_CONTROL]    = done && !done_dropped && done_ctl;
    cnt_evt_o[CNT_TX_PTP]        = done && !done_dropped && done_ptp;
    cnt_evt_o[CNT_TX_HOST]       = done && !done_dropped && !done_rt && !done_ctl && !done_ptp;
    cnt_evt_o[CNT_TX_RESET_DROP] = done && done_dropped;
    cnt_evt_o[CNT_TX_ABORT]      = abort_req_core && !abort_ack_q;
    cnt_evt_o[CNT_OB_RT_DROP]    = (drop_pending_q != 4'd0);
    irq_evt_o                    = '0;
    irq_evt_o[IRQ_RT_DROP]       = (drop_new != 4'd0);
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_seg_ready_known, seg_ready_o, clk_core_i, rst_core_n_i)
  `BPDC_ASSERT_KNOWN(a_ctl_ready_known, ctl_ready_o, clk_core_i, rst_core_n_i)
  `BPDC_ASSERT_KNOWN(a_htx_ready_known, htx_ready_o, clk_core_i, rst_core_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_seg_in, seg_valid_i, seg_ready_o, {seg_beat_i, seg_meta_i}, clk_core_i,
                         rst_core_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_drop_pending, drop_new != 4'd0, drop_pending_q > 4'd4, clk_core_i,
                           rst_core_n_i)
  `BPDC_ASSERT(a_hold_no_settled, !hold || !start_ctl, clk_core_i, rst_core_n_i)
  `BPDC_COVER(c_rt_drop, drop_new != 4'd0, clk_core_i, rst_core_n_i)

endmodule
