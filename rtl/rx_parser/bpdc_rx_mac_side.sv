// =============================================================================
// bpdc_rx_mac_side.sv : receive stamp and frame admission, MAC clock
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_rx_mac_side
  import bpdc_pkg::*;
  import bpdc_rx_pkg::*;
(
    input  logic                     clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                     rx_tvalid_i,
    input  logic         [DataW-1:0] rx_tdata_i,
    input  logic         [KeepW-1:0] rx_tkeep_i,
    input  logic                     rx_tlast_i,
    input  logic                     rx_tuser_i,
    input  bpdc_tstamp_t             mac_time_i,
    output logic                     push_o,
    output rx_entry_t                entry_o,
    input  logic                     full_i,
    input  logic                     peer_rst_i
);

  // ===========================================================================
  // Frame admission
  // ===========================================================================

  // After a reset the MAC side cannot tell a frame start from the rest of a
  // frame, so it waits for an idle cycle or a last beat. A 10GBASE-R MAC
  // delivers each frame in consecutive cycles. Beats that end with a last
  // beat in that time are one lost frame, reported by the next marker.
  logic                hunt_q;
  logic                hunt_drop_q;
  logic                in_frame_q;
  logic                accept_q;
  logic [DropCntW-1:0] drop_cnt_q;
  logic                first_beat;
  logic                accept;
  logic                count_drop;
  logic                push_beat;
  logic                push_marker;

  assign first_beat = rx_tvalid_i && !hunt_q && !in_frame_q;
  assign accept = first_beat ? !peer_rst_i : accept_q && !peer_rst_i;
  assign count_drop = rx_tvalid_i && !hunt_q && (first_beat ? peer_rst_i : accept_q && peer_rst_i);
  assign push_beat = rx_tvalid_i && !hunt_q && accept;
  assign push_marker = !rx_tvalid_i && !in_frame_q && ((drop_cnt_q != '0) || hunt_drop_q)
                     && !peer_rst_i;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      hunt_q      <= 1'b1;
      hunt_drop_q <= 1'b0;
      in_frame_q  <= 1'b0;
      accept_q    <= 1'b0;
      drop_cnt_q  <= '0;
    end else begin
      if (!rx_tvalid_i || rx_tlast_i) begin
        hunt_q <= 1'b0;
      end

      if (push_marker) begin
        hunt_drop_q <= 1'b0;
      end else if (rx_tvalid_i && rx_tlast_i && hunt_q) begin
        hunt_drop_q <= 1'b1;
      end

      if (rx_tvalid_i && !hunt_q) begin
        in_frame_q <= !rx_tlast_i;
        accept_q   <= accept;
      end

      if (push_marker) begin
        drop_cnt_q <= '0;
      end else if (count_drop && (drop_cnt_q != '1)) begin
        drop_cnt_q <= drop_cnt_q + DropCntW'(1);
      end
    end
  end

  // ===========================================================================
  // Entry
  // ===========================================================================

  // A marker takes an idle cycle, whose data and keep may be anything

  always_comb begin
    entry_o       = '0;
    entry_o.data  = rx_tdata_i;
    entry_o.keep  = rx_tkeep_i;
    entry_o.last  = rx_tlast_i;
    entry_o.user  = rx_tuser_i;
    entry_o.sop   = first_beat;
    entry_o.stamp = mac_time_i;
    if (push_marker) begin
      entry_o        = '0;
      entry_o.data   = DataW'({hunt_drop_q, drop_cnt_q});
      entry_o.marker = 1'b1;
    end
  end

  assign push_o = push_beat || push_marker;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_NO_OVERFLOW(a_fifo_never_full, push_o, full_i, clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_ctrl_known, {rx_tvalid_i, push_o}, clk_i, rst_n_i)
  `BPDC_ASSERT(
      a_keep_contiguous,
      !(rx_tvalid_i && rx_tlast_i) || (rx_tkeep_i != '0 && ((rx_tkeep_i & (rx_tkeep_i + KeepW'(1))) == '0)),
      clk_i, rst_n_i)
  `BPDC_ASSERT(a_keep_full, !(rx_tvalid_i && !rx_tlast_i) || rx_tkeep_i == '1, clk_i, rst_n_i)
  `BPDC_COVER(c_drop_frame, count_drop, clk_i, rst_n_i)
  `BPDC_COVER(c_marker, push_marker, clk_i, rst_n_i)
  `BPDC_COVER(c_hunt_drop, rx_tvalid_i && rx_tlast_i && hunt_q, clk_i, rst_n_i)
  `BPDC_ASSERT(a_hunt_drop_once, hunt_drop_q |-> !hunt_q, clk_i, rst_n_i)

endmodule
