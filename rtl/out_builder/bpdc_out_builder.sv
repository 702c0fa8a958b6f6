// =============================================================================
// bpdc_out_builder.sv : slot frames cut into MTU-sized segments
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_out_builder
  import bpdc_pkg::*;
(
    input logic                  clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic                  rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    input bpdc_cfg_out_t         cfg_out_i,
    // Only the report rate is used
    /* verilator lint_off UNUSEDSIGNAL */
    input bpdc_cfg_slot_t        cfg_slot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  rt_deadline_i,
    input logic           [23:0] rt_slack_ns_i,

    // Record count of each settled segment, in job order
    input logic                 cut_valid_i,
    input logic [RecCountW-1:0] cut_records_i,

    // Output records
    input  logic           sub_valid_i,
    output logic           sub_ready_o,
    input  bpdc_sub_word_t sub_i,

    // Segments to the transmit path
    output logic           seg_valid_o,
    input  logic           seg_ready_i,
    output bpdc_seg_beat_t seg_beat_o,
    output bpdc_seg_meta_t seg_meta_o,

    // Record taken, sent or dropped
    output logic record_built_o,

    output logic [NumCnt-1:0] cnt_evt_o
);

  // IP packet bytes around the records: IPv6 header, UDP header, transport
  // header, segment header and tag. IPv6 is the larger header, so one cut
  // suits both destinations.
  localparam int unsigned SegOverhead = 40 + 8 + ThdrBytes + SegHdrBytes + TagBytes;
  // Smallest MTU that a segment of one record more than the limit would fit
  localparam int unsigned LimitMtu = SegOverhead + (MaxSegRecords + 1) * RecordBytes;
  localparam int unsigned FrameCountW = StreamW + 1;
  localparam logic [WordIdxW-1:0] LastWord = WordIdxW'(RecordWords - 1);

  // The aligner issues at most eight settled segments ahead of their seal
  localparam int unsigned CutDepth = 8;

  typedef struct packed {
    bpdc_seg_beat_t beat;
    bpdc_seg_meta_t meta;
  } out_entry_t;

  // ===========================================================================
  // Segment state
  // ===========================================================================

  logic                         open_q;
  logic       [  RecCountW-1:0] records_q;
  logic       [  RecCountW-1:0] seg_records_q;
  logic                         seg_last_q;
  // Records left and segment index of the open real-time and settled frame
  logic       [FrameCountW-1:0] frame_left_q   [2];
  logic       [           15:0] frame_index_q  [2];
  logic                         open_settled_q;
  logic                         kind;
  logic       [            7:0] rate_q;
  logic       [           15:0] seg_index_q;
  logic       [           15:0] first_stream_q;
  logic                         lead_q;

  logic                         out_full;
  logic                         out_empty;
  logic                         sub_take;
  logic                         record_start;
  logic                         segment_start;
  logic       [  RecCountW-1:0] mtu_fit;
  logic       [  RecCountW-1:0] lead_limit;
  logic       [  RecCountW-1:0] seg_cap;
  logic       [FrameCountW-1:0] frame_left;
  logic                         seg_last;
  logic       [  RecCountW-1:0] seg_records;
  logic                         segment_end;
  logic       [           15:0] seg_index;
  logic                         rt_open_q;
  logic                         late_q;
  logic                         rt_due_q;
  logic                         drop_q;
  logic                         late;
  logic                         dropping;
  logic                         push;
  out_entry_t                   entry;

  assign record_start  = (sub_i.word == '0);
  assign segment_start = record_start && !open_q;

  // ===========================================================================
  // Settled segment sizes
  // ===========================================================================

  // The aligner cuts its settled walk with the MTU of the walk's close and
  // sends each segment's size ahead of its first job
  logic                          cut_empty;
  logic                          cut_full;
  logic                          cut_pop;
  logic [         RecCountW-1:0] cut_head;
  // Occupancy is read through empty_o and full_o
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(CutDepth+1)-1:0] cut_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bpdc_fifo_sync #(
      .WIDTH(RecCountW),
      .DEPTH(CutDepth)
  ) u_cut_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (cut_valid_i),
      .wdata_i(cut_records_i),
      .full_o (cut_full),
      .pop_i  (cut_pop),
      .rdata_o(cut_head),
      .empty_o(cut_empty),
      .count_o(cut_count)
  );

  assign cut_pop = sub_take && segment_start && sub_i.job.settled;

  // A slack of zero means the real-time deadline is due
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rt_due_q <= 1'b0;
    end else begin
      rt_due_q <= (rt_slack_ns_i == '0);
    end
  end

  // A real-time frame still open at the next real-time deadline finishes
  // the segment in progress and discards the rest of its records. A slack
  // of zero counts as that deadline, because the transmit path drops the
  // frame's copies from then on, and the slack can rise again without a
  // deadline pulse when alignment stops or the PHC steps back.
  assign late = late_q || ((rt_deadline_i || rt_due_q) && rt_open_q);
  assign dropping = segment_start ? late : drop_q;

  assign sub_ready_o = dropping || !out_full;
  assign sub_take = sub_valid_i && sub_ready_o;
  assign push = sub_take && !dropping;

  // Segment size, fixed at its first word
  always_comb begin
    if (cfg_out_i.mtu < MtuW'(SegOverhead + RecordBytes)) begin
      mtu_fit = RecCountW'(1);
    end else if (cfg_out_i.mtu >= MtuW'(LimitMtu)) begin
      mtu_fit = RecCountW'(MaxSegRecords);
    end else begin
      mtu_fit = RecCountW'((cfg_out_i.mtu - MtuW'(SegOverhead)) >> 7);
    end
  end
  assign lead_limit = (cfg_out_i.lead_records == '0) ? RecCountW'(1) : cfg_out_i.lead_records;
  // A real-time segment takes the MTU at its first word
  assign kind = sub_i.job.settled;
  always_comb begin
    if (sub_i.job.settled) begin
      seg_cap = (cut_head == '0) ? RecCountW'(1) : cut_head;
    end else begin
      seg_cap = (sub_i.job.first && lead_limit < mtu_fit) ? lead_limit : mtu_fit;
    end
  end
  assign frame_left = sub_i.job.first ? sub_i.job.frame_records : frame_left_q[kind];
  assign seg_last = (frame_left <= FrameCountW'(seg_cap));
  assign seg_records = seg_last ? RecCountW'(frame_left) : seg_cap;

  // A job marked last also ends the segment, so a wrong frame count cannot
  // merge two frames; the assertions below report it
  assign segment_end = (sub_i.word == LastWord) && (records_q == seg_records_q || sub_i.job.last);
  assign seg_index = sub_i.job.first ? 16'd0 : frame_index_q[kind] + 16'd1;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      open_q         <= 1'b0;
      open_settled_q <= 1'b0;
    end else if (sub_take) begin
      if (segment_end) begin
        open_q <= 1'b0;
      end else if (segment_start) begin
        open_q         <= 1'b1;
        open_settled_q <= sub_i.job.settled;
      end
    end
  end

  // ===========================================================================
  // Late real-time frames
  // ===========================================================================

  logic rt_frame_start;
  logic rt_frame_end;

  assign rt_frame_start = sub_take && record_start && sub_i.job.first && !sub_i.job.settled;
  assign rt_frame_end   = sub_take && (sub_i.word == LastWord) && sub_i.job.last
      && !sub_i.job.settled;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rt_open_q <= 1'b0;
      late_q    <= 1'b0;
      drop_q    <= 1'b0;
    end else begin
      if (rt_frame_end) begin
        rt_open_q <= 1'b0;
        late_q    <= 1'b0;
      end else begin
        if (rt_frame_start) begin
          rt_open_q <= 1'b1;
        end
        if ((rt_deadline_i || rt_due_q) && rt_open_q) begin
          late_q <= 1'b1;
        end
      end

      if (sub_take && segment_start) begin
        drop_q <= late;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sub_take && segment_start) begin
      records_q      <= RecCountW'(1);
      seg_records_q  <= seg_records;
      seg_last_q     <= seg_last;
      rate_q         <= cfg_slot_i.rate;
      seg_index_q    <= seg_index;
      first_stream_q <= 16'(sub_i.job.stream);
      lead_q         <= !sub_i.job.settled && sub_i.job.first;
    end else if (sub_take && record_start) begin
      records_q <= records_q + RecCountW'(1);
    end
    if (sub_take && segment_start) begin
      frame_left_q[kind]  <= frame_left - FrameCountW'(seg_records);
      frame_index_q[kind] <= seg_index;
    end
  end

  // ===========================================================================
  // Output queue
  // ===========================================================================

  // Meta goes with every beat of the segment
  always_comb begin
    entry.beat.data    = sub_i.data;
    entry.beat.sop     = segment_start;
    entry.beat.eop     = segment_end;
    entry.meta         = '0;
    entry.meta.settled = sub_i.job.settled;
    entry.meta.slot    = sub_i.job.slot;
    if (segment_start) begin
      entry.meta.lead         = !sub_i.job.settled && sub_i.job.first;
      entry.meta.last         = seg_last;
      entry.meta.rate         = cfg_slot_i.rate;
      entry.meta.seg_index    = seg_index;
      entry.meta.first_stream = 16'(sub_i.job.stream);
      entry.meta.records      = seg_records;
    end else begin
      entry.meta.lead         = lead_q;
      entry.meta.last         = seg_last_q;
      entry.meta.rate         = rate_q;
      entry.meta.seg_index    = seg_index_q;
      entry.meta.first_stream = first_stream_q;
      entry.meta.records      = seg_records_q;
    end
  end

  out_entry_t out_entry;
  // Occupancy is read through full_o
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // The head is held in a register, because the segment port reaches the
  // transmit path and the control unit across the die
  bpdc_fifo_sync #(
      .WIDTH ($bits(out_entry_t)),
      .DEPTH (2),
      .HEAD_Q(1'b1)
  ) u_out_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (push),
      .wdata_i(entry),
      .full_o (out_full),
      .pop_i  (seg_valid_o && seg_ready_i),
      .rdata_o(out_entry),
      .empty_o(out_empty),
      .count_o(out_count)
  );

  assign seg_valid_o = !out_empty;
  assign seg_beat_o  = out_entry.beat;
  assign seg_meta_o  = out_entry.meta;

  logic segment_done_q;
  logic segment_drop_q;
  logic record_built_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      segment_done_q <= 1'b0;
      segment_drop_q <= 1'b0;
      record_built_q <= 1'b0;
    end else begin
      segment_done_q <= push && segment_end;
      segment_drop_q <= sub_take && dropping && segment_end;
      record_built_q <= sub_take && (sub_i.word == LastWord);
    end
  end

  assign record_built_o = record_built_q;

  always_comb begin
    cnt_evt_o                  = '0;
    cnt_evt_o[CNT_OB_SEGMENTS] = segment_done_q;
    cnt_evt_o[CNT_OB_RT_DROP]  = segment_drop_q;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_HANDSHAKE(a_seg_hs, seg_valid_o, seg_ready_i, {seg_beat_o, seg_meta_o}, clk_i,
                         rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_sub_hs, sub_valid_i, sub_ready_o, sub_i, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_out_room, push, out_full, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_cut_room, cut_valid_i, cut_full, clk_i, rst_n_i)
  `BPDC_ASSERT(a_cut_known, !cut_valid_i || !$isunknown(cut_records_i), clk_i, rst_n_i)
  `BPDC_ASSERT(a_cut_size,
               !cut_valid_i || (cut_records_i != '0 && 32'(cut_records_i) <= MaxSegRecords), clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_settled_cut, !cut_pop || !cut_empty, clk_i, rst_n_i)
  `BPDC_ASSERT(a_kinds_apart,
               !(sub_take && record_start && open_q) || sub_i.job.settled == open_settled_q, clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_drop_real_time, !(sub_take && dropping) || !sub_i.job.settled, clk_i, rst_n_i)
  `BPDC_ASSERT(a_frame_starts_segment, !(sub_take && record_start && sub_i.job.first) || !open_q,
               clk_i, rst_n_i)
  `BPDC_ASSERT(a_records_fit, !(sub_take && segment_end) || 32'(records_q) <= MaxSegRecords, clk_i,
               rst_n_i)
  `BPDC_ASSERT(
      a_frame_count_end,
      !(sub_take && sub_i.word == LastWord) || sub_i.job.last == (records_q == seg_records_q && seg_last_q),
      clk_i, rst_n_i)
  `BPDC_ASSERT(a_frame_count_start, !(sub_take && segment_start) || seg_records != '0, clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_sub_known, !sub_valid_i || !$isunknown(sub_i), clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_seg_valid_known, seg_valid_o, clk_i, rst_n_i)
  `BPDC_COVER(c_cut_queue, cut_count > 2, clk_i, rst_n_i)
  `BPDC_COVER(c_cut_not_mtu, cut_pop && cut_head != mtu_fit, clk_i, rst_n_i)
  `BPDC_COVER(c_late_drop, sub_take && dropping && segment_start, clk_i, rst_n_i)
  `BPDC_COVER(c_lead_cut, sub_take && segment_end && lead_q && !sub_i.job.last, clk_i, rst_n_i)

endmodule
