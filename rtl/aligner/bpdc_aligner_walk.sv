// =============================================================================
// bpdc_aligner_walk.sv : stream walk of one slot close
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_aligner_walk #(
    parameter  int unsigned NUM_STREAMS = 512,
    localparam int unsigned StreamIdW   = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1,
    localparam int unsigned JobCountW   = $clog2(NUM_STREAMS + 1)
) (
    input  logic                   clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input  logic                   rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                   start_i,
    input  logic                   start_jobs_i,
    input  logic                   start_sweep_i,
    input  logic [NUM_STREAMS-1:0] job_mask_i,
    input  logic [NUM_STREAMS-1:0] drain_mask_i,
    input  logic [NUM_STREAMS-1:0] sweep_mask_i,
    output logic                   busy_o,
    output logic                   step_valid_o,
    input  logic                   step_ready_i,
    output logic [  StreamIdW-1:0] step_stream_o,
    output logic                   step_job_o,
    output logic                   step_first_job_o,
    output logic                   step_last_job_o,
    output logic                   jobs_left_o,
    output logic [  JobCountW-1:0] jobs_o
);

  // ===========================================================================
  // Groups of 64 streams
  // ===========================================================================

  localparam int unsigned GroupW = (NUM_STREAMS < 64) ? NUM_STREAMS : 64;
  localparam int unsigned Groups = (NUM_STREAMS + GroupW - 1) / GroupW;
  localparam int unsigned GroupIdW = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned LocalW = (GroupW > 1) ? $clog2(GroupW) : 1;
  localparam int unsigned PaddedW = Groups * GroupW;

  // Streams with a job are walked first and the streams visited without one
  // after the last job, so that draining streams never delay a job
  logic [PaddedW-1:0] job_q;
  logic [PaddedW-1:0] drain_q;
  logic [ Groups-1:0] job_groups_q;
  logic [ Groups-1:0] drain_groups_q;
  logic [PaddedW-1:0] start_job;
  logic [PaddedW-1:0] start_drain;
  logic [ Groups-1:0] start_job_groups;
  logic [ Groups-1:0] start_drain_groups;

  logic [PaddedW-1:0] job_bits;
  logic [PaddedW-1:0] drain_bits;
  logic [PaddedW-1:0] sweep_bits;
  logic [ Groups-1:0] job_any;
  logic [ Groups-1:0] drain_any;
  logic [ Groups-1:0] sweep_any;

  assign job_bits   = PaddedW'(job_mask_i);
  assign drain_bits = PaddedW'(drain_mask_i);
  assign sweep_bits = PaddedW'(sweep_mask_i);

  // The group flags are reduced from the masks before the walk mode gates
  // them, so that the mode decision does not lead a 64-input reduction.
  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      job_any[g]   = |job_bits[g*GroupW+:GroupW];
      drain_any[g] = |drain_bits[g*GroupW+:GroupW];
      sweep_any[g] = |sweep_bits[g*GroupW+:GroupW];
    end
  end

  always_comb begin
    start_job          = start_jobs_i ? job_bits : '0;
    start_job_groups   = start_jobs_i ? job_any : '0;
    start_drain        = '0;
    start_drain_groups = '0;
    if (start_jobs_i) begin
      start_drain        = drain_bits;
      start_drain_groups = drain_any;
    end else if (start_sweep_i) begin
      start_drain        = sweep_bits;
      start_drain_groups = sweep_any;
    end
  end

  // ===========================================================================
  // Current group
  // ===========================================================================

  logic [GroupIdW-1:0] group_q;
  logic [  GroupW-1:0] cur_q;
  logic                cur_job_q;
  logic [  LocalW-1:0] local_index;
  logic                local_found;
  logic [  Groups-1:0] next_groups;
  logic                next_job;
  logic [GroupIdW-1:0] next_group;
  logic                next_found;
  logic [  GroupW-1:0] step_bit;
  logic [  GroupW-1:0] higher_bits;
  logic                job_issued_q;
  logic                load;

  always_comb begin
    local_index = '0;
    local_found = 1'b0;
    for (int i = GroupW - 1; i >= 0; i--) begin
      if (cur_q[i]) begin
        local_index = LocalW'(i);
        local_found = 1'b1;
      end
    end
  end

  assign next_job    = (job_groups_q != '0);
  assign next_groups = next_job ? job_groups_q : drain_groups_q;

  always_comb begin
    next_group = '0;
    next_found = 1'b0;
    for (int g = Groups - 1; g >= 0; g--) begin
      if (next_groups[g]) begin
        next_group = GroupIdW'(g);
        next_found = 1'b1;
      end
    end
  end

  assign step_bit = GroupW'(1) << local_index;
  always_comb begin
    for (int i = 0; i < GroupW; i++) begin
      higher_bits[i] = (LocalW'(i) > local_index);
    end
  end

  assign load = !local_found && next_found;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      job_groups_q   <= '0;
      drain_groups_q <= '0;
      group_q        <= '0;
      cur_q          <= '0;
      cur_job_q      <= 1'b0;
      job_issued_q   <= 1'b0;
    end else if (start_i) begin
      job_groups_q   <= start_job_groups;
      drain_groups_q <= start_drain_groups;
      cur_q          <= '0;
      cur_job_q      <= 1'b0;
      job_issued_q   <= 1'b0;
    end else if (load) begin
      group_q   <= next_group;
      cur_job_q <= next_job;
      if (next_job) begin
        cur_q                    <= job_q[next_group*GroupW+:GroupW];
        job_groups_q[next_group] <= 1'b0;
      end else begin
        cur_q                      <= drain_q[next_group*GroupW+:GroupW];
        drain_groups_q[next_group] <= 1'b0;
      end
    end else if (step_valid_o && step_ready_i) begin
      cur_q <= cur_q & ~step_bit;
      if (step_job_o) begin
        job_issued_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      job_q   <= start_job;
      drain_q <= start_drain;
    end
  end

  // ===========================================================================
  // Step
  // ===========================================================================

  assign busy_o = local_found || (job_groups_q != '0) || (drain_groups_q != '0);
  assign jobs_left_o = (local_found && cur_job_q) || (job_groups_q != '0);
  assign step_valid_o = local_found;
  assign step_stream_o = StreamIdW'(group_q * GroupW + 32'(local_index));
  assign step_job_o = cur_job_q;
  assign step_first_job_o = step_job_o && !job_issued_q;
  assign step_last_job_o = step_job_o && ((cur_q & higher_bits) == '0) && (job_groups_q == '0);

  // ===========================================================================
  // Job count
  // ===========================================================================

  // The count is taken from the job mask registered at the start, two
  // stages deep, and is ready in the cycle the first step reaches the
  // table's second stage
  localparam int unsigned ChunkW = 16;
  localparam int unsigned Chunks = (NUM_STREAMS + ChunkW - 1) / ChunkW;
  localparam int unsigned ChunksPerPart = 8;
  localparam int unsigned Parts = (Chunks + ChunksPerPart - 1) / ChunksPerPart;
  localparam int unsigned ChunkCountW = $clog2(ChunkW + 1);
  localparam int unsigned PartCountW = $clog2(ChunkW * ChunksPerPart + 1);

  logic [Chunks*ChunkW-1:0]                  count_bits;
  logic [       Chunks-1:0][ChunkCountW-1:0] chunk_count;
  logic [        Parts-1:0][ PartCountW-1:0] part_count_q;
  logic [              1:0]                  count_busy_q;

  assign count_bits = (Chunks * ChunkW)'(job_q);

  always_comb begin
    for (int c = 0; c < Chunks; c++) begin
      chunk_count[c] = ChunkCountW'($countones(count_bits[c*ChunkW+:ChunkW]));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < Parts; p++) begin
      automatic logic [PartCountW-1:0] sum = '0;
      for (int c = p * ChunksPerPart; c < (p + 1) * ChunksPerPart && c < Chunks; c++) begin
        sum = sum + PartCountW'(chunk_count[c]);
      end
      part_count_q[p] <= sum;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      count_busy_q <= '0;
    end else begin
      count_busy_q <= {count_busy_q[0], start_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (count_busy_q[1]) begin
      automatic logic [JobCountW-1:0] sum = '0;
      for (int p = 0; p < Parts; p++) begin
        sum = sum + JobCountW'(part_count_q[p]);
      end
      jobs_o <= sum;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_start_known, start_i, clk_i, rst_n_i)
  `BPDC_ASSERT(a_start_idle, !start_i || !busy_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_stream_range, !step_valid_o || (32'(step_stream_o) < NUM_STREAMS), clk_i, rst_n_i)
  `BPDC_ASSERT(a_count_ready, !(step_valid_o && step_ready_i) || !start_i && !count_busy_q[0],
               clk_i, rst_n_i)
  `BPDC_ASSERT(a_jobs_first, !step_valid_o || step_job_o || (job_groups_q == '0), clk_i, rst_n_i)

endmodule
