// =============================================================================
// bpdc_timer_wheel.sv : slot closes on the PHC and transport timers
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_timer_wheel
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 512
) (
    input  logic                  clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    // Only align_en, the slot registers and the tick divider are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  bpdc_cfg_glb_t         cfg_glb_i,
    input  bpdc_cfg_slot_t        cfg_slot_i,
    input  bpdc_cfg_tmr_t         cfg_tmr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bpdc_phc_t             phc_i,
    output logic                  close_valid_o,
    input  logic                  close_ready_i,
    output bpdc_close_t           close_o,
    output logic                  rt_deadline_o,
    output logic           [23:0] rt_slack_ns_o,
    input  logic                  rx_tmr_arm_valid_i,
    output logic                  rx_tmr_arm_ready_o,
    input  bpdc_tmr_arm_t         rx_tmr_arm_i,
    output logic                  rx_tmr_exp_valid_o,
    input  logic                  rx_tmr_exp_ready_i,
    output bpdc_tmr_exp_t         rx_tmr_exp_o,
    input  logic                  tx_tmr_arm_valid_i,
    output logic                  tx_tmr_arm_ready_o,
    input  bpdc_tmr_arm_t         tx_tmr_arm_i,
    output logic                  tx_tmr_exp_valid_o,
    input  logic                  tx_tmr_exp_ready_i,
    output bpdc_tmr_exp_t         tx_tmr_exp_o
);
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Slot registers
  // ===========================================================================

  // The slot registers pass one register, as in the aligner, so both slot
  // mappers see a write in the same cycle and become ready together. An
  // enable then starts both units from the same PHC sample. Fields that the
  // wheel does not read are left unused.
  //
  // The register is kept so that synthesis does not merge the aligner's equal
  // copy into it. Merged, the aligner's slot mapper would read the slot
  // settings from here, across the die, straight into its digit products.
  /* verilator lint_off UNUSEDSIGNAL */
  (* keep *) bpdc_cfg_slot_t cfg_slot_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i) begin
    cfg_slot_q <= cfg_slot_i;
  end

  // ===========================================================================
  // Enable
  // ===========================================================================

  logic map_ready;
  logic enabled;
  logic enabled_q;
  logic start;

  assign enabled = cfg_glb_i.align_en && map_ready;
  assign start   = enabled && !enabled_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      enabled_q <= 1'b0;
    end else begin
      enabled_q <= enabled;
    end
  end

  // ===========================================================================
  // Slot searches for start and ring jumps
  // ===========================================================================

  typedef enum logic [1:0] {
    SEARCH_START   = 2'd0,
    SEARCH_RT_JUMP = 2'd1,
    SEARCH_ST_JUMP = 2'd2
  } search_e;

  typedef enum logic [2:0] {
    REQ_IDLE    = 3'd0,
    REQ_BACK    = 3'd1,
    REQ_MAP     = 3'd2,
    REQ_COMPARE = 3'd3,
    REQ_LOAD    = 3'd4
  } req_state_e;

  req_state_e                 req_state_q;
  search_e                    search_q;
  logic                       back_start;
  logic                       back_done;
  bpdc_phc_t                  back_time;
  bpdc_phc_t                  search_time_q;
  logic       [      NsW-1:0] back_offset;
  logic       [      NsW-1:0] back_offset_q;
  logic                       map_valid;
  logic       [     SecW-1:0] map_sec;
  logic       [      NsW-1:0] map_ns;
  logic       [    FracW-1:0] map_frac;
  logic       [          7:0] map_j;
  logic       [      NsW-1:0] map_base_ns;
  logic       [NsW+FracW-1:0] map_offset;
  // A search needs the slot's time and place in its base period only
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [         15:0] map_number;
  logic                       map_offnom;
  logic       [          1:0] map_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [     SecW-1:0] found_sec_q;
  logic       [      NsW-1:0] found_base_ns_q;
  logic       [NsW+FracW-1:0] found_offset_q;
  logic       [          7:0] found_j_q;
  logic                       found_ns_gt_q;
  logic                       found_ns_eq_q;
  logic                       found_frac_gt_q;
  logic                       found_skip;

  logic                       rt_ready;
  logic                       rt_due;
  logic                       rt_jump;
  bpdc_slot_t                 rt_slot;
  logic       [     SecW-1:0] rt_sec;
  bpdc_phc_t                  rt_time;
  logic                       st_ready;
  logic                       st_due;
  logic                       st_jump;
  bpdc_slot_t                 st_slot;
  logic       [     SecW-1:0] st_sec;
  bpdc_phc_t                  st_time;
  logic                       rt_load;
  logic                       st_load;
  logic                       rt_advance;
  logic                       st_advance;
  logic                       close_pending_q;
  logic                       close_settled_q;

  assign back_offset = (search_q == SEARCH_ST_JUMP) ? cfg_slot_q.horizon_ns
                                                    : cfg_slot_q.deadline_ns;

  // The back step reads its offset two cycles after the search starts, so
  // the choice by search_q is registered to keep it off the step's adder.
  // The slot registers cannot change while the wheel is enabled.
  always_ff @(posedge clk_i) begin
    back_offset_q <= back_offset;
  end

  logic    req_go;
  search_e req_kind;

  always_comb begin
    req_go   = 1'b0;
    req_kind = SEARCH_START;
    if (enabled && req_state_q == REQ_IDLE) begin
      if (start) begin
        req_go = 1'b1;
      end else if (!close_pending_q && rt_ready && rt_jump) begin
        req_go   = 1'b1;
        req_kind = SEARCH_RT_JUMP;
      end else if (!close_pending_q && st_ready && st_jump) begin
        req_go   = 1'b1;
        req_kind = SEARCH_ST_JUMP;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      req_state_q <= REQ_IDLE;
      search_q    <= SEARCH_START;
    end else if (!enabled) begin
      req_state_q <= REQ_IDLE;
    end else begin
      unique case (req_state_q)
        REQ_IDLE: begin
          if (req_go) begin
            search_q    <= req_kind;
            req_state_q <= REQ_BACK;
          end
        end
        REQ_BACK:    if (back_done) req_state_q <= REQ_MAP;
        REQ_MAP:     if (map_valid) req_state_q <= REQ_COMPARE;
        REQ_COMPARE: req_state_q <= REQ_LOAD;
        REQ_LOAD:    req_state_q <= REQ_IDLE;
        default:     req_state_q <= REQ_IDLE;
      endcase
    end
  end

  assign back_start = req_go;

  bpdc_slot_back u_back (
      .clk_i      (clk_i),
      .rst_n_i    (rst_n_i),
      .cfg_slot_i (cfg_slot_q),
      .start_i    (back_start),
      .phc_i      (phc_i),
      .offset_ns_i(back_offset_q),
      .ring_back_i(req_kind != SEARCH_START),
      .done_o     (back_done),
      .time_o     (back_time)
  );

  always_ff @(posedge clk_i) begin
    if (back_done) begin
      search_time_q <= back_time;
    end
  end

  // Eight-bit digits keep the first product stage of each multiplier short.
  // With 16-bit digits the fan-out of the input register and one digit
  // product take the whole cycle once placed at the top.
  bpdc_slot_map #(
      .TAG_W  (2),
      .DIGIT_W(8)
  ) u_map (
      .clk_i        (clk_i),
      .rst_n_i      (rst_n_i),
      .cfg_slot_i   (cfg_slot_q),
      .cfg_ready_o  (map_ready),
      .in_valid_i   (back_done && enabled),
      .in_sec_i     (back_time.sec),
      .in_ns_i      (back_time.ns),
      .in_tag_i     (search_q),
      .out_valid_o  (map_valid),
      .out_tag_o    (map_tag),
      .out_sec_o    (map_sec),
      .out_ns_o     (map_ns),
      .out_frac_o   (map_frac),
      .out_number_o (map_number),
      .out_j_o      (map_j),
      .out_base_ns_o(map_base_ns),
      .out_offset_o (map_offset),
      .out_offnom_o (map_offnom)
  );

  // The nearest slot is the answer unless its time is not after the search
  // time, in which case the tracker steps once before it starts comparing.
  // A ring jump never moves a tracker back to a slot before its next one.
  // The PHC can step back between the jump flag and the search sample, and
  // the slot found then may already have closed.
  bpdc_sec_order_t            found_order_q;
  logic            [SecW-1:0] jump_sec;
  logic            [ NsW-1:0] jump_ns;
  bpdc_sec_order_t            found_trk_order_q;
  logic                       found_trk_ns_lt_q;
  logic                       found_behind;
  logic                       found_after;
  logic                       found_before;

  assign jump_sec = (search_q == SEARCH_ST_JUMP) ? st_sec : rt_sec;
  assign jump_ns  = (search_q == SEARCH_ST_JUMP) ? st_slot.ns : rt_slot.ns;

  always_ff @(posedge clk_i) begin
    if (map_valid) begin
      found_trk_order_q <= bpdc_sec_order(map_sec, jump_sec);
      found_trk_ns_lt_q <= map_ns < jump_ns;
      found_sec_q       <= map_sec;
      found_base_ns_q   <= map_base_ns;
      found_offset_q    <= map_offset;
      found_j_q         <= map_j;
      found_order_q     <= bpdc_sec_order(map_sec, search_time_q.sec);
      found_ns_gt_q     <= map_ns > search_time_q.ns;
      found_ns_eq_q     <= map_ns == search_time_q.ns;
      found_frac_gt_q   <= map_frac > search_time_q.frac;
    end
  end

  assign found_after = bpdc_sec_after(found_order_q);
  assign found_before = bpdc_sec_before(found_trk_order_q);
  assign found_skip = !(found_after || (found_order_q.equal
                      && (found_ns_gt_q || (found_ns_eq_q && found_frac_gt_q))));
  assign found_behind = (search_q != SEARCH_START)
                      && (found_before || (found_trk_order_q.equal && found_trk_ns_lt_q));

  logic load_pulse_q;
  logic load_skip_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      load_pulse_q <= 1'b0;
    end else begin
      load_pulse_q <= enabled && (req_state_q == REQ_COMPARE) && !found_behind;
    end
  end

  always_ff @(posedge clk_i) begin
    load_skip_q <= found_skip;
  end

  assign rt_load = load_pulse_q && (search_q != SEARCH_ST_JUMP);
  assign st_load = load_pulse_q && (search_q != SEARCH_RT_JUMP);

  // ===========================================================================
  // Close trackers
  // ===========================================================================

  bpdc_close_track u_track_rt (
      .clk_i         (clk_i),
      .rst_n_i       (rst_n_i),
      .cfg_slot_i    (cfg_slot_q),
      .offset_ns_i   (cfg_slot_q.deadline_ns),
      .phc_i         (phc_i),
      .clear_i       (!enabled),
      .load_i        (rt_load),
      .load_sec_i    (found_sec_q),
      .load_base_ns_i(found_base_ns_q),
      .load_offset_i (found_offset_q),
      .load_j_i      (found_j_q),
      .load_skip_i   (load_skip_q),
      .advance_i     (rt_advance),
      .ready_o       (rt_ready),
      .due_o         (rt_due),
      .jump_o        (rt_jump),
      .slot_o        (rt_slot),
      .slot_sec_o    (rt_sec),
      .close_time_o  (rt_time)
  );

  bpdc_close_track u_track_st (
      .clk_i         (clk_i),
      .rst_n_i       (rst_n_i),
      .cfg_slot_i    (cfg_slot_q),
      .offset_ns_i   (cfg_slot_q.horizon_ns),
      .phc_i         (phc_i),
      .clear_i       (!enabled),
      .load_i        (st_load),
      .load_sec_i    (found_sec_q),
      .load_base_ns_i(found_base_ns_q),
      .load_offset_i (found_offset_q),
      .load_j_i      (found_j_q),
      .load_skip_i   (load_skip_q),
      .advance_i     (st_advance),
      .ready_o       (st_ready),
      .due_o         (st_due),
      .jump_o        (st_jump),
      .slot_o        (st_slot),
      .slot_sec_o    (st_sec),
      .close_time_o  (st_time)
  );

  // ===========================================================================
  // Close order
  // ===========================================================================

  // Both close times hold still while their trackers are ready, so a
  // two-stage compare is settled before either due flag can be seen
  bpdc_sec_order_t close_order_q;
  logic            rt_sec_before;
  logic            ns_lt_q;
  logic            ns_eq_q;
  logic            frac_le_q;
  logic            rt_first_q;

  assign rt_sec_before = bpdc_sec_before(close_order_q);

  always_ff @(posedge clk_i) begin
    close_order_q <= bpdc_sec_order(rt_time.sec, st_time.sec);
    ns_lt_q <= rt_time.ns < st_time.ns;
    ns_eq_q <= rt_time.ns == st_time.ns;
    frac_le_q <= rt_time.frac <= st_time.frac;
    rt_first_q <= rt_sec_before || (close_order_q.equal && (ns_lt_q || (ns_eq_q && frac_le_q)));
  end

  logic rt_wants;
  logic st_wants;
  logic issue_rt;
  logic issue_st;

  // A ring jump of either kind is searched, and both trackers are loaded,
  // before any close goes out
  logic jump_waiting;
  logic rt_loading_q;
  logic st_loading_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rt_loading_q <= 1'b0;
      st_loading_q <= 1'b0;
    end else begin
      rt_loading_q <= enabled && (rt_load || (rt_loading_q && !rt_ready));
      st_loading_q <= enabled && (st_load || (st_loading_q && !st_ready));
    end
  end

  assign jump_waiting = (rt_ready && rt_jump) || (st_ready && st_jump) || rt_loading_q
                      || st_loading_q;
  assign rt_wants = rt_ready && rt_due && !jump_waiting;
  assign st_wants = st_ready && st_due && !jump_waiting;
  assign issue_rt = enabled && (req_state_q == REQ_IDLE) && !start && !close_pending_q
                  && rt_wants && (!st_wants || rt_first_q);
  assign issue_st = enabled && (req_state_q == REQ_IDLE) && !start && !close_pending_q
                  && st_wants && !issue_rt;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      close_pending_q <= 1'b0;
      close_settled_q <= 1'b0;
      rt_deadline_o   <= 1'b0;
    end else begin
      rt_deadline_o <= issue_rt;
      if (!enabled) begin
        close_pending_q <= 1'b0;
      end else if (issue_rt || issue_st) begin
        close_pending_q <= 1'b1;
        close_settled_q <= issue_st;
      end else if (close_ready_i) begin
        close_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_rt || issue_st) begin
      close_o.settled <= issue_st;
      close_o.slot    <= issue_st ? st_slot : rt_slot;
    end
  end

  assign close_valid_o = close_pending_q;
  assign rt_advance    = close_pending_q && close_ready_i && !close_settled_q;
  assign st_advance    = close_pending_q && close_ready_i && close_settled_q;

  // ===========================================================================
  // Slack to the next real-time deadline
  // ===========================================================================

  localparam logic [23:0] SlackMax = '1;

  logic                   slack_valid;
  logic                   slack_valid_q;
  logic                   slack_enabled_q;
  bpdc_sec_order_t        slack_order_q;
  logic                   slack_high_eq_q;
  logic                   slack_high_one_q;
  logic            [31:0] slack_low_q;
  logic signed     [31:0] slack_ns_q;
  logic                   slack_borrow_q;
  logic                   slack_high_zero;
  logic                   slack_one_sec;
  logic                   slack_valid_s2_q;
  logic                   slack_enabled_s2_q;
  logic                   slack_far_q;
  logic                   slack_past_q;
  logic signed     [32:0] slack_total_q;

  // While the tracker steps or its close waits, the next deadline may be due
  // already, so the slack reads zero
  assign slack_valid = rt_ready && !(close_pending_q && !close_settled_q) && !rt_due;

  // The difference is a + ~b + 1. The upper half is added with and without
  // the carry, and the carry of the lower half picks one, so no carry runs
  // through more than 16 bits. The PHC arrives late from the time unit, and
  // synthesis sizes the carry chain of a whole difference to its own
  // estimate, which leaves no room for the wires of placement. The halves are
  // written as sums of the inverted word, because synthesis joins a - b and
  // a - b - 1 into one carry chain again.
  function automatic logic [31:0] diff_split(input logic [31:0] a, input logic [31:0] b);
    logic [16:0] low;
    logic [15:0] high;
    logic [15:0] high_carry;
    low        = {1'b0, a[15:0]} + {1'b0, ~b[15:0]} + 17'd1;
    high       = a[31:16] + ~b[31:16];
    high_carry = a[31:16] + ~b[31:16] + 16'd1;
    return {low[16] ? high_carry : high, low[15:0]};
  endfunction

  // The seconds difference is taken on all 48 bits modulo 2^48 in two
  // stages. The first subtracts the low words and flags the high words,
  // the second finds whether the difference is negative, 0, 1 or more.
  assign slack_high_zero = slack_order_q.borrow ? slack_high_one_q : slack_high_eq_q;
  assign slack_one_sec   = slack_high_zero && slack_low_q == 32'd1;

  always_ff @(posedge clk_i) begin
    slack_order_q <= bpdc_sec_order(rt_time.sec, phc_i.sec);
    slack_high_eq_q <= rt_time.sec[SecW-1:32] == phc_i.sec[SecW-1:32];
    slack_high_one_q <= rt_time.sec[SecW-1:32] - phc_i.sec[SecW-1:32] == (SecW - 32)'(1);
    slack_low_q <= diff_split(rt_time.sec[31:0], phc_i.sec[31:0]);
    slack_ns_q <= signed'(diff_split(32'(rt_time.ns), 32'(phc_i.ns)));
    slack_borrow_q <= rt_time.frac < phc_i.frac;
    slack_far_q <= !bpdc_sec_before(slack_order_q) && !slack_order_q.equal && !slack_one_sec;
    slack_past_q <= bpdc_sec_before(slack_order_q);
    slack_total_q   <= 33'(slack_ns_q) - 33'(slack_borrow_q)
                     + (slack_one_sec ? 33'sd1_000_000_000 : 33'sd0);
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      slack_valid_q      <= 1'b0;
      slack_enabled_q    <= 1'b0;
      slack_valid_s2_q   <= 1'b0;
      slack_enabled_s2_q <= 1'b0;
      rt_slack_ns_o      <= SlackMax;
    end else begin
      slack_valid_q      <= slack_valid;
      slack_enabled_q    <= enabled;
      slack_valid_s2_q   <= slack_valid_q && slack_valid;
      slack_enabled_s2_q <= slack_enabled_q && enabled;
      if (!slack_enabled_s2_q) begin
        rt_slack_ns_o <= SlackMax;
      end else if (!slack_valid_s2_q || slack_past_q || slack_total_q < 0) begin
        rt_slack_ns_o <= '0;
      end else if (slack_far_q || slack_total_q > 33'(SlackMax)) begin
        rt_slack_ns_o <= SlackMax;
      end else begin
        rt_slack_ns_o <= slack_total_q[23:0];
      end
    end
  end

  // ===========================================================================
  // Transport timers
  // ===========================================================================

  bpdc_tmr_buckets #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_buckets (
      .clk_i         (clk_i),
      .rst_n_i       (rst_n_i),
      .tick_div_i    (cfg_tmr_i.tick_div),
      .rx_arm_valid_i(rx_tmr_arm_valid_i),
      .rx_arm_ready_o(rx_tmr_arm_ready_o),
      .rx_arm_i      (rx_tmr_arm_i),
      .rx_exp_valid_o(rx_tmr_exp_valid_o),
      .rx_exp_ready_i(rx_tmr_exp_ready_i),
      .rx_exp_o      (rx_tmr_exp_o),
      .tx_arm_valid_i(tx_tmr_arm_valid_i),
      .tx_arm_ready_o(tx_tmr_arm_ready_o),
      .tx_arm_i      (tx_tmr_arm_i),
      .tx_exp_valid_o(tx_tmr_exp_valid_o),
      .tx_exp_ready_i(tx_tmr_exp_ready_i),
      .tx_exp_o      (tx_tmr_exp_o)
  );

  // ===========================================================================
  // Close order
  // ===========================================================================

  logic       [1:0] issued_q;
  bpdc_slot_t [1:0] last_slot_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      issued_q    <= '0;
      last_slot_q <= '0;
    end else if (!enabled) begin
      issued_q <= '0;
    end else if (issue_rt || issue_st) begin
      issued_q[issue_st]    <= 1'b1;
      last_slot_q[issue_st] <= issue_st ? st_slot : rt_slot;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_close_valid_known, close_valid_o, clk_i, rst_n_i)
  // An offered close is withdrawn when alignment stops, so the close is held
  // until taken only while the wheel stays enabled
  `BPDC_ASSERT(a_close_hold, !($past(close_valid_o && enabled && !close_ready_i)
               && enabled) || (close_valid_o && $stable(close_o)), clk_i, rst_n_i)
  `BPDC_ASSERT(a_one_issue, !(issue_rt && issue_st), clk_i, rst_n_i)
  `BPDC_ASSERT(a_back_offset, $past(back_start, 2) && enabled |-> back_offset_q == back_offset,
               clk_i, rst_n_i)
  `BPDC_ASSERT(a_rt_order, !issue_rt || !issued_q[0] || bpdc_slot_later(
               rt_slot.sec, rt_slot.ns, last_slot_q[0].sec, last_slot_q[0].ns), clk_i, rst_n_i)
  `BPDC_ASSERT(a_st_order, !issue_st || !issued_q[1] || bpdc_slot_later(
               st_slot.sec, st_slot.ns, last_slot_q[1].sec, last_slot_q[1].ns), clk_i, rst_n_i)
  `BPDC_ASSERT(a_deadline_is_rt, !rt_deadline_o || (close_valid_o && !close_o.settled), clk_i,
               rst_n_i)
  `BPDC_COVER(c_tie, rt_wants && st_wants, clk_i, rst_n_i)
  `BPDC_COVER(c_rt_jump, search_q == SEARCH_RT_JUMP && load_pulse_q, clk_i, rst_n_i)
  `BPDC_COVER(c_jump_behind, req_state_q == REQ_COMPARE && found_behind, clk_i, rst_n_i)

endmodule
