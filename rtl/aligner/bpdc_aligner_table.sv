// =============================================================================
// bpdc_aligner_table.sv : slot table, presence bitmaps and anchors
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_aligner_table
  import bpdc_pkg::*;
  import bpdc_aligner_pkg::*;
#(
    parameter  int unsigned NUM_STREAMS = 512,
    localparam int unsigned StreamIdW   = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1
) (
    input  logic                                     clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                     rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             [NUM_STREAMS-1:0]       stream_en_i,
    input  logic                                     active_i,
    input  logic                                     sweep_i,
    input  logic                                     ring_init_i,
    input  logic             [           15:0]       ring_init_number_i,
    input  logic                                     arr_valid_i,
    output logic                                     arr_ready_o,
    input  logic             [  StreamIdW-1:0]       arr_stream_i,
    input  logic             [    RecordW-1:0]       arr_index_i,
    input  logic             [           15:0]       arr_number_i,
    input  logic                                     arr_offnom_i,
    input  logic                                     arr_future_i,
    input  logic                                     arr_past_i,
    input  logic                                     anc_valid_i,
    output logic                                     anc_ready_o,
    input  bpdc_anchor_upd_t                         anc_i,
    input  logic             [            1:0]       walk_valid_i,
    output logic             [            1:0]       walk_ready_o,
    input  logic             [            1:0][15:0] walk_number_i,
    input  bpdc_slot_t       [            1:0]       walk_slot_i,
    input  logic                                     settled_pause_i,
    input  logic                                     record_built_i,
    input  logic             [  RecCountW-1:0]       settled_segment_i,
    input  logic                                     seg_idle_i,
    output logic                                     settled_cut_o,
    input  logic             [            1:0]       jobs_idle_i,
    input  logic                                     ref_space_i,
    output logic                                     ref_push_o,
    output logic             [            3:0]       ref_valid_o,
    output bpdc_ref_op_t     [            3:0]       ref_ops_o,
    output logic signed      [            3:0]       hold_change_o,
    input  logic                                     job_space_i,
    output logic                                     job_push_o,
    output bpdc_job_t                                job_o,
    output logic             [     NumCnt-1:0]       cnt_o,
    output logic             [NUM_STREAMS-1:0]       has_entries_o,
    output logic             [NUM_STREAMS-1:0]       has_anchor_o,
    output logic                                     busy_o,
    output logic                                     ring_clear_o,
    output logic                                     rt_on_settled_o
);

  // ===========================================================================
  // Types
  // ===========================================================================

  localparam int unsigned SearchW = MaxGap - 1;
  localparam int unsigned JobCountW = $clog2(NUM_STREAMS + 1);

  // Settled job waiting for the entry of its later end
  typedef struct packed {
    bpdc_job_t            job;
    logic [StreamIdW-1:0] stream;
    logic [RingW-1:0]     pos;
    logic [SearchW-1:0]   window;
    logic [GapW-1:0]      gap_pos;
  } next_req_t;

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
  // Walks and ring state
  // ===========================================================================

  walk_ctl_e  [          1:0]                wctl;
  logic       [          1:0]                walk_start;
  logic       [          1:0][         15:0] walk_number;
  bpdc_slot_t [          1:0]                walk_slot;
  walk_mode_e [          1:0]                walk_mode;
  logic       [          1:0]                walk_rt_done;
  logic       [          1:0][    RingW-1:0] walk_pos;
  logic       [          1:0]                step_valid;
  logic       [          1:0]                step_ready;
  logic       [          1:0][StreamIdW-1:0] step_stream;
  logic       [          1:0]                step_job;
  logic       [          1:0]                step_first;
  logic       [          1:0]                step_last;
  logic       [          1:0]                jobs_left;
  logic       [          1:0][JobCountW-1:0] walk_jobs;
  logic       [RingSlots-1:0][         15:0] tags;
  logic       [RingSlots-1:0]                rt_done;
  logic                                      ring_valid;
  logic                                      sweep_walk;
  logic                                      any_drain;
  logic                                      t1_valid_q;
  op_t                                       t1_q;
  logic                                      next_valid_q;
  next_req_t                                 next_q;
  logic                                      next_busy;
  logic                                      arrival_place;
  logic       [    RingW-1:0]                arrival_pos;

  assign any_drain = (wctl[WalkRt] == WCTL_DRAIN) || (wctl[WalkSt] == WCTL_DRAIN);

  // A settled job is pushed by its second pass, so no step may pass it
  assign next_busy = next_valid_q
      || (t1_valid_q && t1_q.kind == OP_STEP && t1_q.settled && t1_q.job);

  bpdc_aligner_walks #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_walks (
      .clk_i             (clk_i),
      .rst_n_i           (rst_n_i),
      .stream_en_i       (stream_en_i),
      .has_entries_i     (has_entries_o),
      .has_anchor_i      (has_anchor_o),
      .active_i          (active_i),
      .sweep_i           (sweep_i),
      .ring_init_i       (ring_init_i),
      .ring_init_number_i(ring_init_number_i),
      .walk_valid_i      (walk_valid_i),
      .walk_ready_o      (walk_ready_o),
      .walk_number_i     (walk_number_i),
      .walk_slot_i       (walk_slot_i),
      .t1_valid_i        (t1_valid_q),
      .t1_rt_step_i      (t1_valid_q && t1_q.kind == OP_STEP && !t1_q.settled),
      .t1_next_i         (t1_valid_q && t1_q.kind == OP_NEXT),
      .next_busy_i       (next_busy),
      .arrival_place_i   (arrival_place),
      .arrival_pos_i     (arrival_pos),
      .wctl_o            (wctl),
      .walk_start_o      (walk_start),
      .walk_number_o     (walk_number),
      .walk_slot_o       (walk_slot),
      .walk_mode_o       (walk_mode),
      .walk_rt_done_o    (walk_rt_done),
      .walk_pos_o        (walk_pos),
      .step_valid_o      (step_valid),
      .step_ready_i      (step_ready),
      .step_stream_o     (step_stream),
      .step_job_o        (step_job),
      .step_first_o      (step_first),
      .step_last_o       (step_last),
      .jobs_left_o       (jobs_left),
      .walk_jobs_o       (walk_jobs),
      .tags_o            (tags),
      .rt_done_o         (rt_done),
      .ring_valid_o      (ring_valid),
      .sweep_walk_o      (sweep_walk),
      .ring_clear_o      (ring_clear_o),
      .rt_on_settled_o   (rt_on_settled_o)
  );

  // ===========================================================================
  // Settled segments and pause
  // ===========================================================================

  // At each cut of its frame the settled walk waits while a real-time close
  // is in hand, while the slack does not cover its bound, and while a
  // real-time frame issued before it is not yet built or not yet out of the
  // transmit path's segment buffer
  logic               segment_cut;
  logic               segment_built;
  logic               settled_pause;
  logic               settled_take_job;
  logic               rt_take_job;
  logic               rt_ahead_q;
  logic [SearchW-1:0] search_window;
  logic [   GapW-1:0] search_gap_pos;
  logic [  RingW-1:0] next_offset;

  assign settled_pause = settled_pause_i || (wctl[WalkRt] != WCTL_IDLE) || walk_valid_i[WalkRt];

  // Settled segments follow each other into the output path, but never one
  // behind a real-time frame, whose segments leave the segment buffer at the
  // rate the port frees the sealed buffer
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rt_ahead_q <= 1'b0;
    end else if (rt_take_job) begin
      rt_ahead_q <= 1'b1;
    end else if (segment_built && seg_idle_i) begin
      rt_ahead_q <= 1'b0;
    end
  end

  // ===========================================================================
  // T0 arbitration, decision and reads
  // ===========================================================================

  logic                   issue_ok;
  logic                   take_next;
  logic                   take_done;
  logic                   step_rt_ok;
  logic                   step_st_ok;
  logic                   take_step;
  logic                   step_kind;
  logic                   take_arrival;
  op_t                    t0;
  logic       [RingW-1:0] arr_pos;
  logic                   pos_closing;
  placement_e             arr_placement;

  // A real-time walk steps only where the settled walk has cut its frame or
  // issued its last job, so a real-time frame never lands inside a settled
  // segment. The settled walk's visits to draining streams come after its
  // last job and open no segment, so they neither pause nor hold the
  // real-time walk back.
  assign step_rt_ok = (wctl[WalkRt] == WCTL_WALK) && step_valid[WalkRt]
      && ((wctl[WalkSt] != WCTL_WALK) || segment_cut || !jobs_left[WalkSt]);
  assign step_st_ok = (wctl[WalkSt] == WCTL_WALK) && step_valid[WalkSt]
      && (!segment_cut || !step_job[WalkSt] || (!settled_pause && !rt_ahead_q));
  assign step_kind = !step_rt_ok;

  // Only walk steps wait for job room. Arrivals and completions issue ref
  // ops alone, so a walk paced by the wire never holds back arrivals.
  assign issue_ok = ref_space_i && !any_drain;
  assign take_next = issue_ok && next_valid_q;
  assign take_done = issue_ok && !next_valid_q && anc_valid_i;
  assign take_step = issue_ok && !next_busy && !anc_valid_i && job_space_i
                   && (step_rt_ok || step_st_ok);
  assign take_arrival = issue_ok && !next_valid_q && !anc_valid_i && !take_step && arr_valid_i;
  assign anc_ready_o = take_done;
  assign step_ready[WalkRt] = take_step && !step_kind;
  assign step_ready[WalkSt] = take_step && step_kind;
  assign arr_ready_o = take_arrival;
  assign settled_take_job = step_ready[WalkSt] && step_job[WalkSt];
  assign rt_take_job = step_ready[WalkRt] && step_job[WalkRt];
  assign settled_cut_o = settled_take_job && segment_cut;

  assign arr_pos = arr_number_i[RingW-1:0];

  // Records for a position under a settled or releasing walk would race the
  // walk's own clears, so they are dropped
  assign pos_closing = ((wctl[WalkSt] == WCTL_WALK) && (walk_pos[WalkSt] == arr_pos))
      || ((wctl[WalkRt] == WCTL_WALK) && (walk_pos[WalkRt] == arr_pos)
          && (walk_mode[WalkRt] == WALK_STALE));

  always_comb begin
    if (arr_future_i) begin
      arr_placement = DROP_FUTURE;
    end else if (arr_past_i || pos_closing) begin
      arr_placement = DROP_PAST;
    end else if (tags[arr_pos] == arr_number_i) begin
      arr_placement = rt_done[arr_pos] ? PLACE_LATE : PLACE_ON_TIME;
    end else if (number_after(arr_number_i, tags[arr_pos])) begin
      arr_placement = DROP_FUTURE;
    end else begin
      arr_placement = DROP_PAST;
    end
  end

  always_comb begin
    t0 = '0;
    if (take_next) begin
      t0.kind   = OP_NEXT;
      t0.stream = next_q.stream;
      t0.pos    = next_q.pos + next_offset;
    end else if (take_done) begin
      t0.kind    = OP_DONE;
      t0.stream  = StreamIdW'(anc_i.stream);
      t0.index   = anc_i.index;
      t0.settled = anc_i.settled;
      t0.present = anc_i.present;
      t0.clean   = anc_i.clean;
    end else if (take_step) begin
      t0.kind    = OP_STEP;
      t0.settled = step_kind;
      t0.stream  = step_stream[step_kind];
      t0.pos     = walk_pos[step_kind];
      t0.job     = step_job[step_kind];
      t0.first   = step_first[step_kind];
      t0.last    = step_last[step_kind];
    end else begin
      t0.kind      = OP_ARRIVAL;
      t0.stream    = arr_stream_i;
      t0.pos       = arr_pos;
      t0.index     = arr_index_i;
      t0.offnom    = arr_offnom_i;
      t0.drain     = !stream_en_i[arr_stream_i] || !ring_valid;
      t0.placement = arr_placement;
    end
  end

  // The occupancy flags of each candidate stream are looked up before the
  // choice of op, so the choice selects a flag rather than a stream to look up
  logic [1:0] step_has_entries;
  logic [1:0] step_has_anchor;
  logic       t0_has_entries;
  logic       t0_has_anchor;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      step_has_entries[k] = has_entries_o[step_stream[k]];
      step_has_anchor[k]  = has_anchor_o[step_stream[k]];
    end
    if (take_next) begin
      t0_has_entries = has_entries_o[next_q.stream];
      t0_has_anchor  = has_anchor_o[next_q.stream];
    end else if (take_done) begin
      t0_has_entries = has_entries_o[StreamIdW'(anc_i.stream)];
      t0_has_anchor  = has_anchor_o[StreamIdW'(anc_i.stream)];
    end else if (take_step) begin
      t0_has_entries = step_has_entries[step_kind];
      t0_has_anchor  = step_has_anchor[step_kind];
    end else begin
      t0_has_entries = has_entries_o[arr_stream_i];
      t0_has_anchor  = has_anchor_o[arr_stream_i];
    end
  end

  logic t0_valid;

  assign t0_valid = take_next || take_done || take_step || take_arrival;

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
  // RAMs
  // ===========================================================================

  logic     [RingSlots-1:0] presence_wdata;
  logic                     presence_bit;
  logic                     presence_we;
  entry_t                   entry_wdata;
  logic                     entry_we;
  anchors_t                 anchors_wdata;
  logic                     anchors_we;
  logic     [RingSlots-1:0] presence;
  entry_t                   entry;
  anchors_t                 anchors;

  bpdc_aligner_store #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_store (
      .clk_i           (clk_i),
      .rst_n_i         (rst_n_i),
      .rd_i            (t0_valid),
      .rd_stream_i     (t0.stream),
      .rd_pos_i        (t0.pos),
      .rd_has_entries_i(t0_has_entries),
      .rd_has_anchor_i (t0_has_anchor),
      .wr_stream_i     (t1_q.stream),
      .wr_pos_i        (t1_q.pos),
      .presence_we_i   (presence_we),
      .presence_wdata_i(presence_wdata),
      .presence_bit_i  (presence_bit),
      .entry_we_i      (entry_we),
      .entry_wdata_i   (entry_wdata),
      .anchors_we_i    (anchors_we),
      .anchors_wdata_i (anchors_wdata),
      .presence_o      (presence),
      .entry_o         (entry),
      .anchors_o       (anchors),
      .has_entries_o   (has_entries_o),
      .has_anchor_o    (has_anchor_o)
  );

  // ===========================================================================
  // T1 outcome of each op
  // ===========================================================================

  localparam logic signed [2:0] RefUp = 3'sd1;
  localparam logic signed [2:0] RefKeep = 3'sd0;
  localparam logic signed [2:0] RefDown = -3'sd1;

  logic                    here;
  logic                    keep_both;
  logic                    step_settled;
  walk_mode_e              step_mode;
  logic                    job_here;
  logic                    sends_record;
  logic       [NumCnt-1:0] cnt;
  logic                    next_load;
  bpdc_job_t               next_job;
  next_req_t               next_d;

  assign here = presence[t1_q.pos];
  assign step_settled = t1_q.settled;
  assign step_mode = walk_mode[step_settled];
  // A record placed on time still holds the real-time slot until its close
  assign keep_both = !entry.late && !walk_rt_done[step_settled];
  // A settled job of a record of its own slot keeps the settled hold, which
  // passes to the anchor or is released at the completion
  assign sends_record = step_settled && t1_q.job && (step_mode == WALK_NORMAL);

  // Later end of a settled gap, searched in the presence word of the step
  bpdc_aligner_gap u_gap (
      .clk_i           (clk_i),
      .rst_n_i         (rst_n_i),
      .walk_start_i    (walk_start[WalkSt]),
      .walk_number_i   (walk_number[WalkSt]),
      .tags_i          (tags),
      .segment_i       (settled_segment_i),
      .take_job_i      (settled_take_job),
      .take_rt_job_i   (rt_take_job),
      .record_built_i  (record_built_i),
      .segment_cut_o   (segment_cut),
      .segment_built_o (segment_built),
      .presence_i      (presence),
      .pos_i           (t1_q.pos),
      .anchor_valid_i  (anchors.settled.valid),
      .anchor_slot_i   (anchors.settled_slot),
      .window_o        (search_window),
      .gap_pos_o       (search_gap_pos),
      .pending_window_i(next_q.window),
      .offset_o        (next_offset)
  );

  always_comb begin
    next_d         = '0;
    next_d.job     = next_job;
    next_d.stream  = t1_q.stream;
    next_d.pos     = t1_q.pos;
    next_d.window  = search_window;
    next_d.gap_pos = search_gap_pos;
  end

  always_comb begin
    presence_we    = 1'b0;
    presence_wdata = presence;
    presence_bit   = 1'b0;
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
    next_load      = 1'b0;
    next_job       = '0;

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
            presence_bit             = 1'b1;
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
            if (step_settled || step_mode != WALK_NORMAL) begin
              presence_we              = 1'b1;
              presence_wdata[t1_q.pos] = 1'b0;
              // The store takes -1 at most, so two holds go as two ops
              ref_valid_o[0]           = !sends_record;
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

          // Anchors of a draining stream, as the walk saw it at its start. A
          // job of the other kind issued before the stream was disabled may
          // still name one of them, so they stay until no such job is out.
          // A stream enabled again since the walk started keeps the anchors
          // that its new jobs made. A sweep keeps every anchor for the
          // substitutes after a restart.
          if (!t1_q.job && jobs_idle_i[!step_settled] && step_mode != WALK_SWEEP
              && !stream_en_i[t1_q.stream]) begin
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
          if (t1_q.job && !step_settled) begin
            job_here            = here && !entry.late && (step_mode == WALK_NORMAL);
            job_push_o          = 1'b1;
            job_o.settled       = 1'b0;
            job_o.slot          = walk_slot[WalkRt];
            job_o.stream        = StreamW'(t1_q.stream);
            job_o.present       = job_here;
            job_o.index         = job_here ? entry.index : '0;
            job_o.offnom        = job_here && entry.offnom;
            job_o.anchor_valid  = anchors.rt.valid;
            job_o.anchor        = anchors.rt.index;
            job_o.first         = t1_q.first;
            job_o.last          = t1_q.last;
            job_o.frame_records = (StreamW + 1)'(walk_jobs[WalkRt]);
          end

          // Settled job, pushed by its second pass
          if (t1_q.job && step_settled) begin
            job_here               = here && sends_record;
            next_load              = 1'b1;
            next_job.settled       = 1'b1;
            next_job.slot          = walk_slot[WalkSt];
            next_job.stream        = StreamW'(t1_q.stream);
            next_job.present       = job_here;
            next_job.index         = job_here ? entry.index : '0;
            next_job.late          = job_here && entry.late;
            next_job.offnom        = job_here && entry.offnom;
            next_job.anchor_valid  = anchors.settled.valid;
            next_job.anchor        = anchors.settled.index;
            next_job.first         = t1_q.first;
            next_job.last          = t1_q.last;
            next_job.frame_records = (StreamW + 1)'(walk_jobs[WalkSt]);
          end

          for (int i = 0; i < 4; i++) begin
            if (ref_valid_o[i]) begin
              hold_change_o = hold_change_o + 4'(ref_ops_o[i].delta);
            end
          end
        end

        OP_NEXT: begin
          job_push_o = 1'b1;
          job_o      = next_q.job;
          if (next_q.window != '0) begin
            job_o.next_valid = 1'b1;
            job_o.next_index = entry.index;
            job_o.gap_pos    = next_q.gap_pos;
            job_o.gap_len    = next_q.gap_pos + GapW'(next_offset);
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
                anchors_wdata.settled      = '{valid: 1'b1, index: t1_q.index};
                anchors_wdata.settled_slot = walk_number[WalkSt];
                ref_valid_o[0]             = anchors.settled.valid;
                ref_ops_o[0].index         = anchors.settled.index;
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

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      next_valid_q <= 1'b0;
    end else if (next_load) begin
      next_valid_q <= 1'b1;
    end else if (take_next) begin
      next_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (next_load) begin
      next_q <= next_d;
    end
  end

  assign ref_push_o = |ref_valid_o;

  // ===========================================================================
  // Counters
  // ===========================================================================

  always_comb begin
    cnt_o                  = cnt;
    cnt_o[CNT_AL_RT_CLOSE] = walk_start[WalkRt];
    cnt_o[CNT_AL_ST_CLOSE] = walk_start[WalkSt];
  end

  assign busy_o = t1_valid_q || next_valid_q || (wctl[WalkRt] != WCTL_IDLE)
                || (wctl[WalkSt] != WCTL_IDLE);

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT(a_one_op_at_t0, $onehot0({take_next, take_done, take_step, take_arrival}), clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_next_in_order, !(next_load && (next_valid_q || job_push_o)), clk_i, rst_n_i)
  `BPDC_ASSERT(
      a_rt_not_in_segment,
      !(step_ready[WalkRt] && step_job[WalkRt]) || wctl[WalkSt] != WCTL_WALK || segment_cut || !jobs_left[WalkSt],
      clk_i, rst_n_i)
  `BPDC_ASSERT(
      a_gap_limit,
      !(job_push_o && job_o.next_valid) || (job_o.anchor_valid && job_o.gap_pos != '0 && job_o.gap_pos < job_o.gap_len && 32'(job_o.gap_len) <= MaxGap),
      clk_i, rst_n_i)
  `BPDC_ASSERT(a_sweep_no_job,
               !(t1_valid_q && t1_q.kind == OP_STEP && t1_q.job) || step_mode != WALK_SWEEP, clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_sweep_no_step, !sweep_walk || !step_valid[WalkSt], clk_i, rst_n_i)
  `BPDC_ASSERT(a_present_has_entry,
               !t1_valid_q || t1_q.kind != OP_STEP || !here || has_entries_o[t1_q.stream], clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_settled_after_rt, !(settled_cut_o && rt_ahead_q), clk_i, rst_n_i)
  `BPDC_COVER(
      c_settled_paused,
      wctl[WalkSt] == WCTL_WALK && step_valid[WalkSt] && segment_cut && settled_pause && step_rt_ok,
      clk_i, rst_n_i)
  `BPDC_COVER(c_later_end, job_push_o && job_o.next_valid && job_o.gap_len == GapW'(MaxGap), clk_i,
              rst_n_i)

endmodule
