// =============================================================================
// bpdc_tx_transport.sv : output sequences, epoch limit and control replay
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_tx_transport
  import bpdc_pkg::*;
#(
    parameter  int unsigned WINDOW       = 64,
    parameter  int unsigned RETX_BYTES   = 524288,
    parameter  int unsigned TX_ENTRIES   = 1024,
    parameter  int unsigned READ_LATENCY = 4,
    localparam int unsigned FrameWordW   = 11,
    localparam int unsigned FrameBytesW  = 14
) (
    input logic                          clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic                          rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    // Only tx_en gates this unit
    /* verilator lint_off UNUSEDSIGNAL */
    input bpdc_cfg_glb_t                 cfg_glb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input bpdc_cfg_dest_t  [NumDest-1:0] cfg_dest_i,
    input bpdc_cfg_epoch_t               cfg_epoch_i,
    // The receive timers are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input bpdc_cfg_tmr_t                 cfg_tmr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          epoch_wr_i,

    // Sequences
    input  logic          seq_req_valid_i,
    input  bpdc_seq_req_t seq_req_i,
    output logic          seq_gnt_o,
    output bpdc_seq_rsp_t seq_rsp_o,
    output logic          seq_skip_o,

    // Frames into the retransmit buffers
    input logic [NumDest-1:0]                  app_valid_i,
    input logic [NumDest-1:0][ FrameWordW-1:0] app_word_i,
    input logic [NumDest-1:0][      DataW-1:0] app_data_i,
    input logic [NumDest-1:0]                  app_done_valid_i,
    input logic [NumDest-1:0][FrameBytesW-1:0] app_done_bytes_i,
    input logic [NumDest-1:0]                  app_done_cancel_i,

    // Offers and reads towards the scheduler
    output logic [NumDest-1:0][1:0]                  offer_valid_o,
    output logic [NumDest-1:0][1:0][FrameBytesW-1:0] offer_bytes_o,
    input  logic                                     take_valid_i,
    input  logic [  DestW-1:0]                       take_dest_i,
    input  logic                                     take_class_i,
    output logic                                     rd_valid_o,
    output logic [  DataW-1:0]                       rd_data_o,
    output logic [  KeepW-1:0]                       rd_keep_o,
    output logic                                     rd_last_o,
    output logic                                     rd_cut_o,
    input  logic                                     rd_ready_i,

    // Control packets from the crypto unit
    input  logic         rxc_valid_i,
    output logic         rxc_ready_o,
    // The control center's address is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  bpdc_rx_pkt_t rxc_pkt_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Retransmit timers
    output logic          tmr_arm_valid_o,
    input  logic          tmr_arm_ready_i,
    output bpdc_tmr_arm_t tmr_arm_o,
    input  logic          tmr_exp_valid_i,
    output logic          tmr_exp_ready_o,
    input  bpdc_tmr_exp_t tmr_exp_i,

    output logic [NumCnt-1:0] cnt_evt_o,
    output logic [NumIrq-1:0] irq_evt_o
);

  // ===========================================================================
  // Limits
  // ===========================================================================

  localparam int unsigned NumKinds = 2;
  localparam logic [31:0] LimitCount = 32'h8000_0000 - 32'(WINDOW);
  localparam logic [31:0] WarnCount = 32'h4000_0000;

  if (WINDOW < 8 || WINDOW > MaxWindow) begin : g_bad_window
    $error("WINDOW out of range");
  end

  // ===========================================================================
  // Liveness
  // ===========================================================================

  // Ready outputs stay low until the first clock after reset
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Sequence allocation
  // ===========================================================================

  logic [NumDest-1:0][NumKinds-1:0][31:0] next_seq_q;
  logic                                   stopped_q;
  logic                                   grant;
  logic                                   kind;
  logic [       31:0]                     granted_seq;
  logic [NumDest-1:0]                     room;
  logic [NumDest-1:0]                     retx_busy;
  logic [NumDest-1:0]                     alloc;
  logic                                   skip;
  logic                                   skip_q;
  logic                                   hit_limit;
  logic                                   hit_warn;

  assign kind = seq_req_i.settled;
  assign granted_seq = next_seq_q[seq_req_i.dest][kind];
  assign hit_limit = grant && (granted_seq == LimitCount - 32'd1);
  assign hit_warn = grant && (granted_seq == WarnCount - 32'd1);

  // No grant in the cycle of an epoch write, so a packet never pairs the
  // new epoch with an old sequence
  assign grant = seq_req_valid_i && alive_q && cfg_epoch_i.epoch_valid && cfg_glb_i.tx_en
               && !stopped_q && !epoch_wr_i && !(kind && retx_busy[seq_req_i.dest]);

  assign seq_gnt_o = grant;
  assign seq_rsp_o.stream = kind ? cfg_dest_i[seq_req_i.dest].settled_stream
                                 : cfg_dest_i[seq_req_i.dest].rt_stream;
  assign seq_rsp_o.epoch = cfg_epoch_i.epoch;
  assign seq_rsp_o.seq = granted_seq;

  // A settled grant takes a descriptor, or is skipped when there is no room
  assign skip = grant && kind && !room[seq_req_i.dest];
  assign seq_skip_o = skip;

  always_comb begin
    for (int d = 0; d < NumDest; d++) begin
      alloc[d] = grant && kind && (seq_req_i.dest == DestW'(d)) && room[d];
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      next_seq_q <= '0;
      stopped_q  <= 1'b0;
    end else if (epoch_wr_i) begin
      next_seq_q <= '0;
      stopped_q  <= 1'b0;
    end else if (grant) begin
      next_seq_q[seq_req_i.dest][kind] <= granted_seq + 32'd1;
      if (hit_limit) begin
        stopped_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Control packets from the control centers
  // ===========================================================================

  logic                           rxc_fire;
  logic       [NumDest-1:0]       ctl_match_q;
  logic                           ctl_none_q;
  bpdc_thdr_t                     ctl_hdr_q;
  logic       [       31:0]       ctl_epoch;
  logic       [       31:0]       ctl_seq;
  logic       [NumDest-1:0]       peer_sync_q;
  logic       [NumDest-1:0][31:0] peer_epoch_q;
  logic       [NumDest-1:0][31:0] peer_seq_q;
  logic                           ctl_reject;
  logic       [NumDest-1:0]       ctl_load;
  logic       [NumDest-1:0]       ctl_match;

  assign rxc_ready_o = alive_q;
  assign rxc_fire    = rxc_valid_i && rxc_ready_o;

  always_comb begin
    for (int d = 0; d < NumDest; d++) begin
      ctl_match[d] = cfg_dest_i[d].enable
                   && (rxc_pkt_i.hdr.stream == cfg_dest_i[d].settled_stream)
                   && (rxc_pkt_i.hdr.ptype inside {PTYPE_ACK, PTYPE_NAK});
    end
  end

  // Match stage
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      ctl_match_q <= '0;
      ctl_none_q  <= 1'b0;
    end else begin
      ctl_match_q <= rxc_fire ? ctl_match : '0;
      ctl_none_q  <= rxc_fire && (ctl_match == '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rxc_fire) begin
      ctl_hdr_q <= rxc_pkt_i.hdr;
    end
  end

  assign ctl_epoch = ctl_hdr_q.epoch;
  assign ctl_seq   = ctl_hdr_q.seq;

  // Replay rule
  always_comb begin
    ctl_load   = '0;
    ctl_reject = 1'b0;
    for (int d = 0; d < NumDest; d++) begin
      if (ctl_match_q[d]) begin
        if (!peer_sync_q[d] || bpdc_seq_newer(ctl_epoch, peer_epoch_q[d])) begin
          ctl_load[d] = 1'b1;
        end else if (ctl_epoch != peer_epoch_q[d]) begin
          ctl_reject = 1'b1;
        end else if (bpdc_seq_newer(ctl_seq, peer_seq_q[d])) begin
          ctl_load[d] = 1'b1;
        end else begin
          ctl_reject = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      peer_sync_q  <= '0;
      peer_epoch_q <= '0;
      peer_seq_q   <= '0;
    end else begin
      for (int d = 0; d < NumDest; d++) begin
        if (!cfg_dest_i[d].enable) begin
          peer_sync_q[d] <= 1'b0;
        end else if (ctl_load[d]) begin
          peer_sync_q[d]  <= 1'b1;
          peer_epoch_q[d] <= ctl_epoch;
          peer_seq_q[d]   <= ctl_seq;
        end
      end
    end
  end

  // ===========================================================================
  // Retransmit buffers
  // ===========================================================================

  logic [NumDest-1:0]                  arm_valid;
  logic [NumDest-1:0]                  arm_cancel;
  logic [NumDest-1:0][TimerDelayW-1:0] arm_delay;
  logic [NumDest-1:0]                  arm_ready;
  logic [NumDest-1:0]                  exp;
  logic [NumDest-1:0]                  rd_active;
  logic [NumDest-1:0]                  rd_valid;
  logic [NumDest-1:0][      DataW-1:0] rd_data;
  logic [NumDest-1:0][      KeepW-1:0] rd_keep;
  logic [NumDest-1:0]                  rd_last;
  logic [NumDest-1:0]                  rd_cut;
  logic [NumDest-1:0]                  cut;
  logic [NumDest-1:0]                  abandon;
  logic [NumDest-1:0]                  giveup;
  logic [NumDest-1:0]                  ctl_drop;
  logic [NumDest-1:0]                  active_q;

  // The enables are registered, so that no configuration input reaches the
  // offer outputs in the same cycle
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      active_q <= '0;
    end else begin
      for (int d = 0; d < NumDest; d++) begin
        active_q[d] <= cfg_dest_i[d].enable && cfg_dest_i[d].settled_en;
      end
    end
  end

  for (genvar d = 0; d < NumDest; d++) begin : g_dest
    logic [1:0] take;

    assign take[0] = take_valid_i && (take_dest_i == DestW'(d)) && !take_class_i;
    assign take[1] = take_valid_i && (take_dest_i == DestW'(d)) && take_class_i;
    assign exp[d]  = tmr_exp_valid_i && tmr_exp_ready_o && (tmr_exp_i.kind == TMR_RETX)
                   && (tmr_exp_i.id == TimerIdW'(d));

    bpdc_tx_retx #(
        .RETX_BYTES  (RETX_BYTES),
        .TX_ENTRIES  (TX_ENTRIES),
        .READ_LATENCY(READ_LATENCY)
    ) u_retx (
        .clk_i         (clk_i),
        .rst_n_i       (rst_n_i),
        .active_i      (active_q[d]),
        .send_window_i (cfg_tmr_i.send_window),
        .retx_timeout_i(cfg_tmr_i.retx_timeout),
        .giveup_i      (cfg_tmr_i.giveup),
        .epoch_i       (cfg_epoch_i.epoch),
        .epoch_wr_i    (epoch_wr_i),
        .room_o        (room[d]),
        .busy_o        (retx_busy[d]),
        .alloc_i       (alloc[d]),
        .skip_i        (skip && (seq_req_i.dest == DestW'(d))),
        .app_valid_i   (app_valid_i[d]),
        .app_word_i    (app_word_i[d]),
        .app_data_i    (app_data_i[d]),
        .done_valid_i  (app_done_valid_i[d]),
        .done_bytes_i  (app_done_bytes_i[d]),
        .done_cancel_i (app_done_cancel_i[d]),
        .ctl_valid_i   (ctl_load[d]),
        .ctl_hdr_i     (ctl_hdr_q),
        .ctl_drop_o    (ctl_drop[d]),
        .arm_valid_o   (arm_valid[d]),
        .arm_cancel_o  (arm_cancel[d]),
        .arm_delay_o   (arm_delay[d]),
        .arm_ready_i   (arm_ready[d]),
        .exp_i         (exp[d]),
        .offer_valid_o (offer_valid_o[d]),
        .offer_bytes_o (offer_bytes_o[d]),
        .take_i        (take),
        .rd_active_o   (rd_active[d]),
        .rd_valid_o    (rd_valid[d]),
        .rd_data_o     (rd_data[d]),
        .rd_keep_o     (rd_keep[d]),
        .rd_last_o     (rd_last[d]),
        .rd_cut_o      (rd_cut[d]),
        .rd_ready_i    (rd_ready_i && rd_active[d]),
        .abandon_o     (abandon[d]),
        .giveup_o      (giveup[d]),
        .cut_o         (cut[d])
    );
  end

  // One read is in progress at a time
  always_comb begin
    rd_valid_o = 1'b0;
    rd_data_o  = '0;
    rd_keep_o  = '0;
    rd_last_o  = 1'b0;
    rd_cut_o   = 1'b0;
    for (int d = 0; d < NumDest; d++) begin
      if (rd_active[d]) begin
        rd_valid_o = rd_valid[d];
        rd_data_o  = rd_data[d];
        rd_keep_o  = rd_keep[d];
        rd_last_o  = rd_last[d];
        rd_cut_o   = rd_cut[d];
      end
    end
  end

  // ===========================================================================
  // Timer arms
  // ===========================================================================

  // The destinations take turns on the arm port
  logic             arm_turn_q;
  logic [DestW-1:0] arm_pick;

  assign arm_pick = (arm_valid[arm_turn_q] || !arm_valid[!arm_turn_q]) ? DestW'(arm_turn_q)
                                                                       : DestW'(!arm_turn_q);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      arm_turn_q <= 1'b0;
    end else if (tmr_arm_valid_o && tmr_arm_ready_i) begin
      arm_turn_q <= !arm_pick;
    end
  end

  assign tmr_arm_valid_o = |arm_valid;
  assign tmr_arm_o = '{
          kind: TMR_RETX,
          id: TimerIdW'(arm_pick),
          cancel: arm_cancel[arm_pick],
          delay: arm_delay[arm_pick]
      };

  always_comb begin
    for (int d = 0; d < NumDest; d++) begin
      arm_ready[d] = tmr_arm_ready_i && (arm_pick == DestW'(d)) && arm_valid[d];
    end
  end

  assign tmr_exp_ready_o = alive_q;

  // ===========================================================================
  // Counters and interrupts
  // ===========================================================================

  // Events of both destinations in one cycle are counted over the next cycles
  logic [2:0] abandon_pend_q;
  logic [2:0] giveup_pend_q;
  logic [2:0] drop_pend_q;
  logic       cut_q;

  // Only the destination being read can cut a read
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      skip_q <= 1'b0;
      cut_q  <= 1'b0;
    end else begin
      skip_q <= skip;
      cut_q  <= |cut;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      abandon_pend_q <= '0;
      giveup_pend_q  <= '0;
      drop_pend_q    <= '0;
    end else begin
      abandon_pend_q <= abandon_pend_q + 3'($countones(abandon)) - 3'(abandon_pend_q != '0);
      giveup_pend_q  <= giveup_pend_q + 3'($countones(giveup)) - 3'(giveup_pend_q != '0);
      drop_pend_q    <= drop_pend_q + 3'($countones(ctl_drop)) - 3'(drop_pend_q != '0);
    end
  end

  always_comb begin
    cnt_evt_o                     = '0;
    cnt_evt_o[CNT_TT_LIMIT_STOP]  = hit_limit;
    cnt_evt_o[CNT_TT_CTL_REPLAY]  = ctl_reject;
    cnt_evt_o[CNT_TT_ABANDON]     = (abandon_pend_q != '0);
    cnt_evt_o[CNT_TT_GIVEUP]      = (giveup_pend_q != '0);
    cnt_evt_o[CNT_TT_CTL_NO_DEST] = ctl_none_q;
    cnt_evt_o[CNT_TT_BUF_FULL]    = skip_q;
    cnt_evt_o[CNT_TT_CTL_DROP]    = (drop_pend_q != '0);
    cnt_evt_o[CNT_TT_READ_CUT]    = cut_q;
    irq_evt_o                     = '0;
    irq_evt_o[IRQ_EPOCH_LIMIT]    = hit_limit || hit_warn;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_gnt_known, seq_gnt_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_rsp_known, !seq_gnt_o || !$isunknown(seq_rsp_o), clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_rxc_ready_known, rxc_ready_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_no_gnt_without_req, !seq_gnt_o || seq_req_valid_i, clk_i, rst_n_i)
  `BPDC_ASSERT(a_no_gnt_before_epoch, !seq_gnt_o || cfg_epoch_i.epoch_valid, clk_i, rst_n_i)
  `BPDC_ASSERT(a_no_gnt_stopped, !seq_gnt_o || !stopped_q, clk_i, rst_n_i)
  `BPDC_ASSERT(a_below_limit, !seq_gnt_o || (seq_rsp_o.seq < LimitCount), clk_i, rst_n_i)
  `BPDC_ASSERT(
      a_streams_differ,
      !seq_gnt_o || (cfg_dest_i[seq_req_i.dest].rt_stream != cfg_dest_i[seq_req_i.dest].settled_stream),
      clk_i, rst_n_i)
  `BPDC_ASSERT(a_one_load, $onehot0(ctl_load), clk_i, rst_n_i)
  `BPDC_ASSERT(a_exp_drained, !tmr_exp_valid_i || tmr_exp_ready_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_one_read, $onehot0(rd_active), clk_i, rst_n_i)
  `BPDC_ASSERT(a_cut_active, (cut & ~rd_active) == '0, clk_i, rst_n_i)
  `BPDC_ASSERT(a_take_idle, !take_valid_i || (rd_active == '0), clk_i, rst_n_i)
  `BPDC_ASSERT(a_pend_bound,
               (abandon_pend_q < 3'd6) && (giveup_pend_q < 3'd6) && (drop_pend_q < 3'd6), clk_i,
               rst_n_i)
  `BPDC_COVER(c_skip, skip, clk_i, rst_n_i)
  `BPDC_COVER(c_limit_stop, hit_limit, clk_i, rst_n_i)
  `BPDC_COVER(c_warn, hit_warn, clk_i, rst_n_i)
  `BPDC_COVER(c_ctl_reject, ctl_reject, clk_i, rst_n_i)

endmodule
