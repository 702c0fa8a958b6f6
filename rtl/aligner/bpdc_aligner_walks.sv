// =============================================================================
// bpdc_aligner_walks.sv : close walks and slot ring state
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_aligner_walks
  import bpdc_pkg::*;
  import bpdc_aligner_pkg::*;
#(
    parameter  int unsigned NUM_STREAMS = 512,
    localparam int unsigned StreamIdW   = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1,
    localparam int unsigned JobCountW   = $clog2(NUM_STREAMS + 1)
) (
    input logic clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n_i,
    /* verilator lint_on SYNCASYNCNET */

    input logic [NUM_STREAMS-1:0] stream_en_i,
    input logic [NUM_STREAMS-1:0] has_entries_i,
    input logic [NUM_STREAMS-1:0] has_anchor_i,
    input logic                   active_i,
    input logic                   sweep_i,
    input logic                   ring_init_i,
    input logic [           15:0] ring_init_number_i,

    // Close requests of each kind
    input  logic       [1:0]       walk_valid_i,
    output logic       [1:0]       walk_ready_o,
    input  logic       [1:0][15:0] walk_number_i,
    input  bpdc_slot_t [1:0]       walk_slot_i,

    // State of the table pipeline that a walk waits on
    input logic t1_valid_i,
    input logic t1_rt_step_i,
    input logic t1_next_i,
    input logic next_busy_i,
    input logic arrival_place_i,
    input logic [RingW-1:0] arrival_pos_i,

    // Walk in hand of each kind
    output walk_ctl_e  [1:0]            wctl_o,
    output logic       [1:0]            walk_start_o,
    output logic       [1:0][     15:0] walk_number_o,
    output bpdc_slot_t [1:0]            walk_slot_o,
    output walk_mode_e [1:0]            walk_mode_o,
    output logic       [1:0]            walk_rt_done_o,
    output logic       [1:0][RingW-1:0] walk_pos_o,

    // Steps of each walk
    output logic [1:0]                step_valid_o,
    input  logic [1:0]                step_ready_i,
    output logic [1:0][StreamIdW-1:0] step_stream_o,
    output logic [1:0]                step_job_o,
    output logic [1:0]                step_first_o,
    output logic [1:0]                step_last_o,
    output logic [1:0]                jobs_left_o,
    output logic [1:0][JobCountW-1:0] walk_jobs_o,

    // Ring positions
    output logic [RingSlots-1:0][15:0] tags_o,
    output logic [RingSlots-1:0]       rt_done_o,
    output logic                       ring_valid_o,
    output logic                       sweep_walk_o,
    output logic                       ring_clear_o,

    // Idle real-time walker held back by the settled walk in hand
    output logic rt_on_settled_o
);

  // ===========================================================================
  // Ring state
  // ===========================================================================

  logic       [           15:0] tag_q          [RingSlots];
  logic       [  RingSlots-1:0] rt_done_q;
  logic       [  RingSlots-1:0] used_q;
  logic                         ring_valid_q;

  // ===========================================================================
  // Walk control
  // ===========================================================================

  walk_ctl_e                    wctl_q         [        2];
  logic       [           15:0] walk_number_q  [        2];
  bpdc_slot_t                   walk_slot_q    [        2];
  walk_mode_e                   walk_mode_q    [        2];
  logic       [            1:0] walk_rt_done_q;
  logic       [      RingW-1:0] walk_pos_q     [        2];
  logic       [            1:0] walk_start;
  walk_mode_e                   start_mode     [        2];
  logic       [      RingW-1:0] start_pos      [        2];
  logic       [            1:0] walk_busy;
  logic       [            1:0] start_jobs;
  logic       [            1:0] start_sweep;
  logic       [NUM_STREAMS-1:0] drain_mask;
  logic       [            1:0] walk_finish;
  logic                         sweep_q;
  logic                         sweep_take;
  logic       [      RingW-1:0] sweep_pos;

  // ===========================================================================
  // Release sweep
  // ===========================================================================

  // While the aligner is off, every position that still holds records is
  // released by a walk of the real-time walker over the streams with
  // entries. The walk issues no jobs and keeps the anchors.
  assign sweep_take = sweep_i && !ring_valid_q && (used_q != '0) && (wctl_q[WalkRt] == WCTL_IDLE)
      && (wctl_q[WalkSt] == WCTL_IDLE);

  always_comb begin
    sweep_pos = '0;
    for (int p = RingSlots - 1; p >= 0; p--) begin
      if (used_q[p]) sweep_pos = RingW'(p);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      sweep_q <= 1'b0;
    end else if (sweep_take) begin
      sweep_q <= 1'b1;
    end else if (walk_finish[WalkRt]) begin
      sweep_q <= 1'b0;
    end
  end

  // Streams visited without a job
  assign drain_mask = (has_entries_i | has_anchor_i) & ~stream_en_i;

  for (genvar k = 0; k < 2; k++) begin : g_walk
    logic                   sweep_walk;
    logic       [RingW-1:0] number_pos;
    walk_mode_e             number_mode;

    assign sweep_walk   = (k == WalkRt) && sweep_q;
    assign number_pos   = walk_number_q[k][RingW-1:0];
    assign start_pos[k] = sweep_walk ? sweep_pos : number_pos;

    // The tag is compared at the close's own position, not at start_pos,
    // which keeps the sweep's search out of the mode decision.
    always_comb begin
      number_mode = WALK_NORMAL;
      if (tag_q[number_pos] != walk_number_q[k]) begin
        number_mode = number_after(tag_q[number_pos], walk_number_q[k]) ? WALK_SKIP : WALK_STALE;
      end
    end

    assign start_mode[k]  = sweep_walk ? WALK_SWEEP : number_mode;
    assign start_jobs[k]  = !sweep_walk && (number_mode != WALK_SKIP);
    assign start_sweep[k] = sweep_walk;

    bpdc_aligner_walk #(
        .NUM_STREAMS(NUM_STREAMS)
    ) u_walk (
        .clk_i           (clk_i),
        .rst_n_i         (rst_n_i),
        .start_i         (walk_start[k]),
        .start_jobs_i    (start_jobs[k]),
        .start_sweep_i   (start_sweep[k]),
        .job_mask_i      (stream_en_i),
        .drain_mask_i    (drain_mask),
        .sweep_mask_i    (has_entries_i),
        .busy_o          (walk_busy[k]),
        .step_valid_o    (step_valid_o[k]),
        .step_ready_i    (step_ready_i[k]),
        .step_stream_o   (step_stream_o[k]),
        .step_job_o      (step_job_o[k]),
        .step_first_job_o(step_first_o[k]),
        .step_last_job_o (step_last_o[k]),
        .jobs_left_o     (jobs_left_o[k]),
        .jobs_o          (walk_jobs_o[k])
    );

    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        wctl_q[k]         <= WCTL_IDLE;
        walk_number_q[k]  <= '0;
        walk_mode_q[k]    <= WALK_NORMAL;
        walk_rt_done_q[k] <= 1'b0;
        walk_pos_q[k]     <= '0;
      end else begin
        unique case (wctl_q[k])
          WCTL_IDLE: begin
            if ((k == WalkRt) && sweep_take) begin
              wctl_q[k] <= WCTL_DRAIN;
            end else if (walk_valid_i[k]) begin
              wctl_q[k]        <= WCTL_DRAIN;
              walk_number_q[k] <= walk_number_i[k];
            end
          end
          WCTL_DRAIN: begin
            if (walk_start[k]) begin
              wctl_q[k]         <= WCTL_WALK;
              walk_mode_q[k]    <= start_mode[k];
              walk_rt_done_q[k] <= rt_done_q[start_pos[k]];
              walk_pos_q[k]     <= start_pos[k];
            end
          end
          WCTL_WALK: if (walk_finish[k]) wctl_q[k] <= WCTL_IDLE;
          default:   wctl_q[k] <= WCTL_IDLE;
        endcase
      end
    end

    always_ff @(posedge clk_i) begin
      if (wctl_q[k] == WCTL_IDLE && walk_valid_i[k]) begin
        walk_slot_q[k] <= walk_slot_i[k];
      end
    end
  end

  // A real-time walk is not taken while the settled walk in hand is on its
  // ring position. A settled walk that lags by the ring would otherwise
  // release the same entries and retag the position under the real-time
  // walk. A settled walk that starts after the real-time walk has retagged
  // its position finds it serving a later slot.
  logic rt_on_settled;

  assign rt_on_settled = (wctl_q[WalkSt] != WCTL_IDLE)
      && (walk_number_q[WalkSt][RingW-1:0] == walk_number_i[WalkRt][RingW-1:0]);
  assign walk_ready_o[WalkRt] = (wctl_q[WalkRt] == WCTL_IDLE) && !rt_on_settled;
  assign walk_ready_o[WalkSt] = (wctl_q[WalkSt] == WCTL_IDLE);
  assign rt_on_settled_o = rt_on_settled && (wctl_q[WalkRt] == WCTL_IDLE);

  // One idle cycle lets the last table write land before the masks are taken
  assign walk_start[WalkRt] = (wctl_q[WalkRt] == WCTL_DRAIN) && !t1_valid_i;
  assign walk_start[WalkSt] = (wctl_q[WalkSt] == WCTL_DRAIN) && !t1_valid_i;

  // Each walk ends once its walker is empty and its last job has left T1
  assign walk_finish[WalkRt] = (wctl_q[WalkRt] == WCTL_WALK) && !walk_busy[WalkRt] && !t1_rt_step_i;
  assign walk_finish[WalkSt] = (wctl_q[WalkSt] == WCTL_WALK) && !walk_busy[WalkSt] && !next_busy_i
      && !t1_next_i;

  // ===========================================================================
  // Ring state updates
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      for (int p = 0; p < RingSlots; p++) begin
        tag_q[p] <= '0;
      end
      rt_done_q    <= '0;
      used_q       <= '0;
      ring_valid_q <= 1'b0;
    end else begin
      if (!active_i && !ring_init_i) begin
        ring_valid_q <= 1'b0;
      end else if (ring_init_i) begin
        // The sweep has emptied the ring, so every position takes its slot
        ring_valid_q <= 1'b1;
        for (int p = 0; p < RingSlots; p++) begin
          tag_q[p] <= {
            ring_init_number_i[15:RingW] + ((p < 32'(ring_init_number_i[RingW-1:0]))
                           ? 11'd1 : 11'd0),
            RingW'(p)
          };
          rt_done_q[p] <= 1'b0;
        end
      end

      if (walk_start[WalkRt] && start_mode[WalkRt] != WALK_SKIP
          && start_mode[WalkRt] != WALK_SWEEP) begin
        tag_q[start_pos[WalkRt]]     <= walk_number_q[WalkRt];
        rt_done_q[start_pos[WalkRt]] <= 1'b1;
      end

      if (walk_finish[WalkRt] && (walk_mode_q[WalkRt] == WALK_STALE
          || walk_mode_q[WalkRt] == WALK_SWEEP)) begin
        used_q[walk_pos_q[WalkRt]] <= 1'b0;
      end

      if (walk_finish[WalkSt] && walk_mode_q[WalkSt] != WALK_SKIP) begin
        used_q[walk_pos_q[WalkSt]]    <= 1'b0;
        tag_q[walk_pos_q[WalkSt]]     <= walk_number_q[WalkSt] + 16'(RingSlots);
        rt_done_q[walk_pos_q[WalkSt]] <= 1'b0;
      end

      if (arrival_place_i) begin
        used_q[arrival_pos_i] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  for (genvar k = 0; k < 2; k++) begin : g_out
    assign wctl_o[k]        = wctl_q[k];
    assign walk_number_o[k] = walk_number_q[k];
    assign walk_slot_o[k]   = walk_slot_q[k];
    assign walk_mode_o[k]   = walk_mode_q[k];
    assign walk_pos_o[k]    = walk_pos_q[k];
  end

  for (genvar p = 0; p < RingSlots; p++) begin : g_tags
    assign tags_o[p] = tag_q[p];
  end

  // A sweep walk is no close, so it is not counted as one
  assign walk_start_o[WalkRt] = walk_start[WalkRt] && !sweep_q;
  assign walk_start_o[WalkSt] = walk_start[WalkSt];
  assign walk_rt_done_o = walk_rt_done_q;
  assign rt_done_o = rt_done_q;
  assign ring_valid_o = ring_valid_q;
  assign sweep_walk_o = sweep_q;

  // Nothing is left in the ring and no walk or placement is under way
  assign ring_clear_o = (used_q == '0) && !ring_valid_q && (wctl_q[WalkRt] == WCTL_IDLE)
      && (wctl_q[WalkSt] == WCTL_IDLE) && !t1_valid_i;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_HANDSHAKE(a_walk_rt_req, walk_valid_i[WalkRt], walk_ready_o[WalkRt],
                         walk_number_i[WalkRt], clk_i, rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_walk_st_req, walk_valid_i[WalkSt], walk_ready_o[WalkSt],
                         walk_number_i[WalkSt], clk_i, rst_n_i)
  `BPDC_ASSERT(a_sweep_alone, !sweep_take || walk_valid_i == '0, clk_i, rst_n_i)
  `BPDC_ASSERT(a_init_empty, !ring_init_i || used_q == '0, clk_i, rst_n_i)
  `BPDC_ASSERT(a_sweep_off, !sweep_q || !active_i, clk_i, rst_n_i)
  `BPDC_ASSERT(a_sweep_no_close, !(sweep_q && wctl_q[WalkSt] != WCTL_IDLE), clk_i, rst_n_i)
  `BPDC_COVER(c_stale_walk, walk_start[WalkRt] && start_mode[WalkRt] == WALK_STALE, clk_i, rst_n_i)
  `BPDC_COVER(c_skip_walk, walk_start[WalkRt] && start_mode[WalkRt] == WALK_SKIP, clk_i, rst_n_i)
  `BPDC_COVER(c_sweep_walk, walk_start[WalkRt] && start_mode[WalkRt] == WALK_SWEEP, clk_i, rst_n_i)

endmodule
