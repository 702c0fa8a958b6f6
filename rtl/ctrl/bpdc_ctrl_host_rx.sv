// =============================================================================
// bpdc_ctrl_host_rx.sv : host receive frame queue
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_ctrl_host_rx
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
    input  logic                check_i,
    input  logic                commit_i,
    output logic                hit_o,
    output logic                wr_ok_o,
    output logic [ApbDataW-1:0] rdata_o,

    // Frames from the receive parser
    input  logic            hrx_valid_i,
    input  bpdc_host_beat_t hrx_beat_i,
    output logic            avail_o,
    output logic            drop_o
);

  localparam int unsigned QueueBytes = 16384;
  localparam int unsigned Beats = QueueBytes / KeepW;
  localparam int unsigned BeatW = $clog2(Beats);
  localparam int unsigned PtrW = BeatW + 1;
  localparam int unsigned MaxBeats = Beats - 1;
  localparam int unsigned LenW = 14;
  localparam int unsigned WordsW = BeatW + 2;
  localparam int unsigned DescDepth = 32;
  localparam int unsigned DescCountW = $clog2(DescDepth + 1);

  typedef struct packed {
    logic [LenW-1:0]   length;
    logic              ptp;
    bpdc_tstamp_t      stamp;
    logic [PtrW-1:0]   beats;
    logic [WordsW-1:0] words;
  } desc_t;

  // ===========================================================================
  // Input register
  // ===========================================================================

  // Beats are registered on entry so the space check starts from a flop
  logic            in_valid_q;
  bpdc_host_beat_t in_beat_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= hrx_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hrx_valid_i) begin
      in_beat_q <= hrx_beat_i;
    end
  end

  // ===========================================================================
  // Write side
  // ===========================================================================

  logic         [      PtrW-1:0] wr_ptr_q;
  logic         [      PtrW-1:0] commit_ptr_q;
  logic                          in_frame_q;
  logic                          overflow_q;
  logic                          ptp_q;
  bpdc_tstamp_t                  stamp_q;
  logic                          drop_q;
  logic         [      PtrW-1:0] frame_count_q;
  logic         [      PtrW-1:0] rd_base_q;

  logic                          beat_in;
  logic         [      PtrW-1:0] beat_ptr;
  logic         [      PtrW-1:0] beat_count;
  logic         [      PtrW-1:0] beat_used;
  logic         [      PtrW-1:0] commit_used;
  logic         [      PtrW-1:0] commit_next;
  logic         [      PtrW-1:0] wr_next;
  logic         [      PtrW-1:0] beat_ptr_next;
  logic                          start_fits;
  logic                          next_fits;
  logic                          beat_fits;
  logic                          frame_overflow;
  logic                          beat_write;
  logic                          frame_end;
  logic                          frame_commit;
  logic         [     DataW-1:0] beat_data;
  logic         [           3:0] tail_bytes;
  desc_t                         desc_in;
  desc_t                         desc_head;
  logic                          desc_full;
  logic                          desc_empty;
  logic                          desc_pop;
  logic         [DescCountW-1:0] desc_count;

  // Both candidate pointers are checked in parallel, before the start of
  // frame picks one, to keep the space check off the input flop's fanout.
  assign commit_used    = commit_ptr_q - rd_base_q;
  assign beat_used      = wr_ptr_q - rd_base_q;
  assign start_fits     = (32'(commit_used) < Beats);
  assign next_fits      = (32'(beat_used) < Beats) && (32'(frame_count_q) < MaxBeats);
  assign commit_next    = commit_ptr_q + 1'b1;
  assign wr_next        = wr_ptr_q + 1'b1;
  assign beat_in        = in_valid_q && (in_beat_q.sop || in_frame_q);
  assign beat_ptr       = in_beat_q.sop ? commit_ptr_q : wr_ptr_q;
  assign beat_ptr_next  = in_beat_q.sop ? commit_next : wr_next;
  assign beat_count     = in_beat_q.sop ? '0 : frame_count_q;
  assign beat_fits      = in_beat_q.sop ? start_fits : next_fits;
  assign frame_overflow = (!in_beat_q.sop && overflow_q) || !beat_fits;
  assign beat_write     = beat_in && !frame_overflow;
  assign frame_end      = beat_in && in_beat_q.eop;
  assign frame_commit   = frame_end && in_beat_q.good && !frame_overflow && !desc_full;
  assign tail_bytes     = 4'($countones(in_beat_q.keep));

  // Bytes past the end of the frame are stored as zero
  always_comb begin
    for (int b = 0; b < KeepW; b++) begin
      beat_data[8*b+:8] = in_beat_q.keep[b] ? in_beat_q.data[8*b+:8] : 8'd0;
    end
  end

  assign desc_in = '{
          length: LenW'({beat_count, 3'b000}) + LenW'(tail_bytes),
          ptp: in_beat_q.sop ? (in_beat_q.hclass == HCLASS_PTP) : ptp_q,
          stamp: in_beat_q.sop ? in_beat_q.stamp : stamp_q,
          beats: beat_count + 1'b1,
          words: WordsW'({beat_count, 1'b0}) + ((tail_bytes > 4'd4) ? WordsW'(2) : WordsW'(1))
      };

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      wr_ptr_q      <= '0;
      frame_count_q <= '0;
      commit_ptr_q  <= '0;
      in_frame_q    <= 1'b0;
      overflow_q    <= 1'b0;
      ptp_q         <= 1'b0;
      stamp_q       <= '0;
      drop_q        <= 1'b0;
    end else begin
      drop_q <= 1'b0;
      if (beat_in) begin
        if (in_beat_q.sop) begin
          ptp_q   <= (in_beat_q.hclass == HCLASS_PTP);
          stamp_q <= in_beat_q.stamp;
        end
        overflow_q <= frame_overflow;
        frame_count_q <= beat_count + 1'b1;
        wr_ptr_q <= beat_write ? beat_ptr_next : beat_ptr;
        in_frame_q <= !in_beat_q.eop;
      end

      // Commit a good frame, otherwise rewind to the last committed one
      if (frame_end) begin
        if (frame_commit) begin
          commit_ptr_q <= beat_ptr_next;
          wr_ptr_q     <= beat_ptr_next;
        end else begin
          wr_ptr_q <= commit_ptr_q;
          drop_q   <= in_beat_q.good;
        end
      end
    end
  end

  assign drop_o = drop_q;

  // ===========================================================================
  // Storage
  // ===========================================================================

  logic [BeatW-1:0] read_addr_q;
  logic [BeatW-1:0] read_addr_next;
  logic [DataW-1:0] read_beat;

  bpdc_ram_1r1w #(
      .DEPTH(Beats),
      .WIDTH(DataW)
  ) u_data (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .we_i   (beat_write),
      .waddr_i(beat_ptr[BeatW-1:0]),
      .wdata_i(beat_data),
      .re_i   (1'b1),
      .raddr_i(read_addr_next),
      .rdata_o(read_beat)
  );

  bpdc_fifo_sync #(
      .WIDTH($bits(desc_t)),
      .DEPTH(DescDepth)
  ) u_desc (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (frame_commit),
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

  logic [WordsW-1:0] word_q;
  logic [  PtrW-1:0] next_base_q;
  logic              word_ok;
  logic              data_read;
  logic              seen_avail_q;
  logic              seen_word_ok_q;
  logic              seen_data_q;
  logic              seen_pop_q;
  logic              bypass_q;
  logic [ DataW-1:0] bypass_beat_q;
  logic [ DataW-1:0] head_beat;

  assign avail_o = !desc_empty;
  assign word_ok = avail_o && (word_q < desc_head.words);

  // A frame can commit between the check and the completing cycle. The word
  // read, the advance and the pop follow what the check saw, so a read that
  // returned 0 never skips a word and a pop of an empty queue never takes the
  // new frame. The address is decoded there too, which keeps it off the RAM
  // address.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      seen_avail_q   <= 1'b0;
      seen_word_ok_q <= 1'b0;
      seen_data_q    <= 1'b0;
      seen_pop_q     <= 1'b0;
    end else if (check_i) begin
      seen_avail_q   <= avail_o;
      seen_word_ok_q <= word_ok;
      seen_data_q    <= !write_i && (addr_i == RegHrxData);
      seen_pop_q     <= write_i && (addr_i == RegHrxPop);
    end
  end

  assign data_read = commit_i && seen_data_q && seen_word_ok_q;
  assign desc_pop  = commit_i && seen_pop_q && seen_avail_q;

  // The base of the frame after the head is kept a cycle ahead, off the RAM
  // address path. The head changes only after a pop or when a frame enters
  // an empty queue, and a pop comes at least a cycle after either, so the
  // value is current at every pop.
  always_ff @(posedge clk_i) begin
    next_base_q <= rd_base_q + desc_head.beats;
  end

  // The RAM is read every cycle at the beat of the next word, so the word is
  // ready for the check of the access that follows.
  always_comb begin
    read_addr_next = read_addr_q;
    if (desc_pop) begin
      read_addr_next = next_base_q[BeatW-1:0];
    end else if (data_read && word_q[0]) begin
      read_addr_next = read_addr_q + 1'b1;
    end
  end

  // The RAM returns the old beat when it writes the address it reads, which
  // happens when a one-beat frame lands where the next read points, so the
  // written beat is forwarded for that one cycle.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      bypass_q <= 1'b0;
    end else begin
      bypass_q <= beat_write && (beat_ptr[BeatW-1:0] == read_addr_next);
    end
  end

  always_ff @(posedge clk_i) begin
    bypass_beat_q <= beat_data;
  end

  assign head_beat = bypass_q ? bypass_beat_q : read_beat;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rd_base_q   <= '0;
      word_q      <= '0;
      read_addr_q <= '0;
    end else begin
      read_addr_q <= read_addr_next;
      if (desc_pop) begin
        rd_base_q <= next_base_q;
        word_q    <= '0;
      end else if (data_read) begin
        word_q <= word_q + 1'b1;
      end
    end
  end

  // Access rules
  always_comb begin
    hit_o   = 1'b1;
    wr_ok_o = 1'b0;
    unique case (addr_i)
      RegHrxStatus, RegHrxData, RegHrxSecHi, RegHrxSecLo, RegHrxNs: ;
      RegHrxPop: wr_ok_o = 1'b1;
      default: hit_o = 1'b0;
    endcase
  end

  // Read data
  always_comb begin
    rdata_o = '0;
    unique case (raddr_i)
      RegHrxStatus: begin
        if (avail_o) begin
          rdata_o = {desc_head.ptp, 1'b0, desc_head.length, 15'd0, 1'b1};
        end
      end
      RegHrxData: begin
        if (word_ok) begin
          rdata_o = word_q[0] ? head_beat[63:32] : head_beat[31:0];
        end
      end
      RegHrxSecHi: if (avail_o) rdata_o = {16'd0, desc_head.stamp.sec[47:32]};
      RegHrxSecLo: if (avail_o) rdata_o = desc_head.stamp.sec[31:0];
      RegHrxNs:    if (avail_o) rdata_o = {2'd0, desc_head.stamp.ns};
      default:     ;
    endcase
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT(a_used_range, 32'(PtrW'(wr_ptr_q - rd_base_q)) <= Beats, clk_i, rst_n_i)
  `BPDC_ASSERT(a_commit_range, 32'(PtrW'(commit_ptr_q - rd_base_q)) <= Beats, clk_i, rst_n_i)
  `BPDC_ASSERT(a_frame_order, 32'(PtrW'(wr_ptr_q - commit_ptr_q)) <= Beats, clk_i, rst_n_i)
  `BPDC_ASSERT(a_frame_count, !in_frame_q || overflow_q || frame_count_q == wr_ptr_q - commit_ptr_q,
               clk_i, rst_n_i)
  `BPDC_ASSERT(a_desc_count, desc_empty == (desc_count == '0), clk_i, rst_n_i)
  `BPDC_ASSERT(a_empty_base, desc_empty |-> rd_base_q == commit_ptr_q, clk_i, rst_n_i)
  `BPDC_ASSERT(a_seen_data, commit_i |-> seen_data_q == (!write_i && addr_i == RegHrxData), clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_seen_pop, commit_i |-> seen_pop_q == (write_i && addr_i == RegHrxPop), clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_next_base, desc_pop |-> next_base_q == rd_base_q + desc_head.beats, clk_i, rst_n_i)
  `BPDC_ASSERT(a_read_addr, read_addr_q == BeatW'(rd_base_q + PtrW'(word_q >> 1)), clk_i, rst_n_i)
  `BPDC_ASSERT(
      a_head_words,
      !desc_empty |-> 32'(desc_head.words) == (32'(desc_head.length) + 3) / 4 && 32'(desc_head.beats) == (32'(desc_head.length) + 7) / 8,
      clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_beat_known, hrx_valid_i, clk_i, rst_n_i)
  `BPDC_ASSERT(a_beat_fields_known, !hrx_valid_i || !$isunknown
               ({hrx_beat_i.sop, hrx_beat_i.eop, hrx_beat_i.good, hrx_beat_i.keep}), clk_i, rst_n_i)
  // Only the end beat of a frame cut by a MAC reset keeps no byte, and it is
  // never good.
  `BPDC_ASSERT(a_last_keep, hrx_valid_i && hrx_beat_i.eop && hrx_beat_i.good |-> hrx_beat_i.keep[0],
               clk_i, rst_n_i)
  `BPDC_ASSERT(a_keep_full, hrx_valid_i && !hrx_beat_i.eop |-> &hrx_beat_i.keep, clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_out_known, {avail_o, drop_o}, clk_i, rst_n_i)
  `BPDC_COVER(c_drop, drop_o, clk_i, rst_n_i)
  `BPDC_COVER(c_desc_full, desc_full, clk_i, rst_n_i)
  `BPDC_COVER(c_cut_end, hrx_valid_i && hrx_beat_i.eop && !hrx_beat_i.keep[0], clk_i, rst_n_i)

endmodule
