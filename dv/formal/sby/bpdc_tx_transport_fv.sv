// =============================================================================
// bpdc_tx_transport_fv.sv : retransmit entry proof wrapper, transmit transport
// =============================================================================

module bpdc_tx_transport_fv
  import bpdc_pkg::*;
#(
    parameter int unsigned WINDOW     = 8,
    parameter int unsigned RETX_BYTES = 65536,
    parameter int unsigned TX_ENTRIES = 128
) (
    input logic                   clk_i,
    input logic                   rst_n_i,
    input bpdc_cfg_glb_t          cfg_glb_i,
    input bpdc_cfg_tmr_t          cfg_tmr_i,
    input logic                   seq_req_valid_i,
    input logic                   app_done_cancel_i,
    input logic                   take_valid_i,
    input logic                   take_class_i,
    input logic                   rd_ready_i,
    input logic                   rxc_valid_i,
    input bpdc_rx_pkt_t           rxc_pkt_i,
    input logic                   tmr_arm_ready_i,
    input logic                   tmr_exp_valid_i,
    // Epoch and watched sequence, held for the whole trace
    input logic            [31:0] epoch_i,
    input logic            [31:0] watch_seq_i
);

  // The watched entry is the only one of 64 bytes, so an offer names it
  localparam int unsigned WatchBytes = 64;
  localparam int unsigned OtherBytes = 60;

  // The ack engine takes 3 cycles plus one per group for a packet with one
  // span, after one cycle in its queue. The limit leaves a few cycles more.
  localparam int unsigned AckLimit   = 8;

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

  logic                                 seq_gnt;
  bpdc_seq_rsp_t                        seq_rsp;
  logic                                 seq_skip;
  logic [NumDest-1:0]                   app_valid;
  logic [NumDest-1:0][10:0]             app_word;
  logic [NumDest-1:0][DataW-1:0]        app_data;
  logic [NumDest-1:0]                   app_done_valid;
  logic [NumDest-1:0][13:0]             app_done_bytes;
  logic [NumDest-1:0]                   app_done_cancel;
  logic [NumDest-1:0][1:0]              offer_valid;
  logic [NumDest-1:0][1:0][13:0]        offer_bytes;
  logic                                 rd_valid;
  logic [DataW-1:0]                     rd_data;
  logic [KeepW-1:0]                     rd_keep;
  logic                                 rd_last;
  logic                                 rxc_ready;
  logic                                 tmr_arm_valid;
  bpdc_tmr_arm_t                        tmr_arm;
  logic                                 tmr_exp_ready;
  logic [NumCnt-1:0]                    cnt_evt;
  logic [NumIrq-1:0]                    irq_evt;

  // Filling entry of destination 0: word 0 carries its sequence, then commit
  logic        filling_q;
  logic        word_done_q;
  logic [31:0] filling_seq_q;
  logic        reading_q;

  always_comb begin
    app_valid            = '0;
    app_word             = '0;
    app_data             = '0;
    app_done_valid       = '0;
    app_done_bytes       = '0;
    app_done_cancel      = '0;
    app_valid[0]         = filling_q && !word_done_q;
    app_data[0]          = {32'd0, filling_seq_q};
    app_done_valid[0]    = filling_q && word_done_q;
    app_done_bytes[0]    = filling_seq_q == watch_seq_i ? 14'(WatchBytes) : 14'(OtherBytes);
    app_done_cancel[0]   = app_done_cancel_i;
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      filling_q     <= 1'b0;
      word_done_q   <= 1'b0;
      filling_seq_q <= '0;
      reading_q     <= 1'b0;
    end else begin
      if (seq_gnt && !seq_skip) begin
        filling_q     <= 1'b1;
        word_done_q   <= 1'b0;
        filling_seq_q <= seq_rsp.seq;
      end else if (app_valid[0]) begin
        word_done_q <= 1'b1;
      end else if (app_done_valid[0]) begin
        filling_q <= 1'b0;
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

  // The proof keeps a one-cycle RAM read, so its depth covers whole sends
  bpdc_tx_transport #(
      .WINDOW      (WINDOW),
      .RETX_BYTES  (RETX_BYTES),
      .TX_ENTRIES  (TX_ENTRIES),
      .READ_LATENCY(1)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_n_i          (rst_n_i),
      .cfg_glb_i        (cfg_glb_i),
      .cfg_dest_i       (cfg_dest),
      .cfg_epoch_i      (cfg_epoch),
      .cfg_tmr_i        (cfg_tmr_i),
      .epoch_wr_i       (1'b0),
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

  // The watched entry is sent when an offer of its length is taken, and
  // freed when an ack that names it arrives after that.
  logic        watch_take;
  logic        ack_names;
  logic        sent_q;
  logic        acked_q;
  logic [7:0]  since_ack_q;
  logic [7:0]  packets_q;

  assign watch_take = take_valid_i && offer_bytes[0][take_class_i] == 14'(WatchBytes);
  assign ack_names  = rxc_valid_i && rxc_ready && rxc_pkt_i.hdr.ptype == PTYPE_ACK
                   && rxc_pkt_i.hdr.ack_epoch == epoch_i && rxc_pkt_i.hdr.ack_high == watch_seq_i;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      sent_q      <= 1'b0;
      acked_q     <= 1'b0;
      since_ack_q <= '0;
      packets_q   <= '0;
    end else begin
      if (watch_take) sent_q <= 1'b1;
      if (ack_names && sent_q) acked_q <= 1'b1;
      if (acked_q && since_ack_q != 8'hFF) since_ack_q <= since_ack_q + 8'd1;
      if (rxc_valid_i && rxc_ready) packets_q <= packets_q + 8'd1;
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
    if (take_valid_i) begin
      assume (offer_valid[0][take_class_i]);
      assume (!reading_q);
    end
    // One control packet per trace, so the ack engine is never queued
    if (rxc_valid_i) begin
      assume (packets_q == 8'd0);
      assume (rxc_pkt_i.hdr.stream == 16'd1);
      assume (rxc_pkt_i.hdr.ranges == '0);
    end
    assume (!app_done_cancel_i);
  end

  logic [31:0] epoch_q;
  logic [31:0] watch_q;
  bpdc_cfg_tmr_t tmr_q;
  always_ff @(posedge clk_i) begin
    epoch_q <= epoch_i;
    watch_q <= watch_seq_i;
    tmr_q   <= cfg_tmr_i;
    if (!init_q) begin
      assume (epoch_i == epoch_q);
      assume (watch_seq_i == watch_q);
      assume (cfg_tmr_i == tmr_q);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // An entry freed by its ack is never read for the wire again.
  always_comb begin
    if (rst_n_i && acked_q && since_ack_q > 8'(AckLimit)) begin
      a_never_sent_after_ack : assert (!watch_take);
    end
  end

  always_comb begin
    if (rst_n_i) begin
      c_watch_acked : cover (acked_q && since_ack_q > 8'(AckLimit));
      c_watch_resent : cover (sent_q && watch_take);
    end
  end

endmodule
