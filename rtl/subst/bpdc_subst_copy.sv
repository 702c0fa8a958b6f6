// =============================================================================
// bpdc_subst_copy.sv : copies of the real-time anchors
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_subst_copy
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 512
) (
    input logic clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n_i,
    /* verilator lint_on SYNCASYNCNET */

    // Record words taken into the job buffer slot_i. first_i marks a job's
    // first word, and clean_i a clean record with the job's last word.
    input logic         take_i,
    input logic         first_i,
    input logic         slot_i,
    // Not every field of the job is read
    /* verilator lint_off UNUSEDSIGNAL */
    input bpdc_rec_rd_t rd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         clean_i,

    // Time and frequency of the copy and the job's slot time, for the
    // extrapolation angle
    output logic                  angle_valid_o,
    output bpdc_rec_time_t        anchor_time_o,
    output logic signed    [31:0] anchor_freq_o,
    output bpdc_rec_time_t        slot_time_o,

    // The copy read for the job being taken is whole, has no uncorrectable
    // word and is tagged with the job's anchor
    output logic copy_ok_o,

    // The job ending now takes its words from the copy, whose SECDED events
    // are then pulsed, one word per cycle
    input  logic used_i,
    output logic corrected_o,
    output logic uncorrectable_o,

    // Copy words of a job buffer, one cycle after emit_i
    input  logic                emit_i,
    input  logic                emit_slot_i,
    input  logic [WordIdxW-1:0] emit_word_i,
    output logic [   DataW-1:0] anchor_o
);

  localparam int unsigned RowWords = 4;
  localparam int unsigned Rows = RecordWords / RowWords;
  localparam int unsigned RowIdxW = $clog2(Rows);
  localparam int unsigned LaneW = $clog2(RowWords);
  localparam int unsigned RowW = RowWords * CodeW;
  localparam int unsigned StreamIdxW = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam int unsigned CopyAddrW = StreamIdxW + RowIdxW;
  localparam logic [RowIdxW-1:0] LastRow = RowIdxW'(Rows - 1);
  localparam logic [WordIdxW-1:0] TagWord = WordIdxW'(RecWordSpare);
  localparam int unsigned TagLane = RecWordSpare % RowWords;
  localparam int unsigned TimeLane = RecWordTime % RowWords;
  localparam int unsigned FreqLane = RecWordFreq % RowWords;
  localparam int unsigned EventW = $clog2(RecordWords + 1) + 1;

  if (NUM_STREAMS < 2 || NUM_STREAMS > MaxStreams) begin : g_bad_streams
    $error("NUM_STREAMS out of range");
  end

  if (RecWordTime / RowWords != 0 || RecWordFreq / RowWords != 0
      || RecWordSpare / RowWords != Rows - 1) begin : g_bad_layout
    $error("time and frequency words must share row 0, the tag the last row");
  end

  typedef logic [StreamIdxW-1:0] stream_t;

  // ===========================================================================
  // Port turns
  // ===========================================================================

  // The copy RAM has one port. Reads and writes take alternate cycles, so
  // the read of a job's copy never waits for a write. read_turn_q is high in
  // the cycle that loads the RAM inputs for a read.
  logic read_turn_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      read_turn_q <= 1'b0;
    end else begin
      read_turn_q <= !read_turn_q;
    end
  end

  // ===========================================================================
  // Stage
  // ===========================================================================

  // The words of every real-time record are encoded as they are taken, with
  // the record index in place of word 15, and wait in the stage of their
  // job buffer until the record is known to be clean.
  logic               rt_record;
  logic               stage_we;
  logic [  DataW-1:0] stage_data;
  logic [  CodeW-1:0] stage_code;
  logic [   RowW-1:0] stage_rdata;
  logic               write_load;
  logic               write_slot;
  logic [RowIdxW-1:0] write_row;

  assign rt_record  = (rd_i.src == RSRC_RECORD) && !rd_i.job.settled;
  assign stage_we   = take_i && rt_record;
  assign stage_data = (rd_i.word == TagWord) ? DataW'(rd_i.job.index) : rd_i.data;

  bpdc_secded_enc u_enc (
      .data_i(stage_data),
      .code_o(stage_code)
  );

  for (genvar lane = 0; lane < RowWords; lane++) begin : g_stage
    bpdc_ram_1r1w #(
        .DEPTH(2 * Rows),
        .WIDTH(CodeW)
    ) u_stage (
        .clk_i  (clk_i),
        .we_i   (stage_we && (rd_i.word[LaneW-1:0] == LaneW'(lane))),
        .waddr_i({slot_i, rd_i.word[WordIdxW-1:LaneW]}),
        .wdata_i(stage_code),
        .re_i   (write_load),
        .raddr_i({write_slot, write_row}),
        .rdata_o(stage_rdata[lane*CodeW+:CodeW])
    );
  end

  // ===========================================================================
  // Writes
  // ===========================================================================

  // A clean real-time record is written into its stream's copy from the
  // last word of its job on, one row on each write turn. Its first row is
  // loaded in the cycle of that word when the turn allows, so every row is
  // written before the next job can read it.
  logic                  drain_start;
  logic                  write_busy_q;
  logic    [RowIdxW-1:0] write_row_q;
  logic                  write_slot_q;
  stream_t               write_stream_q;
  stream_t               write_stream;

  assign drain_start  = take_i && rd_i.job_last && clean_i && rd_i.job.present && !rd_i.job.settled;
  assign write_load   = !read_turn_q && (drain_start || write_busy_q);
  assign write_stream = drain_start ? stream_t'(rd_i.job.stream) : write_stream_q;
  assign write_slot   = drain_start ? slot_i : write_slot_q;
  assign write_row    = drain_start ? '0 : write_row_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      write_busy_q <= 1'b0;
      write_row_q  <= '0;
    end else if (write_load) begin
      write_busy_q <= (write_row != LastRow);
      write_row_q  <= write_row + 1'b1;
    end else if (drain_start) begin
      write_busy_q <= 1'b1;
      write_row_q  <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (drain_start) begin
      write_stream_q <= stream_t'(rd_i.job.stream);
      write_slot_q   <= slot_i;
    end
  end

  // ===========================================================================
  // Reads
  // ===========================================================================

  // A real-time job with a present record and an anchor reads its stream's
  // copy from its first word on, one row on each read turn, in case the
  // record reads poisoned
  logic                         read_start;
  logic                         read_load;
  logic                         read_busy_q;
  logic           [RowIdxW-1:0] read_row_q;
  logic                         read_slot_q;
  logic           [RecordW-1:0] read_anchor_q;
  bpdc_rec_time_t               read_time_q;
  stream_t                      read_stream_q;
  stream_t                      read_stream;
  logic           [RowIdxW-1:0] read_row;

  assign read_start  = take_i && first_i && rt_record && rd_i.job.anchor_valid;
  assign read_load   = read_turn_q && (read_start || read_busy_q);
  assign read_stream = read_start ? stream_t'(rd_i.job.stream) : read_stream_q;
  assign read_row    = read_start ? '0 : read_row_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      read_busy_q <= 1'b0;
      read_row_q  <= '0;
    end else if (read_load) begin
      read_busy_q <= (read_row != LastRow);
      read_row_q  <= read_row + 1'b1;
    end else if (read_start) begin
      read_busy_q <= 1'b1;
      read_row_q  <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_start) begin
      read_stream_q <= stream_t'(rd_i.job.stream);
      read_slot_q   <= slot_i;
      read_anchor_q <= rd_i.job.anchor;
      read_time_q   <= {rd_i.job.slot.sec, 32'(rd_i.job.slot.ns)};
    end
  end

  // ===========================================================================
  // Copy RAM
  // ===========================================================================

  logic                 ram_en_q;
  logic                 ram_we_q;
  logic [CopyAddrW-1:0] ram_addr_q;
  logic [     RowW-1:0] ram_rdata;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      ram_en_q <= 1'b0;
    end else begin
      ram_en_q <= read_load || write_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_load || write_load) begin
      ram_we_q   <= write_load;
      ram_addr_q <= write_load ? {write_stream, write_row} : {read_stream, read_row};
    end
  end

  // The stage is read in the cycle that loads the write, so its output is
  // the write data of the next cycle
  bpdc_ram_sp #(
      .DEPTH       (NUM_STREAMS * Rows),
      .WIDTH       (RowW),
      .READ_LATENCY(1)
  ) u_copy_ram (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .en_i   (ram_en_q),
      .we_i   (ram_we_q),
      .addr_i (ram_addr_q),
      .wdata_i(stage_rdata),
      .rdata_o(ram_rdata)
  );

  // ===========================================================================
  // Decode and check
  // ===========================================================================

  // Row of a read in each cycle after its load: RAM access, RAM output,
  // registered output at the decoders
  logic [               2:0]              pipe_valid_q;
  logic [               2:0][RowIdxW-1:0] pipe_row_q;
  logic [          RowW-1:0]              rdata_q;
  logic [      RowWords-1:0]              uncorrectable;
  logic [      RowWords-1:0]              single;
  logic [      RowWords-1:0]              row_single_q;
  logic [      RowWords-1:0]              row_double_q;
  logic [RowWords*DataW-1:0]              decoded;
  logic [RowWords*DataW-1:0]              row_q;
  logic                                   tag_uncorrectable_q;
  logic                                   row_valid_q;
  logic [       RowIdxW-1:0]              row_index_q;
  logic                                   bad_q;
  logic                                   done_q;
  logic                                   tag_match;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[1:0], read_load};
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_row_q <= {pipe_row_q[1:0], read_row};
    if (pipe_valid_q[1]) begin
      rdata_q <= ram_rdata;
    end
  end

  for (genvar lane = 0; lane < RowWords; lane++) begin : g_dec
    bpdc_secded_dec u_dec (
        .code_i  (rdata_q[lane*CodeW+:CodeW]),
        .data_o  (decoded[lane*DataW+:DataW]),
        .single_o(single[lane]),
        .double_o(uncorrectable[lane])
    );
  end

  always_ff @(posedge clk_i) begin
    if (pipe_valid_q[2]) begin
      row_q               <= decoded;
      row_single_q        <= single;
      row_double_q        <= uncorrectable;
      tag_uncorrectable_q <= uncorrectable[TagLane];
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      row_valid_q <= 1'b0;
    end else begin
      row_valid_q <= pipe_valid_q[2];
    end
  end

  always_ff @(posedge clk_i) begin
    row_index_q <= pipe_row_q[2];
  end

  // An uncorrectable word or a tag of another record makes the copy
  // unusable, which gives the job the outcome of a poisoned anchor
  assign tag_match = (row_q[TagLane*DataW+:DataW] == DataW'(read_anchor_q));

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      bad_q  <= 1'b0;
      done_q <= 1'b0;
    end else if (read_start) begin
      bad_q  <= 1'b0;
      done_q <= 1'b0;
    end else begin
      if (pipe_valid_q[2] && (uncorrectable != '0)) begin
        bad_q <= 1'b1;
      end
      if (row_valid_q && (row_index_q == LastRow)) begin
        done_q <= 1'b1;
        if (!tag_match) begin
          bad_q <= 1'b1;
        end
      end
    end
  end

  assign copy_ok_o     = done_q && !bad_q;
  assign angle_valid_o = row_valid_q && (row_index_q == '0);
  assign anchor_time_o = row_q[TimeLane*DataW+:DataW];
  assign anchor_freq_o = row_q[FreqLane*DataW+32+:32];
  assign slot_time_o   = read_time_q;

  // ===========================================================================
  // Error events
  // ===========================================================================

  // A copy is read for every real-time job with a present record and an
  // anchor, but its errors count only when the job uses it. Its events are
  // summed as the rows are decoded, added at the job's last word and then
  // pulsed one per cycle. A job takes at least 16 cycles, so at most 16
  // events ever wait.
  logic [EventW-1:0] corrected_sum_q;
  logic [EventW-1:0] double_sum_q;
  logic [EventW-1:0] corrected_wait_q;
  logic [EventW-1:0] double_wait_q;
  logic [EventW-1:0] corrected_add;
  logic [EventW-1:0] double_add;
  logic [EventW-1:0] corrected_next;
  logic [EventW-1:0] double_next;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      corrected_sum_q <= '0;
      double_sum_q    <= '0;
    end else if (read_start) begin
      corrected_sum_q <= '0;
      double_sum_q    <= '0;
    end else if (row_valid_q) begin
      corrected_sum_q <= corrected_sum_q + EventW'($countones(row_single_q));
      double_sum_q    <= double_sum_q + EventW'($countones(row_double_q));
    end
  end

  assign corrected_add  = used_i ? corrected_sum_q : '0;
  assign double_add     = used_i ? double_sum_q : '0;
  assign corrected_next = corrected_wait_q - EventW'(corrected_wait_q != '0) + corrected_add;
  assign double_next    = double_wait_q - EventW'(double_wait_q != '0) + double_add;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      corrected_wait_q <= '0;
      double_wait_q    <= '0;
    end else begin
      corrected_wait_q <= corrected_next;
      double_wait_q    <= double_next;
    end
  end

  assign corrected_o     = (corrected_wait_q != '0);
  assign uncorrectable_o = (double_wait_q != '0);

  // ===========================================================================
  // Anchor buffer
  // ===========================================================================

  logic [RowWords*DataW-1:0] anchor_row;
  logic [         LaneW-1:0] emit_lane_q;

  bpdc_ram_1r1w #(
      .DEPTH(2 * Rows),
      .WIDTH(RowWords * DataW)
  ) u_anchor_buffer (
      .clk_i  (clk_i),
      .we_i   (row_valid_q),
      .waddr_i({read_slot_q, row_index_q}),
      .wdata_i(row_q),
      .re_i   (emit_i),
      .raddr_i({emit_slot_i, emit_word_i[WordIdxW-1:LaneW]}),
      .rdata_o(anchor_row)
  );

  always_ff @(posedge clk_i) begin
    if (emit_i) begin
      emit_lane_q <= emit_word_i[LaneW-1:0];
    end
  end

  assign anchor_o = anchor_row[emit_lane_q*DataW+:DataW];

  // ===========================================================================
  // Checks
  // ===========================================================================

  // Every job that reads the copy has its outcome by its last word
  logic reading_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      reading_q <= 1'b0;
    end else if (read_start) begin
      reading_q <= 1'b1;
    end else if (take_i && rd_i.job_last) begin
      reading_q <= 1'b0;
    end
  end

  `BPDC_ASSERT(a_copy_in_time, !(take_i && rd_i.job_last && reading_q) || done_q, clk_i, rst_n_i)
  // The aligner moves a real-time anchor only on a clean real-time read,
  // which writes the copy, so every copy read is tagged with the job's anchor
  `BPDC_ASSERT(a_copy_tag,
               !(row_valid_q && row_index_q == LastRow && !tag_uncorrectable_q) || tag_match,
               clk_i, rst_n_i)
  `BPDC_ASSERT(a_read_room, !(read_start && read_busy_q), clk_i, rst_n_i)
  `BPDC_ASSERT(a_write_room, !(drain_start && write_busy_q), clk_i, rst_n_i)
  // No row is read before a pending write of the same row
  `BPDC_ASSERT(
      a_read_after_write,
      !(read_load && (drain_start || write_busy_q) && write_stream == read_stream && read_row >= write_row),
      clk_i, rst_n_i)
  `BPDC_ASSERT(a_events_bounded,
               32'(corrected_next) <= RecordWords && 32'(double_next) <= RecordWords, clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_stream_range, !(read_start || drain_start) || (32'(rd_i.job.stream) < NUM_STREAMS),
               clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_valid_known, {angle_valid_o, copy_ok_o, corrected_o, uncorrectable_o},
                     clk_i, rst_n_i)

endmodule
