// =============================================================================
// bpdc_record_store_read.sv : job reads, SECDED check and poison
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_record_store_read
  import bpdc_pkg::*;
#(
    parameter  int unsigned NUM_RECORDS = 16384,
    localparam int unsigned IdxW        = $clog2(NUM_RECORDS),
    localparam int unsigned RowAddrW    = IdxW + 3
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
  localparam logic [2:0] LastRow = 3'd7;

  typedef struct packed {
    logic [DataW-1:0] data_hi;
    logic [DataW-1:0] data_lo;
    logic [2:0]       row;
    bpdc_rsrc_e       src;
    logic             poison;
    logic             job_last;
    bpdc_job_t        job;
  } row_entry_t;

  // ===========================================================================
  // Job queue
  // ===========================================================================

  logic      next_valid_q;
  bpdc_job_t next_job_q;
  logic      start_job;

  assign job_ready_o = enable_i && !next_valid_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      next_valid_q <= 1'b0;
    end else if (job_valid_i && job_ready_o) begin
      next_valid_q <= 1'b1;
    end else if (start_job) begin
      next_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_valid_i && job_ready_o) begin
      next_job_q <= job_i;
    end
  end

  // ===========================================================================
  // Read sequencer
  // ===========================================================================

  logic                         active_q;
  logic                         check_q;
  logic       [            2:0] row_q;
  bpdc_rsrc_e                   src_q;
  bpdc_job_t                    job_q;
  logic                         poison_q;
  logic                         in_flight_q;
  logic       [            2:0] flight_row_q;

  logic       [RowFifoCntW-1:0] fifo_count;
  logic                         credit;
  logic                         issue;
  logic                         start_anchor;
  logic       [       IdxW-1:0] row_index;
  bpdc_rsrc_e                   next_src;

  assign credit = slot_i && (32'(fifo_count) + 32'(in_flight_q) < RowFifoDepth);

  always_comb begin
    if (next_job_q.present) begin
      next_src = RSRC_RECORD;
    end else if (next_job_q.anchor_valid) begin
      next_src = RSRC_ANCHOR;
    end else begin
      next_src = RSRC_NONE;
    end
  end

  // The poison of the record just read is known by the next read slot, which
  // decides between its anchor and the next job.
  always_comb begin
    issue        = 1'b0;
    start_anchor = 1'b0;
    start_job    = 1'b0;
    if (credit) begin
      if (active_q && !check_q) begin
        issue = 1'b1;
      end else if (active_q && check_q && poison_q) begin
        issue        = 1'b1;
        start_anchor = 1'b1;
      end else if (next_valid_q) begin
        issue     = 1'b1;
        start_job = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      active_q    <= 1'b0;
      check_q     <= 1'b0;
      row_q       <= '0;
      src_q       <= RSRC_NONE;
      in_flight_q <= 1'b0;
    end else begin
      in_flight_q <= issue;

      if (start_job) begin
        active_q <= 1'b1;
        check_q  <= 1'b0;
        src_q    <= next_src;
        row_q    <= 3'd1;
      end else if (start_anchor) begin
        check_q <= 1'b0;
        src_q   <= RSRC_ANCHOR;
        row_q   <= 3'd1;
      end else if (issue) begin
        row_q <= row_q + 3'd1;
        if (row_q == LastRow) begin
          if (src_q == RSRC_RECORD && job_q.anchor_valid) begin
            check_q <= 1'b1;
          end else begin
            active_q <= 1'b0;
          end
        end
      end else if (credit && check_q) begin
        active_q <= 1'b0;
        check_q  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_job) begin
      job_q <= next_job_q;
    end
    if (issue) begin
      flight_row_q <= (start_job || start_anchor) ? 3'd0 : row_q;
    end
  end

  always_comb begin
    if (start_job) begin
      row_index = next_job_q.present ? next_job_q.index[IdxW-1:0] : next_job_q.anchor[IdxW-1:0];
    end else if (start_anchor || src_q == RSRC_ANCHOR) begin
      row_index = job_q.anchor[IdxW-1:0];
    end else begin
      row_index = job_q.index[IdxW-1:0];
    end
  end

  assign ram_re_o   = issue && (start_job ? (next_src != RSRC_NONE) : (src_q != RSRC_NONE));
  assign ram_addr_o = {row_index, (start_job || start_anchor) ? 3'd0 : row_q};

  // ===========================================================================
  // Decode
  // ===========================================================================

  logic       [DataW-1:0] data_lo;
  logic       [DataW-1:0] data_hi;
  logic                   single_lo;
  logic                   single_hi;
  logic                   double_lo;
  logic                   double_hi;
  logic                   read_row;
  logic                   row_double;
  logic                   record_poison;
  row_entry_t             entry_in;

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

  // Rows of the no-data source are never read, so their stale RAM output
  // must not reach the words or the error counts.
  assign read_row      = in_flight_q && (src_q != RSRC_NONE);
  assign row_double    = read_row && (double_lo || double_hi);
  assign record_poison = poison_q || row_double;

  always_comb begin
    entry_in.data_lo = read_row ? data_lo : '0;
    entry_in.data_hi = read_row ? data_hi : '0;
    entry_in.row = flight_row_q;
    entry_in.src = src_q;
    entry_in.poison = (flight_row_q == LastRow) && record_poison;
    entry_in.job_last = (flight_row_q == LastRow)
        && !(src_q == RSRC_RECORD && job_q.anchor_valid && record_poison);
    entry_in.job = job_q;
  end

  // Poison collects over one record and clears with the issue of its row 0.
  // Issues fall on read slots and decodes between them, so the two never meet.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      poison_q <= 1'b0;
    end else if (issue && (start_job || start_anchor)) begin
      poison_q <= 1'b0;
    end else if (row_double) begin
      poison_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Row buffer and word output
  // ===========================================================================

  logic       fifo_empty;
  logic       fifo_full;
  logic       fifo_pop;
  logic       half_q;
  row_entry_t entry_out;

  bpdc_fifo_sync #(
      .WIDTH($bits(row_entry_t)),
      .DEPTH(RowFifoDepth)
  ) u_row_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (in_flight_q),
      .wdata_i(entry_in),
      .full_o (fifo_full),
      .pop_i  (fifo_pop),
      .rdata_o(entry_out),
      .empty_o(fifo_empty),
      .count_o(fifo_count)
  );

  assign rd_valid_o = !fifo_empty;
  assign fifo_pop   = rd_valid_o && rd_ready_i && half_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      half_q <= 1'b0;
    end else if (rd_valid_o && rd_ready_i) begin
      half_q <= !half_q;
    end
  end

  always_comb begin
    rd_o.data     = half_q ? entry_out.data_hi : entry_out.data_lo;
    rd_o.word     = {entry_out.row, half_q};
    rd_o.src      = entry_out.src;
    rd_o.poison   = half_q && entry_out.poison;
    rd_o.job_last = half_q && entry_out.job_last;
    rd_o.job      = entry_out.job;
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
  `BPDC_ASSERT_NO_OVERFLOW(a_row_fifo, in_flight_q, fifo_full, clk_i, rst_n_i)
  `BPDC_ASSERT(a_issue_on_slot, !issue || slot_i, clk_i, rst_n_i)
  `BPDC_ASSERT(a_decode_off_slot, !in_flight_q || !slot_i, clk_i, rst_n_i)
  `BPDC_ASSERT(a_job_index_range,
               !(job_valid_i && job_ready_o) || !job_i.present || (32'(job_i.index) < NUM_RECORDS),
               clk_i, rst_n_i)
  `BPDC_ASSERT(
      a_job_anchor_range,
      !(job_valid_i && job_ready_o) || !job_i.anchor_valid || (32'(job_i.anchor) < NUM_RECORDS),
      clk_i, rst_n_i)
  `BPDC_ASSERT(a_job_known, !job_valid_i || !$isunknown(job_i), clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_rd_valid_known, rd_valid_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_single_event, !(single_lo_q && single_hi_qq), clk_i, rst_n_i)
  `BPDC_ASSERT(a_double_event, !(double_lo_q && double_hi_qq), clk_i, rst_n_i)
  `BPDC_COVER(c_anchor_reread, start_anchor, clk_i, rst_n_i)
  `BPDC_COVER(c_back_to_back, start_job && check_q, clk_i, rst_n_i)

endmodule
