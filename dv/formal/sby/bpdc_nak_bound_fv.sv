// =============================================================================
// bpdc_nak_bound_fv.sv : NAK bound proof wrapper, receive transport
// =============================================================================

module bpdc_nak_bound_fv
  import bpdc_pkg::*;
  import bpdc_rxt_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 4,
    parameter int unsigned WINDOW      = 8
) (
    input logic                               clk_i,
    input logic                               rst_n_i,
    input logic             [NUM_STREAMS-1:0] stream_en_i,
    input logic                               stream_reset_valid_i,
    input logic             [    StreamW-1:0] stream_reset_i,
    input logic                               rxd_valid_i,
    input bpdc_rx_pkt_t                       rxd_pkt_i,
    input logic                               resv_ok_i,
    input logic                               tmr_arm_ready_i,
    input logic                               tmr_exp_valid_i,
    input bpdc_tmr_exp_t                      tmr_exp_i,
    input logic                               ctl_ready_i,
    // The watched stream, held for the whole trace, and the start of the watch
    input logic             [    StreamW-1:0] watch_stream_i,
    input logic                               watch_start_i
);

  // ===========================================================================
  // Bound
  // ===========================================================================

  // Counted cycles: from an expiry offered to its stage 4, from one build
  // issued to the next, and from a build issued to its handshake. NAKs are
  // built before acks, so only the NAK queue lies ahead.
  localparam int unsigned Requests  = NUM_STREAMS;
  localparam int unsigned TakeMax   = 5;
  localparam int unsigned BuildMax  = 10;
  localparam int unsigned PopMax    = BuildMax + 2;
  localparam int unsigned Bound     = TakeMax + Requests * PopMax + BuildMax;
  localparam int unsigned WaitW     = $clog2(Bound + 2);
  localparam int unsigned AgeW      = 5;
  localparam int unsigned StreamIdW = $clog2(NUM_STREAMS);

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  bpdc_cfg_tmr_t         cfg_tmr;
  bpdc_cfg_epoch_t       cfg_epoch;

  // Timer delays only reach the timer wheel, which the environment below
  // stands for. Two NAKs without progress give up, so give-up is reached.
  always_comb begin
    cfg_tmr                 = '0;
    cfg_tmr.tick_div        = 16'd16;
    cfg_tmr.ack_delay       = TimerDelayW'(1);
    cfg_tmr.nak_delay       = TimerDelayW'(1);
    cfg_tmr.nak_backoff_max = TimerDelayW'(4);
    cfg_tmr.giveup          = 8'd2;
    cfg_tmr.arrival_allow   = TimerDelayW'(1);
    cfg_epoch               = '{epoch_valid: 1'b1, epoch: 32'd7};
  end

  logic [NUM_STREAMS-1:0] stream_tx_phase;
  logic                   clear_en;
  logic [TimerDelayW-1:0] slot_ticks;

  assign stream_tx_phase = '0;
  assign clear_en        = 1'b1;
  assign slot_ticks      = TimerDelayW'(1);

`include "bpdc_rx_transport_inst.svh"

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic               started_q = 1'b0;
  logic [StreamW-1:0] watch_stream_q;
  logic               exp_hold_q;
  bpdc_tmr_exp_t      exp_held_q;

  always_ff @(posedge clk_i) begin
    started_q      <= 1'b1;
    watch_stream_q <= watch_stream_i;
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      exp_hold_q <= 1'b0;
    end else begin
      exp_hold_q <= tmr_exp_valid_i && !tmr_exp_ready;
      exp_held_q <= tmr_exp_i;
    end
  end

  always_comb begin
    // One reset at the start, stream numbers inside the build
    assume (rst_n_i == started_q);
    assume (watch_stream_i < StreamW'(NUM_STREAMS));
    if (started_q) begin
      assume (watch_stream_i == watch_stream_q);
    end
    if (stream_reset_valid_i) begin
      assume (stream_reset_i < StreamW'(NUM_STREAMS));
    end

    // Data packets only, for streams of the build. The peer address steers
    // nothing, so it is tied to keep the state small.
    if (rxd_valid_i) begin
      assume (rxd_pkt_i.hdr.stream < 16'(NUM_STREAMS));
      assume (rxd_pkt_i.hdr.ptype == PTYPE_DATA);
      assume (rxd_pkt_i.peer == '0);
    end

    // The timer wheel sends receive kinds only, and holds an expiry on its
    // port until it is taken
    if (exp_hold_q) begin
      assume (tmr_exp_valid_i && tmr_exp_i == exp_held_q);
    end
    if (tmr_exp_valid_i) begin
      assume (tmr_exp_i.kind != TMR_RETX);
      assume (tmr_exp_i.id < TimerIdW'(NUM_STREAMS));
    end
  end

  // ===========================================================================
  // Pipeline and builder as the proof sees them
  // ===========================================================================

  localparam int unsigned PosW = $clog2(Requests + 1);

  logic                 busy;
  logic                 pop;
  logic                 pop_nak;
  logic [PosW:0]        queued;
  logic [PosW:0]        acks_queued;
  logic                 scan;
  logic                 built;
  logic [        2:0]   found;
  logic [        3:0]   stage_build;
  logic [        3:0]   stage_exp;
  logic                 sent;

  assign busy      = u_dut.build_busy_q;
  assign pop       = u_dut.sel_build;
  assign pop_nak   = u_dut.nak_req_pop;
  assign queued      = (PosW + 1)'(u_dut.u_nak_req_fifo.count_q);
  assign acks_queued = (PosW + 1)'(u_dut.u_ack_req_fifo.count_q);
  assign scan      = u_dut.u_ctl_build.scan_q;
  assign built     = u_dut.u_ctl_build.valid_q;
  assign found     = 3'(u_dut.u_ctl_build.found_q);
  assign sent      = ctl_valid && ctl_ready_i;

  assign stage_build = {
    u_dut.s4_valid_q && u_dut.s4_op_q.kind == OP_BUILD,
    u_dut.s3_valid_q && u_dut.s3_op_q.kind == OP_BUILD,
    u_dut.s2_valid_q && u_dut.s2_op_q.kind == OP_BUILD,
    u_dut.s1_valid_q && u_dut.s1_op_q.kind == OP_BUILD
  };
  assign stage_exp = {
    u_dut.s4_valid_q && u_dut.s4_op_q.kind == OP_EXP && u_dut.s4_op_q.stream == watch_stream_i,
    u_dut.s3_valid_q && u_dut.s3_op_q.kind == OP_EXP && u_dut.s3_op_q.stream == watch_stream_i,
    u_dut.s2_valid_q && u_dut.s2_op_q.kind == OP_EXP && u_dut.s2_op_q.stream == watch_stream_i,
    u_dut.s1_valid_q && u_dut.s1_op_q.kind == OP_EXP && u_dut.s1_op_q.stream == watch_stream_i
  };

  // Counted age of the build in flight. Cycles in which the transmit path
  // holds back a finished control packet do not count.
  logic [AgeW-1:0] build_age_q;
  logic            refused;

  assign refused = ctl_valid && !ctl_ready_i;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      build_age_q <= '0;
    end else if (pop) begin
      build_age_q <= AgeW'(1);
    end else if (busy && !refused && build_age_q != '1) begin
      build_age_q <= build_age_q + AgeW'(1);
    end
  end

  // ===========================================================================
  // Watched NAK
  // ===========================================================================

  // The watch follows one NAK or arrival expiry of the watched stream from
  // the cycle it is offered. When stage 4 queues a NAK for it, the watch
  // follows the request through the queue and its build to the handshake
  // on the control port. An expiry that finds a NAK already queued is
  // served by that one, which an earlier watch covers.
  //
  // Only cycles in which the watched request can move count. Cycles in which
  // the pipeline takes a stream reset, another expiry or a data packet first,
  // the stream to be built is still in stages 1 to 3, the timer arm queues
  // are full, or the transmit path holds back a control packet, do not.
  typedef enum logic [2:0] {
    W_IDLE    = 3'd0,
    W_OFFERED = 3'd1,
    W_TAKEN   = 3'd2,
    W_QUEUED  = 3'd3,
    W_BUILD   = 3'd4
  } watch_e;

  watch_e            phase_q;
  logic [WaitW-1:0]  wait_q;
  logic [      2:0]  take_age_q;
  logic [ PosW-1:0]  ahead_q;
  logic [ PosW-1:0]  pops_q;
  logic [AgeW-1:0]   since_pop_q;
  logic              due;
  logic              queue_own;
  logic              counted;

  assign due = tmr_exp_valid_i && StreamW'(tmr_exp_i.id) == watch_stream_i
               && (tmr_exp_i.kind == TMR_NAK || tmr_exp_i.kind == TMR_ARRIVAL);
  assign queue_own = u_dut.nak_req_push && u_dut.s4_op_q.stream == watch_stream_i;

  always_comb begin
    unique case (phase_q)
      W_OFFERED: counted = tmr_exp_ready;
      W_TAKEN:   counted = 1'b1;
      W_QUEUED:  counted = busy ? !refused : pop;
      W_BUILD:   counted = !refused;
      default:   counted = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      phase_q     <= W_IDLE;
      wait_q      <= '0;
      take_age_q  <= '0;
      ahead_q     <= '0;
      pops_q      <= '0;
      since_pop_q <= '0;
    end else begin
      if (counted && wait_q != '1) begin
        wait_q <= wait_q + WaitW'(1);
      end
      if (take_age_q != '1) begin
        take_age_q <= take_age_q + 3'd1;
      end
      if (counted && since_pop_q != '1) begin
        since_pop_q <= since_pop_q + AgeW'(1);
      end
      unique case (phase_q)
        W_IDLE: begin
          wait_q     <= WaitW'(tmr_exp_ready);
          take_age_q <= 3'd1;
          if (watch_start_i && due) begin
            phase_q <= tmr_exp_ready ? W_TAKEN : W_OFFERED;
          end
        end
        W_OFFERED: begin
          take_age_q <= 3'd1;
          if (tmr_exp_ready) begin
            phase_q <= W_TAKEN;
          end
        end
        W_TAKEN: begin
          if (take_age_q == 3'd4) begin
            if (queue_own) begin
              phase_q     <= W_QUEUED;
              ahead_q     <= PosW'(queued) - PosW'(pop_nak);
              pops_q      <= '0;
              since_pop_q <= '0;
            end else begin
              phase_q <= W_IDLE;
            end
          end
        end
        W_QUEUED: begin
          if (pop_nak) begin
            pops_q      <= pops_q + PosW'(1);
            since_pop_q <= '0;
            if (ahead_q == '0) begin
              phase_q <= W_BUILD;
            end else begin
              ahead_q <= ahead_q - PosW'(1);
            end
          end
        end
        W_BUILD: begin
          if (sent || (stage_build[3] && !u_dut.s4_send_q)) begin
            phase_q <= W_IDLE;
          end
        end
        default: phase_q <= W_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // The bound, in counted cycles from the expiry offered to the handshake
  always_comb begin
    if (rst_n_i) begin
      a_nak_bound : assert (phase_q == W_IDLE || wait_q <= WaitW'(Bound));
    end
  end

  // Steps of the bound, proved with the invariants below by induction
  always_comb begin
    if (rst_n_i) begin
      a_build : assert (!busy || build_age_q <= AgeW'(BuildMax));
      h_queue_depth : assert (queued <= (PosW + 1)'(Requests)
                              && acks_queued <= (PosW + 1)'(Requests));
      h_found : assert (found <= 3'(NumRanges));
      h_one_build : assert ($countones({stage_build, scan, built}) <= 1);
      h_busy : assert (busy == ({stage_build, scan, built} != '0));
      h_stage_age : assert (stage_build == '0
                            || stage_build == 4'(1 << (32'(build_age_q) - 1)));
      h_scan_age : assert (!scan || build_age_q == AgeW'(5) + AgeW'(found));
      h_built_age : assert (!built || build_age_q <= AgeW'(BuildMax));
      h_taken : assert (phase_q != W_TAKEN
                        || (take_age_q >= 3'd1 && take_age_q <= 3'd4
                            && stage_exp[take_age_q-1]));
      h_take_wait : assert (phase_q != W_TAKEN || wait_q == WaitW'(take_age_q));
      h_offered_wait : assert (phase_q != W_OFFERED || wait_q == '0);
      h_offered : assert (phase_q != W_OFFERED
                          || (exp_hold_q && StreamW'(exp_held_q.id) == watch_stream_i
                              && exp_held_q.kind inside {TMR_NAK, TMR_ARRIVAL}));
      h_ahead : assert (phase_q != W_QUEUED || (PosW + 1)'(ahead_q) < queued);
      h_pops : assert (phase_q != W_QUEUED || 32'(pops_q) + 32'(ahead_q) < Requests);
      h_build_pops : assert (phase_q != W_BUILD || (32'(pops_q) <= Requests && pops_q != '0));
      h_queued_busy : assert (phase_q != W_QUEUED || !busy || since_pop_q <= build_age_q);
      h_queued_idle : assert (phase_q != W_QUEUED || busy || 32'(since_pop_q) <= BuildMax + 1);
      h_queued_wait : assert (phase_q != W_QUEUED
                              || 32'(wait_q) <= TakeMax + 32'(pops_q) * PopMax
                                                + 32'(since_pop_q));
      h_build_busy : assert (phase_q != W_BUILD || (busy && since_pop_q <= build_age_q));
      h_build_wait : assert (phase_q != W_BUILD
                             || 32'(wait_q) <= TakeMax + 32'(pops_q) * PopMax
                                               + 32'(since_pop_q));
    end
  end

  // Each queued request, or build in flight, matches a pending bit in the
  // state RAM, and every copy of a stream's state in the pipeline agrees
  // with the RAM on those bits. This is the rule that keeps the request queue
  // from overflowing.
  localparam int unsigned RamW   = $bits(bpdc_rxt_state_t) - MaxWindow + WINDOW;
  localparam int unsigned Slots  = Requests;
  localparam int unsigned SlotW  = $clog2(Slots);

  function automatic bpdc_rxt_state_t unpack(input logic [RamW-1:0] word);
    bpdc_rxt_state_t state;
    state        = {word[RamW-1:WINDOW], MaxWindow'(0)};
    state.bitmap = MaxWindow'(word[WINDOW-1:0]);
    return state;
  endfunction

  function automatic logic [1:0] pend_of(input bpdc_rxt_state_t state);
    return {state.nak_pend, state.ack_pend};
  endfunction

  bpdc_rxt_state_t [NUM_STREAMS-1:0]      ram_state;
  logic [NUM_STREAMS-1:0][1:0]            ram_pend;
  logic [NUM_STREAMS-1:0][1:0][PosW:0]    fifo_count;
  logic [NUM_STREAMS-1:0][1:0]            in_build;
  logic [1:0][Slots-1:0]                  occupied;
  logic [1:0][Slots-1:0][StreamW-1:0]     slot;
  logic [1:0][SlotW-1:0]                  read_addr;
  logic [1:0][SlotW-1:0]                  write_addr;
  logic [1:0][PosW:0]                     kind_queued;
  logic                                   slots_in_range;
  logic                                   spacing;
  logic                                   s1_agrees;
  logic                                   s2_agrees;
  logic                                   s3_agrees;
  logic                                   s4_agrees;
  logic                                   wb_agrees;
  logic [1:0]                             s4_set;
  logic [1:0]                             s4_clear;
  bpdc_rxt_state_t                        s1_read;
  logic                                   init_clean;

  // Index 1 is the NAK queue, 0 the ack queue
  assign read_addr   = {u_dut.u_nak_req_fifo.g_flops.rd_addr_q,
                        u_dut.u_ack_req_fifo.g_flops.rd_addr_q};
  assign write_addr  = {u_dut.u_nak_req_fifo.wr_addr_q, u_dut.u_ack_req_fifo.wr_addr_q};
  assign kind_queued = {queued, acks_queued};

  // Stream resets wait in a queue of four, whose entries are in range
  logic       resets_in_range;
  logic [2:0] reset_count;
  logic [1:0] reset_read;

  assign reset_count = 3'(u_dut.u_reset_fifo.count_q);
  assign reset_read  = u_dut.u_reset_fifo.g_flops.rd_addr_q;

  always_comb begin
    resets_in_range = 1'b1;
    for (int j = 0; j < 4; j++) begin
      if (32'(2'(j - 32'(reset_read))) < 32'(reset_count)
          && 32'(u_dut.u_reset_fifo.g_flops.mem_q[j]) >= NUM_STREAMS) begin
        resets_in_range = 1'b0;
      end
    end
  end

  always_comb begin
    for (int j = 0; j < Slots; j++) begin
      slot[1][j] = u_dut.u_nak_req_fifo.g_flops.mem_q[j];
      slot[0][j] = u_dut.u_ack_req_fifo.g_flops.mem_q[j];
      for (int k = 0; k < 2; k++) begin
        occupied[k][j] = 32'(SlotW'(j - 32'(read_addr[k]))) < 32'(kind_queued[k]);
      end
    end
    slots_in_range = 1'b1;
    for (int k = 0; k < 2; k++) begin
      for (int j = 0; j < Slots; j++) begin
        if (occupied[k][j] && 32'(slot[k][j]) >= NUM_STREAMS) begin
          slots_in_range = 1'b0;
        end
      end
    end
    for (int st = 0; st < NUM_STREAMS; st++) begin
      ram_state[st] = unpack(u_dut.u_state_ram.mem_q[st]);
      ram_pend[st]  = pend_of(ram_state[st]);
      for (int k = 0; k < 2; k++) begin
        fifo_count[st][k] = '0;
        for (int j = 0; j < Slots; j++) begin
          if (occupied[k][j] && slot[k][j] == StreamW'(st)) begin
            fifo_count[st][k] = fifo_count[st][k] + (PosW + 1)'(1);
          end
        end
        in_build[st][k] = 1'b0;
      end
    end
    if (u_dut.s1_valid_q && u_dut.s1_op_q.kind == OP_BUILD && 32'(u_dut.s1_op_q.stream) < NUM_STREAMS)
      in_build[u_dut.s1_op_q.stream][u_dut.s1_op_q.tmr == TMR_NAK] = 1'b1;
    if (u_dut.s2_valid_q && u_dut.s2_op_q.kind == OP_BUILD && 32'(u_dut.s2_op_q.stream) < NUM_STREAMS)
      in_build[u_dut.s2_op_q.stream][u_dut.s2_op_q.tmr == TMR_NAK] = 1'b1;
    if (u_dut.s3_valid_q && u_dut.s3_op_q.kind == OP_BUILD && 32'(u_dut.s3_op_q.stream) < NUM_STREAMS)
      in_build[u_dut.s3_op_q.stream][u_dut.s3_op_q.tmr == TMR_NAK] = 1'b1;
    if (u_dut.s4_valid_q && u_dut.s4_op_q.kind == OP_BUILD && 32'(u_dut.s4_op_q.stream) < NUM_STREAMS)
      in_build[u_dut.s4_op_q.stream][u_dut.s4_op_q.tmr == TMR_NAK] = 1'b1;
  end

  always_comb begin
    spacing = 1'b1;
    if (u_dut.s1_valid_q && u_dut.s2_valid_q && u_dut.s1_op_q.stream == u_dut.s2_op_q.stream)
      spacing = 1'b0;
    if (u_dut.s1_valid_q && u_dut.s3_valid_q && u_dut.s1_op_q.stream == u_dut.s3_op_q.stream)
      spacing = 1'b0;
    if (u_dut.s1_valid_q && u_dut.s4_valid_q && u_dut.s1_op_q.stream == u_dut.s4_op_q.stream)
      spacing = 1'b0;
    if (u_dut.s2_valid_q && u_dut.s3_valid_q && u_dut.s2_op_q.stream == u_dut.s3_op_q.stream)
      spacing = 1'b0;
    if (u_dut.s2_valid_q && u_dut.s4_valid_q && u_dut.s2_op_q.stream == u_dut.s4_op_q.stream)
      spacing = 1'b0;
    if (u_dut.s3_valid_q && u_dut.s4_valid_q && u_dut.s3_op_q.stream == u_dut.s4_op_q.stream)
      spacing = 1'b0;
  end

  assign s1_read   = (u_dut.wb_valid_q && u_dut.wb_stream_q == u_dut.s1_op_q.stream) ?
                     u_dut.wb_state_q : unpack(u_dut.ram_rdata);
  assign s1_agrees = !u_dut.s1_valid_q
                     || (32'(u_dut.s1_op_q.stream) < NUM_STREAMS
                         && pend_of(s1_read) == ram_pend[u_dut.s1_op_q.stream[StreamIdW-1:0]]);
  assign s2_agrees = !u_dut.s2_valid_q
                     || (32'(u_dut.s2_op_q.stream) < NUM_STREAMS
                         && pend_of(u_dut.s2_state_q)
                            == ram_pend[u_dut.s2_op_q.stream[StreamIdW-1:0]]);
  assign s3_agrees = !u_dut.s3_valid_q
                     || (32'(u_dut.s3_op_q.stream) < NUM_STREAMS
                         && pend_of(u_dut.s3_state_q)
                            == ram_pend[u_dut.s3_op_q.stream[StreamIdW-1:0]]);
  assign wb_agrees = !u_dut.wb_valid_q
                     || (32'(u_dut.wb_stream_q) < NUM_STREAMS
                         && pend_of(u_dut.wb_state_q)
                            == ram_pend[u_dut.wb_stream_q[StreamIdW-1:0]]);

  // Stage 4 sets the bit it requests and clears the bit it builds
  always_comb begin
    s4_set   = '0;
    s4_clear = '0;
    if (u_dut.s4_req_q) begin
      s4_set[u_dut.s4_req_nak_q] = 1'b1;
    end
    if (u_dut.s4_op_q.kind == OP_BUILD) begin
      s4_clear[u_dut.s4_op_q.tmr == TMR_NAK] = 1'b1;
    end
  end

  assign s4_agrees = !u_dut.s4_valid_q
                     || (32'(u_dut.s4_op_q.stream) < NUM_STREAMS
                         && pend_of(u_dut.s4_old_q)
                            == ram_pend[u_dut.s4_op_q.stream[StreamIdW-1:0]]
                         && (s4_set & pend_of(u_dut.s4_old_q)) == '0
                         && (!u_dut.s4_req_q || (u_dut.s4_op_q.kind == OP_EXP && u_dut.s4_we_q))
                         && (u_dut.s4_op_q.kind != OP_BUILD
                             || (u_dut.s4_op_q.tmr inside {TMR_ACK, TMR_NAK} && u_dut.s4_we_q))
                         && (!u_dut.s4_we_q || u_dut.s4_op_q.kind != OP_PKT || !u_dut.s4_req_q)
                         && (!u_dut.s4_we_q
                             || pend_of(u_dut.s4_new_q)
                                == ((pend_of(u_dut.s4_old_q) & ~s4_clear) | s4_set)));

  always_comb begin
    init_clean = !u_dut.s1_valid_q && !u_dut.s2_valid_q && !u_dut.s3_valid_q
                 && !u_dut.s4_valid_q && queued == '0 && acks_queued == '0 && !busy
                 && !u_dut.wb_valid_q;
    for (int st = 0; st < NUM_STREAMS; st++) begin
      if (32'(st) < 32'(u_dut.init_addr_q) && ram_pend[st] != '0) begin
        init_clean = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n_i) begin
      h_init : assert (!u_dut.init_q || init_clean);
      h_slots : assert (slots_in_range);
      h_resets : assert (reset_count <= 3'd4 && resets_in_range
                         && u_dut.u_reset_fifo.wr_addr_q == 2'(32'(reset_read) + 32'(reset_count)));
      h_fifo_tail : assert (write_addr[1] == SlotW'(32'(read_addr[1]) + 32'(queued))
                            && write_addr[0] == SlotW'(32'(read_addr[0]) + 32'(acks_queued)));
      h_spacing : assert (spacing);
      h_s1 : assert (u_dut.init_q || s1_agrees);
      h_s2 : assert (u_dut.init_q || s2_agrees);
      h_s3 : assert (u_dut.init_q || s3_agrees);
      h_s4 : assert (u_dut.init_q || s4_agrees);
      h_wb : assert (u_dut.init_q || wb_agrees);
      h_stage_kinds : assert (
          (!u_dut.s1_valid_q || u_dut.s1_op_q.kind != OP_BUILD || u_dut.s1_op_q.tmr inside {TMR_ACK, TMR_NAK})
          && (!u_dut.s2_valid_q || u_dut.s2_op_q.kind != OP_BUILD || u_dut.s2_op_q.tmr inside {TMR_ACK, TMR_NAK})
          && (!u_dut.s3_valid_q || u_dut.s3_op_q.kind != OP_BUILD || u_dut.s3_op_q.tmr inside {TMR_ACK, TMR_NAK}));
    end
  end

  for (genvar st = 0; st < NUM_STREAMS; st++) begin : g_pend
    for (genvar k = 0; k < 2; k++) begin : g_kind
      always_comb begin
        if (rst_n_i) begin
          h_pending : assert (u_dut.init_q
                              || fifo_count[st][k] + (PosW + 1)'(in_build[st][k])
                                 == (PosW + 1)'(ram_pend[st][k]));
        end
      end
    end
  end

  always_comb begin
    if (rst_n_i) begin
      c_nak_handed : cover (phase_q == W_BUILD && sent);
      c_nak_queued_late : cover (phase_q == W_QUEUED && pop && ahead_q == '0 && pops_q >= 2);
    end
  end

endmodule
