// =============================================================================
// bpdc_record_store.sv : shared record array with SECDED
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_record_store
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_RECORDS = 16384
) (
    input logic clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n_i,
    /* verilator lint_on SYNCASYNCNET */

    // Reservation
    input  logic                 resv_valid_i,
    input  logic [RecCountW-1:0] resv_count_i,
    output logic                 resv_ok_o,

    // Record words from the receive side
    input  logic         rec_wr_valid_i,
    output logic         rec_wr_ready_o,
    input  bpdc_rec_wr_t rec_wr_i,

    // Arrivals to the aligner
    output logic          arr_valid_o,
    input  logic          arr_ready_i,
    output bpdc_arrival_t arr_o,

    // Reference count updates
    input  logic         ref_valid_i,
    output logic         ref_ready_o,
    input  bpdc_ref_op_t ref_i,

    // Output jobs and their words
    input  logic         job_valid_i,
    output logic         job_ready_o,
    input  bpdc_job_t    job_i,
    output logic         rd_valid_o,
    input  logic         rd_ready_i,
    output bpdc_rec_rd_t rd_o,

    // Error injection from the ECC_INJECT register
    input  logic [         1:0] ecc_mode_i,
    input  logic [WordIdxW-1:0] ecc_word_i,
    output logic                ecc_inject_done_o,

    // Events
    output logic [NumCnt-1:0] cnt_evt_o,
    output logic [NumIrq-1:0] irq_evt_o
);

  localparam int unsigned IdxW = $clog2(NUM_RECORDS);
  localparam int unsigned RowAddrW = IdxW + 3;
  localparam int unsigned RowW = 2 * CodeW;
  localparam int unsigned ArrFifoDepth = 2;
  localparam int unsigned RamLatency = 4;
  localparam logic [WordIdxW-1:0] LastWord = WordIdxW'(RecordWords - 1);

  if (NUM_RECORDS < 16 || NUM_RECORDS > MaxRecords) begin : g_bad_records
    $error("NUM_RECORDS out of range");
  end

  // ===========================================================================
  // Bandwidth split
  // ===========================================================================

  // Writes own the even cycles and reads the odd ones, so each side keeps
  // one 144-bit row every two cycles whatever the other does.
  logic phase_q;
  logic write_slot;
  logic read_slot;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
    end
  end

  assign write_slot = !phase_q;
  assign read_slot  = phase_q;

  // ===========================================================================
  // Free list and reference counts
  // ===========================================================================

  logic            init_done;
  logic            pop;
  logic [IdxW-1:0] pop_index;

  bpdc_record_store_free #(
      .NUM_RECORDS(NUM_RECORDS)
  ) u_free (
      .clk_i       (clk_i),
      .rst_n_i     (rst_n_i),
      .init_done_o (init_done),
      .resv_valid_i(resv_valid_i),
      .resv_count_i(resv_count_i),
      .resv_ok_o   (resv_ok_o),
      .pop_i       (pop),
      .pop_index_o (pop_index),
      .ref_valid_i (ref_valid_i),
      .ref_ready_o (ref_ready_o),
      .ref_i       (ref_i)
  );

  // ===========================================================================
  // Write side
  // ===========================================================================

  logic                          row_valid_q;
  logic           [RowAddrW-1:0] row_addr_q;
  logic           [    RowW-1:0] row_data_q;
  logic                          row_last_q;
  bpdc_arrival_t                 row_arrival_q;
  logic           [   CodeW-1:0] half_q;
  logic                          pop_q;
  logic           [    IdxW-1:0] index_q;
  logic           [ StreamW-1:0] stream_q;
  bpdc_rec_time_t                time_q;
  logic           [WordIdxW-1:0] expect_word_q;

  logic                          arr_full;
  logic                          arr_empty;
  // Occupancy is read through full_o
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [         1:0] arr_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          row_write;
  logic                          wr_take;
  logic                          row_load;
  logic                          wr_odd;
  logic                          wr_last;
  logic           [    IdxW-1:0] wr_index;
  logic           [   CodeW-1:0] wr_code;
  logic           [   CodeW-1:0] enc_code;
  bpdc_arrival_t                 arrival;

  bpdc_secded_enc u_enc (
      .data_i(rec_wr_i.data),
      .code_o(enc_code)
  );

  // ===========================================================================
  // Error injection
  // ===========================================================================

  localparam logic [1:0] InjectOne = 2'd1;
  localparam logic [1:0] InjectTwo = 2'd2;

  logic [         1:0] inject_mode_q;
  logic [WordIdxW-1:0] inject_word_q;
  logic                inject_take;
  logic [         1:0] inject_mode;
  logic [WordIdxW-1:0] inject_word;
  logic [   CodeW-1:0] inject_flip;

  // The request is taken with word 0 and holds for the rest of the record
  assign inject_take = pop && (ecc_mode_i == InjectOne || ecc_mode_i == InjectTwo);
  assign inject_mode = (rec_wr_i.word == '0) ? (inject_take ? ecc_mode_i : 2'd0) : inject_mode_q;
  assign inject_word = (rec_wr_i.word == '0) ? ecc_word_i : inject_word_q;

  always_comb begin
    inject_flip = '0;
    if (inject_word == rec_wr_i.word) begin
      inject_flip[0] = (inject_mode != '0);
      inject_flip[1] = (inject_mode == InjectTwo);
    end
  end

  assign wr_code = enc_code ^ inject_flip;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      inject_mode_q <= '0;
      inject_word_q <= '0;
    end else if (pop) begin
      inject_mode_q <= inject_take ? ecc_mode_i : 2'd0;
      inject_word_q <= ecc_word_i;
    end
  end

  assign ecc_inject_done_o = inject_take;

  assign wr_odd = rec_wr_i.word[0];
  assign wr_last = (rec_wr_i.word == LastWord);
  assign row_write = row_valid_q && write_slot;

  // An odd word closes a row, which needs the row register free by the
  // next edge. The last word also needs room for its arrival.
  assign rec_wr_ready_o = init_done
      && (!wr_odd || !row_valid_q || row_write)
      && (!wr_last || !arr_full);
  assign wr_take = rec_wr_valid_i && rec_wr_ready_o;
  assign row_load = rec_wr_valid_i && wr_odd && (!row_valid_q || row_write);
  // Word 0 is always taken once the sweep is done
  assign pop = rec_wr_valid_i && init_done && (rec_wr_i.word == '0);

  // The free list answers a cycle after the pop
  assign wr_index = pop_q ? pop_index : index_q;

  always_comb begin
    arrival.stream = stream_q;
    arrival.index  = RecordW'(wr_index);
    arrival.ts     = time_q;
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      row_valid_q   <= 1'b0;
      pop_q         <= 1'b0;
      expect_word_q <= '0;
    end else begin
      pop_q <= pop;
      if (wr_take && wr_odd) begin
        row_valid_q <= 1'b1;
      end else if (row_write) begin
        row_valid_q <= 1'b0;
      end
      if (wr_take) begin
        expect_word_q <= rec_wr_i.word + WordIdxW'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_q) begin
      index_q <= pop_index;
    end
    // A word offered but not taken is offered again unchanged, so these
    // copies need no ready and stay off the long input paths.
    if (rec_wr_valid_i && rec_wr_i.word == '0) begin
      stream_q <= rec_wr_i.stream;
    end
    if (rec_wr_valid_i && rec_wr_i.word == WordIdxW'(RecWordTime)) begin
      time_q <= rec_wr_i.data;
    end
    if (rec_wr_valid_i && !wr_odd) begin
      half_q <= wr_code;
    end
    // The row copies load whenever the row register is free, which keeps the
    // sweep and the arrival FIFO off their wide enable. Only a taken word sets
    // row_valid_q, and the last load before the take holds its values.
    if (row_load) begin
      row_addr_q    <= {wr_index, rec_wr_i.word[WordIdxW-1:1]};
      row_data_q    <= {wr_code, half_q};
      row_last_q    <= wr_last;
      row_arrival_q <= arrival;
    end
  end

  // ===========================================================================
  // Arrivals
  // ===========================================================================

  // The arrival leaves only once the last row is in the array
  bpdc_fifo_sync #(
      .WIDTH($bits(bpdc_arrival_t)),
      .DEPTH(ArrFifoDepth)
  ) u_arr_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (row_write && row_last_q),
      .wdata_i(row_arrival_q),
      .full_o (arr_full),
      .pop_i  (arr_valid_o && arr_ready_i),
      .rdata_o(arr_o),
      .empty_o(arr_empty),
      .count_o(arr_count)
  );

  assign arr_valid_o = !arr_empty;

  // ===========================================================================
  // Read side
  // ===========================================================================

  logic                rd_re;
  logic                read_live_q;
  logic [RowAddrW-1:0] rd_addr;
  logic [    RowW-1:0] ram_rdata;
  logic                corrected;
  logic                poisoned;

  // Jobs are taken during the free-list sweep, because no record exists
  // before the first write and every job read then has no source
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      read_live_q <= 1'b0;
    end else begin
      read_live_q <= 1'b1;
    end
  end

  bpdc_record_store_read #(
      .NUM_RECORDS (NUM_RECORDS),
      .READ_LATENCY(RamLatency)
  ) u_read (
      .clk_i      (clk_i),
      .rst_n_i    (rst_n_i),
      .enable_i   (read_live_q),
      .slot_i     (read_slot),
      .job_valid_i(job_valid_i),
      .job_ready_o(job_ready_o),
      .job_i      (job_i),
      .ram_re_o   (rd_re),
      .ram_addr_o (rd_addr),
      .ram_rdata_i(ram_rdata),
      .rd_valid_o (rd_valid_o),
      .rd_ready_i (rd_ready_i),
      .rd_o       (rd_o),
      .corrected_o(corrected),
      .poison_o   (poisoned)
  );

  // ===========================================================================
  // Record array
  // ===========================================================================

  // The array spans most of the die at the largest size. Its inputs are
  // registered at each group of rows, its read mux after each group and
  // again after the last mux.
  bpdc_ram_sp #(
      .DEPTH       (NUM_RECORDS * 8),
      .WIDTH       (RowW),
      .READ_LATENCY(RamLatency)
  ) u_record_ram (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .en_i   (row_write || rd_re),
      .we_i   (row_write),
      .addr_i (row_write ? row_addr_q : rd_addr),
      .wdata_i(row_data_q),
      .rdata_o(ram_rdata)
  );

  // ===========================================================================
  // Events
  // ===========================================================================

  always_comb begin
    cnt_evt_o                   = '0;
    cnt_evt_o[CNT_RS_CORRECTED] = corrected;
    cnt_evt_o[CNT_RS_POISON]    = poisoned;
    irq_evt_o                   = '0;
    irq_evt_o[IRQ_POISON]       = poisoned;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_HANDSHAKE(a_arr_hs, arr_valid_o, arr_ready_i, arr_o, clk_i, rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_wr_hs, rec_wr_valid_i, rec_wr_ready_o, rec_wr_i, clk_i, rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_job_hs, job_valid_i, job_ready_o, job_i, clk_i, rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_ref_hs, ref_valid_i, ref_ready_o, ref_i, clk_i, rst_n_i)
  `BPDC_ASSERT(a_word_order, !wr_take || rec_wr_i.word == expect_word_q, clk_i, rst_n_i)
  `BPDC_ASSERT(a_write_on_slot, !row_write || !rd_re, clk_i, rst_n_i)
  `BPDC_ASSERT(a_row_not_lost, !(wr_take && wr_odd) || !row_valid_q || row_write, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_arr_room, row_write && row_last_q, arr_full, clk_i, rst_n_i)
  `BPDC_ASSERT(a_wr_known, !rec_wr_valid_i || !$isunknown(rec_wr_i), clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_ready_known, {rec_wr_ready_o, job_ready_o, ref_ready_o}, clk_i, rst_n_i)
  `BPDC_COVER(c_write_waits, row_valid_q && !write_slot, clk_i, rst_n_i)
  `BPDC_COVER(c_both_sides, row_write && rd_valid_o, clk_i, rst_n_i)
  `BPDC_COVER(c_inject_two, inject_take && ecc_mode_i == InjectTwo, clk_i, rst_n_i)

endmodule
