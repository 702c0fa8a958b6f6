// =============================================================================
// bpdc_aligner_store.sv : slot table RAMs with write forwarding
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_aligner_store
  import bpdc_pkg::*;
  import bpdc_aligner_pkg::*;
#(
    parameter  int unsigned NUM_STREAMS = 512,
    localparam int unsigned StreamIdW   = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1
) (
    input logic clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n_i,
    /* verilator lint_on SYNCASYNCNET */

    // Reads of the op entering T1
    input logic                 rd_i,
    input logic [StreamIdW-1:0] rd_stream_i,
    input logic [    RingW-1:0] rd_pos_i,
    // Flags of rd_stream_i, looked up before the caller's choice of op
    input logic                 rd_has_entries_i,
    input logic                 rd_has_anchor_i,

    // Writes of the op in T1, whose read words come back below
    input  logic     [StreamIdW-1:0] wr_stream_i,
    input  logic     [    RingW-1:0] wr_pos_i,
    input  logic                     presence_we_i,
    input  logic     [RingSlots-1:0] presence_wdata_i,
    input  logic                     presence_bit_i,
    input  logic                     entry_we_i,
    input  entry_t                   entry_wdata_i,
    input  logic                     anchors_we_i,
    input  anchors_t                 anchors_wdata_i,
    output logic     [RingSlots-1:0] presence_o,
    output entry_t                   entry_o,
    output anchors_t                 anchors_o,

    output logic [NUM_STREAMS-1:0] has_entries_o,
    output logic [NUM_STREAMS-1:0] has_anchor_o
);

  localparam int unsigned EntryAddrW = RingW + StreamIdW;

  // ===========================================================================
  // RAMs
  // ===========================================================================

  logic     [ RingSlots-1:0] presence_rd;
  entry_t                    entry_rd;
  anchors_t                  anchors_rd;
  logic     [EntryAddrW-1:0] wr_entry_addr;

  assign wr_entry_addr = {wr_pos_i, wr_stream_i};

  bpdc_ram_1r1w #(
      .DEPTH(1 << StreamIdW),
      .WIDTH(RingSlots)
  ) u_presence (
      .clk_i  (clk_i),
      .we_i   (presence_we_i),
      .waddr_i(wr_stream_i),
      .wdata_i(presence_wdata_i),
      .re_i   (rd_i),
      .raddr_i(rd_stream_i),
      .rdata_o(presence_rd)
  );

  bpdc_ram_1r1w #(
      .DEPTH(1 << EntryAddrW),
      .WIDTH($bits(entry_t))
  ) u_entries (
      .clk_i  (clk_i),
      .we_i   (entry_we_i),
      .waddr_i(wr_entry_addr),
      .wdata_i(entry_wdata_i),
      .re_i   (rd_i),
      .raddr_i({rd_pos_i, rd_stream_i}),
      .rdata_o(entry_rd)
  );

  bpdc_ram_1r1w #(
      .DEPTH(1 << StreamIdW),
      .WIDTH($bits(anchors_t))
  ) u_anchors (
      .clk_i  (clk_i),
      .we_i   (anchors_we_i),
      .waddr_i(wr_stream_i),
      .wdata_i(anchors_wdata_i),
      .re_i   (rd_i),
      .raddr_i(rd_stream_i),
      .rdata_o(anchors_rd)
  );

  // ===========================================================================
  // One-deep forwarding
  // ===========================================================================

  // The op now in T1 read its address in the cycle the previous op wrote
  // it, and the RAM returns the old word then
  logic                     presence_fwd_q;
  logic     [RingSlots-1:0] presence_fwd_data_q;
  logic                     entry_fwd_q;
  entry_t                   entry_fwd_data_q;
  logic                     anchors_fwd_q;
  anchors_t                 anchors_fwd_data_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      presence_fwd_q <= 1'b0;
      entry_fwd_q    <= 1'b0;
      anchors_fwd_q  <= 1'b0;
    end else begin
      presence_fwd_q <= presence_we_i && rd_i && (rd_stream_i == wr_stream_i);
      entry_fwd_q    <= entry_we_i && rd_i && ({rd_pos_i, rd_stream_i} == wr_entry_addr);
      anchors_fwd_q  <= anchors_we_i && rd_i && (rd_stream_i == wr_stream_i);
    end
  end

  always_ff @(posedge clk_i) begin
    presence_fwd_data_q <= presence_wdata_i;
    entry_fwd_data_q    <= entry_wdata_i;
    anchors_fwd_data_q  <= anchors_wdata_i;
  end

  // Occupancy of the stream read
  // The flags are taken with the read, so the word and its flag come from
  // the same cycle. A write of the same stream in that cycle is forwarded.
  // The presence flag gates a word whose bits come from tiles across the
  // die, so it is held in one kept copy for each part of the word.
  localparam int unsigned FlagCopies = 4;
  localparam int unsigned PartW = (RingSlots + FlagCopies - 1) / FlagCopies;

  logic [FlagCopies-1:0] rd_has_entries_q;
  logic                  rd_has_anchor_q;

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rd_has_entries_q <= '0;
      rd_has_anchor_q  <= 1'b0;
    end else if (rd_i) begin
      rd_has_entries_q <= {FlagCopies{rd_has_entries_i}};
      rd_has_anchor_q  <= rd_has_anchor_i;
    end
  end

  // The RAMs are not reset, so a stream that holds nothing reads as empty
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < RingSlots; bit_index++) begin
      if (presence_fwd_q) begin
        presence_o[bit_index] = presence_fwd_data_q[bit_index];
      end else if (rd_has_entries_q[bit_index/PartW]) begin
        presence_o[bit_index] = presence_rd[bit_index];
      end else begin
        presence_o[bit_index] = 1'b0;
      end
    end
    if (anchors_fwd_q) begin
      anchors_o = anchors_fwd_data_q;
    end else if (rd_has_anchor_q) begin
      anchors_o = anchors_rd;
    end else begin
      anchors_o = '0;
    end
  end

  assign entry_o = entry_fwd_q ? entry_fwd_data_q : entry_rd;

  // ===========================================================================
  // Per-stream occupancy
  // ===========================================================================

  // A write changes only the bit at wr_pos_i, so the flag takes the other
  // bits from the read word and waits only for the new bit
  logic [RingSlots-1:0] pos_mask;
  logic                 presence_others;

  assign pos_mask        = RingSlots'(1) << wr_pos_i;
  assign presence_others = (presence_o & ~pos_mask) != '0;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      has_entries_o <= '0;
      has_anchor_o  <= '0;
    end else begin
      if (presence_we_i) begin
        has_entries_o[wr_stream_i] <= presence_bit_i || presence_others;
      end
      if (anchors_we_i) begin
        has_anchor_o[wr_stream_i] <= anchors_wdata_i.rt.valid || anchors_wdata_i.settled.valid;
      end
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT(
      a_rd_flags,
      !rd_i || (rd_has_entries_i == has_entries_o[rd_stream_i] && rd_has_anchor_i == has_anchor_o[rd_stream_i]),
      clk_i, rst_n_i)
  `BPDC_ASSERT(a_no_entry_without_presence, !entry_we_i || presence_we_i, clk_i, rst_n_i)
  `BPDC_ASSERT(
      a_presence_one_bit,
      !presence_we_i || presence_wdata_i == ((presence_o & ~pos_mask) | (presence_bit_i ? pos_mask : '0)),
      clk_i, rst_n_i)
  `BPDC_COVER(c_presence_forward, presence_fwd_q, clk_i, rst_n_i)

endmodule
