// =============================================================================
// bpdc_tx_transport.sv : output sequences, epoch limit and control replay
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_tx_transport
  import bpdc_pkg::*;
#(
    parameter int unsigned WINDOW     = 64,
    // Sizing of the retransmit buffer, which is not built in this unit yet
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned RETX_BYTES = 524288,
    parameter int unsigned TX_ENTRIES = 1024
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                          clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    // Only tx_en gates this unit
    /* verilator lint_off UNUSEDSIGNAL */
    input  bpdc_cfg_glb_t                 cfg_glb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bpdc_cfg_dest_t  [NumDest-1:0] cfg_dest_i,
    input  bpdc_cfg_epoch_t               cfg_epoch_i,
    // Retransmit timeouts and give-up belong to the settled stream
    /* verilator lint_off UNUSEDSIGNAL */
    input  bpdc_cfg_tmr_t                 cfg_tmr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          epoch_wr_i,
    input  logic                          seq_req_valid_i,
    input  bpdc_seq_req_t                 seq_req_i,
    output logic                          seq_gnt_o,
    output bpdc_seq_rsp_t                 seq_rsp_o,
    input  logic                          rxc_valid_i,
    output logic                          rxc_ready_o,
    // Ack and NAK contents are kept for the retransmit buffer
    /* verilator lint_off UNUSEDSIGNAL */
    input  bpdc_rx_pkt_t                  rxc_pkt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          tmr_arm_valid_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                          tmr_arm_ready_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output bpdc_tmr_arm_t                 tmr_arm_o,
    input  logic                          tmr_exp_valid_i,
    output logic                          tmr_exp_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  bpdc_tmr_exp_t                 tmr_exp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            [ NumCnt-1:0] cnt_evt_o,
    output logic            [ NumIrq-1:0] irq_evt_o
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
  logic                                   hit_limit;
  logic                                   hit_warn;

  assign kind = seq_req_i.settled;
  assign granted_seq = next_seq_q[seq_req_i.dest][kind];
  assign hit_limit = grant && (granted_seq == LimitCount - 32'd1);
  assign hit_warn = grant && (granted_seq == WarnCount - 32'd1);

  // No grant in the cycle of an epoch write, so a packet never pairs the
  // new epoch with an old sequence
  assign grant = seq_req_valid_i && alive_q && cfg_epoch_i.epoch_valid && cfg_glb_i.tx_en
               && !stopped_q && !epoch_wr_i;

  assign seq_gnt_o = grant;
  assign seq_rsp_o.stream = kind ? cfg_dest_i[seq_req_i.dest].settled_stream
                                 : cfg_dest_i[seq_req_i.dest].rt_stream;
  assign seq_rsp_o.epoch = cfg_epoch_i.epoch;
  assign seq_rsp_o.seq = granted_seq;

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

  logic                     rxc_fire;
  logic [NumDest-1:0]       ctl_match_q;
  logic [       31:0]       ctl_epoch_q;
  logic [       31:0]       ctl_seq_q;
  logic [NumDest-1:0]       peer_sync_q;
  logic [NumDest-1:0][31:0] peer_epoch_q;
  logic [NumDest-1:0][31:0] peer_seq_q;
  logic                     ctl_reject;
  logic [NumDest-1:0]       ctl_load;

  assign rxc_ready_o = alive_q;
  assign rxc_fire    = rxc_valid_i && rxc_ready_o;

  // Match stage
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      ctl_match_q <= '0;
    end else begin
      for (int d = 0; d < NumDest; d++) begin
        ctl_match_q[d] <= rxc_fire && cfg_dest_i[d].enable
                        && (rxc_pkt_i.hdr.stream == cfg_dest_i[d].settled_stream)
                        && (rxc_pkt_i.hdr.ptype inside {PTYPE_ACK, PTYPE_NAK});
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rxc_fire) begin
      ctl_epoch_q <= rxc_pkt_i.hdr.epoch;
      ctl_seq_q   <= rxc_pkt_i.hdr.seq;
    end
  end

  // Replay rule
  always_comb begin
    ctl_load   = '0;
    ctl_reject = 1'b0;
    for (int d = 0; d < NumDest; d++) begin
      if (ctl_match_q[d]) begin
        if (!peer_sync_q[d] || bpdc_seq_newer(ctl_epoch_q, peer_epoch_q[d])) begin
          ctl_load[d] = 1'b1;
        end else if (ctl_epoch_q != peer_epoch_q[d]) begin
          ctl_reject = 1'b1;
        end else if (bpdc_seq_newer(ctl_seq_q, peer_seq_q[d])) begin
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
          peer_epoch_q[d] <= ctl_epoch_q;
          peer_seq_q[d]   <= ctl_seq_q;
        end
      end
    end
  end

  // ===========================================================================
  // Timers
  // ===========================================================================

  assign tmr_arm_valid_o = 1'b0;
  assign tmr_arm_o       = '0;
  assign tmr_exp_ready_o = alive_q;

  // ===========================================================================
  // Counters and interrupts
  // ===========================================================================

  always_comb begin
    cnt_evt_o                    = '0;
    cnt_evt_o[CNT_TT_LIMIT_STOP] = hit_limit;
    cnt_evt_o[CNT_TT_CTL_REPLAY] = ctl_reject;
    irq_evt_o                    = '0;
    irq_evt_o[IRQ_EPOCH_LIMIT]   = hit_limit || hit_warn;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_gnt_known, seq_gnt_o, clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_rsp_known, seq_rsp_o, clk_i, rst_n_i)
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
  `BPDC_COVER(c_limit_stop, hit_limit, clk_i, rst_n_i)
  `BPDC_COVER(c_warn, hit_warn, clk_i, rst_n_i)
  `BPDC_COVER(c_ctl_reject, ctl_reject, clk_i, rst_n_i)

endmodule
