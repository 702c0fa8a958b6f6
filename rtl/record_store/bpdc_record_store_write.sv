// =============================================================================
// bpdc_record_store_write.sv : record rows, error injection and arrivals
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_record_store_write
  import bpdc_pkg::*;
#(
    parameter  int unsigned NUM_RECORDS = 16384,
    localparam int unsigned IdxW        = $clog2(NUM_RECORDS),
    localparam int unsigned RowAddrW    = IdxW + 3,
    localparam int unsigned RowW        = 2 * CodeW
) (
    input logic clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    input logic write_slot_i,
    input logic init_done_i,

    // Record words from the input register
    input  logic         rec_wr_valid_i,
    output logic         rec_wr_ready_o,
    input  bpdc_rec_wr_t rec_wr_i,

    // Free list
    output logic            pop_o,
    input  logic [IdxW-1:0] pop_index_i,

    // Rows into the array
    output logic                row_write_o,
    output logic [RowAddrW-1:0] row_addr_o,
    output logic [    RowW-1:0] row_data_o,

    // Arrivals to the aligner
    output logic          arr_valid_o,
    input  logic          arr_ready_i,
    output bpdc_arrival_t arr_o,

    // Error injection from the ECC_INJECT register
    input  logic [         1:0] ecc_mode_i,
    input  logic [WordIdxW-1:0] ecc_word_i,
    output logic                ecc_inject_done_o
);

  localparam logic [WordIdxW-1:0] LastWord = WordIdxW'(RecordWords - 1);

  // ===========================================================================
  // Signals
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
  logic                          row_write;
  logic                          wr_take;
  logic                          row_load;
  logic                          wr_odd;
  logic                          wr_last;
  logic                          pop;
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
  logic                inject_done_q;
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
      inject_done_q <= 1'b0;
    end else begin
      inject_done_q <= inject_take;
      if (pop) begin
        inject_mode_q <= inject_take ? ecc_mode_i : 2'd0;
        inject_word_q <= ecc_word_i;
      end
    end
  end

  // The answer leaves a cycle after the take, so no path runs from the mode
  // input to this output. The next word 0 is at least 16 cycles later.
  assign ecc_inject_done_o = inject_done_q;

  // ===========================================================================
  // Rows
  // ===========================================================================

  assign wr_odd = rec_wr_i.word[0];
  assign wr_last = (rec_wr_i.word == LastWord);
  assign row_write = row_valid_q && write_slot_i;

  // An odd word closes a row, which needs the row register free by the
  // next edge. The last word also needs room for its arrival.
  assign rec_wr_ready_o = init_done_i
      && (!wr_odd || !row_valid_q || row_write)
      && (!wr_last || !arr_full);
  assign wr_take = rec_wr_valid_i && rec_wr_ready_o;
  assign row_load = rec_wr_valid_i && wr_odd && (!row_valid_q || row_write);
  // Word 0 is always taken once the sweep is done
  assign pop = rec_wr_valid_i && init_done_i && (rec_wr_i.word == '0);
  assign pop_o = pop;

  // The free list answers a cycle after the pop
  assign wr_index = pop_q ? pop_index_i : index_q;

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
      index_q <= pop_index_i;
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
    // sweep and the arrival queue off their wide enable. Only a taken word
    // sets row_valid_q, and the last load before the take holds its values.
    if (row_load) begin
      row_addr_q    <= {wr_index, rec_wr_i.word[WordIdxW-1:1]};
      row_data_q    <= {wr_code, half_q};
      row_last_q    <= wr_last;
      row_arrival_q <= arrival;
    end
  end

  assign row_write_o = row_write;
  assign row_addr_o  = row_addr_q;
  assign row_data_o  = row_data_q;

  // ===========================================================================
  // Arrivals
  // ===========================================================================

  // Two places, of which the head drives the port straight from its
  // register. The arrival leaves only once the last row is in the array.
  logic                arr_push;
  logic                arr_pop;
  logic          [1:0] arr_count_q;
  bpdc_arrival_t       arr_head_q;
  bpdc_arrival_t       arr_spare_q;

  assign arr_push    = row_write && row_last_q;
  assign arr_pop     = arr_valid_o && arr_ready_i;
  assign arr_full    = (arr_count_q == 2'd2);
  assign arr_valid_o = (arr_count_q != '0);
  assign arr_o       = arr_head_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      arr_count_q <= '0;
    end else begin
      arr_count_q <= arr_count_q + 2'(arr_push) - 2'(arr_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (arr_pop && arr_count_q == 2'd2) begin
      arr_head_q <= arr_spare_q;
    end else if (arr_push && (arr_count_q == '0 || (arr_pop && arr_count_q == 2'd1))) begin
      arr_head_q <= row_arrival_q;
    end
    if (arr_push && !(arr_count_q == '0 || (arr_pop && arr_count_q == 2'd1))) begin
      arr_spare_q <= row_arrival_q;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_HANDSHAKE(a_arr_hs, arr_valid_o, arr_ready_i, arr_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_word_order, !wr_take || rec_wr_i.word == expect_word_q, clk_i, rst_n_i)
  `BPDC_ASSERT(a_row_not_lost, !(wr_take && wr_odd) || !row_valid_q || row_write, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_arr_room, arr_push, arr_full, clk_i, rst_n_i)
  `BPDC_ASSERT(a_inject_apart, !(inject_take && inject_done_q), clk_i, rst_n_i)
  `BPDC_COVER(c_write_waits, row_valid_q && !write_slot_i, clk_i, rst_n_i)
  `BPDC_COVER(c_inject_two, inject_take && ecc_mode_i == InjectTwo, clk_i, rst_n_i)

endmodule
