// =============================================================================
// bpdc_record_store.sv : shared record array with SECDED
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_record_store
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_RECORDS = 16384
) (
    input logic       clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic       rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    // Releases of the free list's sweep, pointers and counts, and of the
    // record array's group stages, on the same edge as rst_n_i
    input logic [2:0] rst_free_n_i,
    input logic       rst_array_n_i,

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
  localparam int unsigned RamLatency = 4;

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
      .clk_i        (clk_i),
      .rst_n_i      (rst_free_n_i[0]),
      .rst_list_n_i (rst_free_n_i[1]),
      .rst_count_n_i(rst_free_n_i[2]),
      .init_done_o  (init_done),
      .resv_valid_i (resv_valid_i),
      .resv_count_i (resv_count_i),
      .resv_ok_o    (resv_ok_o),
      .pop_i        (pop),
      .pop_index_o  (pop_index),
      .ref_valid_i  (ref_valid_i),
      .ref_ready_o  (ref_ready_o),
      .ref_i        (ref_i)
  );

  // ===========================================================================
  // Input registers
  // ===========================================================================

  // Record words pass a register before any logic, so that no path runs from
  // the write port to an output or to the free list. A second register takes
  // the word that arrives while the first one waits, which lets
  // rec_wr_ready_o come straight from a register. Nothing is taken during
  // the free-list sweep.
  logic         in_valid_q;
  bpdc_rec_wr_t in_word_q;
  logic         spare_valid_q;
  bpdc_rec_wr_t spare_word_q;
  logic         in_ready_q;
  logic         in_ready;
  logic         in_take;
  logic         in_advance;
  logic         spare_valid;

  assign rec_wr_ready_o = in_ready_q;
  assign in_take        = rec_wr_valid_i && in_ready_q;
  assign in_advance     = !in_valid_q || in_ready;
  assign spare_valid    = spare_valid_q ? !in_advance : (in_take && !in_advance);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      in_valid_q    <= 1'b0;
      spare_valid_q <= 1'b0;
      in_ready_q    <= 1'b0;
    end else begin
      if (in_advance) begin
        in_valid_q <= spare_valid_q || in_take;
      end
      spare_valid_q <= spare_valid;
      in_ready_q    <= init_done && !spare_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_advance) begin
      in_word_q <= spare_valid_q ? spare_word_q : rec_wr_i;
    end
    if (!spare_valid_q) begin
      spare_word_q <= rec_wr_i;
    end
  end

  // ===========================================================================
  // Write side
  // ===========================================================================

  logic                row_write;
  logic [RowAddrW-1:0] row_addr;
  logic [    RowW-1:0] row_data;

  bpdc_record_store_write #(
      .NUM_RECORDS(NUM_RECORDS)
  ) u_write (
      .clk_i            (clk_i),
      .rst_n_i          (rst_n_i),
      .write_slot_i     (write_slot),
      .init_done_i      (init_done),
      .rec_wr_valid_i   (in_valid_q),
      .rec_wr_ready_o   (in_ready),
      .rec_wr_i         (in_word_q),
      .pop_o            (pop),
      .pop_index_i      (pop_index),
      .row_write_o      (row_write),
      .row_addr_o       (row_addr),
      .row_data_o       (row_data),
      .arr_valid_o      (arr_valid_o),
      .arr_ready_i      (arr_ready_i),
      .arr_o            (arr_o),
      .ecc_mode_i       (ecc_mode_i),
      .ecc_word_i       (ecc_word_i),
      .ecc_inject_done_o(ecc_inject_done_o)
  );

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
  // again after the last mux. Its stages take their release from a register
  // of their own, so that the reset net of the logic above stays compact.
  bpdc_ram_sp #(
      .DEPTH       (NUM_RECORDS * 8),
      .WIDTH       (RowW),
      .READ_LATENCY(RamLatency)
  ) u_record_ram (
      .clk_i  (clk_i),
      .rst_n_i(rst_array_n_i),
      .en_i   (row_write || rd_re),
      .we_i   (row_write),
      .addr_i (row_write ? row_addr : rd_addr),
      .wdata_i(row_data),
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

  `BPDC_ASSERT_HANDSHAKE(a_wr_hs, rec_wr_valid_i, rec_wr_ready_o, rec_wr_i, clk_i, rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_job_hs, job_valid_i, job_ready_o, job_i, clk_i, rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_ref_hs, ref_valid_i, ref_ready_o, ref_i, clk_i, rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_in_hs, in_valid_q, in_ready, in_word_q, clk_i, rst_n_i)
  `BPDC_ASSERT(a_no_take_while_full, !(spare_valid_q && in_ready_q), clk_i, rst_n_i)
  `BPDC_ASSERT(a_array_released, rst_array_n_i || !rst_n_i, clk_i, rst_n_i)
  `BPDC_ASSERT(a_free_released, (&rst_free_n_i) || !rst_n_i, clk_i, rst_n_i)
  `BPDC_ASSERT(a_write_on_slot, !row_write || !rd_re, clk_i, rst_n_i)
  `BPDC_ASSERT(a_wr_known, !rec_wr_valid_i || !$isunknown(rec_wr_i), clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_ready_known, {rec_wr_ready_o, job_ready_o, ref_ready_o}, clk_i, rst_n_i)
  `BPDC_COVER(c_both_sides, row_write && rd_valid_o, clk_i, rst_n_i)

endmodule
