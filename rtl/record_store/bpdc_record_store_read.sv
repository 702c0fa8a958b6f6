// =============================================================================
// bpdc_record_store_read.sv : job reads, SECDED check and poison
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_record_store_read
  import bpdc_pkg::*;
#(
    parameter  int unsigned NUM_RECORDS  = 16384,
    // Cycles from ram_re_o to ram_rdata_i
    parameter  int unsigned READ_LATENCY = 1,
    localparam int unsigned IdxW         = $clog2(NUM_RECORDS),
    localparam int unsigned RowAddrW     = IdxW + 3
) (
    input logic clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    input logic enable_i,
    input logic slot_i,

    // Jobs from the aligner
    input  logic      job_valid_i,
    output logic      job_ready_o,
    input  bpdc_job_t job_i,

    // Record array read port
    output logic                ram_re_o,
    output logic [RowAddrW-1:0] ram_addr_o,
    input  logic [ 2*CodeW-1:0] ram_rdata_i,

    // Words to the substitution datapath
    output logic         rd_valid_o,
    input  logic         rd_ready_i,
    output bpdc_rec_rd_t rd_o,

    // Error events, one per word
    output logic corrected_o,
    output logic poison_o
);

  localparam int unsigned RowFifoDepth = 4;
  localparam int unsigned RowFifoCntW = $clog2(RowFifoDepth + 1);
  localparam int unsigned BehindCntW = $clog2(RowFifoDepth);
  // The RAM data is registered once more before the decoders
  localparam int unsigned FlightLen = READ_LATENCY + 1;
  localparam int unsigned FlightCntW = $clog2(FlightLen + 1);
  localparam logic [2:0] LastRow = 3'd7;

  if (READ_LATENCY < 1 || READ_LATENCY > 7) begin : g_bad_latency
    $error("READ_LATENCY out of range");
  end

  typedef struct packed {
    logic                  lead;
    logic [LeadEntryW-1:0] entry;
    logic                  hit;
  } lead_t;

  typedef struct packed {
    logic [DataW-1:0] data_hi;
    logic [DataW-1:0] data_lo;
    logic [2:0]       row;
    bpdc_rsrc_e       src;
    logic             poison;
    logic             job_last;
    lead_t            lead;
    bpdc_job_t        job;
  } row_entry_t;

  typedef struct packed {
    logic [2:0] row;
    bpdc_rsrc_e src;
    logic       check;
    lead_t      lead;
    bpdc_job_t  job;
  } flight_t;

  // ===========================================================================
  // Job queue
  // ===========================================================================

  logic      next_valid_q;
  bpdc_job_t next_job_q;
  lead_t     next_lead_q;
  lead_t     take_lead;
  logic      start_job;
  logic      redo;
  logic      redo_q;
  bpdc_job_t redo_job_q;
  lead_t     redo_lead_q;
  logic      requeue;
  logic      hold_queue;
  logic      check_in_flight;
  flight_t   decode;
  logic      decode_valid;
  logic      read_row;
  logic      record_poison;

  assign job_ready_o = enable_i && !next_valid_q && !hold_queue;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      next_valid_q <= 1'b0;
    end else if (requeue || (job_valid_i && job_ready_o)) begin
      next_valid_q <= 1'b1;
    end else if (start_job) begin
      next_valid_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Lead anchors
  // ===========================================================================

  // Tags of the anchors that the substitution datapath keeps for the first
  // LeadCache real-time jobs of a close. A lead job uses the entry that its
  // stream owns, at whatever position. A stream without one takes an entry
  // that no earlier lead job of the close has claimed, the one whose stream
  // comes last in the close after its own, so an entry that a later lead
  // job of the close still needs is kept.
  localparam logic [LeadPosW:0] LeadLimit = (LeadPosW + 1)'(LeadCache);
  localparam int unsigned PendW = 2;

  logic [   LeadPosW:0] rt_jobs_q;
  logic [   LeadPosW:0] take_pos;
  logic                 take_rt;
  logic                 take_in_lead;
  logic [LeadCache-1:0] own_q;
  logic [LeadCache-1:0] own_d;
  logic [LeadCache-1:0] valid_q;
  logic [LeadCache-1:0] valid_d;
  logic [LeadCache-1:0] claimed_q;
  logic [LeadCache-1:0] claimed_d;
  logic [  StreamW-1:0] tag_stream_q      [LeadCache];
  logic [  RecordW-1:0] tag_index_q       [LeadCache];
  logic [    PendW-1:0] pending_q         [LeadCache];
  logic [LeadCache-1:0] claimed_now;
  logic [LeadCache-1:0] match;
  logic [LeadCache-1:0] match_hit;
  logic [LeadCache-1:0] below;
  logic [LeadCache-1:0] candidate;
  logic [LeadCache-1:0] victim;
  logic [LeadCache-1:0] take_one_hot;
  logic [LeadCache-1:0] pend_up;
  logic [LeadCache-1:0] pend_down;
  logic [LeadCache-1:0] tag_set;
  logic [LeadCache-1:0] tag_clear;
  logic                 owned;
  logic                 decode_record_end;
  logic [LeadCache-1:0] fill_q;
  logic                 fill_clean_q;
  logic [  StreamW-1:0] fill_stream_q;
  logic [  RecordW-1:0] fill_index_q;
  logic                 greater           [LeadCache] [LeadCache];
  logic [LeadCache-1:0] pend_full;
  logic [LeadCache-1:0] pend_empty;
  logic                 stream_twice;
  logic                 victim_needed;

  assign take_rt      = job_valid_i && job_ready_o && !job_i.settled;
  assign take_pos     = job_i.first ? '0 : rt_jobs_q;
  assign take_in_lead = (take_pos < LeadLimit);
  assign claimed_now  = job_i.first ? '0 : claimed_q;

  // Order of the tagged streams, from flops only
  always_comb begin
    for (int unsigned e = 0; e < LeadCache; e++) begin
      for (int unsigned f = 0; f < LeadCache; f++) begin
        greater[e][f] = (tag_stream_q[e] > tag_stream_q[f]);
      end
    end
  end

  // Entry of the stream, and its hit
  always_comb begin
    for (int unsigned e = 0; e < LeadCache; e++) begin
      match[e] = own_q[e] && (tag_stream_q[e] == job_i.stream);
      match_hit[e] = match[e] && valid_q[e] && (pending_q[e] == '0)
                  && (tag_index_q[e] == job_i.anchor);
      below[e] = (tag_stream_q[e] < job_i.stream);
      candidate[e] = !claimed_now[e];
    end
  end

  // Victim: a free entry first, then the owned stream that the close
  // reaches last after the job's own. A stream below the job's own has no
  // job left in this close. Ties go to the lower entry.
  always_comb begin
    for (int unsigned e = 0; e < LeadCache; e++) begin
      victim[e] = candidate[e];
      for (int unsigned f = 0; f < LeadCache; f++) begin
        if (f != e && candidate[f]) begin
          if (own_q[e] != own_q[f]) begin
            victim[e] = victim[e] && !own_q[e];
          end else if (own_q[e] && below[e] != below[f]) begin
            victim[e] = victim[e] && below[e];
          end else if (own_q[e] && tag_stream_q[e] != tag_stream_q[f]) begin
            victim[e] = victim[e] && greater[e][f];
          end else begin
            victim[e] = victim[e] && (e < f);
          end
        end
      end
    end
  end

  always_comb begin
    owned = |match;
    take_one_hot = owned ? match : victim;
    take_lead.lead = take_in_lead && (owned || job_i.present);
    take_lead.entry = '0;
    for (int unsigned e = 0; e < LeadCache; e++) begin
      if (take_lead.lead && take_one_hot[e]) begin
        take_lead.entry = LeadEntryW'(e);
      end
    end
    take_lead.hit = take_in_lead && job_i.present && job_i.anchor_valid && |match_hit;
  end

  // A lead record that reads clean fills its entry. The entry's tag is set
  // only if the entry still belongs to the job's stream. The check is
  // registered once before it reaches the tags, to keep the decoders out of
  // the tag path, and the entry stays pending until then.
  assign decode_record_end = read_row && (decode.row == LastRow) && (decode.src == RSRC_RECORD)
                          && decode.lead.lead;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      fill_q <= '0;
    end else begin
      for (int unsigned e = 0; e < LeadCache; e++) begin
        fill_q[e] <= decode_record_end && (decode.lead.entry == LeadEntryW'(e));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    fill_clean_q  <= !record_poison;
    fill_stream_q <= decode.job.stream;
    fill_index_q  <= decode.job.index;
  end

  always_comb begin
    for (int unsigned e = 0; e < LeadCache; e++) begin
      pend_up[e]   = take_rt && take_lead.lead && job_i.present && take_one_hot[e];
      pend_down[e] = fill_q[e];
      tag_set[e]   = fill_q[e] && fill_clean_q && own_q[e] && (tag_stream_q[e] == fill_stream_q);
      tag_clear[e] = fill_q[e] && fill_clean_q && !tag_set[e];
    end
  end

  // A take is later in job order than a decode in the same cycle, so its
  // change of an entry wins
  always_comb begin
    own_d     = own_q;
    valid_d   = (valid_q | tag_set) & ~tag_clear;
    claimed_d = claimed_q;
    if (take_rt) begin
      claimed_d = claimed_now;
      if (take_lead.lead) begin
        claimed_d = claimed_d | take_one_hot;
      end
      if (take_lead.lead && !owned) begin
        own_d   = own_d | take_one_hot;
        valid_d = valid_d & ~take_one_hot;
      end

      // A stream read outside the lead moves its anchor away
      if (!take_in_lead) begin
        own_d   = own_d & ~match;
        valid_d = valid_d & ~match;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rt_jobs_q <= '0;
      own_q     <= '0;
      valid_q   <= '0;
      claimed_q <= '0;
      for (int unsigned e = 0; e < LeadCache; e++) begin
        pending_q[e] <= '0;
      end
    end else begin
      own_q     <= own_d;
      valid_q   <= valid_d;
      claimed_q <= claimed_d;
      for (int unsigned e = 0; e < LeadCache; e++) begin
        pending_q[e] <= pending_q[e] + PendW'(pend_up[e]) - PendW'(pend_down[e]);
      end
      if (take_rt) begin
        rt_jobs_q <= take_in_lead ? take_pos + 1'b1 : take_pos;
      end
    end
  end

  // Checked state
  assign victim_needed = take_rt && take_in_lead && !owned && job_i.present;

  always_comb begin
    stream_twice = 1'b0;
    for (int unsigned e = 0; e < LeadCache; e++) begin
      pend_full[e]  = (pending_q[e] == '1);
      pend_empty[e] = (pending_q[e] == '0);
      for (int unsigned f = e + 1; f < LeadCache; f++) begin
        stream_twice = stream_twice || (own_q[e] && own_q[f] && tag_stream_q[e] == tag_stream_q[f]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < LeadCache; e++) begin
      if (tag_set[e]) begin
        tag_index_q[e] <= fill_index_q;
      end
    end
    for (int unsigned e = 0; e < LeadCache; e++) begin
      if (take_rt && take_lead.lead && !owned && take_one_hot[e]) begin
        tag_stream_q[e] <= job_i.stream;
      end
    end
  end

  // ===========================================================================
  // Read sequencer
  // ===========================================================================

  logic                         active_q;
  logic       [            2:0] row_q;
  bpdc_rsrc_e                   src_q;
  bpdc_job_t                    job_q;
  lead_t                        lead_q;

  logic                         cur_active;
  logic       [            2:0] cur_row;
  bpdc_rsrc_e                   cur_src;
  bpdc_job_t                    cur_job;

  logic       [RowFifoCntW-1:0] fifo_count;
  logic       [ FlightCntW-1:0] flight_count;
  logic                         credit;
  logic                         issue;
  logic       [            2:0] issue_row;
  bpdc_rsrc_e                   issue_src;
  bpdc_job_t                    issue_job;
  lead_t                        issue_lead;
  logic       [       IdxW-1:0] row_index;
  bpdc_rsrc_e                   next_src;
  logic                         follow;

  assign credit = slot_i && (32'(fifo_count) + 32'(flight_count) < RowFifoDepth);

  always_comb begin
    if (next_job_q.present) begin
      next_src = RSRC_RECORD;
    end else if (next_job_q.anchor_valid) begin
      next_src = RSRC_ANCHOR;
    end else begin
      next_src = RSRC_NONE;
    end
  end

  // The next job starts as soon as the last row of a record is issued, before
  // that record is checked. A poisoned record with an anchor then squashes
  // the reads issued after it, sends the started job back to the queue and
  // reads the anchor in the next read slot. The decision is registered
  // (redo_q) to keep the decoders out of the sequencer's path.
  assign cur_active = redo_q || active_q;
  assign cur_row    = redo_q ? 3'd0 : row_q;
  assign cur_src    = redo_q ? RSRC_ANCHOR : src_q;
  assign cur_job    = redo_q ? redo_job_q : job_q;

  assign issue      = credit && (cur_active || next_valid_q);
  assign start_job  = credit && !cur_active && next_valid_q;
  assign issue_row  = cur_active ? cur_row : 3'd0;
  assign issue_src  = cur_active ? cur_src : next_src;
  assign issue_job  = cur_active ? cur_job : next_job_q;
  assign issue_lead = cur_active ? (redo_q ? redo_lead_q : lead_q) : next_lead_q;

  // A settled anchor is followed by the later end in the same job
  assign follow     = (issue_src == RSRC_ANCHOR) && issue_job.next_valid;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      active_q <= 1'b0;
      row_q    <= '0;
      src_q    <= RSRC_NONE;
    end else if (issue) begin
      active_q <= (issue_row != LastRow) || follow;
      row_q    <= issue_row + 3'd1;
      src_q    <= (issue_row == LastRow && follow) ? RSRC_NEXT : issue_src;
    end else if (redo_q) begin
      active_q <= 1'b1;
      row_q    <= '0;
      src_q    <= RSRC_ANCHOR;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_valid_i && job_ready_o) begin
      next_job_q  <= job_i;
      next_lead_q <= take_rt ? take_lead : '0;
    end else if (requeue) begin
      next_job_q  <= job_q;
      next_lead_q <= lead_q;
    end
    if (redo_q) begin
      job_q  <= redo_job_q;
      lead_q <= redo_lead_q;
    end else if (start_job) begin
      job_q  <= next_job_q;
      lead_q <= next_lead_q;
    end
  end

  always_comb begin
    unique case (issue_src)
      RSRC_ANCHOR: row_index = issue_job.anchor[IdxW-1:0];
      RSRC_NEXT:   row_index = issue_job.next_index[IdxW-1:0];
      default:     row_index = issue_job.index[IdxW-1:0];
    endcase
  end

  assign ram_re_o   = issue && (issue_src != RSRC_NONE);
  assign ram_addr_o = {row_index, issue_row};

  // ===========================================================================
  // Reads in flight
  // ===========================================================================

  logic    [FlightLen-1:0] flight_valid_q;
  flight_t                 flight_q       [FlightLen];
  flight_t                 issue_flight;

  always_comb begin
    issue_flight.row = issue_row;
    issue_flight.src = issue_src;
    issue_flight.check = (issue_row == LastRow) && (issue_src == RSRC_RECORD)
        && issue_job.anchor_valid && !issue_lead.hit;
    issue_flight.lead = issue_lead;
    issue_flight.job = issue_job;
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      flight_valid_q <= '0;
    end else if (redo_q) begin
      flight_valid_q <= FlightLen'(issue);
    end else begin
      flight_valid_q <= (flight_valid_q << 1) | FlightLen'(issue);
    end
  end

  always_ff @(posedge clk_i) begin
    flight_q[0] <= issue_flight;
    for (int unsigned stage = 1; stage < FlightLen; stage++) begin
      flight_q[stage] <= flight_q[stage-1];
    end
  end

  // A job taken while a checked record is in flight could meet a requeue
  always_comb begin
    flight_count    = '0;
    check_in_flight = 1'b0;
    for (int unsigned stage = 0; stage < FlightLen; stage++) begin
      flight_count    = flight_count + FlightCntW'(flight_valid_q[stage]);
      check_in_flight = check_in_flight || (flight_valid_q[stage] && flight_q[stage].check);
    end
  end

  assign decode       = flight_q[FlightLen-1];
  assign decode_valid = flight_valid_q[FlightLen-1];

  // ===========================================================================
  // Decode
  // ===========================================================================

  logic       [  DataW-1:0] data_lo;
  logic       [  DataW-1:0] data_hi;
  logic                     single_lo;
  logic                     single_hi;
  logic                     double_lo;
  logic                     double_hi;
  logic                     row_double;
  logic                     poison_q;
  row_entry_t               entry_in;

  logic       [2*CodeW-1:0] ram_rdata_q;

  always_ff @(posedge clk_i) begin
    ram_rdata_q <= ram_rdata_i;
  end

  bpdc_secded_dec u_dec_lo (
      .code_i  (ram_rdata_q[CodeW-1:0]),
      .data_o  (data_lo),
      .single_o(single_lo),
      .double_o(double_lo)
  );

  bpdc_secded_dec u_dec_hi (
      .code_i  (ram_rdata_q[2*CodeW-1:CodeW]),
      .data_o  (data_hi),
      .single_o(single_hi),
      .double_o(double_hi)
  );

  // Rows of the no-data source are never read, so their stale RAM output
  // must not reach the words or the error counts.
  assign read_row      = decode_valid && (decode.src != RSRC_NONE);
  assign row_double    = read_row && (double_lo || double_hi);
  assign record_poison = ((decode.row != '0) && poison_q) || row_double;

  // Squash and anchor
  assign redo          = decode_valid && decode.check && record_poison;
  assign requeue       = redo_q && active_q;
  assign hold_queue    = active_q && (redo_q || check_in_flight);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      redo_q <= 1'b0;
    end else begin
      redo_q <= redo;
    end
  end

  always_ff @(posedge clk_i) begin
    if (decode_valid && decode.check) begin
      redo_job_q  <= decode.job;
      redo_lead_q <= decode.lead;
    end
  end

  always_comb begin
    entry_in.data_lo = read_row ? data_lo : '0;
    entry_in.data_hi = read_row ? data_hi : '0;
    entry_in.row = decode.row;
    entry_in.src = decode.src;
    entry_in.poison = (decode.row == LastRow) && record_poison;
    entry_in.job_last = (decode.row == LastRow) && !(decode.check && record_poison)
        && !(decode.src == RSRC_ANCHOR && decode.job.next_valid);
    entry_in.lead = decode.lead;
    entry_in.job = decode.job;
  end

  // Poison collects over the rows of one record as they are decoded
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      poison_q <= 1'b0;
    end else if (decode_valid) begin
      poison_q <= record_poison;
    end
  end

  // ===========================================================================
  // Row buffer and word output
  // ===========================================================================

  // The row at the head of the buffer is held apart from the FIFO behind
  // it, and the word on rd_o.data is a register of its own, so that no
  // select runs from the half flag or the FIFO's read mux to the port. A
  // row decoded while the buffer is empty goes straight to the head, so a
  // row is offered in the cycle after its decode, as from a plain FIFO.
  typedef struct packed {
    logic [DataW-1:0] data_hi;
    logic [2:0]       row;
    bpdc_rsrc_e       src;
    logic             poison;
    logic             job_last;
    lead_t            lead;
    bpdc_job_t        job;
  } head_t;

  logic                        fifo_empty;
  logic                        fifo_full;
  logic                        fifo_push;
  logic                        fifo_pop;
  logic       [BehindCntW-1:0] fifo_rows;
  row_entry_t                  fifo_out;
  logic                        head_valid_q;
  head_t                       head_q;
  logic       [     DataW-1:0] word_q;
  logic                        half_q;
  logic                        take;
  logic                        head_free;
  logic                        head_load;
  row_entry_t                  head_in;

  assign take       = head_valid_q && rd_ready_i;
  assign head_free  = !head_valid_q || (take && half_q);
  assign head_load  = head_free && (!fifo_empty || decode_valid);
  assign head_in    = fifo_empty ? entry_in : fifo_out;
  assign fifo_pop   = head_free && !fifo_empty;
  assign fifo_push  = decode_valid && !(head_free && fifo_empty);
  assign fifo_count = RowFifoCntW'(fifo_rows) + RowFifoCntW'(head_valid_q);

  bpdc_fifo_sync #(
      .WIDTH($bits(row_entry_t)),
      .DEPTH(RowFifoDepth - 1)
  ) u_row_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (fifo_push),
      .wdata_i(entry_in),
      .full_o (fifo_full),
      .pop_i  (fifo_pop),
      .rdata_o(fifo_out),
      .empty_o(fifo_empty),
      .count_o(fifo_rows)
  );

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      head_valid_q <= 1'b0;
      half_q       <= 1'b0;
    end else begin
      if (head_free) begin
        head_valid_q <= head_load;
      end
      if (take) begin
        half_q <= !half_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head_q.data_hi  <= head_in.data_hi;
      head_q.row      <= head_in.row;
      head_q.src      <= head_in.src;
      head_q.poison   <= head_in.poison;
      head_q.job_last <= head_in.job_last;
      head_q.lead     <= head_in.lead;
      head_q.job      <= head_in.job;
      word_q          <= head_in.data_lo;
    end else if (take && !half_q) begin
      word_q <= head_q.data_hi;
    end
  end

  assign rd_valid_o = head_valid_q;

  always_comb begin
    rd_o.data          = word_q;
    rd_o.word          = {head_q.row, half_q};
    rd_o.src           = head_q.src;
    rd_o.poison        = half_q && head_q.poison;
    rd_o.job_last      = half_q && head_q.job_last;
    rd_o.lead          = head_q.lead.lead;
    rd_o.lead_entry    = head_q.lead.entry;
    rd_o.anchor_cached = head_q.lead.hit;
    rd_o.job           = head_q.job;
  end

  // ===========================================================================
  // Error events
  // ===========================================================================

  // The high word's event trails the low word's by a cycle, so each word
  // counts once. Decodes are at least two cycles apart.
  logic single_lo_q;
  logic single_hi_q;
  logic single_hi_qq;
  logic double_lo_q;
  logic double_hi_q;
  logic double_hi_qq;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      single_lo_q  <= 1'b0;
      single_hi_q  <= 1'b0;
      single_hi_qq <= 1'b0;
      double_lo_q  <= 1'b0;
      double_hi_q  <= 1'b0;
      double_hi_qq <= 1'b0;
    end else begin
      single_lo_q  <= read_row && single_lo;
      single_hi_q  <= read_row && single_hi;
      single_hi_qq <= single_hi_q;
      double_lo_q  <= read_row && double_lo;
      double_hi_q  <= read_row && double_hi;
      double_hi_qq <= double_hi_q;
    end
  end

  assign corrected_o = single_lo_q || single_hi_qq;
  assign poison_o    = double_lo_q || double_hi_qq;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_HANDSHAKE(a_rd_hs, rd_valid_o, rd_ready_i, rd_o, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_row_fifo, fifo_push, fifo_full, clk_i, rst_n_i)
  `BPDC_ASSERT(a_issue_on_slot, !issue || slot_i, clk_i, rst_n_i)
  `BPDC_ASSERT(a_requeue_room, !requeue || !next_valid_q, clk_i, rst_n_i)
  `BPDC_ASSERT(a_job_index_range,
               !(job_valid_i && job_ready_o) || !job_i.present || (32'(job_i.index) < NUM_RECORDS),
               clk_i, rst_n_i)
  `BPDC_ASSERT(
      a_job_anchor_range,
      !(job_valid_i && job_ready_o) || !job_i.anchor_valid || (32'(job_i.anchor) < NUM_RECORDS),
      clk_i, rst_n_i)
  `BPDC_ASSERT(
      a_job_next_range,
      !(job_valid_i && job_ready_o) || !job_i.next_valid || (32'(job_i.next_index) < NUM_RECORDS),
      clk_i, rst_n_i)
  `BPDC_ASSERT(a_next_has_anchor,
               !(job_valid_i && job_ready_o) || !job_i.next_valid || job_i.anchor_valid, clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_job_known, !job_valid_i || !$isunknown(job_i), clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_rd_valid_known, rd_valid_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_single_event, !(single_lo_q && single_hi_qq), clk_i, rst_n_i)
  `BPDC_ASSERT(a_double_event, !(double_lo_q && double_hi_qq), clk_i, rst_n_i)
  `BPDC_COVER(c_anchor_reread, redo, clk_i, rst_n_i)
  `BPDC_COVER(c_requeue, requeue, clk_i, rst_n_i)
  `BPDC_COVER(c_back_to_back, decode_valid && decode.check && !redo && active_q, clk_i, rst_n_i)
  `BPDC_COVER(c_later_end, issue && issue_src == RSRC_NEXT && issue_row == LastRow, clk_i, rst_n_i)
  `BPDC_COVER(c_redo_later_end, redo && decode.job.next_valid, clk_i, rst_n_i)
  `BPDC_ASSERT(a_lead_pending_room, (pend_up & pend_full & ~pend_down) == '0, clk_i, rst_n_i)
  `BPDC_ASSERT(a_lead_pending_taken, (pend_down & pend_empty & ~pend_up) == '0, clk_i, rst_n_i)
  `BPDC_ASSERT(a_lead_victim, !victim_needed || $onehot(victim), clk_i, rst_n_i)
  `BPDC_ASSERT(a_lead_stream_once, !stream_twice, clk_i, rst_n_i)
  `BPDC_COVER(c_lead_hit_moved,
              take_rt && take_lead.hit && take_lead.entry != LeadEntryW'(take_pos), clk_i, rst_n_i)
  `BPDC_COVER(c_lead_victim_owned, victim_needed && (victim & own_q) != '0, clk_i, rst_n_i)
  `BPDC_COVER(c_lead_hit_poisoned,
              read_row && decode.row == LastRow && decode.lead.hit && record_poison, clk_i, rst_n_i)

endmodule
