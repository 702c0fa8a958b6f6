// =============================================================================
// bpdc_tx_sched.sv : frame scheduler with deadline guard and shares
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_tx_sched
  import bpdc_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 16
) (
    input logic               clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic               rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    input logic [NumDest-1:0] rt_dest_en_i,
    input logic               rt_deadline_i,
    input logic [       23:0] rt_slack_ns_i,
    input logic               mac_rst_i,
    input logic               framer_idle_i,

    // Candidates
    input logic                        rt_ready_i,
    input logic                        rt_slot_i,
    input logic                        rt_lead_i,
    input logic                        rt_last_copy_i,
    input logic         [        11:0] rt_words_i,
    input logic                        rt_ipv6_i,
    input logic                        ctl_ready_i,
    input logic                        ctl_ipv6_i,
    input logic                        htx_valid_i,
    input bpdc_hclass_e                htx_hclass_i,
    input logic         [HostLenW-1:0] htx_length_i,

    // Settled entries offered by the retransmit buffers, class 0 resend and
    // class 1 first send
    input logic [NumDest-1:0][1:0]       ring_valid_i,
    input logic [NumDest-1:0][1:0][13:0] ring_bytes_i,

    // Decision
    output logic             start_rt_o,
    output logic             start_ctl_o,
    output logic             start_htx_o,
    output logic             start_ring_o,
    output logic [DestW-1:0] ring_dest_o,
    output logic             ring_class_o,
    output logic             hold_o
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  // Bytes on the wire beyond the frame itself: FCS, preamble and gap
  localparam int unsigned WireExtra = 24;

  // What may still sit ahead of a new frame (FIFO and output register), plus
  // a margin for the three cycles the guard's inputs are old
  localparam int unsigned Backlog = 8 * (FIFO_DEPTH + 1) + 2 * WireExtra + 16;
  localparam int unsigned GuardFixed = WireExtra + Backlog;

  // The MAC pads a shorter frame to this length
  localparam int unsigned MinFrameBytes = 60;
  localparam int unsigned Ctl4Bytes = 42 + ThdrBytes + TagBytes;
  localparam int unsigned Ctl6Bytes = 62 + ThdrBytes + TagBytes;

  localparam int unsigned LeadHoldCycles = 1024;
  localparam int unsigned ShareFrames = 16;

  // ===========================================================================
  // Wire guard
  // ===========================================================================

  logic        [25:0] slack_bytes_q;
  logic signed [26:0] room_q;
  logic        [15:0] rt_len_q;
  logic               ok_rt_q;
  logic               ok_ctl4_q;
  logic               ok_ctl6_q;
  logic               ok_ctl;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      slack_bytes_q <= '0;
      room_q        <= '0;
      rt_len_q      <= '0;
      ok_rt_q       <= 1'b0;
      ok_ctl4_q     <= 1'b0;
      ok_ctl6_q     <= 1'b0;
    end else begin
      // 1.25 bytes per ns at 10 Gb/s
      slack_bytes_q <= {2'd0, rt_slack_ns_i} + {4'd0, rt_slack_ns_i[23:2]};
      room_q        <= $signed({1'b0, slack_bytes_q}) - 27'(GuardFixed);
      rt_len_q      <= (rt_ipv6_i ? 16'd62 : 16'd42) + {1'b0, rt_words_i, 3'd0};
      ok_rt_q       <= (room_q >= $signed({11'd0, rt_len_q}));
      ok_ctl4_q     <= (room_q >= $signed(27'(Ctl4Bytes)));
      ok_ctl6_q     <= (room_q >= $signed(27'(Ctl6Bytes)));
    end
  end

  assign ok_ctl = ctl_ipv6_i ? ok_ctl6_q : ok_ctl4_q;

  // A settled offer is guarded with its own length once that length has
  // stood for the two cycles of the verdict and still stands
  logic [NumDest-1:0][1:0] ring_go;

  for (genvar d = 0; d < NumDest; d++) begin : g_ring_dest
    for (genvar c = 0; c < 2; c++) begin : g_ring_class
      bpdc_tx_len_verdict #(
          .LEN_W (14),
          .ROOM_W(27),
          .FLOOR (0),
          .STEADY(2)
      ) u_verdict (
          .clk_i   (clk_i),
          .rst_n_i (rst_n_i),
          .valid_i (ring_valid_i[d][c]),
          .length_i(ring_bytes_i[d][c]),
          .room_i  (room_q),
          /* verilator lint_off PINCONNECTEMPTY */
          .stands_o(),
          .ok_o    (),
          /* verilator lint_on PINCONNECTEMPTY */
          .go_o    (ring_go[d][c])
      );
    end
  end

  // A host or PTP frame is guarded with its own length, at least the MAC's
  // pad length, once the head beat has shown that length for three cycles
  logic htx_stands;
  logic htx_ok;
  logic htx_go;

  bpdc_tx_len_verdict #(
      .LEN_W (HostLenW),
      .ROOM_W(27),
      .FLOOR (MinFrameBytes),
      .STEADY(1)
  ) u_htx_verdict (
      .clk_i   (clk_i),
      .rst_n_i (rst_n_i),
      .valid_i (htx_valid_i),
      .length_i(htx_length_i),
      .room_i  (room_q),
      .stands_o(htx_stands),
      .ok_o    (htx_ok),
      .go_o    (htx_go)
  );

  // The guard's verdicts are three cycles old, which the margin covers while
  // the slack counts down. A sudden drop (a new deadline, a clock step) holds
  // every start from the next cycle until the verdicts have caught up. The
  // drop is registered first, so that no path runs from the slack port to a
  // start.
  logic [23:0] slack_floor_q;
  logic [ 1:0] settle_q;
  logic        slack_drop;

  assign slack_drop = (rt_slack_ns_i < slack_floor_q);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      slack_floor_q <= '0;
      settle_q      <= 2'd3;
    end else begin
      slack_floor_q <= (rt_slack_ns_i > 24'd8) ? rt_slack_ns_i - 24'd8 : 24'd0;
      if (slack_drop) begin
        settle_q <= 2'd3;
      end else if (settle_q != 2'd0) begin
        settle_q <= settle_q - 2'd1;
      end
    end
  end

  // The guard's length is ready two cycles after the head settles
  logic       rt_slot_q;
  logic [1:0] rt_age_q;
  logic       rt_aged;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rt_slot_q <= 1'b0;
      rt_age_q  <= '0;
    end else begin
      rt_slot_q <= rt_slot_i;
      if (!rt_ready_i || rt_slot_i != rt_slot_q) begin
        rt_age_q <= '0;
      end else if (rt_age_q != 2'd3) begin
        rt_age_q <= rt_age_q + 2'd1;
      end
    end
  end

  assign rt_aged = rt_ready_i && (rt_slot_i == rt_slot_q) && (rt_age_q == 2'd3);

  // ===========================================================================
  // Lead hold
  // ===========================================================================

  // From the deadline until the last lead copy starts, only lead segments
  // may start, so nothing slips in ahead of or between the leads
  logic        hold_q;
  logic [10:0] hold_count_q;
  logic        hold_end;

  assign hold_end = start_rt_o && rt_lead_i && rt_last_copy_i;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      hold_q       <= 1'b0;
      hold_count_q <= '0;
    end else if (rt_deadline_i) begin
      hold_q       <= (rt_dest_en_i != '0);
      hold_count_q <= '0;
    end else if (hold_q) begin
      hold_count_q <= hold_count_q + 11'd1;
      if (hold_end || hold_count_q == 11'(LeadHoldCycles - 1)) begin
        hold_q <= 1'b0;
      end
    end
  end

  assign hold_o = hold_q;

  // ===========================================================================
  // Shares of PTP and host frames
  // ===========================================================================

  logic [3:0] since_ptp_q;
  logic [3:0] since_host_q;
  logic       htx_is_ptp;
  logic       promoted;
  logic       any_start;

  assign htx_is_ptp = (htx_hclass_i == HCLASS_PTP);
  assign promoted   = htx_valid_i && (htx_is_ptp ? (since_ptp_q == 4'(ShareFrames - 1))
                                                 : (since_host_q == 4'(ShareFrames - 1)));
  assign any_start = start_rt_o || start_ctl_o || start_htx_o || start_ring_o;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      since_ptp_q  <= '0;
      since_host_q <= '0;
    end else if (any_start) begin
      if (start_htx_o && htx_is_ptp) begin
        since_ptp_q <= '0;
      end else if (since_ptp_q != 4'(ShareFrames - 1)) begin
        since_ptp_q <= since_ptp_q + 4'd1;
      end
      if (start_htx_o && !htx_is_ptp) begin
        since_host_q <= '0;
      end else if (since_host_q != 4'(ShareFrames - 1)) begin
        since_host_q <= since_host_q + 4'd1;
      end
    end
  end

  // ===========================================================================
  // Decision
  // ===========================================================================

  logic alive_q;
  logic can_start;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign can_start = alive_q && framer_idle_i && !mac_rst_i && !rt_deadline_i && (settle_q == 2'd0);

  // Each settled class alternates between the destinations, so a
  // destination with a long backlog never holds the other back
  logic [1:0] ring_turn_q;
  logic [1:0] ring_any;
  logic [1:0] ring_pick;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      ring_any[c]  = ring_go[0][c] || ring_go[1][c];
      ring_pick[c] = ring_go[ring_turn_q[c]][c] ? ring_turn_q[c] : !ring_turn_q[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      ring_turn_q <= '0;
    end else if (start_ring_o) begin
      ring_turn_q[ring_class_o] <= !ring_dest_o;
    end
  end

  always_comb begin
    start_rt_o   = 1'b0;
    start_ctl_o  = 1'b0;
    start_htx_o  = 1'b0;
    start_ring_o = 1'b0;
    ring_class_o = 1'b0;
    ring_dest_o  = ring_pick[0];
    if (can_start) begin
      if (hold_q) begin
        start_rt_o = rt_ready_i && rt_lead_i;
      end else if (promoted && htx_go) begin
        start_htx_o = 1'b1;
      end else if (promoted && !htx_stands) begin
        // A share that has come due waits the few cycles of its verdict, so
        // that the next control packet does not take its turn
        start_htx_o = 1'b0;
      end else if (ctl_ready_i && ok_ctl) begin
        start_ctl_o = 1'b1;
      end else if (rt_ready_i && (rt_lead_i || (rt_aged && ok_rt_q))) begin
        start_rt_o = 1'b1;
      end else if (rt_ready_i && !rt_aged) begin
        // A new head waits for its guard verdict rather than yield its turn
        start_rt_o = 1'b0;
      end else if (ring_any[0]) begin
        start_ring_o = 1'b1;
      end else if (ring_any[1]) begin
        start_ring_o = 1'b1;
        ring_class_o = 1'b1;
        ring_dest_o  = ring_pick[1];
      end else if (htx_go) begin
        start_htx_o = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_start_known, {start_rt_o, start_ctl_o, start_htx_o, start_ring_o}, clk_i,
                     rst_n_i)
  `BPDC_ASSERT(a_one_start, $onehot0({start_rt_o, start_ctl_o, start_htx_o, start_ring_o}), clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_hold_leads_only, !hold_q || !(start_ctl_o || start_htx_o || start_ring_o), clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_ring_offered, !start_ring_o || ring_valid_i[ring_dest_o][ring_class_o], clk_i,
               rst_n_i)
  `BPDC_COVER(c_ring_both, ring_go[0][0] && ring_go[1][0] && can_start, clk_i, rst_n_i)
  `BPDC_COVER(c_promoted, promoted && start_htx_o && ctl_ready_i, clk_i, rst_n_i)
  `BPDC_COVER(c_guard_blocks, ctl_ready_i && !ok_ctl && can_start && !hold_q, clk_i, rst_n_i)
  `BPDC_COVER(c_htx_guard_blocks, htx_stands && !htx_ok && can_start && !hold_q, clk_i, rst_n_i)
  `BPDC_COVER(c_hold_timeout, hold_q && hold_count_q == 11'(LeadHoldCycles - 1), clk_i, rst_n_i)

endmodule
