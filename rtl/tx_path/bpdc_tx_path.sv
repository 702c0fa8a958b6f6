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
    output logic           seg_idle_o,
    output logic           seg_sealed_o,
    input  logic           ctl_hold_i,
    input  logic           st_unbound_i,

    // Sequence allocation
    output logic          seq_req_valid_o,
    output bpdc_seq_req_t seq_req_o,
    input  logic          seq_gnt_i,
    input  bpdc_seq_rsp_t seq_rsp_i,
    input  logic          seq_skip_i,

    // Settled frames into the retransmit buffers
    output logic [NumDest-1:0]            app_valid_o,
    output logic [NumDest-1:0][     10:0] app_word_o,
    output logic [NumDest-1:0][DataW-1:0] app_data_o,
    output logic [NumDest-1:0]            app_done_valid_o,
    output logic [NumDest-1:0][     13:0] app_done_bytes_o,
    output logic [NumDest-1:0]            app_done_cancel_o,

    // Stored frames offered and read back
    input  logic [NumDest-1:0][1:0]       ring_valid_i,
    input  logic [NumDest-1:0][1:0][13:0] ring_bytes_i,
    output logic                          take_valid_o,
    output logic [  DestW-1:0]            take_dest_o,
    output logic                          take_class_o,
    input  logic                          rd_valid_i,
    input  logic [  DataW-1:0]            rd_data_i,
    input  logic [  KeepW-1:0]            rd_keep_i,
    input  logic                          rd_last_i,
    input  logic                          rd_cut_i,
    output logic                          rd_ready_o,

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

    output logic [NumDest-1:0] dest_sent_o,
    output logic [ NumCnt-1:0] cnt_evt_o,
    output logic [ NumIrq-1:0] irq_evt_o
);

  localparam int unsigned FifoDepth = 16;
  localparam int unsigned FifoW = DataW + KeepW + 2;

  logic [NumDest-1:0] rt_dest_en;
  logic [NumDest-1:0] key_phase;
  logic [NumDest-1:0] st_dest_en;
  logic               rt_due_q;

  // A slack of zero means a real-time deadline is due and its close not yet
  // taken
  always_ff @(posedge clk_core_i or negedge rst_core_n_i) begin
    if (!rst_core_n_i) begin
      rt_due_q <= 1'b0;
    end else begin
      rt_due_q <= (rt_slack_ns_i == '0);
    end
  end

  always_comb begin
    for (int d = 0; d < NumDest; d++) begin
      rt_dest_en[d] = cfg_dest_i[d].enable && cfg_dest_i[d].rt_en;
      key_phase[d]  = cfg_dest_i[d].key_phase;
      st_dest_en[d] = cfg_dest_i[d].enable && cfg_dest_i[d].settled_en;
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
  logic             alloc_settled;
  logic [      2:0] seg_drop;
  logic             seal_settled;

  bpdc_tx_segbuf #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_segbuf (
      .clk_i            (clk_core_i),
      .rst_n_i          (rst_core_n_i),
      .tx_en_i          (cfg_glb_i.tx_en),
      .clear_en_i       (cfg_glb_i.clear_en),
      .key_phase_i      (key_phase),
      .rt_dest_en_i     (rt_dest_en),
      .st_dest_en_i     (st_dest_en),
      .rt_deadline_i    (rt_deadline_i),
      .rt_due_i         (rt_due_q),
      .seg_valid_i      (seg_valid_i),
      .seg_ready_o      (seg_ready_o),
      .seg_beat_i       (seg_beat_i),
      .seg_meta_i       (seg_meta_i),
      .seq_req_valid_o  (seq_req_valid_o),
      .seq_req_o        (seq_req_o),
      .seq_gnt_i        (seq_gnt_i),
      .seq_rsp_i        (seq_rsp_i),
      .seq_skip_i       (seq_skip_i),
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
      .alloc_settled_o  (alloc_settled),
      .drop_o           (seg_drop),
      .idle_o           (seg_idle_o),
      .sealed_o         (seg_sealed_o),
      .seal_settled_o   (seal_settled)
  );

  // ===========================================================================
  // Sealed packet routing
  // ===========================================================================

  // The sealing service returns packets in the order they went in, so a
  // queue of their kinds and destinations routes its output
  localparam int unsigned RouteDepth = 4;

  typedef struct packed {
    logic             settled;
    logic [DestW-1:0] dest;
  } route_t;

  route_t route_in;
  route_t route_head;
  logic   route_full;
  logic   route_empty;
  logic   route_pop;
  logic   rt_out_valid;
  logic   rt_out_ready;

  bpdc_fifo_sync #(
      .WIDTH($bits(route_t)),
      .DEPTH(RouteDepth)
  ) u_route (
      .clk_i  (clk_core_i),
      .rst_n_i(rst_core_n_i),
      .push_i (alloc),
      .wdata_i(route_in),
      .full_o (route_full),
      .pop_i  (route_pop),
      .rdata_o(route_head),
      .empty_o(route_empty),
      // Occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign route_in         = '{settled: alloc_settled, dest: alloc_dest};
  assign route_pop        = seal_out_valid_i && seal_out_ready_o && seal_out_beat_i.eop;
  assign rt_out_valid     = seal_out_valid_i && !route_head.settled;
  assign seal_out_ready_o = rt_out_ready;

  // ===========================================================================
  // Settled frame writers
  // ===========================================================================

  for (genvar d = 0; d < NumDest; d++) begin : g_settle
    bpdc_tx_settle u_settle (
        .clk_i(clk_core_i),
        .rst_n_i(rst_core_n_i),
        .cfg_net_i(cfg_net_i),
        .cfg_dest_i(cfg_dest_i[d]),
        .in_valid_i  (seal_out_valid_i && seal_out_ready_o && route_head.settled
                      && (route_head.dest == DestW'(d))),
        .in_beat_i(seal_out_beat_i),
        .app_valid_o(app_valid_o[d]),
        .app_word_o(app_word_o[d]),
        .app_data_o(app_data_o[d]),
        .done_valid_o(app_done_valid_o[d]),
        .done_bytes_o(app_done_bytes_o[d]),
        // Busy is for the checks of the unit testbench
        /* verilator lint_off PINCONNECTEMPTY */
        .busy_o()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // A settled copy that the crypto unit could not seal is marked at its tag
  // and cancelled at its commit, so it is never stored or sent
  logic [NumDest-1:0] st_fail_q;

  always_ff @(posedge clk_core_i or negedge rst_core_n_i) begin
    if (!rst_core_n_i) begin
      st_fail_q <= '0;
    end else begin
      for (int d = 0; d < NumDest; d++) begin
        if (app_done_valid_o[d]) begin
          st_fail_q[d] <= 1'b0;
        end
        if (seal_out_valid_i && seal_out_ready_o && seal_out_beat_i.eop && seal_out_fail_i
            && route_head.settled && (route_head.dest == DestW'(d))) begin
          st_fail_q[d] <= 1'b1;
        end
      end
    end
  end

  assign app_done_cancel_o = st_fail_q;

  // ===========================================================================
  // Sealed packets
  // ===========================================================================

  logic             head_ready;
  logic             head_slot;
  logic [DestW-1:0] head_dest;
  logic             head_lead;
  logic             head_last_copy;
  logic [     11:0] head_words;
  logic [     31:0] head_sum_new;
  logic [     31:0] head_sum_held;
  logic             head_sum_pick_new;
  logic             start_rt;
  logic             pay_valid;
  logic             pay_ready;
  logic [DataW-1:0] pay_data;
  logic             pay_last;
  logic [      1:0] seal_drop;

  bpdc_tx_sealbuf u_sealbuf (
      .clk_i              (clk_core_i),
      .rst_n_i            (rst_core_n_i),
      .rt_deadline_i      (rt_deadline_i),
      .rt_due_i           (rt_due_q),
      .alloc_i            (alloc && !alloc_settled),
      .alloc_dest_i       (alloc_dest),
      .alloc_lead_i       (alloc_lead),
      .alloc_last_copy_i  (alloc_last_copy),
      .alloc_stale_i      (alloc_stale),
      .slot_free_o        (slot_free),
      .seal_out_valid_i   (rt_out_valid),
      .seal_out_ready_o   (rt_out_ready),
      .seal_out_beat_i    (seal_out_beat_i),
      .seal_out_fail_i    (seal_out_fail_i),
      .head_ready_o       (head_ready),
      .head_slot_o        (head_slot),
      .head_dest_o        (head_dest),
      .head_lead_o        (head_lead),
      .head_last_copy_o   (head_last_copy),
      .head_words_o       (head_words),
      .head_sum_new_o     (head_sum_new),
      .head_sum_held_o    (head_sum_held),
      .head_sum_pick_new_o(head_sum_pick_new),
      .take_i             (start_rt),
      .pay_valid_o        (pay_valid),
      .pay_ready_i        (pay_ready),
      .pay_data_o         (pay_data),
      .pay_last_o         (pay_last),
      .drop_o             (seal_drop)
  );

  // ===========================================================================
  // Control packets
  // ===========================================================================

  logic                  ctl_staged;
  bpdc_ctl_pkt_t         ctl_pkt;
  logic          [ 31:0] ctl_sum;
  logic          [127:0] ctl_tag;
  logic                  start_ctl;
  logic                  hold;

  // The aligner holds control headers off the sealer near a deadline while
  // settled segments are owed, so that those are sealed before the lead
  bpdc_tx_ctlbuf u_ctlbuf (
      .clk_i       (clk_core_i),
      .rst_n_i     (rst_core_n_i),
      .pause_i     (hold || ctl_hold_i),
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

  logic             framer_idle;
  logic             start_htx;
  logic             start_ring;
  logic [DestW-1:0] ring_dest;
  logic             ring_class;
  logic             mac_rst;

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
      .htx_length_i  (htx_beat_i.length),
      .ring_valid_i  (ring_valid_i),
      .ring_bytes_i  (ring_bytes_i),
      .start_rt_o    (start_rt),
      .start_ctl_o   (start_ctl),
      .start_htx_o   (start_htx),
      .start_ring_o  (start_ring),
      .ring_dest_o   (ring_dest),
      .ring_class_o  (ring_class),
      .hold_o        (hold)
  );

  assign take_valid_o = start_ring;
  assign take_dest_o  = ring_dest;
  assign take_class_o = ring_class;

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
  logic             done_ring;

  bpdc_tx_framer u_framer (
      .clk_i            (clk_core_i),
      .rst_n_i          (rst_core_n_i),
      .cfg_net_i        (cfg_net_i),
      .cfg_dest_i       (cfg_dest_i),
      .start_rt_i       (start_rt),
      .start_ctl_i      (start_ctl),
      .start_htx_i      (start_htx),
      .start_ring_i     (start_ring),
      .idle_o           (framer_idle),
      .rt_dest_i        (head_dest),
      .rt_words_i       (head_words),
      .rt_sum_new_i     (head_sum_new),
      .rt_sum_held_i    (head_sum_held),
      .rt_sum_pick_new_i(head_sum_pick_new),
      .rt_pay_valid_i   (pay_valid),
      .rt_pay_ready_o   (pay_ready),
      .rt_pay_data_i    (pay_data),
      .rt_pay_last_i    (pay_last),
      .ctl_pkt_i        (ctl_pkt),
      .ctl_sum_i        (ctl_sum),
      .ctl_tag_i        (ctl_tag),
      .ring_valid_i     (rd_valid_i),
      .ring_ready_o     (rd_ready_o),
      .ring_data_i      (rd_data_i),
      .ring_keep_i      (rd_keep_i),
      .ring_last_i      (rd_last_i),
      .ring_cut_i       (rd_cut_i),
      .htx_valid_i      (htx_valid_i),
      .htx_ready_o      (htx_ready_o),
      .htx_beat_i       (htx_beat_i),
      .push_o           (push),
      .push_data_o      (push_data),
      .fifo_full_i      (fifo_full),
      .mac_rst_i        (mac_rst),
      .done_o           (done),
      .done_dropped_o   (done_dropped),
      .done_rt_o        (done_rt),
      .done_ctl_o       (done_ctl),
      .done_ptp_o       (done_ptp),
      .done_ring_o      (done_ring)
  );

  // ===========================================================================
  // Clock crossing
  // ===========================================================================

  logic             fifo_empty;
  logic [FifoW-1:0] fifo_rdata;
  logic             fifo_pop;
  logic             core_rst;

  bpdc_fifo_async #(
      .WIDTH  (FifoW),
      .DEPTH  (FifoDepth),
      .WR_HOLD(CdcHoldCore),
      .RD_HOLD(CdcHoldMac)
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

  // A request is answered only once the FIFO shows the MAC side running.
  // The MAC side withdraws a request when it sees the core reset, a few MAC
  // cycles after it asserts, so until the FIFO's handshake has crossed the
  // request seen here may be one that will be withdrawn and made again.
  logic abort_seen;

  assign abort_seen = abort_req_core && !mac_rst;

  always_ff @(posedge clk_core_i or negedge rst_core_n_i) begin
    if (!rst_core_n_i) begin
      abort_ack_q <= 1'b0;
    end else begin
      abort_ack_q <= abort_seen;
    end
  end

  // ===========================================================================
  // Counters and interrupts
  // ===========================================================================

  logic [      3:0] drop_pending_q;
  logic [      3:0] drop_new;
  logic [      2:0] seg_drop_q;
  logic [      1:0] seal_drop_q;
  logic             frame_ok;
  logic [DestW-1:0] sent_dest_q;
  logic             sent_resend_q;
  logic [DestW-1:0] rt_dest_q;

  // Destination and class of the frame being framed
  always_ff @(posedge clk_core_i or negedge rst_core_n_i) begin
    if (!rst_core_n_i) begin
      sent_dest_q   <= '0;
      sent_resend_q <= 1'b0;
      rt_dest_q     <= '0;
    end else begin
      if (start_ring) begin
        sent_dest_q   <= ring_dest;
        sent_resend_q <= !ring_class;
      end
      if (start_rt) begin
        rt_dest_q <= head_dest;
      end
    end
  end

  assign frame_ok = done && !done_dropped;

  always_comb begin
    for (int d = 0; d < NumDest; d++) begin
      dest_sent_o[d] = frame_ok && ((done_rt && rt_dest_q == DestW'(d))
                                 || (done_ring && sent_dest_q == DestW'(d)));
    end
  end

  // Drops are registered before the count because the deadline logic of
  // both buffers ahead of them is deep
  always_ff @(posedge clk_core_i or negedge rst_core_n_i) begin
    if (!rst_core_n_i) begin
      seg_drop_q  <= '0;
      seal_drop_q <= '0;
    end else begin
      seg_drop_q  <= seg_drop;
      seal_drop_q <= seal_drop;
    end
  end

  assign drop_new = {1'b0, seg_drop_q} + {2'b0, seal_drop_q};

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
    cnt_evt_o[CNT_TX_SETTLED]    = frame_ok && done_ring && !sent_resend_q;
    cnt_evt_o[CNT_TX_RETX]       = frame_ok && done_ring && sent_resend_q;
    cnt_evt_o[CNT_TX_HOST]       = frame_ok && !done_rt && !done_ctl && !done_ptp && !done_ring;
    cnt_evt_o[CNT_TX_RESET_DROP] = done && done_dropped;
    cnt_evt_o[CNT_TX_ABORT]      = abort_seen && !abort_ack_q;
    cnt_evt_o[CNT_OB_RT_DROP]    = (drop_pending_q != 4'd0);
    irq_evt_o                    = '0;
    irq_evt_o[IRQ_RT_DROP]       = (seg_drop != '0) || (seal_drop != '0);
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  // Every settled copy is in the sealer by a deadline that the slack counted
  // down to, so none enters from there to the lead's first word. A deadline
  // reached by a clock step or an enable is not checked, nor one at which a
  // settled segment issued without heeding the slack is still owed. The
  // watch also ends once the aligner flags the deadline's real-time close as
  // waiting for a settled walk, which then goes ahead of the lead.
  localparam int unsigned NearNs = 64;
  localparam int unsigned WatchCycles = 1024;

  logic [ 4:0] near_age_q;
  logic        lead_watch_q;
  logic [10:0] watch_cycles_q;
  logic        lead_in;

  assign lead_in = seg_valid_i && seg_ready_o && seg_beat_i.sop && seg_meta_i.lead;

  always_ff @(posedge clk_core_i or negedge rst_core_n_i) begin
    if (!rst_core_n_i) begin
      near_age_q     <= '1;
      lead_watch_q   <= 1'b0;
      watch_cycles_q <= '0;
    end else begin
      if (rt_slack_ns_i != '0 && rt_slack_ns_i <= 24'(NearNs)) begin
        near_age_q <= '0;
      end else if (near_age_q != '1) begin
        near_age_q <= near_age_q + 5'd1;
      end
      if (rt_deadline_i) begin
        lead_watch_q   <= (near_age_q < 5'd16) && !st_unbound_i;
        watch_cycles_q <= '0;
      end else if (lead_in || st_unbound_i || 32'(watch_cycles_q) == WatchCycles - 1) begin
        lead_watch_q <= 1'b0;
      end else begin
        watch_cycles_q <= watch_cycles_q + 11'd1;
      end
    end
  end

  `BPDC_ASSERT(a_settled_before_lead, !(lead_watch_q && seal_settled), clk_core_i, rst_core_n_i)
  `BPDC_COVER(c_lead_watched, lead_watch_q && lead_in, clk_core_i, rst_core_n_i)
  `BPDC_ASSERT_KNOWN(a_seg_ready_known, seg_ready_o, clk_core_i, rst_core_n_i)
  `BPDC_ASSERT_KNOWN(a_ctl_ready_known, ctl_ready_o, clk_core_i, rst_core_n_i)
  `BPDC_ASSERT_KNOWN(a_htx_ready_known, htx_ready_o, clk_core_i, rst_core_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_seg_in, seg_valid_i, seg_ready_o, {seg_beat_i, seg_meta_i}, clk_core_i,
                         rst_core_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_drop_pending, drop_new != 4'd0, drop_pending_q > 4'd4, clk_core_i,
                           rst_core_n_i)
  `BPDC_ASSERT(a_hold_no_settled, !hold || !(start_ctl || start_ring), clk_core_i, rst_core_n_i)
  `BPDC_ASSERT(a_route_known, !seal_out_valid_i || !route_empty, clk_core_i, rst_core_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_route, alloc, route_full, clk_core_i, rst_core_n_i)
  `BPDC_ASSERT(a_abort_ack_running, !$rose(abort_ack_q) || $past(!mac_rst), clk_core_i,
               rst_core_n_i)
  `BPDC_COVER(c_rt_drop, drop_new != 4'd0, clk_core_i, rst_core_n_i)

endmodule
