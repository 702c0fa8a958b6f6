// =============================================================================
// bpdc_timer_wheel_fv.sv : slot close order proof wrapper
// =============================================================================

module bpdc_timer_wheel_fv
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 4
) (
    input logic           clk_i,
    input logic           rst_n_i,
    input logic [16:0]    phc_offset_i,
    input logic           close_ready_i
);

  // ===========================================================================
  // Configuration
  // ===========================================================================

  // A short base period (L = 5,000 ns, R = 10, P = 500 ns) and offsets of
  // tens of ns let closes follow each other within a few cycles. The
  // registers are tied rather than assumed, so products of constants fold.
  localparam int unsigned BaseNs     = 5_000;
  localparam int unsigned Rate       = 10;
  localparam int unsigned PeriodNs   = BaseNs / Rate;
  localparam int unsigned DeadlineNs = 20;
  localparam int unsigned HorizonNs  = 100;

  bpdc_cfg_glb_t  cfg_glb;
  bpdc_cfg_slot_t cfg_slot;
  bpdc_cfg_tmr_t  cfg_tmr;
  bpdc_phc_t      phc;

  always_comb begin
    cfg_glb              = '0;
    cfg_glb.align_en     = 1'b1;
    cfg_slot             = '0;
    cfg_slot.rate        = 8'(Rate);
    cfg_slot.base_ns     = NsW'(BaseNs);
    cfg_slot.recip       = 32'((64'd1 << 44) / BaseNs);
    cfg_slot.period_ns   = NsW'(PeriodNs);
    cfg_slot.deadline_ns = NsW'(DeadlineNs);
    cfg_slot.horizon_ns  = NsW'(HorizonNs);
    cfg_slot.future_ns   = NsW'(PeriodNs);
    cfg_tmr              = '0;
    cfg_tmr.tick_div     = 16'd1;
  end

  // The PHC is free in a window of 2^17 ns that spans the end of the last
  // second before the 48-bit seconds wrap, so every cycle may step it
  // forward or backward by up to eight ring spans, and the trackers carry
  // into bit 32 and wrap. Seconds below are counted from SecBase, one
  // second before the window.
  localparam int unsigned WindowStartNs = NsPerSec - (1 << 16);
  localparam logic [SecW-1:0] WindowSec = '1;
  localparam logic [SecW-1:0] SecBase = WindowSec - SecW'(1);

  function automatic logic [SecW-1:0] rel_sec(input logic [SecW-1:0] sec);
    return sec - SecBase;
  endfunction

  function automatic logic [SecW-1:0] rel_slot_sec(input logic [31:0] sec);
    logic [31:0] diff;
    diff = sec - SecBase[31:0];
    return SecW'(diff);
  endfunction

  logic [NsW:0] window_ns;

  assign window_ns = (NsW + 1)'(WindowStartNs) + (NsW + 1)'(phc_offset_i);
  assign phc.sec   = (window_ns >= (NsW + 1)'(NsPerSec)) ? WindowSec + SecW'(1) : WindowSec;
  assign phc.ns    = (window_ns >= (NsW + 1)'(NsPerSec)) ? NsW'(window_ns - (NsW + 1)'(NsPerSec))
                                                         : window_ns[NsW-1:0];
  assign phc.frac  = '0;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic          close_valid;
  bpdc_close_t   close;
  logic          rt_deadline;
  logic [23:0]   rt_slack_ns;
  logic          rx_tmr_arm_ready;
  logic          rx_tmr_exp_valid;
  bpdc_tmr_exp_t rx_tmr_exp;
  logic          tx_tmr_arm_ready;
  logic          tx_tmr_exp_valid;
  bpdc_tmr_exp_t tx_tmr_exp;

  // The transport timers share nothing with the close path, so they stay idle
  bpdc_timer_wheel #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_n_i           (rst_n_i),
      .cfg_glb_i         (cfg_glb),
      .cfg_slot_i        (cfg_slot),
      .cfg_tmr_i         (cfg_tmr),
      .phc_i             (phc),
      .close_valid_o     (close_valid),
      .close_ready_i     (close_ready_i),
      .close_o           (close),
      .rt_deadline_o     (rt_deadline),
      .rt_slack_ns_o     (rt_slack_ns),
      .rx_tmr_arm_valid_i(1'b0),
      .rx_tmr_arm_ready_o(rx_tmr_arm_ready),
      .rx_tmr_arm_i      ('0),
      .rx_tmr_exp_valid_o(rx_tmr_exp_valid),
      .rx_tmr_exp_ready_i(1'b1),
      .rx_tmr_exp_o      (rx_tmr_exp),
      .tx_tmr_arm_valid_i(1'b0),
      .tx_tmr_arm_ready_o(tx_tmr_arm_ready),
      .tx_tmr_arm_i      ('0),
      .tx_tmr_exp_valid_o(tx_tmr_exp_valid),
      .tx_tmr_exp_ready_i(1'b1),
      .tx_tmr_exp_o      (tx_tmr_exp)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Hold the PHC until the start search has sampled it (cycle 41). With a
  // free sample the mapper's products stall the solver near the first close.
  localparam int unsigned StartOffsetNs = 1 << 15;
  localparam int unsigned HoldCycles    = 56;

  logic       started_q = 1'b0;
  logic [5:0] hold_q = '0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    if (hold_q != 6'(HoldCycles)) begin
      hold_q <= hold_q + 6'd1;
    end
  end

  always_comb begin
    assume (rst_n_i == started_q);
    if (hold_q != 6'(HoldCycles)) begin
      assume (phc_offset_i == 17'(StartOffsetNs));
    end
  end

  // ===========================================================================
  // PHC steps
  // ===========================================================================

  logic [17:0] now_q;
  logic        step_back;
  logic        step_forward;

  assign step_back    = 18'(phc_offset_i) < now_q;
  assign step_forward = 18'(phc_offset_i) > now_q + 18'(PeriodNs);

  always_ff @(posedge clk_i) begin
    now_q <= 18'(phc_offset_i);
  end

  // ===========================================================================
  // Closes of each kind
  // ===========================================================================

  logic [1:0]               seen_q;
  logic [1:0][SecW+NsW-1:0] last_q;
  logic [1:0]               back_q;
  logic [1:0]               forward_q;
  logic                     taken;
  logic                     kind;
  logic [SecW+NsW-1:0]      slot_time;

  assign taken     = close_valid && close_ready_i;
  assign kind      = close.settled;
  assign slot_time = {rel_slot_sec(close.slot.sec), close.slot.ns};

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      seen_q    <= '0;
      back_q    <= '0;
      forward_q <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (taken && kind == 1'(k)) begin
          back_q[k]    <= 1'b0;
          forward_q[k] <= 1'b0;
        end else begin
          back_q[k]    <= back_q[k] || (started_q && step_back);
          forward_q[k] <= forward_q[k] || (started_q && step_forward);
        end
      end
      if (taken) begin
        seen_q[kind] <= 1'b1;
        last_q[kind] <= slot_time;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_n_i && taken && seen_q[kind]) begin
      a_close_order : assert (slot_time > last_q[kind]);
    end
  end

`ifdef BPDC_FV_MAP_CONTRACT
  // ===========================================================================
  // Slot mapper contract and invariants for the induction
  // ===========================================================================

  // The induction takes the slot mapper's answer as given. Every answer is a
  // well-formed slot of the configuration no later than the second after the
  // window's, and its slot time is its base plus its index times the period.
  // The trackers' stepping, the restart guard and the close handshake are
  // proved with it.
  localparam int unsigned OffsetRt = DeadlineNs;
  localparam int unsigned OffsetSt = HorizonNs;

  always_comb begin
    if (u_dut.map_valid) begin
      assume (u_dut.map_j < 8'(Rate));
      assume (u_dut.map_offset == {NsW'(32'(u_dut.map_j) * PeriodNs), FracW'(0)});
      assume (u_dut.map_base_ns < NsW'(NsPerSec));
      assume (u_dut.map_ns == u_dut.map_base_ns + NsW'(32'(u_dut.map_j) * PeriodNs));
      assume (rel_sec(u_dut.map_sec) <= SecW'(2));
    end
  end

  typedef struct packed {
    bpdc_sec_order_t sec;
    logic            ns_gt;
    logic            ns_eq;
    logic            frac_ge;
  } part_cmp_t;

  function automatic part_cmp_t compare_parts(input bpdc_phc_t now, input bpdc_phc_t limit);
    part_cmp_t c;
    c.sec     = bpdc_sec_order(now.sec, limit.sec);
    c.ns_gt   = now.ns > limit.ns;
    c.ns_eq   = now.ns == limit.ns;
    c.frac_ge = now.frac >= limit.frac;
    return c;
  endfunction

  bpdc_phc_t phc_q;

  always_ff @(posedge clk_i) begin
    phc_q <= phc;
  end

  localparam logic [3:0] TrkIdle     = 4'd0;
  localparam logic [3:0] TrkStepFrac = 4'd1;
  localparam logic [3:0] TrkStepNs   = 4'd2;
  localparam logic [3:0] TrkClose    = 4'd4;
  localparam logic [3:0] TrkNorm     = 4'd5;
  localparam logic [3:0] TrkJumpFrac = 4'd6;
  localparam logic [3:0] TrkJumpNs   = 4'd7;
  localparam logic [3:0] TrkReady    = 4'd12;

  logic [1:0][3:0]         trk_state;
  logic [1:0][SecW-1:0]    trk_sec;
  logic [1:0][NsW-1:0]     trk_base;
  logic [1:0][NsW-1:0]     trk_offset;
  logic [1:0][FracW-1:0]   trk_offset_frac;
  logic [1:0][7:0]         trk_slot;
  logic [1:0][8:0]         trk_slot_next;
  logic [1:0][NsW:0]       trk_base_next;
  logic [1:0]              trk_carry;
  logic [1:0][FracW-1:0]   trk_frac_sum;
  logic [1:0][NsW-1:0]     trk_slot_ns;
  logic [1:0][NsW:0]       trk_close_sum;
  bpdc_phc_t [1:0]         trk_close;
  logic [1:0][6:0]         trk_cmp;
  logic [1:0]              trk_due;
  logic [1:0][NsW-1:0]     trk_offset_ns;

  always_comb begin
    trk_state[0]       = u_dut.u_track_rt.state_q;
    trk_sec[0]         = u_dut.u_track_rt.sec_q;
    trk_base[0]        = u_dut.u_track_rt.base_ns_q;
    trk_offset[0]      = u_dut.u_track_rt.offset_ns_q;
    trk_offset_frac[0] = u_dut.u_track_rt.offset_frac_q;
    trk_slot[0]        = u_dut.u_track_rt.slot_q;
    trk_slot_next[0]   = u_dut.u_track_rt.slot_next_q;
    trk_base_next[0]   = u_dut.u_track_rt.base_next_q;
    trk_carry[0]       = u_dut.u_track_rt.frac_carry_q;
    trk_frac_sum[0]    = u_dut.u_track_rt.frac_sum_q;
    trk_slot_ns[0]     = u_dut.u_track_rt.slot_ns_q;
    trk_close_sum[0]   = u_dut.u_track_rt.close_sum_q;
    trk_close[0]       = u_dut.u_track_rt.close_q;
    trk_cmp[0]         = u_dut.u_track_rt.close_cmp_q;
    trk_due[0]         = u_dut.u_track_rt.due_o;
    trk_offset_ns[0]   = NsW'(OffsetRt);
    trk_state[1]       = u_dut.u_track_st.state_q;
    trk_sec[1]         = u_dut.u_track_st.sec_q;
    trk_base[1]        = u_dut.u_track_st.base_ns_q;
    trk_offset[1]      = u_dut.u_track_st.offset_ns_q;
    trk_offset_frac[1] = u_dut.u_track_st.offset_frac_q;
    trk_slot[1]        = u_dut.u_track_st.slot_q;
    trk_slot_next[1]   = u_dut.u_track_st.slot_next_q;
    trk_base_next[1]   = u_dut.u_track_st.base_next_q;
    trk_carry[1]       = u_dut.u_track_st.frac_carry_q;
    trk_frac_sum[1]    = u_dut.u_track_st.frac_sum_q;
    trk_slot_ns[1]     = u_dut.u_track_st.slot_ns_q;
    trk_close_sum[1]   = u_dut.u_track_st.close_sum_q;
    trk_close[1]       = u_dut.u_track_st.close_q;
    trk_cmp[1]         = u_dut.u_track_st.close_cmp_q;
    trk_due[1]         = u_dut.u_track_st.due_o;
    trk_offset_ns[1]   = NsW'(OffsetSt);
  end

  logic [1:0]                trk_ok;
  logic [1:0][SecW+NsW-1:0]  trk_pos;
  logic [1:0]                order_ok;
  logic [NsW:0]              found_ns;
  logic                      found_ok;
  logic                      search_ok;
  logic                      found_held;
  logic                      load_ok;
  logic                      guard_ok;
  logic                      forward_ok;
  logic                      pipe_ok;
  logic [24:0]               map_pipe;
  logic                      back_busy;

  assign map_pipe  = u_dut.u_map.valid_q;
  assign back_busy = u_dut.u_back.state_q != 3'd0;
  logic                      pending_ok;
  logic                      enable_ok;
  logic                      search_kind;

  assign found_ns    = {1'b0, u_dut.found_base_ns_q} + {1'b0, u_dut.found_offset_q[FracW+:NsW]};
  assign search_kind = (u_dut.search_q == 2'd2);

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      logic [NsW:0]  sum;
      bpdc_phc_t     norm;
      trk_pos[k] = {rel_sec(trk_sec[k]), NsW'(trk_base[k] + trk_offset[k])};
      sum        = {1'b0, trk_slot_ns[k]} + {1'b0, trk_offset_ns[k]};
      norm.frac  = '0;
      if (sum < (NsW + 1)'(NsPerSec)) begin
        norm.sec = trk_sec[k];
        norm.ns  = sum[NsW-1:0];
      end else begin
        norm.sec = trk_sec[k] + SecW'(1);
        norm.ns  = NsW'(sum - (NsW + 1)'(NsPerSec));
      end
      trk_ok[k] = 1'b1;
      if (trk_state[k] != TrkIdle) begin
        trk_ok[k] = trk_slot[k] < 8'(Rate)
                    && trk_offset[k] == NsW'(32'(trk_slot[k]) * PeriodNs)
                    && trk_offset_frac[k] == '0
                    && trk_base[k] < NsW'(NsPerSec)
                    && rel_sec(trk_sec[k]) <= SecW'(3);
        if (trk_state[k] inside {TrkStepFrac, TrkStepNs} && rel_sec(trk_sec[k]) > SecW'(2)) begin
          trk_ok[k] = 1'b0;
        end
        if (trk_state[k] == TrkStepNs
            && !(trk_slot_next[k] == {1'b0, trk_slot[k]} + 9'd1
                 && trk_base_next[k] == {1'b0, trk_base[k]} + (NsW + 1)'(BaseNs)
                 && !trk_carry[k] && trk_frac_sum[k] == '0)) begin
          trk_ok[k] = 1'b0;
        end
        if (trk_state[k] >= TrkClose && trk_slot_ns[k] != trk_base[k] + trk_offset[k]) begin
          trk_ok[k] = 1'b0;
        end
        if (trk_state[k] == TrkNorm && trk_close_sum[k] != sum) begin
          trk_ok[k] = 1'b0;
        end
        if (trk_state[k] >= TrkJumpFrac && trk_close[k] != norm) begin
          trk_ok[k] = 1'b0;
        end
        if (trk_state[k] >= TrkJumpNs && trk_cmp[k] != compare_parts(phc_q, trk_close[k])) begin
          trk_ok[k] = 1'b0;
        end
        if (trk_state[k] == TrkReady && trk_due[k] && rel_sec(trk_close[k].sec) > SecW'(2)) begin
          trk_ok[k] = 1'b0;
        end
      end
      order_ok[k] = !seen_q[k]
                    || (trk_state[k] != TrkIdle
                        && (trk_state[k] inside {TrkStepFrac, TrkStepNs} ? trk_pos[k] >= last_q[k]
                                                        : trk_pos[k] > last_q[k]));
    end

    found_ok = u_dut.found_j_q < 8'(Rate)
               && u_dut.found_offset_q == {NsW'(32'(u_dut.found_j_q) * PeriodNs), FracW'(0)}
               && u_dut.found_base_ns_q < NsW'(NsPerSec)
               && rel_sec(u_dut.found_sec_q) <= SecW'(2);

    search_ok = 1'b1;
    if (u_dut.req_state_q != 3'd0 || u_dut.load_pulse_q) begin
      if (u_dut.search_q == 2'd0) begin
        search_ok = seen_q == '0 && trk_state[0] == TrkIdle && trk_state[1] == TrkIdle
                    && !u_dut.close_pending_q;
      end else begin
        search_ok = trk_state[search_kind] == TrkReady && !u_dut.close_pending_q
                    && u_dut.search_q != 2'd3;
      end
    end
    found_held = !(u_dut.req_state_q inside {3'd3, 3'd4} || u_dut.load_pulse_q) || found_ok;
    load_ok    = !u_dut.load_pulse_q || u_dut.req_state_q == 3'd4;
    guard_ok   = !(u_dut.req_state_q == 3'd3 && u_dut.search_q != 2'd0)
                 || (u_dut.found_trk_order_q == bpdc_sec_order(u_dut.found_sec_q, trk_sec[search_kind])
                     && u_dut.found_trk_ns_lt_q == (found_ns < {1'b0, trk_slot_ns[search_kind]}));
    forward_ok = !(u_dut.load_pulse_q && u_dut.search_q != 2'd0)
                 || {rel_sec(u_dut.found_sec_q), found_ns[NsW-1:0]} >= trk_pos[search_kind];

    // One query at a time, from the back step through the mapper
    unique case (u_dut.req_state_q)
      3'd1: pipe_ok = map_pipe == '0 && (back_busy != u_dut.back_done);
      3'd2: pipe_ok = map_pipe != '0 && (map_pipe & (map_pipe - 25'd1)) == '0 && !back_busy
                      && !u_dut.back_done;
      3'd0, 3'd3, 3'd4: pipe_ok = map_pipe == '0 && !back_busy && !u_dut.back_done;
      default: pipe_ok = 1'b0;
    endcase

    pending_ok = !u_dut.close_pending_q
                 || (trk_state[u_dut.close_settled_q] == TrkReady
                     && u_dut.close_o.settled == u_dut.close_settled_q
                     && u_dut.close_o.slot.sec == trk_sec[u_dut.close_settled_q][31:0]
                     && u_dut.close_o.slot.ns == trk_slot_ns[u_dut.close_settled_q]
                     && rel_sec(trk_sec[u_dut.close_settled_q]) <= SecW'(2));

    enable_ok = (seen_q == '0 && trk_state[0] == TrkIdle && trk_state[1] == TrkIdle
                 && !u_dut.close_pending_q)
                || (u_dut.enabled_q && u_dut.u_map.derive_done_q && !u_dut.u_map.cfg_changed);
    if (u_dut.u_map.derive_done_q && u_dut.u_map.cfg_changed) begin
      enable_ok = 1'b0;
    end
  end

  always_comb begin
    if (rst_n_i) begin
      h_rt_track : assert (trk_ok[0]);
      h_st_track : assert (trk_ok[1]);
      h_rt_order : assert (order_ok[0]);
      h_st_order : assert (order_ok[1]);
      h_search : assert (search_ok);
      h_found : assert (found_held);
      h_load : assert (load_ok);
      h_guard : assert (guard_ok);
      h_forward : assert (forward_ok);
      h_map_pipe : assert (pipe_ok);
      h_pending : assert (pending_ok);
      h_enable : assert (enable_ok);
    end
  end
`endif

  // The bounded proof is empty unless a second close of each kind, after a
  // backward and a forward PHC step, fits in its depth
  always_comb begin
    if (rst_n_i) begin
      c_rt_back    : cover (taken && !kind && seen_q[0] && back_q[0]);
      c_rt_forward : cover (taken && !kind && seen_q[0] && forward_q[0]);
      c_st_back    : cover (taken && kind && seen_q[1] && back_q[1]);
      c_st_forward : cover (taken && kind && seen_q[1] && forward_q[1]);
    end
  end

endmodule
