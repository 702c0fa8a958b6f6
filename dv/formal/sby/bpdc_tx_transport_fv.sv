// =============================================================================
// bpdc_tx_transport_fv.sv : retransmit entry proof wrapper, transmit transport
// =============================================================================

module bpdc_tx_transport_fv
  import bpdc_pkg::*;
#(
    parameter int unsigned WINDOW     = 8,
    parameter int unsigned RETX_BYTES = 65536,
    parameter int unsigned TX_ENTRIES   = 128,
    parameter int unsigned READ_LATENCY = 1
) (
    input logic                   clk_i,
    input logic                   rst_n_i,
    input bpdc_cfg_glb_t          cfg_glb_i,
    input bpdc_cfg_tmr_t          cfg_tmr_i,
    input logic                   epoch_wr_i,
    input logic                   seq_req_valid_i,
    input logic            [13:0] other_bytes_i,
    input logic                   take_valid_i,
    input logic                   take_class_i,
    input logic                   rd_ready_i,
    input logic                   rxc_valid_i,
    input bpdc_rx_pkt_t           rxc_pkt_i,
    input logic                   tmr_arm_ready_i,
    input logic                   tmr_exp_valid_i,
    input logic            [31:0] epoch_i,
    // Watched epoch and sequence, held for the whole trace
    input logic            [31:0] watch_epoch_i,
    input logic            [31:0] watch_seq_i
);

  // The watched entry is the only one of 64 bytes, so an offer names it
  localparam int unsigned WatchBytes = 64;
  localparam int unsigned MaxFrameBytes = 9016;
  localparam int unsigned SlotW = $clog2(TX_ENTRIES);

  // ===========================================================================
  // Environment
  // ===========================================================================

  bpdc_cfg_dest_t [NumDest-1:0] cfg_dest;
  bpdc_cfg_epoch_t              cfg_epoch;
  bpdc_seq_req_t                seq_req;
  bpdc_tmr_exp_t                tmr_exp;

  always_comb begin
    cfg_dest                   = '0;
    cfg_dest[0].enable         = 1'b1;
    cfg_dest[0].settled_en     = 1'b1;
    cfg_dest[0].rt_stream      = 16'd0;
    cfg_dest[0].settled_stream = 16'd1;
    cfg_dest[1].rt_stream      = 16'd2;
    cfg_dest[1].settled_stream = 16'd3;
    cfg_epoch.epoch_valid      = 1'b1;
    cfg_epoch.epoch            = epoch_i;
    seq_req                    = '0;
    seq_req.settled            = 1'b1;
    tmr_exp                    = '0;
    tmr_exp.kind               = TMR_RETX;
  end

  logic                          seq_gnt;
  bpdc_seq_rsp_t                 seq_rsp;
  logic                          seq_skip;
  logic [NumDest-1:0]            app_valid;
  logic [NumDest-1:0][     10:0] app_word;
  logic [NumDest-1:0][DataW-1:0] app_data;
  logic [NumDest-1:0]            app_done_valid;
  logic [NumDest-1:0][     13:0] app_done_bytes;
  logic [NumDest-1:0]            app_done_cancel;
  logic [NumDest-1:0][      1:0] offer_valid;
  logic [NumDest-1:0][1:0][13:0] offer_bytes;
  logic                          rd_valid;
  logic [DataW-1:0]              rd_data;
  logic [KeepW-1:0]              rd_keep;
  logic                          rd_last;
  logic                          rd_cut;
  logic                          rxc_ready;
  logic                          tmr_arm_valid;
  bpdc_tmr_arm_t                 tmr_arm;
  logic                          tmr_exp_ready;
  logic [NumCnt-1:0]             cnt_evt;
  logic [NumIrq-1:0]             irq_evt;

  // Filling entry of destination 0: word 0 carries its sequence, then commit.
  // Only the first grant of the watched epoch and sequence is 64 bytes long.
  logic        filling_q;
  logic        word_done_q;
  logic        filling_watch_q;
  logic [31:0] filling_seq_q;
  logic        reading_q;
  logic        watch_granted;
  logic        watch_used_q;

  assign watch_granted = seq_gnt && !seq_skip && !watch_used_q && (seq_rsp.seq == watch_seq_i)
                      && (seq_rsp.epoch == watch_epoch_i);

  always_comb begin
    app_valid          = '0;
    app_word           = '0;
    app_data           = '0;
    app_done_valid     = '0;
    app_done_bytes     = '0;
    app_done_cancel    = '0;
    app_valid[0]       = filling_q && !word_done_q;
    app_data[0]        = {32'd0, filling_seq_q};
    app_done_valid[0]  = filling_q && word_done_q;
    app_done_bytes[0]  = filling_watch_q ? 14'(WatchBytes) : other_bytes_i;
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      filling_q       <= 1'b0;
      word_done_q     <= 1'b0;
      filling_watch_q <= 1'b0;
      filling_seq_q   <= '0;
      reading_q       <= 1'b0;
      watch_used_q    <= 1'b0;
    end else begin
      if (seq_gnt && !seq_skip) begin
        filling_q       <= 1'b1;
        word_done_q     <= 1'b0;
        filling_watch_q <= watch_granted;
        filling_seq_q   <= seq_rsp.seq;
      end else if (app_valid[0]) begin
        word_done_q <= 1'b1;
      end else if (app_done_valid[0]) begin
        filling_q <= 1'b0;
      end
      if (watch_granted) begin
        watch_used_q <= 1'b1;
      end
      if (take_valid_i) begin
        reading_q <= 1'b1;
      end else if (rd_valid && rd_ready_i && rd_last) begin
        reading_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  // The bounded proof takes a one-cycle RAM read, so its depth covers whole
  // sends. The unbounded attempts take the default read of four cycles.
  bpdc_tx_transport #(
      .WINDOW      (WINDOW),
      .RETX_BYTES  (RETX_BYTES),
      .TX_ENTRIES  (TX_ENTRIES),
      .READ_LATENCY(READ_LATENCY)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_n_i          (rst_n_i),
      .cfg_glb_i        (cfg_glb_i),
      .cfg_dest_i       (cfg_dest),
      .cfg_epoch_i      (cfg_epoch),
      .cfg_tmr_i        (cfg_tmr_i),
      .epoch_wr_i       (epoch_wr_i),
      .seq_req_valid_i  (seq_req_valid_i && !filling_q),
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
      .offer_valid_o    (offer_valid),
      .offer_bytes_o    (offer_bytes),
      .take_valid_i     (take_valid_i),
      .take_dest_i      (1'b0),
      .take_class_i     (take_class_i),
      .rd_valid_o       (rd_valid),
      .rd_data_o        (rd_data),
      .rd_keep_o        (rd_keep),
      .rd_last_o        (rd_last),
      .rd_cut_o         (rd_cut),
      .rd_ready_i       (rd_ready_i),
      .rxc_valid_i      (rxc_valid_i),
      .rxc_ready_o      (rxc_ready),
      .rxc_pkt_i        (rxc_pkt_i),
      .tmr_arm_valid_o  (tmr_arm_valid),
      .tmr_arm_ready_i  (tmr_arm_ready_i),
      .tmr_arm_o        (tmr_arm),
      .tmr_exp_valid_i  (tmr_exp_valid_i),
      .tmr_exp_ready_o  (tmr_exp_ready),
      .tmr_exp_i        (tmr_exp),
      .cnt_evt_o        (cnt_evt),
      .irq_evt_o        (irq_evt)
  );

  // ===========================================================================
  // Watched entry
  // ===========================================================================

  // The ports do not say which entry an abandon or a give-up takes, so the
  // free of the watched entry and its cause are read from destination 0's
  // buffer. The entry is sent when an offer of its length is taken.
  logic [SlotW-1:0] head_slot;
  logic [SlotW-1:0] drop_slot;
  logic [SlotW-1:0] tail_slot;
  logic             watch_live;
  logic             watch_free;
  logic             by_ack;
  logic             by_abandon;
  logic             by_giveup;
  logic             watch_take;
  logic             ack_names;
  logic [SlotW-1:0] slot_q;
  logic             allocated_q;
  logic             named_q;
  logic             freed_q;
  logic             freed_ack_q;
  logic             freed_abandon_q;
  logic             freed_giveup_q;
  logic             sent_q;

  assign head_slot  = u_dut.g_dest[0].u_retx.head_q[SlotW-1:0];
  assign drop_slot  = u_dut.g_dest[0].u_retx.drop[SlotW-1:0];
  assign tail_slot  = u_dut.g_dest[0].u_retx.tail_q[SlotW-1:0];
  assign watch_live = u_dut.g_dest[0].u_retx.live_q[slot_q];
  assign watch_free = allocated_q && !freed_q && watch_live
                   && u_dut.g_dest[0].u_retx.free_bits[slot_q];
  assign by_ack     = u_dut.g_dest[0].u_retx.op_valid && !u_dut.g_dest[0].u_retx.op_resend
                   && u_dut.g_dest[0].u_retx.op_bits[slot_q]
                   && u_dut.g_dest[0].u_retx.sent_q[slot_q];
  assign by_abandon = u_dut.g_dest[0].u_retx.walk_abandon && (drop_slot == slot_q);
  assign by_giveup  = u_dut.g_dest[0].u_retx.exp_giveup && (tail_slot == slot_q);

  assign watch_take = take_valid_i && offer_bytes[0][take_class_i] == 14'(WatchBytes);

  // An ack names the watched entry by its high sequence or by one of its
  // ranges, which cover high - offset - length + 1 up to high - offset. An
  // ack taken before the grant counts too, because the ack engine applies it
  // only when it leaves the queue, and the watched pair is granted once.
  always_comb begin
    ack_names = rxc_pkt_i.hdr.ack_high == watch_seq_i;
    for (int r = 0; r < NumRanges; r++) begin
      if (rxc_pkt_i.hdr.ranges[r].length != 8'd0
          && (rxc_pkt_i.hdr.ack_high - watch_seq_i) >= 32'(rxc_pkt_i.hdr.ranges[r].offset)
          && (rxc_pkt_i.hdr.ack_high - watch_seq_i)
             < 32'(rxc_pkt_i.hdr.ranges[r].offset) + 32'(rxc_pkt_i.hdr.ranges[r].length)) begin
        ack_names = 1'b1;
      end
    end
    ack_names = ack_names && rxc_valid_i && rxc_ready && rxc_pkt_i.hdr.ptype == PTYPE_ACK
             && rxc_pkt_i.hdr.stream == 16'd1 && rxc_pkt_i.hdr.ack_epoch == watch_epoch_i;
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      slot_q          <= '0;
      allocated_q     <= 1'b0;
      named_q         <= 1'b0;
      freed_q         <= 1'b0;
      freed_ack_q     <= 1'b0;
      freed_abandon_q <= 1'b0;
      freed_giveup_q  <= 1'b0;
      sent_q          <= 1'b0;
    end else begin
      if (watch_granted) begin
        slot_q      <= head_slot;
        allocated_q <= 1'b1;
      end
      if (ack_names) begin
        named_q <= 1'b1;
      end
      if (watch_free) begin
        freed_q         <= 1'b1;
        freed_ack_q     <= by_ack;
        freed_abandon_q <= by_abandon;
        freed_giveup_q  <= by_giveup;
      end
      if (watch_take) begin
        sent_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assumptions
  // ===========================================================================

  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    assume (rst_n_i == !init_q);
    assume (cfg_glb_i.tx_en);
    assume (cfg_tmr_i.send_window != '0);
    assume (other_bytes_i != 14'(WatchBytes));
    assume (other_bytes_i != '0);
    assume (32'(other_bytes_i) <= MaxFrameBytes);
    if (take_valid_i) begin
      assume (offer_valid[0][take_class_i]);
      assume (!reading_q);
    end
  end

  // The epoch register changes only with its write
  logic [31:0] epoch_q;
  logic [31:0] watch_epoch_q;
  logic [31:0] watch_seq_q;
  bpdc_cfg_tmr_t tmr_q;
  always_ff @(posedge clk_i) begin
    epoch_q       <= epoch_i;
    watch_epoch_q <= watch_epoch_i;
    watch_seq_q   <= watch_seq_i;
    tmr_q         <= cfg_tmr_i;
    if (!init_q) begin
      if (!epoch_wr_i) assume (epoch_i == epoch_q);
      assume (watch_epoch_i == watch_epoch_q);
      assume (watch_seq_i == watch_seq_q);
      assume (cfg_tmr_i == tmr_q);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // The watched entry is freed only by an ack that named it, by the abandon
  // rule or by a give-up, and is never taken for the wire after that.
  always_comb begin
    if (rst_n_i && watch_free) begin
      a_freed_by_ack_or_abandon : assert ((by_ack && named_q) || by_abandon || by_giveup);
    end
    if (rst_n_i && freed_q) begin
      a_never_sent_after_free : assert (!watch_take);
    end
  end

  // No allocation takes the slot of a resend descriptor read in flight, from
  // its issue to its load
  logic resend_read_hit;

  always_comb begin
    resend_read_hit = u_dut.g_dest[0].u_retx.desc_re && !u_dut.g_dest[0].u_retx.turn_q
                   && (u_dut.g_dest[0].u_retx.desc_raddr == head_slot);
    for (int i = 0; i < READ_LATENCY; i++) begin
      if (u_dut.g_dest[0].u_retx.desc_pipe_q[i] && !u_dut.g_dest[0].u_retx.desc_kind_q[i]
          && (u_dut.g_dest[0].u_retx.desc_slot_pipe_q[i] == head_slot)) begin
        resend_read_hit = 1'b1;
      end
    end
    if (rst_n_i) begin
      a_resend_read_not_reused : assert (!(u_dut.g_dest[0].u_retx.alloc_i && resend_read_hit));
    end
  end

  always_comb begin
    if (rst_n_i) begin
      c_watch_acked : cover (freed_ack_q && sent_q);
      c_watch_abandoned : cover (freed_abandon_q && sent_q);
      c_watch_given_up : cover (freed_giveup_q);
      c_watch_resent : cover (sent_q && watch_take);
    end
  end

endmodule
