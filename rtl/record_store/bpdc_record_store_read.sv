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
    logic [DataW-1:0] data_hi;
    logic [DataW-1:0] data_lo;
    logic [2:0]       row;
    bpdc_rsrc_e       src;
    logic             poison;
    logic             job_last;
    bpdc_job_t        job;
  } row_entry_t;

  typedef struct packed {
    logic [2:0] row;
    bpdc_rsrc_e src;
    logic       check;
    bpdc_job_t  job;
  } flight_t;

  // ===========================================================================
  // Job queue
  // ===========================================================================

  logic      next_valid_q;
  bpdc_job_t next_job_q;
  logic      start_job;
  logic      redo;
  logic      redo_q;
  bpdc_job_t redo_job_q;
  logic      requeue;
  logic      hold_queue;
  logic      check_in_flight;
  flight_t   decode;
  logic      decode_valid;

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
  // Read sequencer
  // ===========================================================================

  logic                         active_q;
  logic       [            2:0] row_q;
  bpdc_rsrc_e                   src_q;
  bpdc_job_t                    job_q;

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
  // that record is checked. A poisoned settled record with an anchor then
  // squashes the reads issued after it, sends the started job back to the
  // queue and reads the anchor in the next read slot. The decision is
  // registered (redo_q) to keep the decoders out of the sequencer's path. A
  // poisoned real-time record ends its job, because the substitution
  // datapath keeps a copy of every real-time anchor.
  assign cur_active = redo_q || active_q;
  assign cur_row    = redo_q ? 3'd0 : row_q;
  assign cur_src    = redo_q ? RSRC_ANCHOR : src_q;
  assign cur_job    = redo_q ? redo_job_q : job_q;

  assign issue      = credit && (cur_active || next_valid_q);
  assign start_job  = credit && !cur_active && next_valid_q;
  assign issue_row  = cur_active ? cur_row : 3'd0;
  assign issue_src  = cur_active ? cur_src : next_src;
  assign issue_job  = cur_active ? cur_job : next_job_q;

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
      next_job_q <= job_i;
    end else if (requeue) begin
      next_job_q <= job_q;
    end
    if (redo_q) begin
      job_q <= redo_job_q;
    end else if (start_job) begin
      job_q <= next_job_q;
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
        && issue_job.anchor_valid && issue_job.settled;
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

  logic       [DataW-1:0] dec_data_lo_q;
  logic       [DataW-1:0] dec_data_hi_q;
  logic                   dec_single_lo_q;
  logic                   dec_single_hi_q;
  logic                   dec_double_lo_q;
  logic                   dec_double_hi_q;
  logic                   read_row;
  logic                   row_double;
  logic                   record_poison;
  logic                   poison_q;
  row_entry_t             entry_in;

  logic       [DataW-1:0] data_lo;
  logic       [DataW-1:0] data_hi;
  logic                   single_lo;
  logic                   single_hi;
  logic                   double_lo;
  logic                   double_hi;

  // The rows are decoded as they leave the array and the results are
  // registered, so the squash decision starts from flops and not from the
  // check bits' parity trees, whose inputs arrive from across the array
  bpdc_secded_dec u_dec_lo (
      .code_i  (ram_rdata_i[CodeW-1:0]),
      .data_o  (data_lo),
      .single_o(single_lo),
      .double_o(double_lo)
  );

  bpdc_secded_dec u_dec_hi (
      .code_i  (ram_rdata_i[2*CodeW-1:CodeW]),
      .data_o  (data_hi),
      .single_o(single_hi),
      .double_o(double_hi)
  );

  always_ff @(posedge clk_i) begin
    dec_data_lo_q   <= data_lo;
    dec_data_hi_q   <= data_hi;
    dec_single_lo_q <= single_lo;
    dec_single_hi_q <= single_hi;
    dec_double_lo_q <= double_lo;
    dec_double_hi_q <= double_hi;
  end

  // Rows of the no-data source are never read, so their stale RAM output
  // must not reach the words or the error counts.
  assign read_row      = decode_valid && (decode.src != RSRC_NONE);
  assign row_double    = read_row && (dec_double_lo_q || dec_double_hi_q);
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
      redo_job_q <= decode.job;
    end
  end

  always_comb begin
    entry_in.data_lo = read_row ? dec_data_lo_q : '0;
    entry_in.data_hi = read_row ? dec_data_hi_q : '0;
    entry_in.row = decode.row;
    entry_in.src = decode.src;
    entry_in.poison = (decode.row == LastRow) && record_poison;
    entry_in.job_last = (decode.row == LastRow) && !(decode.check && record_poison)
        && !(decode.src == RSRC_ANCHOR && decode.job.next_valid);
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
      head_q.job      <= head_in.job;
      word_q          <= head_in.data_lo;
    end else if (take && !half_q) begin
      word_q <= head_q.data_hi;
    end
  end

  assign rd_valid_o = head_valid_q;

  always_comb begin
    rd_o.data     = word_q;
    rd_o.word     = {head_q.row, half_q};
    rd_o.src      = head_q.src;
    rd_o.poison   = half_q && head_q.poison;
    rd_o.job_last = half_q && head_q.job_last;
    rd_o.job      = head_q.job;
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
      single_lo_q  <= read_row && dec_single_lo_q;
      single_hi_q  <= read_row && dec_single_hi_q;
      single_hi_qq <= single_hi_q;
      double_lo_q  <= read_row && dec_double_lo_q;
      double_hi_q  <= read_row && dec_double_hi_q;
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
  `BPDC_COVER(
      c_rt_poison_alone,
      read_row && decode.row == LastRow && decode.src == RSRC_RECORD && !decode.job.settled && decode.job.anchor_valid && record_poison,
      clk_i, rst_n_i)

endmodule
