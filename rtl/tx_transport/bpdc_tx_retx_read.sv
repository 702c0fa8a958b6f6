// =============================================================================
// bpdc_tx_retx_read.sv : retransmit ring, gather, prefetch and port arbiter
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_tx_retx_read
  import bpdc_pkg::*;
#(
    parameter  int unsigned RING_WORDS   = 16384,
    parameter  int unsigned READ_LATENCY = 1,
    localparam int unsigned RingAddrW    = $clog2(RING_WORDS),
    localparam int unsigned FrameWordW   = 11,
    localparam int unsigned FrameBytesW  = 14,
    localparam int unsigned FrameSlotW   = FrameWordW - 2
) (
    input logic clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n_i,
    /* verilator lint_on SYNCASYNCNET */

    // Frame words of the filling entry
    input  logic                  app_valid_i,
    input  logic [FrameWordW-1:0] app_word_i,
    input  logic [     DataW-1:0] app_data_i,
    input  logic [ RingAddrW-1:0] fill_base_i,
    input  logic                  done_valid_i,
    input  logic                  done_cancel_i,
    output logic                  flushing_o,

    // Frame to read
    input  logic                   start_i,
    input  logic [  RingAddrW-1:0] start_base_i,
    // The byte count is read by the checks alone
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [FrameBytesW-1:0] start_bytes_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [ FrameSlotW-1:0] start_slots_i,
    input  logic [ FrameWordW-1:0] start_words_i,
    input  logic [      KeepW-1:0] start_keep_i,
    output logic                   reading_o,
    output logic                   cut_o,

    // Frame words
    output logic             rd_valid_o,
    output logic [DataW-1:0] rd_data_o,
    output logic [KeepW-1:0] rd_keep_o,
    output logic             rd_last_o,
    output logic             rd_cut_o,
    input  logic             rd_ready_i
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned Lanes = 4;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned SlotW = FrameWordW - LaneW;
  localparam int unsigned HeldSlots = 2;
  localparam int unsigned PrefetchDepth = 4;
  localparam int unsigned FlightW = $clog2(READ_LATENCY + 1);
  localparam int unsigned PrefetchCountW = $clog2(PrefetchDepth + 1);

  typedef logic [Lanes-1:0][DataW-1:0] ring_word_t;

  typedef enum logic [1:0] {
    FLUSH_GATHER,
    FLUSH_HELD_0,
    FLUSH_HELD_1,
    FLUSH_COUNT
  } flush_e;

  // ===========================================================================
  // Gather and held header words
  // ===========================================================================

  // The words of the first two ring words carry the UDP checksum, which is
  // known only after the tag. They stay here until the commit. Later words
  // arrive in order and are gathered four to a ring word.
  logic       [SlotW-1:0] app_slot;
  logic       [LaneW-1:0] app_lane;
  logic                   app_held;
  logic                   gather_full;
  ring_word_t             held_q        [HeldSlots];
  ring_word_t             gather_q;
  logic                   gather_open_q;

  assign app_slot    = app_word_i[FrameWordW-1:LaneW];
  assign app_lane    = app_word_i[LaneW-1:0];
  assign app_held    = (32'(app_slot) < HeldSlots);
  assign gather_full = app_valid_i && !app_held && (app_lane == LaneW'(Lanes - 1));

  always_ff @(posedge clk_i) begin
    if (app_valid_i && app_held) begin
      held_q[app_slot[0]][app_lane] <= app_data_i;
    end
    // The lanes after a frame's last word read as zero
    if (app_valid_i && !app_held && (app_lane == '0)) begin
      gather_q <= ring_word_t'(app_data_i);
    end else if (app_valid_i && !app_held) begin
      gather_q[app_lane] <= app_data_i;
    end
  end

  // ===========================================================================
  // Write stage
  // ===========================================================================

  // The stage holds one ring word and owns the port in the cycle after it
  // loads, so a full gather register never waits and never loses a word
  logic                         wr_valid_q;
  logic       [  RingAddrW-1:0] wr_addr_q;
  ring_word_t                   wr_data_q;
  logic       [  RingAddrW-1:0] gather_addr_q;
  logic       [FLUSH_COUNT-1:0] flush_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      wr_valid_q    <= 1'b0;
      gather_open_q <= 1'b0;
      flush_q       <= '0;
    end else begin
      wr_valid_q <= gather_full || (flush_q != '0);

      if (app_valid_i && !app_held) begin
        gather_open_q <= !gather_full;
      end

      if (done_valid_i) begin
        gather_open_q <= 1'b0;
        if (!done_cancel_i) begin
          flush_q <= {1'b1, 1'b1, gather_open_q};
        end
      end else if (!gather_full) begin
        if (flush_q[FLUSH_GATHER]) begin
          flush_q[FLUSH_GATHER] <= 1'b0;
        end else if (flush_q[FLUSH_HELD_0]) begin
          flush_q[FLUSH_HELD_0] <= 1'b0;
        end else begin
          flush_q[FLUSH_HELD_1] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (app_valid_i && !app_held) begin
      gather_addr_q <= fill_base_i + RingAddrW'(app_slot);
    end
    if (gather_full) begin
      wr_addr_q <= fill_base_i + RingAddrW'(app_slot);
      wr_data_q <= {app_data_i, gather_q[2], gather_q[1], gather_q[0]};
    end else if (flush_q[FLUSH_GATHER]) begin
      wr_addr_q <= gather_addr_q;
      wr_data_q <= gather_q;
    end else if (flush_q[FLUSH_HELD_0]) begin
      wr_addr_q <= fill_base_i;
      wr_data_q <= held_q[0];
    end else begin
      wr_addr_q <= fill_base_i + RingAddrW'(1);
      wr_data_q <= held_q[1];
    end
  end

  assign flushing_o = (flush_q != '0) || wr_valid_q;

  // ===========================================================================
  // Read issue
  // ===========================================================================

  logic                      reading_q;
  logic                      cut_q;
  logic [     RingAddrW-1:0] fetch_addr_q;
  logic [         SlotW-1:0] fetch_left_q;
  logic [    FrameWordW-1:0] out_left_q;
  logic [         LaneW-1:0] out_lane_q;
  logic [         KeepW-1:0] last_keep_q;
  logic [  READ_LATENCY-1:0] land_q;
  logic [       FlightW-1:0] flight_q;
  logic [PrefetchCountW-1:0] prefetch_count;
  logic                      prefetch_full;
  logic                      prefetch_empty;
  logic                      prefetch_pop;
  logic                      fetch;
  logic                      cut;
  logic                      beat;
  logic                      frame_end;
  logic [     RingAddrW-1:0] wr_ahead;

  // A write wins the port, because the prefetch buffer covers the read
  assign fetch = reading_q && !cut_q && (fetch_left_q != '0) && !wr_valid_q
               && (32'(prefetch_count) + 32'(flight_q) < PrefetchDepth);

  // A write into ring words that the read has still to fetch cuts the read
  assign wr_ahead = wr_addr_q - fetch_addr_q;
  assign cut = wr_valid_q && reading_q && !cut_q && (32'(wr_ahead) < 32'(fetch_left_q));

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      reading_q    <= 1'b0;
      cut_q        <= 1'b0;
      fetch_addr_q <= '0;
      fetch_left_q <= '0;
      out_left_q   <= '0;
      out_lane_q   <= '0;
      last_keep_q  <= '0;
      land_q       <= '0;
      flight_q     <= '0;
    end else begin
      land_q   <= READ_LATENCY'({land_q, fetch});
      flight_q <= flight_q + FlightW'(fetch) - FlightW'(land_q[READ_LATENCY-1]);
      if (start_i) begin
        reading_q    <= 1'b1;
        fetch_addr_q <= start_base_i;
        fetch_left_q <= start_slots_i;
        out_left_q   <= start_words_i;
        out_lane_q   <= '0;
        last_keep_q  <= start_keep_i;
      end else begin
        if (fetch) begin
          fetch_addr_q <= fetch_addr_q + RingAddrW'(1);
          fetch_left_q <= fetch_left_q - SlotW'(1);
        end
        if (cut) begin
          cut_q <= 1'b1;
        end
        if (beat && !cut_q) begin
          out_left_q <= out_left_q - FrameWordW'(1);
          out_lane_q <= out_lane_q + LaneW'(1);
        end
        if (frame_end) begin
          reading_q <= 1'b0;
          cut_q     <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Ring
  // ===========================================================================

  ring_word_t ring_rdata;

  bpdc_ram_sp #(
      .DEPTH       (RING_WORDS),
      .WIDTH       ($bits(ring_word_t)),
      .READ_LATENCY(READ_LATENCY)
  ) u_ring (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .en_i   (wr_valid_q || fetch),
      .we_i   (wr_valid_q),
      .addr_i (wr_valid_q ? wr_addr_q : fetch_addr_q),
      .wdata_i(wr_data_q),
      .rdata_o(ring_rdata)
  );

  // ===========================================================================
  // Prefetch buffer and word output
  // ===========================================================================

  ring_word_t prefetch_head;

  bpdc_fifo_sync #(
      .WIDTH($bits(ring_word_t)),
      .DEPTH(PrefetchDepth)
  ) u_prefetch (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (land_q[READ_LATENCY-1]),
      .wdata_i(ring_rdata),
      .full_o (prefetch_full),
      .pop_i  (prefetch_pop),
      .rdata_o(prefetch_head),
      .empty_o(prefetch_empty),
      .count_o(prefetch_count)
  );

  // A cut read drops what it has fetched and ends with one cut beat, once
  // no fetch is still on its way
  assign rd_valid_o = cut_q ? (prefetch_empty && (flight_q == '0)) : !prefetch_empty;
  assign rd_data_o = cut_q ? '0 : prefetch_head[out_lane_q];
  assign rd_last_o = cut_q || (out_left_q == FrameWordW'(1));
  assign rd_keep_o = cut_q ? '0 : ((out_left_q == FrameWordW'(1)) ? last_keep_q : '1);
  assign rd_cut_o = cut_q;

  assign beat = rd_valid_o && rd_ready_i;
  assign frame_end = beat && rd_last_o;
  assign prefetch_pop = cut_q ? !prefetch_empty
                              : (beat && ((out_lane_q == LaneW'(Lanes - 1)) || rd_last_o));

  assign reading_o = reading_q;
  assign cut_o = cut;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_rd_valid_known, rd_valid_o, clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_port_known, {wr_valid_q, fetch}, clk_i, rst_n_i)
  `BPDC_ASSERT(a_start_idle, !start_i || !reading_q, clk_i, rst_n_i)
  `BPDC_ASSERT(a_start_length, !start_i || (start_bytes_i >= FrameBytesW'(60)), clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_prefetch_room, land_q[READ_LATENCY-1], prefetch_full, clk_i, rst_n_i)
  `BPDC_ASSERT(
      a_gather_in_order,
      !(app_valid_i && !app_held && gather_open_q) || (fill_base_i + RingAddrW'(app_slot) == gather_addr_q),
      clk_i, rst_n_i)
  `BPDC_ASSERT(a_gather_first_lane,
               !(app_valid_i && !app_held && !gather_open_q) || (app_lane == '0), clk_i, rst_n_i)
  `BPDC_ASSERT(a_no_write_while_flushing, !app_valid_i || (flush_q == '0), clk_i, rst_n_i)
  `BPDC_ASSERT(a_done_alone, !(done_valid_i && app_valid_i), clk_i, rst_n_i)
  `BPDC_ASSERT(a_cut_reading, !cut_q || reading_q, clk_i, rst_n_i)
  `BPDC_COVER(c_write_meets_fetch, wr_valid_q && reading_q && !cut_q && (fetch_left_q != '0),
              clk_i, rst_n_i)
  `BPDC_COVER(c_cut, cut, clk_i, rst_n_i)
  `BPDC_COVER(c_flush_partial, flush_q[FLUSH_GATHER], clk_i, rst_n_i)

endmodule
