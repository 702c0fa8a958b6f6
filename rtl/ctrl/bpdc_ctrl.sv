// =============================================================================
// bpdc_ctrl.sv : APB register file, counters, interrupts, host queues
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_ctrl
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 512,
    parameter int unsigned WINDOW      = 64,
    parameter int unsigned NUM_RECORDS = 16384,
    parameter int unsigned NUM_PHASORS = 12
) (
    input logic clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n_i,
    /* verilator lint_on SYNCASYNCNET */

    // APB4 slave
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection attributes are accepted and ignored
    input  logic [         2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,
    output logic                irq_o,

    // Configuration
    output bpdc_cfg_glb_t                     cfg_glb_o,
    output bpdc_cfg_net_t                     cfg_net_o,
    output bpdc_cfg_slot_t                    cfg_slot_o,
    output bpdc_cfg_tmr_t                     cfg_tmr_o,
    output logic            [TimerDelayW-1:0] slot_ticks_o,
    output bpdc_cfg_out_t                     cfg_out_o,
    output bpdc_cfg_epoch_t                   cfg_epoch_o,
    output bpdc_cfg_pps_t                     cfg_pps_o,
    output bpdc_cfg_dest_t  [    NumDest-1:0] cfg_dest_o,
    output logic                              epoch_wr_o,
    output logic            [            1:0] ecc_mode_o,
    output logic            [   WordIdxW-1:0] ecc_word_o,
    input  logic                              ecc_done_i,

    // Time unit
    output logic            phc_cmd_valid_o,
    output bpdc_phc_cmd_t   phc_cmd_o,
    output bpdc_phc_inc_t   phc_inc_o,
    input  bpdc_phc_t       phc_i,
    input  logic            phc_step_i,
    input  logic            pps_cap_valid_i,
    input  bpdc_tstamp_t    pps_cap_i,
    input  logic            ets_rd_valid_i,
    input  bpdc_egress_ts_t ets_rd_i,
    output logic            ets_pop_o,

    // Streams and keys
    output logic         [NUM_STREAMS-1:0] stream_en_o,
    output logic         [NUM_STREAMS-1:0] stream_tx_phase_o,
    input  logic         [NUM_STREAMS-1:0] stream_drained_i,
    input  logic                           align_sweep_i,
    output logic                           stream_reset_valid_o,
    output logic         [    StreamW-1:0] stream_reset_o,
    output logic                           key_wr_valid_o,
    output bpdc_key_wr_t                   key_wr_o,
    input  logic                           key_busy_i,

    // Host queues
    input  logic               hrx_valid_i,
    input  bpdc_host_beat_t    hrx_beat_i,
    output logic               htx_valid_o,
    input  logic               htx_ready_i,
    output bpdc_host_tx_beat_t htx_beat_o,

    // Events
    input logic [ NumCnt-1:0] cnt_evt_i,
    input logic [NumDest-1:0] dest_sent_i,
    input logic [ NumIrq-1:0] irq_evt_i
);

  localparam int unsigned NumBlocks = 6;

  // ===========================================================================
  // APB front end
  // ===========================================================================

  // The request is registered in its setup cycle, and every access-phase
  // path starts at those registers. The first access cycle checks the
  // request, registers the error and the read word, and the second completes
  // it, so reads and writes alike take one wait state. The side effects of a
  // write are applied in the completing cycle, which is known from a register
  // because the master holds the access phase until it sees pready_o.
  logic                               pready_q;
  logic                               pslverr_q;
  logic                               check_q;
  logic                               done_q;
  logic [ ApbAddrW-1:0]               addr_q;
  logic [ ApbDataW-1:0]               wdata_q;
  logic [          3:0]               strb_q;
  logic                               write_q;
  logic [ ApbDataW-1:0]               prdata_q;
  logic                               busy_q;
  logic                               capture;
  logic                               commit;
  logic                               req_hit;
  logic                               req_err;
  logic [NumBlocks-1:0]               hit;
  logic [NumBlocks-1:0]               wr_ok;
  logic [NumBlocks-1:0][ApbDataW-1:0] rdata;
  logic [ ApbDataW-1:0]               rdata_sel;
  logic                               span_slow;
  logic                               span_start;
  logic                               span_start_q;
  logic                               span_done;
  logic                               span_err;

  // A setup cycle, or an access cycle whose setup fell inside reset
  assign capture = psel_i && (!penable_i || (!pready_q && !busy_q && !check_q));
  assign commit = done_q && !pslverr_q;

  assign req_hit = |hit;
  assign req_err = !req_hit || (write_q && ((strb_q != 4'b1111) || !(|(hit & wr_ok))));
  assign span_start = check_q && span_slow && !req_err;

  // Request registers
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      addr_q  <= '0;
      wdata_q <= '0;
      strb_q  <= '0;
      write_q <= 1'b0;
    end else if (capture) begin
      addr_q  <= paddr_i;
      wdata_q <= pwdata_i;
      strb_q  <= pstrb_i;
      write_q <= pwrite_i;
    end
  end

  // Each block reads its registers from a kept copy of the address, loaded
  // with addr_q, so that the read decode of every block starts from a
  // register beside it rather than from one register across the unit
  logic [NumBlocks-1:0][ApbAddrW-1:0] raddr_q;

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      raddr_q <= '0;
    end else if (capture) begin
      raddr_q <= {NumBlocks{paddr_i}};
    end
  end

  // Transfer state
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      check_q   <= 1'b0;
      done_q    <= 1'b0;
      busy_q    <= 1'b0;
    end else if (busy_q) begin
      if (span_done) begin
        busy_q    <= 1'b0;
        pready_q  <= 1'b1;
        pslverr_q <= span_err;
        done_q    <= 1'b1;
      end
    end else if (check_q) begin
      check_q   <= 1'b0;
      pslverr_q <= req_err;
      if (span_start) begin
        busy_q <= 1'b1;
      end else begin
        pready_q <= 1'b1;
        done_q   <= 1'b1;
      end
    end else if (capture) begin
      check_q  <= 1'b1;
      pready_q <= 1'b0;
      done_q   <= 1'b0;
    end else begin
      pready_q <= 1'b1;
      done_q   <= 1'b0;
    end
  end

  // The span engine starts one cycle after the check, so the late write
  // checks reach only the busy and error flags.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      span_start_q <= 1'b0;
    end else begin
      span_start_q <= span_start;
    end
  end

  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;

  // Read data
  always_comb begin
    rdata_sel = '0;
    for (int b = 0; b < NumBlocks; b++) begin
      rdata_sel |= rdata[b] & {ApbDataW{hit[b]}};
    end
  end

  // A write or a miss reads as 0
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      prdata_q <= '0;
    end else if (check_q) begin
      prdata_q <= write_q ? '0 : rdata_sel;
    end
  end

  assign prdata_o = prdata_q;

  // ===========================================================================
  // Register blocks
  // ===========================================================================

  logic             align_en;
  logic [  RingW:0] span;
  logic [StreamW:0] streams_on;
  logic             hrx_avail;
  logic             hrx_drop;
  logic             htx_busy;

  bpdc_ctrl_cfg #(
      .NUM_STREAMS(NUM_STREAMS),
      .WINDOW     (WINDOW),
      .NUM_RECORDS(NUM_RECORDS),
      .NUM_PHASORS(NUM_PHASORS)
  ) u_cfg (
      .clk_i        (clk_i),
      .rst_n_i      (rst_n_i),
      .addr_i       (addr_q),
      .raddr_i      (raddr_q[0]),
      .write_i      (write_q),
      .wdata_i      (wdata_q),
      .span_start_i (span_start_q),
      .commit_i     (commit),
      .hit_o        (hit[0]),
      .wr_ok_o      (wr_ok[0]),
      .rdata_o      (rdata[0]),
      .span_slow_o  (span_slow),
      .span_done_o  (span_done),
      .span_err_o   (span_err),
      .streams_on_i (streams_on),
      .phc_step_i   (phc_step_i),
      .hrx_avail_i  (hrx_avail),
      .ets_avail_i  (ets_rd_valid_i),
      .htx_busy_i   (htx_busy),
      .align_sweep_i(align_sweep_i),
      .dest_sent_i  (dest_sent_i),
      .align_en_o   (align_en),
      .span_o       (span),
      .cfg_glb_o    (cfg_glb_o),
      .cfg_net_o    (cfg_net_o),
      .cfg_slot_o   (cfg_slot_o),
      .cfg_tmr_o    (cfg_tmr_o),
      .slot_ticks_o (slot_ticks_o),
      .cfg_out_o    (cfg_out_o),
      .cfg_epoch_o  (cfg_epoch_o),
      .cfg_dest_o   (cfg_dest_o),
      .epoch_wr_o   (epoch_wr_o),
      .ecc_mode_o   (ecc_mode_o),
      .ecc_word_o   (ecc_word_o),
      .ecc_done_i   (ecc_done_i)
  );

  bpdc_ctrl_stream #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_RECORDS(NUM_RECORDS)
  ) u_stream (
      .clk_i               (clk_i),
      .rst_n_i             (rst_n_i),
      .addr_i              (addr_q),
      .raddr_i             (raddr_q[1]),
      .write_i             (write_q),
      .wdata_i             (wdata_q),
      .commit_i            (commit),
      .hit_o               (hit[1]),
      .wr_ok_o             (wr_ok[1]),
      .rdata_o             (rdata[1]),
      .align_en_i          (align_en),
      .span_i              (span),
      .streams_on_o        (streams_on),
      .stream_en_o         (stream_en_o),
      .stream_tx_phase_o   (stream_tx_phase_o),
      .stream_drained_i    (stream_drained_i),
      .stream_reset_valid_o(stream_reset_valid_o),
      .stream_reset_o      (stream_reset_o),
      .key_wr_valid_o      (key_wr_valid_o),
      .key_wr_o            (key_wr_o),
      .key_busy_i          (key_busy_i)
  );

  bpdc_ctrl_time u_time (
      .clk_i          (clk_i),
      .rst_n_i        (rst_n_i),
      .addr_i         (addr_q),
      .raddr_i        (raddr_q[2]),
      .write_i        (write_q),
      .wdata_i        (wdata_q),
      .check_i        (check_q),
      .commit_i       (commit),
      .hit_o          (hit[2]),
      .wr_ok_o        (wr_ok[2]),
      .rdata_o        (rdata[2]),
      .phc_cmd_valid_o(phc_cmd_valid_o),
      .phc_cmd_o      (phc_cmd_o),
      .phc_inc_o      (phc_inc_o),
      .phc_i          (phc_i),
      .cfg_pps_o      (cfg_pps_o),
      .pps_cap_valid_i(pps_cap_valid_i),
      .pps_cap_i      (pps_cap_i),
      .ets_rd_valid_i (ets_rd_valid_i),
      .ets_rd_i       (ets_rd_i),
      .ets_pop_o      (ets_pop_o)
  );

  bpdc_ctrl_events u_events (
      .clk_i          (clk_i),
      .rst_n_i        (rst_n_i),
      .addr_i         (addr_q),
      .raddr_i        (raddr_q[3]),
      .write_i        (write_q),
      .wdata_i        (wdata_q),
      .commit_i       (commit),
      .hit_o          (hit[3]),
      .wr_ok_o        (wr_ok[3]),
      .rdata_o        (rdata[3]),
      .cnt_evt_i      (cnt_evt_i),
      .hrx_drop_i     (hrx_drop),
      .irq_evt_i      (irq_evt_i),
      .hrx_avail_i    (hrx_avail),
      .ets_avail_i    (ets_rd_valid_i),
      .pps_cap_valid_i(pps_cap_valid_i),
      .irq_o          (irq_o)
  );

  bpdc_ctrl_host_rx u_host_rx (
      .clk_i      (clk_i),
      .rst_n_i    (rst_n_i),
      .addr_i     (addr_q),
      .raddr_i    (raddr_q[4]),
      .write_i    (write_q),
      .check_i    (check_q),
      .commit_i   (commit),
      .hit_o      (hit[4]),
      .wr_ok_o    (wr_ok[4]),
      .rdata_o    (rdata[4]),
      .hrx_valid_i(hrx_valid_i),
      .hrx_beat_i (hrx_beat_i),
      .avail_o    (hrx_avail),
      .drop_o     (hrx_drop)
  );

  bpdc_ctrl_host_tx u_host_tx (
      .clk_i      (clk_i),
      .rst_n_i    (rst_n_i),
      .addr_i     (addr_q),
      .raddr_i    (raddr_q[5]),
      .write_i    (write_q),
      .wdata_i    (wdata_q),
      .check_i    (check_q),
      .commit_i   (commit),
      .hit_o      (hit[5]),
      .wr_ok_o    (wr_ok[5]),
      .rdata_o    (rdata[5]),
      .busy_o     (htx_busy),
      .htx_valid_o(htx_valid_o),
      .htx_ready_i(htx_ready_i),
      .htx_beat_o (htx_beat_o)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT(a_one_block, $onehot0(hit), clk_i, rst_n_i)
  `BPDC_ASSERT(a_penable_after_setup, psel_i && !penable_i |=> psel_i && penable_i, clk_i, rst_n_i)
  `BPDC_ASSERT(a_raddr_copies, raddr_q == {NumBlocks{addr_q}}, clk_i, rst_n_i)
  `BPDC_ASSERT(a_apb_stable, psel_i && penable_i && !pready_o |=> $stable({paddr_i, pwrite_i,
                                                                           pwdata_i, pstrb_i}),
               clk_i, rst_n_i)
  `BPDC_ASSERT(a_busy_not_ready, busy_q |-> !pready_o, clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_apb_in_known, {psel_i, penable_i}, clk_i, rst_n_i)
  `BPDC_ASSERT(a_apb_req_known, !psel_i || !$isunknown({pwrite_i, paddr_i, pstrb_i}), clk_i,
               rst_n_i)
  `BPDC_ASSERT_KNOWN(a_apb_out_known, {prdata_o, pready_o, pslverr_o, irq_o}, clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_pulses_known, {epoch_wr_o, phc_cmd_valid_o, ets_pop_o, stream_reset_valid_o,
                                      key_wr_valid_o, htx_valid_o}, clk_i, rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_htx, htx_valid_o, htx_ready_i, htx_beat_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_ets_pop_valid, ets_pop_o |-> ets_rd_valid_i, clk_i, rst_n_i)
  `BPDC_ASSERT(a_access_waits, psel_i && !penable_i |=> !pready_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_done_in_access, done_q |-> psel_i && penable_i && pready_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_check_then_ready, check_q && !span_start |=> pready_o && !check_q, clk_i, rst_n_i)
  `BPDC_ASSERT(
      a_request_held,
      psel_i && penable_i && !capture |-> {addr_q, write_q, wdata_q, strb_q} == {paddr_i, pwrite_i, pwdata_i, pstrb_i},
      clk_i, rst_n_i)
  `BPDC_COVER(c_wait_state, psel_i && penable_i && !pready_o, clk_i, rst_n_i)
  `BPDC_COVER(c_slverr, psel_i && penable_i && pready_o && pslverr_o, clk_i, rst_n_i)

endmodule
