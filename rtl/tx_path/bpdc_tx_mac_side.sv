// =============================================================================
// bpdc_tx_mac_side.sv : MAC transmit stream, aborts and egress stamps
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_tx_mac_side
  import bpdc_pkg::*;
#(
    localparam int unsigned FifoW = DataW + KeepW + 2
) (
    input logic clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n_i,
    /* verilator lint_on SYNCASYNCNET */

    // Clock-crossing FIFO, read side
    input  logic             fifo_empty_i,
    input  logic [FifoW-1:0] fifo_rdata_i,
    output logic             fifo_pop_o,
    input  logic             core_rst_i,

    // MAC transmit
    output logic             tx_tvalid_o,
    output logic [DataW-1:0] tx_tdata_o,
    output logic [KeepW-1:0] tx_tkeep_o,
    output logic             tx_tlast_o,
    output logic             tx_tuser_o,
    input  logic             tx_tready_i,

    // Egress stamps
    input  bpdc_tstamp_t    mac_time_i,
    output logic            ets_valid_o,
    output bpdc_egress_ts_t ets_o,

    // Abort report to the core side
    output logic abort_req_o,
    input  logic abort_ack_i
);

  localparam logic [15:0] EtherPtp = 16'h88F7;
  localparam logic [15:0] EtherIp4 = 16'h0800;
  localparam logic [15:0] EtherIp6 = 16'h86DD;
  localparam logic [15:0] PtpEventPort = 16'd319;

  // ===========================================================================
  // Output register
  // ===========================================================================

  logic             head_sop;
  logic             head_last;
  logic [KeepW-1:0] head_keep;
  logic [DataW-1:0] head_data;
  logic             load_ok;
  logic             open_q;
  logic             cut_q;
  logic             first_q;
  logic             abort_now;
  logic             take_head;
  logic             skip_head;
  logic             accept;

  assign {head_sop, head_last, head_keep, head_data} = fifo_rdata_i;

  assign load_ok = !tx_tvalid_o || tx_tready_i;
  assign accept = tx_tvalid_o && tx_tready_i;

  // A frame left open by a core reset, or cut short before a new start, is
  // closed with one aborted beat; beats after a reset are skipped up to the
  // next start of frame
  assign abort_now = load_ok && open_q && (core_rst_i || cut_q || (!fifo_empty_i && head_sop));
  assign take_head = load_ok && !core_rst_i && !fifo_empty_i && !abort_now && (open_q || head_sop);
  assign skip_head = !core_rst_i && !fifo_empty_i && !open_q && !head_sop;
  assign fifo_pop_o = take_head || skip_head;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      tx_tvalid_o <= 1'b0;
      tx_tlast_o  <= 1'b0;
      tx_tuser_o  <= 1'b0;
      open_q      <= 1'b0;
      first_q     <= 1'b0;
    end else if (load_ok) begin
      if (abort_now) begin
        tx_tvalid_o <= 1'b1;
        tx_tlast_o  <= 1'b1;
        tx_tuser_o  <= 1'b1;
        open_q      <= 1'b0;
        first_q     <= 1'b0;
      end else if (take_head) begin
        tx_tvalid_o <= 1'b1;
        tx_tlast_o  <= head_last;
        tx_tuser_o  <= 1'b0;
        open_q      <= !head_last;
        first_q     <= head_sop;
      end else begin
        tx_tvalid_o <= 1'b0;
        tx_tlast_o  <= 1'b0;
        tx_tuser_o  <= 1'b0;
      end
    end
  end

  // The MAC can hold the presented beat until the FIFO's reset flag has
  // cleared, so the cut is kept until the abort beat is loaded. Without it the
  // frame would stay open and be aborted only at the next start of frame.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      cut_q <= 1'b0;
    end else if (abort_now) begin
      cut_q <= 1'b0;
    end else if (core_rst_i && open_q) begin
      cut_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_ok) begin
      tx_tdata_o <= abort_now ? '0 : head_data;
      tx_tkeep_o <= abort_now ? KeepW'(1) : head_keep;
    end
  end

  // ===========================================================================
  // Abort report
  // ===========================================================================

  // Aborts wait here until the FIFO shows the core side running, then go
  // over one at a time by a four-phase handshake. A core reset withdraws an
  // unanswered request, and it is made again once the core side runs.
  logic [1:0] abort_pending_q;
  logic [1:0] abort_pending_d;
  logic       abort_taken;

  assign abort_taken = abort_req_o && abort_ack_i;

  always_comb begin
    abort_pending_d = abort_pending_q - 2'(abort_taken);
    if (abort_now && abort_pending_d != 2'd3) begin
      abort_pending_d = abort_pending_d + 2'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      abort_pending_q <= '0;
      abort_req_o     <= 1'b0;
    end else begin
      abort_pending_q <= abort_pending_d;
      if (abort_taken || core_rst_i) begin
        abort_req_o <= 1'b0;
      end else if (!abort_ack_i && abort_pending_q != 2'd0) begin
        abort_req_o <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // PTP event detection
  // ===========================================================================

  logic [3:0] beat_q;
  logic [15:0] ether_q;
  logic [7:0] ip_first_q;
  logic [7:0] proto4_q;
  logic [7:0] next6_q;
  logic [15:0] port4_q;
  logic [15:0] port6_q;
  logic [3:0] type2_q;
  logic [3:0] type4_q;
  logic [3:0] type6_q;
  logic [15:0] seq2_q;
  logic [15:0] seq4_q;
  logic [15:0] seq6_q;
  bpdc_tstamp_t stamp_q;
  logic [3:0] beat;
  logic [7:0] lane[KeepW];

  always_comb begin
    for (int b = 0; b < KeepW; b++) begin
      lane[b] = tx_tdata_o[8*b+:8];
    end
  end

  assign beat = first_q ? 4'd0 : beat_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      beat_q <= '0;
    end else if (accept) begin
      if (beat != 4'd15) begin
        beat_q <= beat + 4'd1;
      end
    end
  end

  // Field positions: EtherType at byte 12, PTP at 14 (layer 2), 42 (IPv4)
  // or 62 (IPv6), sequence ID 30 bytes into the PTP header
  always_ff @(posedge clk_i) begin
    if (accept) begin
      case (beat)
        4'd0: stamp_q <= mac_time_i;
        4'd1: begin
          ether_q    <= {lane[4], lane[5]};
          ip_first_q <= lane[6];
          type2_q    <= lane[6][3:0];
        end
        4'd2: begin
          next6_q  <= lane[4];
          proto4_q <= lane[7];
        end
        4'd4: port4_q <= {lane[4], lane[5]};
        4'd5: begin
          seq2_q  <= {lane[4], lane[5]};
          type4_q <= lane[2][3:0];
        end
        4'd7: begin
          port6_q <= {lane[0], lane[1]};
          type6_q <= lane[6][3:0];
        end
        4'd9:  seq4_q <= {lane[0], lane[1]};
        4'd11: seq6_q <= {lane[4], lane[5]};
        default: ;
      endcase
    end
  end

  logic       frame_end_q;
  logic [3:0] end_beat_q;
  logic       is_l2;
  logic       is_ip4;
  logic       is_ip6;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      frame_end_q <= 1'b0;
      end_beat_q  <= '0;
    end else begin
      frame_end_q <= accept && tx_tlast_o && !tx_tuser_o;
      end_beat_q  <= beat;
    end
  end

  assign is_l2 = (ether_q == EtherPtp) && (end_beat_q >= 4'd5);
  assign is_ip4 = (ether_q == EtherIp4) && (ip_first_q == 8'h45) && (proto4_q == 8'd17)
                && (port4_q == PtpEventPort) && (end_beat_q >= 4'd9);
  assign is_ip6 = (ether_q == EtherIp6) && (next6_q == 8'd17) && (port6_q == PtpEventPort)
                && (end_beat_q >= 4'd11);

  always_comb begin
    ets_o.stamp = stamp_q;
    if (is_l2) begin
      ets_o.msg_type = type2_q;
      ets_o.seq_id   = seq2_q;
    end else if (is_ip4) begin
      ets_o.msg_type = type4_q;
      ets_o.seq_id   = seq4_q;
    end else begin
      ets_o.msg_type = type6_q;
      ets_o.seq_id   = seq6_q;
    end
  end

  assign ets_valid_o = frame_end_q && (is_l2 || is_ip4 || is_ip6) && (ets_o.msg_type <= 4'd3);

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_tvalid_known, tx_tvalid_o, clk_i, rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_tx, tx_tvalid_o, tx_tready_i, {tx_tdata_o, tx_tkeep_o, tx_tlast_o,
                                                          tx_tuser_o}, clk_i, rst_n_i)
  `BPDC_ASSERT(a_keep_nonzero, !tx_tvalid_o || tx_tkeep_o != '0, clk_i, rst_n_i)
  `BPDC_ASSERT(a_user_last, !tx_tvalid_o || !tx_tuser_o || tx_tlast_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_no_start_in_core_reset, !(core_rst_i && take_head), clk_i, rst_n_i)
  `BPDC_ASSERT(a_abort_req_held, abort_req_o && !abort_ack_i && !core_rst_i |=> abort_req_o, clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_abort_req_pending, !abort_req_o || abort_pending_q != 2'd0, clk_i, rst_n_i)
  `BPDC_ASSERT(a_abort_room, !abort_now || abort_pending_q != 2'd3 || abort_taken, clk_i, rst_n_i)
  `BPDC_COVER(c_abort, abort_now, clk_i, rst_n_i)
  `BPDC_COVER(c_abort_after_reset, abort_now && cut_q && !core_rst_i, clk_i, rst_n_i)
  `BPDC_COVER(c_abort_withdrawn, abort_req_o && core_rst_i, clk_i, rst_n_i)
  `BPDC_COVER(c_ets, ets_valid_o, clk_i, rst_n_i)

  // Port rule, kept apart from the output register's own state. A frame is
  // open at the port from its first accepted beat to an accepted beat with
  // tlast. A core reset seen while the frame will not be closed by the beat
  // presented cuts it, and once that beat is gone the next beat must be one
  // abort beat. A MAC reset restarts this state with no frame open, since the
  // MAC drops the frame it was taking.
`ifndef BPDC_NO_SVA
  logic port_open_q;
  logic port_cut_q;
  logic port_held_q;
  logic port_cut;

  assign port_cut = core_rst_i && (tx_tvalid_o ? !tx_tlast_o : port_open_q);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      port_open_q <= 1'b0;
      port_cut_q  <= 1'b0;
      port_held_q <= 1'b0;
    end else begin
      if (accept) begin
        port_open_q <= !tx_tlast_o;
      end
      if (accept && tx_tlast_o) begin
        port_cut_q  <= 1'b0;
        port_held_q <= 1'b0;
      end else if (!port_cut_q && port_cut) begin
        port_cut_q  <= 1'b1;
        port_held_q <= tx_tvalid_o && !tx_tready_i;
      end else if (accept) begin
        port_held_q <= 1'b0;
      end
    end
  end

  `BPDC_ASSERT(a_port_cut_abort,
               !port_cut_q || port_held_q || (tx_tvalid_o && tx_tlast_o && tx_tuser_o), clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_port_abort_open, !(tx_tvalid_o && tx_tuser_o) || port_open_q, clk_i, rst_n_i)
  `BPDC_COVER(c_port_cut_held, port_cut_q && port_held_q && !core_rst_i, clk_i, rst_n_i)
`endif

endmodule
