// =============================================================================
// bpdc_aligner.sv : record placement, slot closes and reference holds
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_aligner
  import bpdc_pkg::*;
  import bpdc_aligner_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 512,
    parameter int unsigned NUM_RECORDS = 16384
) (
    input  logic                               clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    // Only align_en and the slot fields that the aligner needs are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  bpdc_cfg_glb_t                      cfg_glb_i,
    input  bpdc_cfg_slot_t                     cfg_slot_i,
    input  bpdc_cfg_out_t                      cfg_out_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [           23:0] rt_slack_ns_i,
    input  bpdc_phc_t                          phc_i,
    input  logic             [NUM_STREAMS-1:0] stream_en_i,
    output logic             [NUM_STREAMS-1:0] stream_drained_o,
    output logic                               sweep_o,
    input  logic                               arr_valid_i,
    output logic                               arr_ready_o,
    input  bpdc_arrival_t                      arr_i,
    output logic                               ref_valid_o,
    input  logic                               ref_ready_i,
    output bpdc_ref_op_t                       ref_o,
    input  logic                               close_valid_i,
    output logic                               close_ready_o,
    input  bpdc_close_t                        close_i,
    output logic                               job_valid_o,
    input  logic                               job_ready_i,
    output bpdc_job_t                          job_o,
    input  logic                               anc_valid_i,
    output logic                               anc_ready_o,
    input  bpdc_anchor_upd_t                   anc_i,
    input  logic                               record_built_i,
    input  logic                               seg_idle_i,
    input  logic                               seg_sealed_i,
    input  logic             [    NumDest-1:0] st_dest_en_i,
    output logic                               st_unbound_o,
    output logic                               cut_valid_o,
    output logic             [  RecCountW-1:0] cut_records_o,
    output logic                               ctl_hold_o,
    output logic             [     NumCnt-1:0] cnt_evt_o
);

  localparam int unsigned StreamIdW = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam int unsigned ArrDepth = 64;
  localparam int unsigned RefDepth = 8;
  localparam int unsigned JobDepth = 4;
  // One settled close for each ring position
  localparam int unsigned CloseDepth = RingSlots;
  // Settled segments issued and not yet sealed, as many as the builder's
  // size queue holds
  localparam int unsigned OwedDepth = 8;

  // Bound of the time from a settled segment's first job until its last
  // copy is in the sealing service, in cycles. The fixed part holds the
  // passage of the first job and a full control queue. Each segment adds
  // the reads of its records, each with an anchor and a later end, or its
  // first copy, which follows the builder, whichever is longer, and then its
  // second copy. A copy waits for its grant behind the previous commit.
  localparam int unsigned PassCycles = 101;
  localparam int unsigned ReadCycles = 52;
  localparam int unsigned BehindCycles = 7;
  localparam int unsigned CopyCycles = 106;
  localparam int unsigned ControlCycles = 640;
  localparam int unsigned MarginCycles = 30;

  // Control frames leave at most one in 36 cycles, and the control header
  // that each one makes room for takes 10 cycles of the sealer, so every
  // cycle of the bound is 2.084 x 36 / 26 ns of slack, taken as 2,955 / 1,024
  localparam int unsigned SlackScale = 2955;

  function automatic int unsigned slack_ns(input int unsigned cycles);
    return (cycles * SlackScale + 1023) >> 10;
  endfunction

  // Cycles of one settled segment of a size: its reads ahead of the builder
  // and one sealed copy. The cap scan and the bound of each issued segment
  // both take them from here, so the cap fits the bound that is charged.
  function automatic logic [12:0] segment_read_cycles(input logic [RecCountW-1:0] records);
    return 13'(records) * 13'(ReadCycles) + 13'(BehindCycles);
  endfunction

  function automatic logic [12:0] segment_copy_cycles(input logic [RecCountW-1:0] records);
    return 13'(records) * 13'(RecordWords) + 13'(CopyCycles);
  endfunction

  // The longer of the reads and the first copy, then the second copy
  function automatic logic [13:0] two_copy_cycles(input logic [12:0] read_cycles,
                                                  input logic [12:0] copy_cycles);
    return 14'((read_cycles > copy_cycles) ? read_cycles : copy_cycles) + 14'(copy_cycles);
  endfunction

  localparam logic [23:0] FixedNs = 24'(slack_ns(PassCycles + ControlCycles + MarginCycles));

  // In the last 3,500 ns before a deadline the transmit path takes no
  // control header into the sealer while settled segments are owed. That
  // covers the bound of one segment of up to four records, so small
  // segments pass from the bound above to the held one without a gap. A
  // segment issued there is bounded without the control queue, with 50
  // cycles for the headers already in the sealer, at 2.084 ns a cycle, and
  // the owed bounds are scaled back by 200 / 256, above 26 / 36.
  localparam logic [23:0] HoldNs = 24'd3500;
  localparam int unsigned InSealerCycles = 50;
  localparam logic [23:0] HeldFixedNs = 24'(((PassCycles + InSealerCycles + MarginCycles) * 2084
                                             + 999) / 1000);
  // Held bound of one segment before the shift, with the fixed part
  function automatic logic [31:0] held_share(input logic [15:0] segment_ns);
    return 32'(segment_ns) * 200 + (32'(HeldFixedNs) << 8);
  endfunction

  localparam int unsigned SegOverhead = 40 + 8 + ThdrBytes + SegHdrBytes + TagBytes;
  localparam int unsigned LimitMtu = SegOverhead + (MaxSegRecords + 1) * RecordBytes;
  localparam int unsigned KindRt = 0;
  localparam int unsigned KindSt = 1;

  // ===========================================================================
  // Input registers
  // ===========================================================================

  // The PHC and the slot settings come from registers across the die. They
  // are registered once more here so that the horizon subtraction and the
  // slot mapper start from a flop. The timer wheel registers the slot
  // settings the same way, so both slot mappers see a change in the same
  // cycle, become ready together and start from the same PHC sample.
  bpdc_phc_t                 phc_q;
  bpdc_cfg_slot_t            cfg_slot_q;
  logic           [MtuW-1:0] mtu_q;
  logic           [    23:0] rt_slack_q;
  logic                      seg_idle_q;

  // These registers copy registers of other units, which load the same
  // values in the same cycles. The keep attribute stops synthesis from
  // merging each copy into its source across the die, so it is placed here.
  (* keep *)
  always_ff @(posedge clk_i) begin
    phc_q      <= phc_i;
    cfg_slot_q <= cfg_slot_i;
    mtu_q      <= cfg_out_i.mtu;
    rt_slack_q <= rt_slack_ns_i;
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      seg_idle_q <= 1'b0;
    end else begin
      seg_idle_q <= seg_idle_i;
    end
  end

  // ===========================================================================
  // Enable and start
  // ===========================================================================

  // Alignment starts with the first slot whose real-time deadline is still
  // ahead, found the same way as the timer wheel finds it
  typedef enum logic [1:0] {
    START_OFF  = 2'd0,
    START_BACK = 2'd1,
    START_MAP  = 2'd2,
    START_ON   = 2'd3
  } start_state_e;

  start_state_e        start_q;
  logic                map_ready;
  logic                enabled;
  logic                enabled_q;
  logic                active;
  logic                back_done;
  bpdc_phc_t           back_time;
  bpdc_phc_t           start_time_q;
  logic                start_result;
  logic         [15:0] start_number;
  logic                ring_init;

  assign enabled = cfg_glb_i.align_en && map_ready;
  assign active  = (start_q == START_ON);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      enabled_q <= 1'b0;
      start_q   <= START_OFF;
    end else begin
      enabled_q <= enabled;
      if (!enabled) begin
        start_q <= START_OFF;
      end else begin
        unique case (start_q)
          START_OFF:  if (!enabled_q) start_q <= START_BACK;
          START_BACK: if (back_done) start_q <= START_MAP;
          START_MAP:  if (start_result) start_q <= START_ON;
          START_ON:   start_q <= START_ON;
          default:    start_q <= START_OFF;
        endcase
      end
    end
  end

  bpdc_slot_back u_back (
      .clk_i      (clk_i),
      .rst_n_i    (rst_n_i),
      .cfg_slot_i (cfg_slot_q),
      .start_i    (enabled && !enabled_q),
      .phc_i      (phc_i),
      .offset_ns_i(cfg_slot_q.deadline_ns),
      .ring_back_i(1'b0),
      .done_o     (back_done),
      .time_o     (back_time)
  );

  always_ff @(posedge clk_i) begin
    if (back_done) begin
      start_time_q <= back_time;
    end
  end

  assign ring_init = start_result && (start_q == START_MAP);

  // No port takes a transfer before the first cycle after reset
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Intake, seconds extension and future limit
  // ===========================================================================

  // Each close kind has a request of its own, so a real-time close is taken
  // while a settled walk is in hand. A real-time close is held from its take
  // to the start of its walk. Settled closes are mapped as they are taken
  // and wait in a queue, so a settled close never holds the wheel's output,
  // and the real-time close behind it, while the queue has room.
  logic                          rt_busy_q;
  logic                          take_arrival;
  logic                          take_close;
  logic                          take_rt_close;
  logic                          take_st_close;
  logic                          st_room;
  logic [                   2:0] st_mapping_q;
  logic [                   6:0] in_flight_q;
  logic [$clog2(ArrDepth+1)-1:0] arr_count;
  logic [                  15:0] jobs_out_q    [2];

  assign close_ready_o = active && (close_i.settled ? st_room : !rt_busy_q);
  assign take_rt_close = close_valid_i && close_ready_o && !close_i.settled;
  assign take_st_close = close_valid_i && close_ready_o && close_i.settled;
  assign take_close = take_rt_close || take_st_close;

  assign take_arrival = arr_valid_i && arr_ready_o;
  // While alignment is off every record is taken and dropped as draining
  assign arr_ready_o  = live_q && (active || !enabled) && !take_close
                      && (32'(in_flight_q) + 32'(arr_count) < ArrDepth);

  logic                  e4_valid;
  event_tag_t            e4_tag;
  logic       [SecW-1:0] e4_sec;
  logic       [ NsW-1:0] e4_ns;
  bpdc_slot_t            rt_slot;

  bpdc_aligner_intake #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_intake (
      .clk_i         (clk_i),
      .rst_n_i       (rst_n_i),
      .take_arrival_i(take_arrival),
      .arr_i         (arr_i),
      .take_close_i  (take_close),
      .close_i       (close_i),
      .phc_i         (phc_i),
      .future_ns_i   (cfg_slot_q.future_ns),
      .e4_valid_o    (e4_valid),
      .e4_tag_o      (e4_tag),
      .e4_sec_o      (e4_sec),
      .e4_ns_o       (e4_ns),
      .rt_slot_o     (rt_slot)
  );

  // ===========================================================================
  // Slot mapping
  // ===========================================================================

  logic                       map_in_valid;
  logic       [     SecW-1:0] map_in_sec;
  logic       [      NsW-1:0] map_in_ns;
  event_tag_t                 map_in_tag;
  logic                       map_valid;
  event_tag_t                 map_tag;
  logic       [     SecW-1:0] map_sec;
  logic       [      NsW-1:0] map_ns;
  logic       [    FracW-1:0] map_frac;
  logic       [         15:0] map_number;
  logic                       map_offnom;
  // The position of the slot inside its base period serves the timer wheel
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [          7:0] map_j;
  logic       [      NsW-1:0] map_base_ns;
  logic       [NsW+FracW-1:0] map_offset;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    map_in_valid = e4_valid;
    map_in_sec   = e4_sec;
    map_in_ns    = e4_ns;
    map_in_tag   = e4_tag;
    if (back_done && start_q == START_BACK) begin
      map_in_valid    = 1'b1;
      map_in_sec      = back_time.sec;
      map_in_ns       = back_time.ns;
      map_in_tag      = '0;
      map_in_tag.kind = EV_START;
    end
  end

  bpdc_slot_map #(
      .TAG_W($bits(event_tag_t))
  ) u_map (
      .clk_i        (clk_i),
      .rst_n_i      (rst_n_i),
      .cfg_slot_i   (cfg_slot_q),
      .cfg_ready_o  (map_ready),
      .in_valid_i   (map_in_valid),
      .in_sec_i     (map_in_sec),
      .in_ns_i      (map_in_ns),
      .in_tag_i     (map_in_tag),
      .out_valid_o  (map_valid),
      .out_tag_o    (map_tag),
      .out_sec_o    (map_sec),
      .out_ns_o     (map_ns),
      .out_frac_o   (map_frac),
      .out_number_o (map_number),
      .out_j_o      (map_j),
      .out_base_ns_o(map_base_ns),
      .out_offset_o (map_offset),
      .out_offnom_o (map_offnom)
  );

  // ===========================================================================
  // Past the settled horizon
  // ===========================================================================

  logic              mapped_valid;
  event_tag_t        mapped_tag;
  logic       [15:0] mapped_number;
  logic              mapped_offnom;
  logic              mapped_past;
  logic              mapped_start_after;

  bpdc_aligner_horizon #(
      .TAG_W($bits(event_tag_t))
  ) u_horizon (
      .clk_i        (clk_i),
      .rst_n_i      (rst_n_i),
      .phc_i        (phc_q),
      .start_time_i (start_time_q),
      .horizon_ns_i (cfg_slot_q.horizon_ns),
      .in_valid_i   (map_valid),
      .in_tag_i     (map_tag),
      .in_sec_i     (map_sec),
      .in_ns_i      (map_ns),
      .in_frac_i    (map_frac),
      .in_number_i  (map_number),
      .in_offnom_i  (map_offnom),
      .valid_o      (mapped_valid),
      .tag_o        (mapped_tag),
      .number_o     (mapped_number),
      .offnom_o     (mapped_offnom),
      .past_o       (mapped_past),
      .start_after_o(mapped_start_after)
  );

  // ===========================================================================
  // Dispatch of mapped events
  // ===========================================================================

  logic                    push_arrival;
  logic                    close_mapped;
  logic                    st_mapped;
  logic                    rt_pending_q;
  logic                    rt_lapped_q;
  logic       [15:0]       rt_number_q;
  logic       [ 1:0]       walk_valid;
  logic       [ 1:0]       walk_ready;
  logic       [ 1:0]       walk_start;
  logic       [ 1:0][15:0] walk_number;
  bpdc_slot_t [ 1:0]       walk_slot;

  assign push_arrival = mapped_valid && (mapped_tag.kind == EV_ARRIVAL);
  assign start_result = mapped_valid && (mapped_tag.kind == EV_START);
  assign start_number = mapped_start_after ? mapped_number : mapped_number + 16'd1;

  assign close_mapped = mapped_valid && (mapped_tag.kind == EV_CLOSE);
  assign st_mapped    = close_mapped && mapped_tag.settled;

  // Largest segment whose bound, with nothing owed and two copies, fits
  // three quarters of the slot period. A scan over every size keeps it
  // current, one size a cycle, so it settles within 150 cycles of a change
  // of the period.
  logic [RecCountW-1:0] scan_q;
  logic [RecCountW-1:0] scan_size_q   [3];
  logic [         12:0] scan_read_q;
  logic [         12:0] scan_copy_q;
  logic [         13:0] scan_cycles_q;
  logic [         23:0] scan_ns_q;
  logic [RecCountW-1:0] scan_fit_q;
  logic [RecCountW-1:0] cap_records_q;
  logic [         23:0] cap_ns_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      scan_q        <= RecCountW'(1);
      scan_fit_q    <= '0;
      cap_records_q <= RecCountW'(1);
    end else begin
      scan_q <= (scan_q == RecCountW'(MaxSegRecords)) ? RecCountW'(1) : scan_q + RecCountW'(1);
      if (scan_size_q[2] == RecCountW'(1)) begin
        scan_fit_q <= RecCountW'(scan_ns_q <= cap_ns_q);
      end else begin
        scan_fit_q <= scan_fit_q + RecCountW'(scan_ns_q <= cap_ns_q);
      end
      if (scan_size_q[2] == RecCountW'(MaxSegRecords)) begin
        cap_records_q <= (scan_fit_q == '0) ? RecCountW'(1)
                                            : scan_fit_q + RecCountW'(scan_ns_q <= cap_ns_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    scan_size_q[0] <= scan_q;
    scan_read_q <= segment_read_cycles(scan_q);
    scan_copy_q <= segment_copy_cycles(scan_q);
    scan_size_q[1] <= scan_size_q[0];
    scan_cycles_q <= two_copy_cycles(scan_read_q, scan_copy_q);
    scan_size_q[2] <= scan_size_q[1];
    scan_ns_q <= FixedNs + 24'(slack_ns(32'(scan_cycles_q)));
  end

  // A settled close takes its segment size from the MTU when it is mapped,
  // no larger than the cap above, and its walk holds it to its end
  logic [RecCountW-1:0] mtu_records;
  logic [RecCountW-1:0] mtu_records_q;
  logic [RecCountW-1:0] size_records_q;

  always_comb begin
    if (mtu_q < MtuW'(SegOverhead + RecordBytes)) begin
      mtu_records = RecCountW'(1);
    end else if (mtu_q >= MtuW'(LimitMtu)) begin
      mtu_records = RecCountW'(MaxSegRecords);
    end else begin
      mtu_records = RecCountW'((mtu_q - MtuW'(SegOverhead)) >> 7);
    end
  end

  always_ff @(posedge clk_i) begin
    mtu_records_q  <= mtu_records;
    size_records_q <= (mtu_records_q > cap_records_q) ? cap_records_q : mtu_records_q;
  end

  // Settled closes in the mapping pipeline take their slots in order from
  // this queue when they are mapped. The wheel offers a close of each kind
  // at most every 13 cycles, so four cover the pipeline.
  localparam int unsigned SlotDepth = 4;

  typedef struct packed {
    logic [15:0]          number;
    bpdc_slot_t           slot;
    logic [RecCountW-1:0] records;
  } st_close_t;

  bpdc_slot_t                           st_slot_head;
  logic                                 st_slot_full;
  // Only the head and the full flag are read
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                 st_slot_empty;
  logic       [$clog2(SlotDepth+1)-1:0] st_slot_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bpdc_fifo_sync #(
      .WIDTH($bits(bpdc_slot_t)),
      .DEPTH(SlotDepth)
  ) u_slot_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (take_st_close),
      .wdata_i(close_i.slot),
      .full_o (st_slot_full),
      .pop_i  (st_mapped),
      .rdata_o(st_slot_head),
      .empty_o(st_slot_empty),
      .count_o(st_slot_count)
  );

  // Mapped settled closes, one for each ring position. A close behind 32
  // others would find its position taken by the real-time close of its slot
  // plus 32, so a deeper queue would only hold lost closes.
  st_close_t                            st_push;
  st_close_t                            st_head;
  logic                                 st_empty;
  // Occupancy is read through the count
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                 st_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [$clog2(CloseDepth+1)-1:0] st_count;

  bpdc_fifo_sync #(
      .WIDTH ($bits(st_close_t)),
      .DEPTH (CloseDepth),
      .HEAD_Q(1'b1)
  ) u_close_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (st_mapped),
      .wdata_i(st_push),
      .full_o (st_full),
      .pop_i  (walk_start[KindSt]),
      .rdata_o(st_head),
      .empty_o(st_empty),
      .count_o(st_count)
  );

  assign st_push = '{number: mapped_number, slot: st_slot_head, records: size_records_q};
  assign st_room = (32'(st_count) + 32'(st_mapping_q) < CloseDepth) && !st_slot_full;

  // A walk starts once every job of earlier closes of its kind is complete,
  // so the anchors that its jobs name are still held when they are read. A
  // close is offered only to an idle walk, because a walk in hand still
  // adds jobs.
  assign walk_valid[KindRt] = rt_pending_q && (jobs_out_q[KindRt] == '0) && walk_ready[KindRt]
      && !rt_lapped_q;
  assign walk_valid[KindSt] = !st_empty && (jobs_out_q[KindSt] == '0) && walk_ready[KindSt];
  assign walk_start = walk_valid & walk_ready;
  assign walk_number = {st_head.number, rt_number_q};
  assign walk_slot = {st_head.slot, rt_slot};

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rt_busy_q    <= 1'b0;
      rt_pending_q <= 1'b0;
      st_mapping_q <= '0;
    end else begin
      if (take_rt_close) begin
        rt_busy_q <= 1'b1;
      end else if (walk_start[KindRt]) begin
        rt_busy_q <= 1'b0;
      end
      if (close_mapped && !mapped_tag.settled) begin
        rt_pending_q <= 1'b1;
      end else if (walk_start[KindRt]) begin
        rt_pending_q <= 1'b0;
      end
      st_mapping_q <= st_mapping_q + 3'(take_st_close) - 3'(st_mapped);
    end
  end

  always_ff @(posedge clk_i) begin
    if (close_mapped && !mapped_tag.settled) begin
      rt_number_q <= mapped_number;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + 7'(take_arrival) - 7'(push_arrival);
    end
  end

  // ===========================================================================
  // Settled issue
  // ===========================================================================

  // The walk holds its close's size to its end. The bound of a segment of
  // that size follows four cycles later, for one copy and for two, and the
  // copies counted are those of the destinations that take settled frames.
  logic [RecCountW-1:0] settled_segment_q;
  logic [          2:0] size_age_q;
  logic [         12:0] seg_read_q;
  logic [         12:0] seg_copy_q;
  logic [         13:0] one_cycles_q;
  logic [         13:0] two_cycles_q;
  logic [         15:0] one_ns_q;
  logic [         15:0] two_ns_q;
  logic [  NumDest-1:0] st_dest_q;
  logic [         15:0] segment_ns_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      settled_segment_q <= RecCountW'(1);
      size_age_q        <= '0;
    end else if (walk_start[KindSt]) begin
      settled_segment_q <= st_head.records;
      size_age_q        <= '0;
    end else if (size_age_q != '1) begin
      size_age_q <= size_age_q + 3'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    seg_read_q   <= segment_read_cycles(settled_segment_q);
    seg_copy_q   <= segment_copy_cycles(settled_segment_q);
    one_cycles_q <= 14'((seg_read_q > seg_copy_q) ? seg_read_q : seg_copy_q);
    two_cycles_q <= two_copy_cycles(seg_read_q, seg_copy_q);
    one_ns_q     <= 16'(slack_ns(32'(one_cycles_q)));
    two_ns_q     <= 16'(slack_ns(32'(two_cycles_q)));
    st_dest_q    <= st_dest_en_i;
  end

  // The segment's share of the held bound is scaled as the segment bound is
  // registered, which keeps one add off the path into held_need_ns_q.
  logic [15:0] segment_ns;
  logic [31:0] segment_held_q;

  assign segment_ns = (st_dest_q == '1) ? two_ns_q : one_ns_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      segment_ns_q   <= '1;
      segment_held_q <= held_share(16'hFFFF);
    end else begin
      segment_ns_q   <= segment_ns;
      segment_held_q <= held_share(segment_ns);
    end
  end

  assign cut_records_o = settled_segment_q;

  // Bound of each settled segment issued and not yet sealed, in issue order,
  // with a flag for a segment issued without heeding the slack. The
  // transmit path seals segments in that order, and each cut becomes
  // exactly one segment. The cut is registered first to keep the table's
  // step decision off the sum.
  logic                           cut_q;
  logic                           cut_unheeded_q;
  logic                           sealed_q;
  logic                           owed_empty;
  logic                           owed_full;
  logic [                   16:0] owed_head;
  logic [                   23:0] owed_ns_q;
  logic [$clog2(OwedDepth+1)-1:0] unbound_q;
  // Occupancy is read through empty_o and full_o
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(OwedDepth+1)-1:0] owed_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bpdc_fifo_sync #(
      .WIDTH (17),
      .DEPTH (OwedDepth),
      .HEAD_Q(1'b1)
  ) u_owed_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (cut_q),
      .wdata_i({cut_unheeded_q, segment_ns_q}),
      .full_o (owed_full),
      .pop_i  (sealed_q),
      .rdata_o(owed_head),
      .empty_o(owed_empty),
      .count_o(owed_count)
  );

  // Every outcome of the owed time is formed before the FIFO's empty flag
  // selects one, to keep the flag off the carry chains.
  logic [3:0][23:0] owed_next;

  assign owed_next[0] = owed_ns_q;
  assign owed_next[1] = owed_ns_q - 24'(owed_head[15:0]);
  assign owed_next[2] = owed_ns_q + 24'(segment_ns_q);
  assign owed_next[3] = owed_ns_q + 24'(segment_ns_q) - 24'(owed_head[15:0]);

  logic unheeded_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      cut_q          <= 1'b0;
      cut_unheeded_q <= 1'b0;
      sealed_q       <= 1'b0;
      owed_ns_q      <= '0;
      unbound_q      <= '0;
    end else begin
      cut_q <= cut_valid_o;
      cut_unheeded_q <= unheeded_q;
      sealed_q <= seg_sealed_i;
      owed_ns_q <= owed_next[{cut_q, sealed_q&&!owed_empty}];
      unbound_q <= unbound_q + $bits(
          unbound_q
      )'(cut_q && cut_unheeded_q) - $bits(
          unbound_q
      )'(sealed_q && !owed_empty && owed_head[16]);
    end
  end

  // A settled segment is issued only while the slack covers the bound of
  // every segment owed and of this one. Where even one segment's bound
  // exceeds three quarters of the slot period, one segment at a time starts
  // from that slack, so settled segments still find a start in every period.
  logic [NsW-1:0] pause_period_q;
  logic [   23:0] need_ns_q;
  logic [   23:0] held_need_ns_q;
  logic           ctl_hold_q;
  logic           behind;
  logic           bounded;
  logic           settled_go;
  logic           rt_on_settled;
  logic           rt_held;
  logic           rt_waits;
  logic           cut_seen_q;
  logic           settled_pause_q;

  // The owed time times 200 and the segment's share are reduced in carry-save
  // form and added once, in two halves with the upper one formed for both
  // carries, as chained adds leave too little of the cycle.
  logic [   31:0] held_owed;
  logic [   31:0] held_sum1;
  logic [   31:0] held_carry1;
  logic [   31:0] held_sum2;
  logic [   31:0] held_carry2;
  logic [   16:0] held_low;
  logic [   15:0] held_high;
  logic [   23:0] held_need;

  assign held_owed = 32'(owed_ns_q);
  assign held_sum1 = (held_owed << 7) ^ (held_owed << 6) ^ (held_owed << 3);
  assign held_carry1 = (((held_owed << 7) & (held_owed << 6)) | ((held_owed << 7) & (held_owed << 3))
      | ((held_owed << 6) & (held_owed << 3))) << 1;
  assign held_sum2 = held_sum1 ^ held_carry1 ^ segment_held_q;
  assign held_carry2 = ((held_sum1 & held_carry1) | (held_sum1 & segment_held_q)
      | (held_carry1 & segment_held_q)) << 1;
  assign held_low = {1'b0, held_sum2[15:0]} + {1'b0, held_carry2[15:0]};
  assign held_high = held_low[16] ? (held_sum2[31:16] + held_carry2[31:16] + 16'd1)
      : (held_sum2[31:16] + held_carry2[31:16]);
  assign held_need = 24'({held_high, held_low[15:0]} >> 8);

  always_ff @(posedge clk_i) begin
    pause_period_q <= (cfg_slot_q.period_ns >> 1) + (cfg_slot_q.period_ns >> 2);
    cap_ns_q       <= (pause_period_q > NsW'(24'hFF_FFFF)) ? '1 : 24'(pause_period_q);
    need_ns_q      <= FixedNs + owed_ns_q + 24'(segment_ns_q);
    held_need_ns_q <= held_need;
  end

  // A real-time close is not walked while its position still serves a
  // settled close that has not walked, in hand or queued, so a settled frame
  // is never overtaken. Pending settled closes are in slot order, so the
  // test is against the oldest one, whose number the walk in hand holds.
  logic [15:0] st_hand_q;
  logic [15:0] st_oldest;
  logic [15:0] rt_next;
  logic [15:0] rt_lead;

  always_ff @(posedge clk_i) begin
    if (walk_start[KindSt]) begin
      st_hand_q <= walk_number[KindSt];
    end
  end

  assign st_oldest = walk_ready[KindSt] ? st_head.number : st_hand_q;
  assign rt_next   = (close_mapped && !mapped_tag.settled) ? mapped_number : rt_number_q;
  assign rt_lead   = rt_next - st_oldest;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rt_lapped_q <= 1'b0;
    end else begin
      rt_lapped_q <= (!walk_ready[KindSt] || !st_empty) && !rt_lead[15]
          && (rt_lead >= 16'(RingSlots));
    end
  end

  // A real-time close held back by a settled close on its ring position
  // waits for that walk to end, so the walk goes on without heeding the
  // slack. This happens only when the settled walks lag by a whole ring.
  assign rt_held  = rt_pending_q && (rt_on_settled || rt_lapped_q);
  assign rt_waits = rt_busy_q && !rt_held;

  // The checks of the lead leave out deadlines at which an unheeded segment
  // is owed, and deadlines whose real-time close waits for a settled walk,
  // because that walk goes ahead of the lead by design. The held flag is
  // registered to keep the walks' compare off the transmit path.
  logic rt_held_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rt_held_q <= 1'b0;
    end else begin
      rt_held_q <= rt_held;
    end
  end

  assign st_unbound_o = (unbound_q != '0) || (cut_q && cut_unheeded_q) || rt_held_q;

  // Settled closes that queue up behind the walk in hand let it go on
  // without heeding the slack at every period. A settled close that waits
  // at the timer wheel for room in the queue is behind as well, so real-time
  // closes never stall behind a full queue.
  assign behind = (st_count > 1);

  assign bounded = (rt_slack_q >= need_ns_q)
      || ((rt_slack_q < HoldNs) && (rt_slack_q >= held_need_ns_q))
      || (owed_empty && (rt_slack_q >= cap_ns_q));
  assign settled_go = !owed_full && (bounded || rt_held || behind);

  // The hold starts in the cycle after a cut at the latest. It ends when the
  // slack reads zero, where the lead hold of the transmit path takes over,
  // so a real-time close that waits at the wheel cannot stretch it.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      ctl_hold_q <= 1'b0;
    end else begin
      ctl_hold_q <= (cut_valid_o || cut_q || !owed_empty) && (rt_slack_q != '0)
          && (rt_slack_q < HoldNs);
    end
  end

  assign ctl_hold_o = ctl_hold_q;

  // The bound follows a cut three cycles later, so the next settled step
  // waits that long
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      cut_seen_q      <= 1'b0;
      settled_pause_q <= 1'b1;
      unheeded_q      <= 1'b0;
    end else begin
      cut_seen_q <= cut_q;
      settled_pause_q <= rt_waits || !settled_go || cut_valid_o || cut_q || cut_seen_q
          || (size_age_q != '1);
      unheeded_q <= !bounded;
    end
  end

  typedef struct packed {
    logic [StreamIdW-1:0] stream;
    logic [RecordW-1:0]   index;
    logic [15:0]          number;
    logic                 offnom;
    logic                 future;
    logic                 past;
  } arrival_t;

  arrival_t arr_push;
  arrival_t arr_head;
  logic     arr_empty;
  logic     arr_full;
  logic     arr_pop;

  always_comb begin
    arr_push        = '0;
    arr_push.stream = StreamIdW'(mapped_tag.stream);
    arr_push.index  = mapped_tag.index;
    arr_push.number = mapped_number;
    arr_push.offnom = mapped_offnom;
    arr_push.future = mapped_tag.future || mapped_tag.drop;
    arr_push.past   = mapped_past;
  end

  bpdc_fifo_sync #(
      .WIDTH ($bits(arrival_t)),
      .DEPTH (ArrDepth),
      .HEAD_Q(1'b1)
  ) u_arr_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (push_arrival),
      .wdata_i(arr_push),
      .full_o (arr_full),
      .pop_i  (arr_pop),
      .rdata_o(arr_head),
      .empty_o(arr_empty),
      .count_o(arr_count)
  );

  // ===========================================================================
  // Slot table
  // ===========================================================================

  logic                                  ref_space;
  logic                                  ref_push;
  logic         [                   3:0] ref_bundle_valid;
  bpdc_ref_op_t [                   3:0] ref_bundle;
  logic signed  [                   3:0] hold_change;
  logic                                  job_space;
  logic                                  job_push;
  bpdc_job_t                             job_new;
  logic         [            NumCnt-1:0] table_cnt;
  logic         [       NUM_STREAMS-1:0] has_entries;
  logic         [       NUM_STREAMS-1:0] has_anchor;
  logic                                  table_busy;
  logic         [$clog2(RefDepth+1)-1:0] ref_count;
  logic         [$clog2(JobDepth+1)-1:0] job_count;
  logic                                  sweep_ok;
  logic                                  ring_clear;

  assign ref_space = 32'(ref_count) + 2 <= RefDepth;
  assign job_space = 32'(job_count) + 2 <= JobDepth;

  bpdc_aligner_table #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_table (
      .clk_i             (clk_i),
      .rst_n_i           (rst_n_i),
      .stream_en_i       (stream_en_i),
      .active_i          (active),
      .sweep_i           (sweep_ok),
      .ring_init_i       (ring_init),
      .ring_init_number_i(start_number),
      .arr_valid_i       (!arr_empty),
      .arr_ready_o       (arr_pop),
      .arr_stream_i      (arr_head.stream),
      .arr_index_i       (arr_head.index),
      .arr_number_i      (arr_head.number),
      .arr_offnom_i      (arr_head.offnom),
      .arr_future_i      (arr_head.future),
      .arr_past_i        (arr_head.past),
      .anc_valid_i       (anc_valid_i && live_q),
      .anc_ready_o       (anc_ready_o),
      .anc_i             (anc_i),
      .walk_valid_i      (walk_valid),
      .walk_ready_o      (walk_ready),
      .walk_number_i     (walk_number),
      .walk_slot_i       (walk_slot),
      .settled_pause_i   (settled_pause_q),
      .record_built_i    (record_built_i),
      .settled_segment_i (settled_segment_q),
      .seg_idle_i        (seg_idle_q),
      .settled_cut_o     (cut_valid_o),
      .jobs_idle_i       ({jobs_out_q[KindSt] == '0, jobs_out_q[KindRt] == '0}),
      .ref_space_i       (ref_space),
      .ref_push_o        (ref_push),
      .ref_valid_o       (ref_bundle_valid),
      .ref_ops_o         (ref_bundle),
      .hold_change_o     (hold_change),
      .job_space_i       (job_space),
      .job_push_o        (job_push),
      .job_o             (job_new),
      .cnt_o             (table_cnt),
      .has_entries_o     (has_entries),
      .has_anchor_o      (has_anchor),
      .busy_o            (table_busy),
      .ring_clear_o      (ring_clear),
      .rt_on_settled_o   (rt_on_settled)
  );

  assign stream_drained_o = ~stream_en_i & ~has_entries & ~has_anchor;

  // ===========================================================================
  // Release sweep
  // ===========================================================================

  // The sweep runs once the closes taken before the stop have walked. The
  // ring is released again only when the aligner is off and holds nothing, and
  // sweep_o rises in the first cycle that align_en reads 0, so an enable
  // can never meet records left from before the stop.
  logic released_q;

  assign sweep_ok = (start_q == START_OFF) && !rt_busy_q && !rt_pending_q && (st_mapping_q == '0)
      && st_empty;
  assign sweep_o = !cfg_glb_i.align_en && !released_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      released_q <= 1'b1;
    end else if (cfg_glb_i.align_en) begin
      released_q <= 1'b0;
    end else if (sweep_ok && ring_clear) begin
      released_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      cnt_evt_o <= '0;
    end else begin
      cnt_evt_o <= table_cnt;
    end
  end

  // ===========================================================================
  // Reference operations, one bundle at a time
  // ===========================================================================

  bpdc_aligner_refs #(
      .DEPTH(RefDepth)
  ) u_refs (
      .clk_i      (clk_i),
      .rst_n_i    (rst_n_i),
      .push_i     (ref_push),
      .valid_i    (ref_bundle_valid),
      .ops_i      (ref_bundle),
      .count_o    (ref_count),
      .ref_valid_o(ref_valid_o),
      .ref_ready_i(ref_ready_i),
      .ref_o      (ref_o)
  );

  // ===========================================================================
  // Jobs
  // ===========================================================================

  logic job_empty;
  logic job_full;

  bpdc_fifo_sync #(
      .WIDTH($bits(bpdc_job_t)),
      .DEPTH(JobDepth)
  ) u_job_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (job_push),
      .wdata_i(job_new),
      .full_o (job_full),
      .pop_i  (job_valid_o && job_ready_i),
      .rdata_o(job_o),
      .empty_o(job_empty),
      .count_o(job_count)
  );

  assign job_valid_o = !job_empty;

  // Jobs out of each kind count from the push until their completion
  for (genvar k = 0; k < 2; k++) begin : g_jobs_out
    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        jobs_out_q[k] <= '0;
      end else begin
        jobs_out_q[k] <= jobs_out_q[k] + 16'(job_push && job_new.settled == 1'(k))
                       - 16'(anc_valid_i && anc_ready_o && anc_i.settled == 1'(k));
      end
    end
  end

  // ===========================================================================
  // Reference holds
  // ===========================================================================

  localparam int unsigned HoldW = $clog2(4 * NUM_RECORDS + 1) + 1;

  logic signed [HoldW-1:0] holds_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      holds_q <= '0;
    end else begin
      holds_q <= holds_q + HoldW'(hold_change);
    end
  end

  // ===========================================================================
  // Close order
  // ===========================================================================

  logic        rt_seen_q;
  logic        st_seen_q;
  logic [15:0] rt_last_q;
  logic [15:0] st_last_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rt_seen_q <= 1'b0;
      st_seen_q <= 1'b0;
      rt_last_q <= '0;
      st_last_q <= '0;
    end else if (!active) begin
      rt_seen_q <= 1'b0;
      st_seen_q <= 1'b0;
    end else begin
      if (walk_start[KindSt]) begin
        st_seen_q <= 1'b1;
        st_last_q <= walk_number[KindSt];
      end
      if (walk_start[KindRt]) begin
        rt_seen_q <= 1'b1;
        rt_last_q <= walk_number[KindRt];
      end
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_arr_ready_known, arr_ready_o, clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_sweep_known, sweep_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_sweep_at_stop, !$past(cfg_glb_i.align_en) || cfg_glb_i.align_en || sweep_o, clk_i,
               rst_n_i)
  `BPDC_ASSERT_KNOWN(a_job_valid_known, job_valid_o, clk_i, rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_job, job_valid_o, job_ready_i, job_o, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_arr_fifo, push_arrival, arr_full, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_job_fifo, job_push, job_full, clk_i, rst_n_i)
  `BPDC_ASSERT(a_arr_index_range, !arr_valid_i || 32'(arr_i.index) < NUM_RECORDS, clk_i, rst_n_i)
  `BPDC_ASSERT(a_arr_stream_range, !arr_valid_i || 32'(arr_i.stream) < NUM_STREAMS, clk_i, rst_n_i)
  `BPDC_ASSERT(a_holds_positive, holds_q >= 0, clk_i, rst_n_i)
  `BPDC_ASSERT(
      a_holds_drained,
      table_busy || jobs_out_q[KindRt] != '0 || jobs_out_q[KindSt] != '0 || in_flight_q != '0 || !arr_empty || has_entries != '0 || has_anchor != '0 || holds_q == 0,
      clk_i, rst_n_i)
  `BPDC_ASSERT(a_completion_expected,
               !(anc_valid_i && anc_ready_o) || jobs_out_q[anc_i.settled] != '0, clk_i, rst_n_i)
  `BPDC_ASSERT(a_start_inject_free, !(back_done && start_q == START_BACK) || !e4_valid, clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_rt_close_order, !(walk_start[KindRt] && rt_seen_q) || number_after(
               walk_number[KindRt], rt_last_q), clk_i, rst_n_i)
  `BPDC_ASSERT(a_st_close_order, !(walk_start[KindSt] && st_seen_q) || number_after(
               walk_number[KindSt], st_last_q), clk_i, rst_n_i)
  `BPDC_COVER(c_close_waits_for_jobs, rt_pending_q && jobs_out_q[KindRt] != '0, clk_i, rst_n_i)
  `BPDC_COVER(c_close_passes_settled, take_rt_close && !walk_ready[KindSt], clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_close_fifo, st_mapped, st_full, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_slot_fifo, take_st_close, st_slot_full, clk_i, rst_n_i)
  `BPDC_ASSERT(a_slot_mapped, !st_mapped || !st_slot_empty, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_owed_fifo, cut_q, owed_full, clk_i, rst_n_i)
  `BPDC_ASSERT(a_sealed_owed, !sealed_q || !owed_empty, clk_i, rst_n_i)
  `BPDC_COVER(c_settled_queued, st_mapped && !walk_ready[KindSt] && !st_empty, clk_i, rst_n_i)
  `BPDC_COVER(c_settled_pipelined, cut_q && !owed_empty, clk_i, rst_n_i)
  `BPDC_COVER(c_real_time_held, rt_held, clk_i, rst_n_i)
  `BPDC_COVER(c_real_time_lapped, rt_pending_q && rt_lapped_q && walk_ready[KindSt], clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_unbound, cut_q && cut_unheeded_q, unbound_q == '1, clk_i, rst_n_i)

endmodule
