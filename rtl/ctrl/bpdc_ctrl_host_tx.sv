// =============================================================================
// bpdc_ctrl_host_tx.sv : host transmit frame queue
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_ctrl_host_tx
  import bpdc_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n_i,
    /* verilator lint_on SYNCASYNCNET */

    // Register access
    input  logic [ApbAddrW-1:0] addr_i,
    input  logic [ApbAddrW-1:0] raddr_i,
    input  logic                write_i,
    input  logic [ApbDataW-1:0] wdata_i,
    input  logic                check_i,
    input  logic                commit_i,
    output logic                hit_o,
    output logic                wr_ok_o,
    output logic [ApbDataW-1:0] rdata_o,
    output logic                busy_o,

    // Frames to the transmit path
    output logic               htx_valid_o,
    input  logic               htx_ready_i,
    output bpdc_host_tx_beat_t htx_beat_o
);

  localparam int unsigned QueueBytes = 16384;
  localparam int unsigned Beats = QueueBytes / KeepW;
  localparam int unsigned BeatW = $clog2(Beats);
  localparam int unsigned PtrW = BeatW + 1;
  localparam int unsigned LenW = HostLenW;
  localparam int unsigned WordsW = BeatW + 2;
  localparam int unsigned FreeW = $clog2(QueueBytes + 1);
  localparam int unsigned MinLength = 14;
  localparam int unsigned DescDepth = 16;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned SendPtp = 16;

  typedef struct packed {
    logic [LenW-1:0] length;
    logic            ptp;
    logic [PtrW-1:0] beats;
    logic [PtrW-1:0] last_beat;
  } desc_t;

  // ===========================================================================
  // Write side
  // ===========================================================================

  logic  [               PtrW-1:0] wr_ptr_q;
  logic  [               PtrW-1:0] frame_start_q;
  logic  [             WordsW-1:0] frame_words_q;
  logic                            half_q;
  logic  [                   31:0] low_q;
  logic  [               PtrW-1:0] free_ptr_q;

  logic  [              FreeW-1:0] free_bytes;
  logic  [               LenW-1:0] send_length;
  logic                            push_ok;
  logic                            send_ok;
  logic                            seen_data_q;
  logic                            seen_send_q;
  logic                            push;
  logic                            send;
  logic                            ram_we;
  logic  [              DataW-1:0] ram_wdata;
  logic  [               PtrW-1:0] wr_ptr_next;
  logic  [               PtrW-1:0] flush_ptr;
  desc_t                           desc_in;
  desc_t                           desc_head;
  logic                            desc_full;
  logic                            desc_empty;
  logic                            desc_pop;
  logic  [$clog2(DescDepth+1)-1:0] desc_count;

  assign free_bytes  = FreeW'({Beats - 32'(PtrW'(wr_ptr_q - free_ptr_q)), 3'b000}) - FreeW'({half_q, 2'b00});
  assign send_length = wdata_i[LenW-1:0];
  assign push_ok = (free_bytes >= FreeW'(4));
  assign send_ok     = (32'(send_length) >= MinLength)
                    && ((WordsW + 2)'(send_length) <= {frame_words_q, 2'b00}) && !desc_full;
  // The address is decoded in the check cycle, a cycle ahead of the write,
  // to keep it off the RAM write port
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      seen_data_q <= 1'b0;
      seen_send_q <= 1'b0;
    end else if (check_i) begin
      seen_data_q <= write_i && (addr_i == RegHtxData);
      seen_send_q <= write_i && (addr_i == RegHtxSend);
    end
  end

  assign push = commit_i && seen_data_q;
  assign send = commit_i && seen_send_q;

  // A word completes a beat, and a send flushes a pending half beat
  assign ram_we = (push && half_q) || (send && half_q);
  assign ram_wdata = seen_send_q ? {32'd0, low_q} : {wdata_i, low_q};
  assign wr_ptr_next = wr_ptr_q + PtrW'(ram_we);

  // Pointer after a send, taken without the address decode so that the
  // descriptor arithmetic starts from registers
  assign flush_ptr = wr_ptr_q + PtrW'(half_q);
  assign desc_in = '{
          length: send_length,
          ptp: wdata_i[SendPtp],
          beats: flush_ptr - frame_start_q,
          last_beat: PtrW'(((LenW + 1)'(send_length) + (LenW + 1)'(7)) >> 3) - 1'b1
      };

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      wr_ptr_q      <= '0;
      frame_start_q <= '0;
      frame_words_q <= '0;
      half_q        <= 1'b0;
      low_q         <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_next;
      if (push) begin
        half_q        <= !half_q;
        low_q         <= wdata_i;
        frame_words_q <= frame_words_q + 1'b1;
      end
      if (send) begin
        half_q        <= 1'b0;
        frame_words_q <= '0;
        frame_start_q <= flush_ptr;
      end
    end
  end

  bpdc_fifo_sync #(
      .WIDTH($bits(desc_t)),
      .DEPTH(DescDepth)
  ) u_desc (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (send),
      .wdata_i(desc_in),
      .full_o (desc_full),
      .pop_i  (desc_pop),
      .rdata_o(desc_head),
      .empty_o(desc_empty),
      .count_o(desc_count)
  );

  // ===========================================================================
  // Read side
  // ===========================================================================

  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  logic               [     PtrW-1:0] beat_q;
  logic                               issue;
  logic                               issue_last;
  logic                               in_flight_q;
  bpdc_host_tx_beat_t                 flight_q;
  bpdc_host_tx_beat_t                 out_in;
  logic               [    DataW-1:0] ram_rdata;
  logic               [OutCountW-1:0] out_count;
  logic                               out_full;
  logic                               out_empty;
  logic               [          2:0] tail_bytes;
  logic               [    KeepW-1:0] tail_keep;

  assign issue      = !desc_empty && (32'(out_count) + 32'(in_flight_q) < OutDepth);
  assign issue_last = (beat_q == desc_head.last_beat);
  assign desc_pop   = issue && issue_last;
  assign tail_bytes = desc_head.length[2:0];
  assign tail_keep  = (tail_bytes == 3'd0) ? '1 : KeepW'((1 << tail_bytes) - 1);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      beat_q      <= '0;
      free_ptr_q  <= '0;
      in_flight_q <= 1'b0;
    end else begin
      in_flight_q <= issue;
      if (issue) begin
        beat_q <= issue_last ? '0 : beat_q + 1'b1;
      end
      if (desc_pop) begin
        free_ptr_q <= free_ptr_q + desc_head.beats;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      flight_q <= '{
          data: '0,
          keep: issue_last ? tail_keep : '1,
          last: issue_last,
          hclass: desc_head.ptp ? HCLASS_PTP : HCLASS_HOST,
          length: desc_head.length
      };
    end
  end

  bpdc_ram_1r1w #(
      .DEPTH(Beats),
      .WIDTH(DataW)
  ) u_data (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .we_i   (ram_we),
      .waddr_i(wr_ptr_q[BeatW-1:0]),
      .wdata_i(ram_wdata),
      .re_i   (issue),
      .raddr_i(free_ptr_q[BeatW-1:0] + beat_q[BeatW-1:0]),
      .rdata_o(ram_rdata)
  );

  always_comb begin
    out_in      = flight_q;
    out_in.data = ram_rdata;
  end

  bpdc_fifo_sync #(
      .WIDTH($bits(bpdc_host_tx_beat_t)),
      .DEPTH(OutDepth)
  ) u_out (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (in_flight_q),
      .wdata_i(out_in),
      .full_o (out_full),
      .pop_i  (htx_valid_o && htx_ready_i),
      .rdata_o(htx_beat_o),
      .empty_o(out_empty),
      .count_o(out_count)
  );

  assign htx_valid_o = !out_empty;
  assign busy_o      = !desc_empty || in_flight_q || !out_empty || (frame_words_q != '0);

  // ===========================================================================
  // Read data and access rules
  // ===========================================================================

  always_comb begin
    hit_o   = 1'b1;
    wr_ok_o = 1'b1;
    unique case (addr_i)
      RegHtxData:   wr_ok_o = push_ok;
      RegHtxSend:   wr_ok_o = send_ok;
      RegHtxStatus: wr_ok_o = 1'b0;
      default:      hit_o = 1'b0;
    endcase
  end

  // Read data
  assign rdata_o = (raddr_i == RegHtxStatus) ? {{(ApbDataW - FreeW) {1'b0}}, free_bytes} : '0;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT(a_seen_data, commit_i |-> seen_data_q == (write_i && addr_i == RegHtxData), clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_seen_send, commit_i |-> seen_send_q == (write_i && addr_i == RegHtxSend), clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_flush_ptr, send |-> flush_ptr == wr_ptr_next, clk_i, rst_n_i)
  `BPDC_ASSERT(a_desc_count, desc_empty == (desc_count == '0), clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_out_room, in_flight_q, out_full, clk_i, rst_n_i)
  `BPDC_ASSERT(a_used_range, 32'(PtrW'(wr_ptr_q - free_ptr_q)) <= Beats, clk_i, rst_n_i)
  `BPDC_ASSERT(a_ram_room, ram_we |-> 32'(PtrW'(wr_ptr_q - free_ptr_q)) < Beats, clk_i, rst_n_i)
  `BPDC_ASSERT(a_desc_fits, !desc_empty |-> desc_head.last_beat < desc_head.beats, clk_i, rst_n_i)
  `BPDC_ASSERT(a_beat_in_frame, !desc_empty |-> beat_q <= desc_head.last_beat, clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_ready_known, htx_ready_i, clk_i, rst_n_i)
  `BPDC_ASSERT(a_beat_known, !htx_valid_o || !$isunknown
               ({htx_beat_o.keep, htx_beat_o.last, htx_beat_o.hclass, htx_beat_o.length}), clk_i,
               rst_n_i)

endmodule
