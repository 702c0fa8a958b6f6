// =============================================================================
// bpdc_aligner_table.sv : slot table, presence bitmaps and anchors
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_aligner_table
  import bpdc_pkg::*;
#(
    parameter  int unsigned NUM_STREAMS = 512,
    localparam int unsigned StreamIdW   = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1
) (
    input  logic                               clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             [NUM_STREAMS-1:0] stream_en_i,
    input  logic                               active_i,
    input  logic                               ring_init_i,
    input  logic             [           15:0] ring_init_number_i,
    input  logic                               arr_valid_i,
    output logic                               arr_ready_o,
    input  logic             [  StreamIdW-1:0] arr_stream_i,
    input  logic             [    RecordW-1:0] arr_index_i,
    input  logic             [           15:0] arr_number_i,
    input  logic                               arr_offnom_i,
    input  logic                               arr_future_i,
    input  logic                               arr_past_i,
    input  logic                               anc_valid_i,
    output logic                               anc_ready_o,
    input  bpdc_anchor_upd_t                   anc_i,
    input  logic                               walk_valid_i,
    output logic                               walk_ready_o,
    input  logic                               walk_settled_i,
    input  logic             [           15:0] walk_number_i,
    input  bpdc_slot_t                         walk_slot_i,
    input  logic                               ref_space_i,
    output logic                               ref_push_o,
    output logic             [            3:0] ref_valid_o,
    output bpdc_ref_op_t     [            3:0] ref_ops_o,
    output logic signed      [            3:0] hold_change_o,
    input  logic                               job_space_i,
    output logic                               job_push_o,
    output bpdc_job_t                          job_o,
    output logic             [     NumCnt-1:0] cnt_o,
    output logic             [NUM_STREAMS-1:0] has_entries_o,
    output logic             [NUM_STREAMS-1:0] has_anchor_o,
    output logic                               busy_o
);

  // ===========================================================================
  // Types
  // ===========================================================================

  localparam int unsigned EntryAddrW = RingW + StreamIdW;

  typedef enum logic [1:0] {
    OP_ARRIVAL = 2'd0,
    OP_STEP    = 2'd1,
    OP_DONE    = 2'd2
  } op_kind_e;

  typedef enum logic [1:0] {
    WALK_NORMAL = 2'd0,
    WALK_STALE  = 2'd1,
    WALK_SKIP   = 2'd2
  } walk_mode_e;

  typedef enum logic [1:0] {
    PLACE_ON_TIME = 2'd0,
    PLACE_LATE    = 2'd1,
    DROP_FUTURE   = 2'd2,
    DROP_PAST     = 2'd3
  } placement_e;

  typedef struct packed {
    logic [RecordW-1:0] index;
    logic               late;
    logic               offnom;
  } entry_t;

  typedef struct packed {
    logic               valid;
    logic [RecordW-1:0] index;
  } anchor_t;

  typedef struct packed {
    anchor_t settled;
    anchor_t rt;
  } anchors_t;

  typedef struct packed {
    op_kind_e             kind;
    logic [StreamIdW-1:0] stream;
    logic [RingW-1:0]     pos;
    // arrival
    logic [RecordW-1:0]   index;
    logic                 offnom;
    logic                 drain;
    placement_e           placement;
    // walk step
    logic                 job;
    logic                 first;
    logic                 last;
    // completion
    logic                 settled;
    logic                 present;
    logic                 clean;
  } op_t;

  // ===========================================================================
  // Ring state
  // ===========================================================================

  logic [         15:0] tag_q        [RingSlots];
  logic [RingSlots-1:0] rt_done_q;
  logic [RingSlots-1:0] stale_q;
  logic [RingSlots-1:0] used_q;
  logic                 ring_valid_q;

  // Serial compare on the 16-bit slot number: a is after b
  function automatic logic number_after(input logic [15:0] a, input logic [15:0] b);
    logic [15:0] diff;
    diff = a - b;
    return (diff != '0) && !diff[15];
  endfunction

  // ===========================================================================
  // Walk control
  // ===========================================================================

  typedef enum logic [1:0] {
    WCTL_IDLE  = 2'd0,
    WCTL_DRAIN = 2'd1,
    WCTL_WALK  = 2'd2
  } walk_ctl_e;

  walk_ctl_e                              wctl_q;
  logic                                   walk_settled_q;
  logic       [                     15:0] walk_number_q;
  bpdc_slot_t                             walk_slot_q;
  walk_mode_e                             walk_mode_q;
  logic                                   walk_rt_done_q;
  logic       [                RingW-1:0] walk_pos_q;
  logic                                   walk_start;
  walk_mode_e                             start_mode;
  logic       [                RingW-1:0] start_pos;
  logic                                   walk_busy;
  logic                                   step_valid;
  logic                                   step_ready;
  logic       [            StreamIdW-1:0] step_stream;
  logic                                   step_job;
  logic                                   step_first;
  logic                                   step_last;
  logic       [$clog2(NUM_STREAMS+1)-1:0] walk_jobs;
  logic       [          NUM_STREAMS-1:0] visit_mask;
  logic       [          NUM_STREAMS-1:0] job_mask;
  logic                                   t1_valid_q;
  op_t                                    t1_q;
  logic                                   walk_finish;

  assign start_pos    = walk_number_q[RingW-1:0];
  assign walk_ready_o = (wctl_q == WCTL_IDLE);

  always_comb begin
    start_mode = WALK_NORMAL;
    if (stale_q[start_pos] || tag_q[start_pos] != walk_number_q) begin
      start_mode = (!stale_q[start_pos] && number_after(tag_q[start_pos], walk_number_q)) ?
          WALK_SKIP : WALK_STALE;
    end
  end

  // One idle cycle lets the last table write land before the masks are taken
  assign walk_start = (wctl_q == WCTL_DRAIN) && !t1_valid_q;

  always_comb begin
    job_mask = stream_en_i;
    if (walk_settled_q) begin
      visit_mask = has_entries_o | (~stream_en_i & has_anchor_o);
    end else begin
      visit_mask = stream_en_i | has_entries_o | has_anchor_o;
    end
    if (start_mode == WALK_SKIP) begin
      visit_mask = '0;
    end
  end

  bpdc_aligner_walk #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_walk (
      .clk_i           (clk_i),
      .rst_n_i         (rst_n_i),
      .start_i         (walk_start),
      .visit_mask_i    (visit_mask),
      .job_mask_i      (job_mask),
      .busy_o          (walk_busy),
      .step_valid_o    (step_valid),
      .step_ready_i    (step_ready),
      .step_stream_o   (step_stream),
      .step_job_o      (step_job),
      .step_first_job_o(step_first),
      .step_last_job_o (step_last),
      .jobs_o          (walk_jobs)
  );

  // The walk ends once the walker is empty and its last step has left T1
  assign walk_finish = (wctl_q == WCTL_WALK) && !walk_busy && !(t1_valid_q && t1_q.kind == OP_STEP);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      wctl_q         <= WCTL_IDLE;
      walk_settled_q <= 1'b0;
      walk_number_q  <= '0;
      walk_mode_q    <= WALK_NORMAL;
      walk_rt_done_q <= 1'b0;
      walk_pos_q     <= '0;
    end else begin
      unique case (wctl_q)
        WCTL_IDLE: begin
          if (walk_valid_i) begin
            wctl_q         <= WCTL_DRAIN;
            walk_settled_q <= walk_settled_i;
            walk_number_q  <= walk_number_i;
          end
        end
        WCTL_DRAIN: begin
          if (walk_start) begin
            wctl_q         <= WCTL_WALK;
            walk_mode_q    <= start_mode;
            walk_rt_done_q <= rt_done_q[start_pos];
            walk_pos_q     <= start_pos;
          end
        end
        WCTL_WALK: if (walk_finish) wctl_q <= WCTL_IDLE;
        default:   wctl_q <= WCTL_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (wctl_q == WCTL_IDLE && walk_valid_i) begin
      walk_slot_q <= walk_slot_i;
    end
  end

  // ===========================================================================
  // Ring state updates
  // ===========================================================================

  logic             arrival_place;
  logic [RingW-1:0] arrival_pos;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      for (int p = 0; p < RingSlots; p++) begin
        tag_q[p] <= '0;
      end
      rt_done_q    <= '0;
      stale_q      <= '0;
      used_q       <= '0;
      ring_valid_q <= 1'b0;
    end else begin
      if (!active_i && !ring_init_i) begin
        ring_valid_q <= 1'b0;
      end else if (ring_init_i) begin
        // Positions that still hold records from before keep their tag and
        // are released by their first close
        ring_valid_q <= 1'b1;
        for (int p = 0; p < RingSlots; p++) begin
          if (used_q[p]) begin
            stale_q[p] <= 1'b1;
          end else begin
            tag_q[p] <= {
              ring_init_number_i[15:RingW] + ((p < 32'(ring_init_number_i[RingW-1:0]))
                             ? 11'd1 : 11'd0),
              RingW'(p)
            };
            rt_done_q[p] <= 1'b0;
            stale_q[p] <= 1'b0;
          end
        end
      end

      if (walk_start && start_mode != WALK_SKIP && !walk_settled_q) begin
        tag_q[start_pos]     <= walk_number_q;
        rt_done_q[start_pos] <= 1'b1;
        stale_q[start_pos]   <= 1'b0;
      end

      if (walk_finish && (walk_settled_q || walk_mode_q == WALK_STALE)
          && walk_mode_q != WALK_SKIP) begin
        used_q[walk_pos_q] <= 1'b0;
        if (walk_settled_q) begin
          tag_q[walk_pos_q]     <= walk_number_q + 16'(RingSlots);
          rt_done_q[walk_pos_q] <= 1'b0;
          stale_q[walk_pos_q]   <= 1'b0;
        end
      end

      if (arrival_place) begin
        used_q[arrival_pos] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // T0 arbitration, decision and reads
  // ===========================================================================

  logic                   issue_ok;
  logic                   take_done;
  logic                   take_step;
  logic                   take_arrival;
  op_t                    t0;
  logic       [RingW-1:0] arr_pos;
  logic                   pos_closing;
  placement_e             arr_placement;

  // Only walk steps wait for job room. Arrivals and completions issue ref
  // ops alone, so a walk paced by the wire never holds back arrivals.
  assign issue_ok = ref_space_i && (wctl_q != WCTL_DRAIN);
  assign take_done = issue_ok && anc_valid_i;
  assign take_step = issue_ok && job_space_i && !anc_valid_i && (wctl_q == WCTL_WALK)
                   && step_valid;
  assign take_arrival = issue_ok && !anc_valid_i && !take_step && arr_valid_i;
  assign anc_ready_o = take_done;
  assign step_ready = take_step;
  assign arr_ready_o = take_arrival;

  assign arr_pos = arr_number_i[RingW-1:0];

  // Records for the position under a settled or stale walk would race the
  // walk's own clears, so they are dropped
  assign pos_closing = (wctl_q == WCTL_WALK) && (walk_pos_q == arr_pos)
                     && (walk_settled_q || walk_mode_q == WALK_STALE);

  always_comb begin
    if (arr_future_i) begin
      arr_placement = DROP_FUTURE;
    end else if (arr_past_i || pos_closing) begin
      arr_placement = DROP_PAST;
    end else if (stale_q[arr_pos]) begin
      arr_placement = DROP_FUTURE;
    end else if (tag_q[arr_pos] == arr_number_i) begin
      arr_placement = rt_done_q[arr_pos] ? PLACE_LATE : PLACE_ON_TIME;
    end else if (number_after(arr_number_i, tag_q[arr_pos])) begin
      arr_placement = DROP_FUTURE;
    end else begin
      arr_placement = DROP_PAST;
    end
  end

  always_comb begin
    t0 = '0;
    if (take_done) begin
      t0.kind    = OP_DONE;
      t0.stream  = StreamIdW'(anc_i.stream);
      t0.index   = anc_i.index;
      t0.settled = anc_i.settled;
      t0.present = anc_i.present;
      t0.clean   = anc_i.clean;
    end else if (take_step) begin
      t0.kind   = OP_STEP;
      t0.stream = step_stream;
      t0.pos    = walk_pos_q;
      t0.job    = step_job;
      t0.first  = step_first;
      t0.last   = step_last;
    end else begin
      t0.kind      = OP_ARRIVAL;
      t0.stream    = arr_stream_i;
      t0.pos       = arr_pos;
      t0.index     = arr_index_i;
      t0.offnom    = arr_offnom_i;
      t0.drain     = !stream_en_i[arr_stream_i] || !ring_valid_q;
      t0.placement = arr_placement;
    end
  end

  logic t0_valid;

  assign t0_valid = take_done || take_step || take_arrival;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      t1_valid_q <= 1'b0;
    end else begin
      t1_valid_q <= t0_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    t1_q <= t0;
  end

  // ===========================================================================
  // RAMs with one-deep forwarding
  // ===========================================================================

  logic     [ RingSlots-1:0] presence_rd;
  logic     [ RingSlots-1:0] presence_wdata;
  logic                      presence_we;
  entry_t                    entry_rd;
  entry_t                    entry_wdata;
  logic                      entry_we;
  anchors_t                  anchors_rd;
  anchors_t                  anchors_wdata;
  logic                      anchors_we;
  logic     [EntryAddrW-1:0] t1_entry_addr;

  assign t1_entry_addr = {t1_q.pos, t1_q.stream};

  bpdc_ram_1r1w #(
      .DEPTH(1 << StreamIdW),
      .WIDTH(RingSlots)
  ) u_presence (
      .clk_i  (clk_i),
      .we_i   (presence_we),
      .waddr_i(t1_q.stream),
      .wdata_i(presence_wdata),
      .re_i   (t0_valid),
      .raddr_i(t0.stream),
      .rdata_o(presence_rd)
  );

  bpdc_ram_1r1w #(
      .DEPTH(1 << EntryAddrW),
      .WIDTH($bits(entry_t))
  ) u_entries (
      .clk_i  (clk_i),
      .we_i   (entry_we),
      .waddr_i(t1_entry_addr),
      .wdata_i(entry_wdata),
      .re_i   (t0_valid),
      .raddr_i({t0.pos, t0.stream}),
      .rdata_o(entry_rd)
  );

  bpdc_ram_1r1w #(
      .DEPTH(1 << StreamIdW),
      .WIDTH($bits(anchors_t))
  ) u_anchors (
      .clk_i  (clk_i),
      .we_i   (anchors_we),
      .waddr_i(t1_q.stream),
      .wdata_i(anchors_wdata),
      .re_i   (t0_valid),
      .raddr_i(t0.stream),
      .rdata_o(anchors_rd)
  );

  // The op now in T1 read its address in the cycle the previous op wrote
  // it, and the RAM returns the old word then
  logic                     presence_fwd_q;
  logic     [RingSlots-1:0] presence_fwd_data_q;
  logic                     entry_fwd_q;
  entry_t                   entry_fwd_data_q;
  logic                     anchors_fwd_q;
  anchors_t                 anchors_fwd_data_q;
  logic     [RingSlots-1:0] presence;
  entry_t                   entry;
  anchors_t                 anchors;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      presence_fwd_q <= 1'b0;
      entry_fwd_q    <= 1'b0;
      anchors_fwd_q  <= 1'b0;
    end else begin
      presence_fwd_q <= presence_we && t0_valid && (t0.stream == t1_q.stream);
      entry_fwd_q    <= entry_we && t0_valid && ({t0.pos, t0.stream} == t1_entry_addr);
      anchors_fwd_q  <= anchors_we && t0_valid && (t0.stream == t1_q.stream);
    end
  end

  always_ff @(posedge clk_i) begin
    presence_fwd_data_q <= presence_wdata;
    entry_fwd_data_q    <= entry_wdata;
    anchors_fwd_data_q  <= anchors_wdata;
  end

  // The RAMs are not reset, so a stream that holds nothing reads as empty
  always_comb begin
    if (presence_fwd_q) begin
      presence = presence_fwd_data_q;
    end else if (has_entries_o[t1_q.stream]) begin
      presence = presence_rd;
    end else begin
      presence = '0;
    end
    if (anchors_fwd_q) begin
      anchors = anchors_fwd_data_q;
    end else if (has_anchor_o[t1_q.stream]) begin
      anchors = anchors_rd;
    end else begin
      anchors = '0;
    end
  end

  assign entry = entry_fwd_q ? entry_fwd_data_q : entry_rd;

  // ===========================================================================
  // T1 outcome of each op
  // ===========================================================================

  localparam logic signed [2:0] RefUp = 3'sd1;
  localparam logic signed [2:0] RefKeep = 3'sd0;
  localparam logic signed [2:0] RefDown = -3'sd1;

  logic              here;
  logic              keep_both;
  logic              job_here;
  logic [NumCnt-1:0] cnt;

  assign here      = presence[t1_q.pos];
  // A record placed on time still holds the real-time slot until its close
  assign keep_both = !entry.late && !walk_rt_done_q;

  always_comb begin
    presence_we    = 1'b0;
    presence_wdata = presence;
    entry_we       = 1'b0;
    entry_wdata    = '0;
    anchors_we     = 1'b0;
    anchors_wdata  = anchors;
    ref_valid_o    = '0;
    ref_ops_o      = '0;
    hold_change_o  = '0;
    job_push_o     = 1'b0;
    job_o          = '0;
    job_here       = 1'b0;
    cnt            = '0;
    arrival_place  = 1'b0;
    arrival_pos    = t1_q.pos;

    if (t1_valid_q) begin
      unique case (t1_q.kind)
        OP_ARRIVAL: begin
          ref_valid_o[0]     = 1'b1;
          ref_ops_o[0].index = t1_q.index;
          ref_ops_o[0].delta = RefDown;
          if (t1_q.drain) begin
            cnt[CNT_AL_DRAIN_DROP] = 1'b1;
          end else if (t1_q.placement == DROP_FUTURE) begin
            cnt[CNT_AL_FUTURE] = 1'b1;
          end else if (t1_q.placement == DROP_PAST) begin
            cnt[CNT_AL_PAST] = 1'b1;
          end else if (here) begin
            cnt[CNT_AL_DUPLICATE] = 1'b1;
          end else begin
            presence_we              = 1'b1;
            presence_wdata[t1_q.pos] = 1'b1;
            entry_we                 = 1'b1;
            entry_wdata.index        = t1_q.index;
            entry_wdata.late         = (t1_q.placement == PLACE_LATE);
            entry_wdata.offnom       = t1_q.offnom;
            arrival_place            = 1'b1;
            ref_ops_o[0].delta       = (t1_q.placement == PLACE_LATE) ? RefKeep : RefUp;
            cnt[CNT_AL_RECORDS]      = 1'b1;
            cnt[CNT_AL_LATE]         = (t1_q.placement == PLACE_LATE);
            cnt[CNT_AL_OFFNOM]       = t1_q.offnom;
          end
          hold_change_o = 4'sd1 + 4'(ref_ops_o[0].delta);
        end

        OP_STEP: begin
          // Entry of this slot
          if (here) begin
            if (walk_settled_q || walk_mode_q == WALK_STALE) begin
              presence_we              = 1'b1;
              presence_wdata[t1_q.pos] = 1'b0;
              // The store takes -1 at most, so two holds go as two ops
              ref_valid_o[0]           = 1'b1;
              ref_ops_o[0].index       = entry.index;
              ref_ops_o[0].delta       = RefDown;
              ref_valid_o[1]           = keep_both;
              ref_ops_o[1].index       = entry.index;
              ref_ops_o[1].delta       = RefDown;
            end else if (!t1_q.job && !entry.late) begin
              ref_valid_o[0]     = 1'b1;
              ref_ops_o[0].index = entry.index;
              ref_ops_o[0].delta = RefDown;
            end
          end

          // Anchors of a draining stream, as the walk saw it at its start
          if (!t1_q.job) begin
            anchors_we         = anchors.rt.valid || anchors.settled.valid;
            anchors_wdata      = '0;
            ref_valid_o[2]     = anchors.rt.valid;
            ref_ops_o[2].index = anchors.rt.index;
            ref_ops_o[2].delta = RefDown;
            ref_valid_o[3]     = anchors.settled.valid;
            ref_ops_o[3].index = anchors.settled.index;
            ref_ops_o[3].delta = RefDown;
          end

          // Real-time job
          if (t1_q.job && !walk_settled_q) begin
            job_here            = here && !entry.late && (walk_mode_q == WALK_NORMAL);
            job_push_o          = 1'b1;
            job_o.settled       = walk_settled_q;
            job_o.slot          = walk_slot_q;
            job_o.stream        = StreamW'(t1_q.stream);
            job_o.present       = job_here;
            job_o.index         = job_here ? entry.index : '0;
            job_o.offnom        = job_here && entry.offnom;
            job_o.anchor_valid  = anchors.rt.valid;
            job_o.anchor        = anchors.rt.index;
            job_o.first         = t1_q.first;
            job_o.last          = t1_q.last;
            job_o.frame_records = (StreamW + 1)'(walk_jobs);
          end

          for (int i = 0; i < 4; i++) begin
            if (ref_valid_o[i]) begin
              hold_change_o = hold_change_o + 4'(ref_ops_o[i].delta);
            end
          end
        end

        OP_DONE: begin
          if (t1_q.present) begin
            ref_valid_o[0] = 1'b1;
            if (t1_q.clean && stream_en_i[t1_q.stream]) begin
              // The slot's hold passes to the anchor, so only the old anchor
              // loses a reference
              anchors_we = 1'b1;
              if (t1_q.settled) begin
                anchors_wdata.settled = '{valid: 1'b1, index: t1_q.index};
                ref_valid_o[0]        = anchors.settled.valid;
                ref_ops_o[0].index    = anchors.settled.index;
              end else begin
                anchors_wdata.rt   = '{valid: 1'b1, index: t1_q.index};
                ref_valid_o[0]     = anchors.rt.valid;
                ref_ops_o[0].index = anchors.rt.index;
              end
            end else begin
              ref_ops_o[0].index = t1_q.index;
            end
            ref_ops_o[0].delta = RefDown;
            hold_change_o      = ref_valid_o[0] ? -4'sd1 : 4'sd0;
          end
        end

        default: ;
      endcase
    end
  end

  assign ref_push_o = |ref_valid_o;

  // ===========================================================================
  // Per-stream occupancy
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      has_entries_o <= '0;
      has_anchor_o  <= '0;
    end else begin
      if (presence_we) begin
        has_entries_o[t1_q.stream] <= (presence_wdata != '0);
      end
      if (anchors_we) begin
        has_anchor_o[t1_q.stream] <= anchors_wdata.rt.valid || anchors_wdata.settled.valid;
      end
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  always_comb begin
    cnt_o = cnt;
    if (walk_start) begin
      cnt_o[CNT_AL_RT_CLOSE] = !walk_settled_q;
      cnt_o[CNT_AL_ST_CLOSE] = walk_settled_q;
    end
  end

  assign busy_o = t1_valid_q || (wctl_q != WCTL_IDLE);

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_HANDSHAKE(a_walk_req, walk_valid_i, walk_ready_o, {walk_settled_i, walk_number_i},
                         clk_i, rst_n_i)
  `BPDC_ASSERT(a_one_op_at_t0, $onehot0({take_done, take_step, take_arrival}), clk_i, rst_n_i)
  `BPDC_ASSERT(a_no_job_on_settled, !(job_push_o && walk_settled_q), clk_i, rst_n_i)
  `BPDC_ASSERT(a_present_has_entry,
               !t1_valid_q || t1_q.kind != OP_STEP || !here || has_entries_o[t1_q.stream], clk_i,
               rst_n_i)
  `BPDC_COVER(c_stale_walk, walk_start && start_mode == WALK_STALE, clk_i, rst_n_i)
  `BPDC_COVER(c_skip_walk, walk_start && start_mode == WALK_SKIP, clk_i, rst_n_i)
  `BPDC_COVER(c_presence_forward, presence_fwd_q, clk_i, rst_n_i)

endmodule
