// =============================================================================
// bpdc_tx_retx_read.sv : ring RAM and frame read of one destination
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_tx_retx_read
  import bpdc_pkg::*;
#(
    parameter  int unsigned RING_WORDS   = 65536,
    parameter  int unsigned READ_LATENCY = 1,
    localparam int unsigned RingAddrW    = $clog2(RING_WORDS),
    localparam int unsigned FrameWordW   = 11,
    localparam int unsigned FrameBytesW  = 14
) (
    input logic clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n_i,
    /* verilator lint_on SYNCASYNCNET */

    // Frame to read
    input logic                   start_i,
    input logic [  RingAddrW-1:0] start_base_i,
    input logic [FrameBytesW-1:0] start_bytes_i,

    // Ring writes of the filling entry
    input logic                 app_valid_i,
    input logic [RingAddrW-1:0] app_addr_i,
    input logic [    DataW-1:0] app_data_i,

    // Frame being read, whose ring words are held
    output logic                  reading_o,
    output logic [ RingAddrW-1:0] read_base_o,
    output logic [FrameWordW-1:0] read_words_o,

    // Frame words
    output logic             rd_valid_o,
    output logic [DataW-1:0] rd_data_o,
    output logic [KeepW-1:0] rd_keep_o,
    output logic             rd_last_o,
    input  logic             rd_ready_i
);

  localparam int unsigned OutDepth = 8;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [KeepW-1:0] keep;
    logic             last;
  } out_word_t;

  function automatic logic [FrameWordW-1:0] frame_words(input logic [FrameBytesW-1:0] bytes);
    return FrameWordW'((bytes + FrameBytesW'(7)) >> 3);
  endfunction

  // Keep of the last word, byte 0 in bit 0
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [KeepW-1:0] last_keep(input logic [FrameBytesW-1:0] bytes);
    logic [2:0] tail;
    tail = bytes[2:0];
    return (tail == 3'd0) ? 8'hFF : ((8'd1 << tail) - 8'd1);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Read issue
  // ===========================================================================

  logic                         reading_q;
  logic      [   RingAddrW-1:0] read_base_q;
  logic      [  FrameWordW-1:0] read_words_q;
  logic      [   RingAddrW-1:0] ring_raddr_q;
  logic      [  FrameWordW-1:0] read_left_q;
  logic      [       KeepW-1:0] read_keep_q;
  logic      [READ_LATENCY-1:0] ring_pipe_q;
  logic      [READ_LATENCY-1:0] ring_last_pipe_q;
  logic      [       KeepW-1:0] keep_pipe_q      [READ_LATENCY];
  logic      [             3:0] out_pending_q;
  logic      [             3:0] out_count;
  logic                         out_full;
  logic                         out_empty;
  logic                         out_pop;
  logic                         ring_re;
  logic                         read_last;
  logic                         read_done;
  logic      [       DataW-1:0] ring_rdata;
  out_word_t                    out_word;
  out_word_t                    out_head;

  // Reads are issued only while the output queue will have room for them
  assign read_last = (read_left_q == FrameWordW'(1));
  assign ring_re   = reading_q && (read_left_q != '0)
                   && ({1'b0, out_pending_q} + {1'b0, out_count} < 5'(OutDepth));

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      reading_q     <= 1'b0;
      read_base_q   <= '0;
      read_words_q  <= '0;
      read_left_q   <= '0;
      read_keep_q   <= '0;
      ring_raddr_q  <= '0;
      ring_pipe_q   <= '0;
      out_pending_q <= '0;
    end else begin
      ring_pipe_q   <= READ_LATENCY'({ring_pipe_q, ring_re});
      out_pending_q <= out_pending_q + 4'(ring_re) - 4'(ring_pipe_q[READ_LATENCY-1]);
      if (start_i) begin
        reading_q    <= 1'b1;
        read_base_q  <= start_base_i;
        read_words_q <= frame_words(start_bytes_i);
        read_left_q  <= frame_words(start_bytes_i);
        read_keep_q  <= last_keep(start_bytes_i);
        ring_raddr_q <= start_base_i;
      end else begin
        if (ring_re) begin
          read_left_q  <= read_left_q - FrameWordW'(1);
          ring_raddr_q <= ring_raddr_q + RingAddrW'(1);
        end
        if (read_done) begin
          reading_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    ring_last_pipe_q <= READ_LATENCY'({ring_last_pipe_q, ring_re && read_last});
    keep_pipe_q[0]   <= (ring_re && read_last) ? read_keep_q : 8'hFF;
    for (int i = 1; i < READ_LATENCY; i++) begin
      keep_pipe_q[i] <= keep_pipe_q[i-1];
    end
  end

  // ===========================================================================
  // Ring
  // ===========================================================================

  bpdc_ram_1r1w #(
      .DEPTH       (RING_WORDS),
      .WIDTH       (DataW),
      .READ_LATENCY(READ_LATENCY)
  ) u_ring (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .we_i   (app_valid_i),
      .waddr_i(app_addr_i),
      .wdata_i(app_data_i),
      .re_i   (ring_re),
      .raddr_i(ring_raddr_q),
      .rdata_o(ring_rdata)
  );

  // ===========================================================================
  // Output queue
  // ===========================================================================

  assign out_word = '{
          data: ring_rdata,
          keep: keep_pipe_q[READ_LATENCY-1],
          last: ring_last_pipe_q[READ_LATENCY-1]
      };

  bpdc_fifo_sync #(
      .WIDTH($bits(out_word_t)),
      .DEPTH(OutDepth)
  ) u_out (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (ring_pipe_q[READ_LATENCY-1]),
      .wdata_i(out_word),
      .full_o (out_full),
      .pop_i  (out_pop),
      .rdata_o(out_head),
      .empty_o(out_empty),
      .count_o(out_count)
  );

  assign out_pop      = rd_ready_i && !out_empty;
  assign read_done    = out_pop && out_head.last;
  assign reading_o    = reading_q;
  assign read_base_o  = read_base_q;
  assign read_words_o = read_words_q;
  assign rd_valid_o   = !out_empty;
  assign rd_data_o    = out_head.data;
  assign rd_keep_o    = out_head.keep;
  assign rd_last_o    = out_head.last;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_rd_valid_known, rd_valid_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_start_idle, !start_i || !reading_q, clk_i, rst_n_i)
  `BPDC_ASSERT(a_out_room, !ring_pipe_q[READ_LATENCY-1] || !out_full, clk_i, rst_n_i)
  `BPDC_ASSERT(a_start_length, !start_i || (start_bytes_i >= FrameBytesW'(60)), clk_i, rst_n_i)
  `BPDC_COVER(c_out_full, out_full, clk_i, rst_n_i)

endmodule
