// =============================================================================
// bpdc_ctrl_stream.sv : stream enables, key staging and key phases
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_ctrl_stream
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 512,
    parameter int unsigned NUM_RECORDS = 16384
) (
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
    input  logic                commit_i,
    output logic                hit_o,
    output logic                wr_ok_o,
    output logic [ApbDataW-1:0] rdata_o,

    // Record rule inputs
    input  logic             align_en_i,
    input  logic [  RingW:0] span_i,
    output logic [StreamW:0] streams_on_o,

    // Streams
    output logic [NUM_STREAMS-1:0] stream_en_o,
    output logic [NUM_STREAMS-1:0] stream_tx_phase_o,
    input  logic [NUM_STREAMS-1:0] stream_drained_i,
    output logic                   stream_reset_valid_o,
    output logic [    StreamW-1:0] stream_reset_o,

    // Keys
    output logic         key_wr_valid_o,
    output bpdc_key_wr_t key_wr_o,
    input  logic         key_busy_i
);

  localparam int unsigned KeyWords = 8;
  localparam int unsigned KeySlots = NUM_STREAMS + NumDest;
  localparam int unsigned KeyCommit = 31;
  localparam int unsigned KeyPhase = 16;
  localparam int unsigned TxPhase = 2;
  localparam int unsigned SelW = $clog2(NUM_STREAMS);

  // Streams whose records fit at each span, NUM_RECORDS / (span + 2) capped
  // at NUM_STREAMS. The record rule then needs a table read and a compare
  // in place of a product in the access check.
  localparam int unsigned SpanValues = 2 ** (RingW + 1);

  function automatic logic [SpanValues-1:0][StreamW:0] stream_limits();
    logic [SpanValues-1:0][StreamW:0] limits;
    for (int unsigned span = 0; span < SpanValues; span++) begin
      limits[span] = (StreamW + 1)'((NUM_RECORDS / (span + 2) > NUM_STREAMS) ? NUM_STREAMS
                                    : NUM_RECORDS / (span + 2));
    end
    return limits;
  endfunction

  localparam logic [SpanValues-1:0][StreamW:0] StreamLimit = stream_limits();

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic [    StreamW-1:0]       sel_q;
  logic [NUM_STREAMS-1:0]       enabled_q;
  logic [NUM_STREAMS-1:0]       tx_phase_q;
  logic [      StreamW:0]       streams_on_q;
  logic                         reset_valid_q;
  logic [    StreamW-1:0]       reset_stream_q;
  logic [   KeyWords-1:0][31:0] stage_q;
  logic                         key_valid_q;
  logic [   KeySlotW-1:0]       key_slot_q;
  logic                         key_phase_q;

  // Enable of the selected stream, written with sel_q and with that enable
  // bit, so the access check reads it without the wide select
  logic                         sel_enabled_q;

  // ===========================================================================
  // Access rules
  // ===========================================================================

  logic                         sel_enabled;
  logic                         sel_drained;
  logic                         records_ok;
  logic                         in_stage;
  logic                         enable_req;
  logic                         disable_req;
  logic [   KeySlotW-1:0]       key_slot;
  logic [       SelW-1:0]       sel_index;

  assign sel_index = sel_q[SelW-1:0];

  assign sel_enabled = sel_enabled_q;
  assign sel_drained = stream_drained_i[sel_index];
  assign records_ok = !align_en_i || (streams_on_q < StreamLimit[span_i]);
  assign in_stage = (addr_i >= RegKeyStage) && (32'(addr_i) < 32'(RegKeyStage) + 4 * KeyWords)
                  && (addr_i[1:0] == 2'b00);
  assign enable_req = wdata_i[0] && !sel_enabled;
  assign disable_req = !wdata_i[0] && sel_enabled;
  assign key_slot = wdata_i[KeySlotW-1:0];

  // Access rules
  always_comb begin
    hit_o   = 1'b1;
    wr_ok_o = 1'b1;
    if (!in_stage) begin
      unique case (addr_i)
        RegStreamSel: wr_ok_o = (32'(wdata_i) < NUM_STREAMS);
        RegStreamCtrl: wr_ok_o = !enable_req || (sel_drained && records_ok);
        RegStreamsOn: wr_ok_o = 1'b0;
        // A commit is refused until the last one has stored its powers; the
        // pulse register covers the cycle before the crypto unit shows busy
        RegKeyCmd:
        wr_ok_o = !wdata_i[KeyCommit]
            || ((32'(key_slot) < KeySlots) && !key_busy_i && !key_valid_q);
        RegKeyStatus: wr_ok_o = 1'b0;
        default: hit_o = 1'b0;
      endcase
    end
  end

  // Read data. The key staging registers read 0.
  always_comb begin
    rdata_o = '0;
    unique case (raddr_i)
      RegStreamSel:  rdata_o = {{(ApbDataW - StreamW) {1'b0}}, sel_q};
      RegStreamCtrl: rdata_o = {29'd0, tx_phase_q[sel_index], sel_drained, sel_enabled};
      RegStreamsOn:  rdata_o = {{(ApbDataW - StreamW - 1) {1'b0}}, streams_on_q};
      RegKeyStatus:  rdata_o = {31'd0, key_busy_i || key_valid_q};
      default:       ;
    endcase
  end

  // ===========================================================================
  // Register writes
  // ===========================================================================

  logic wr;

  assign wr = commit_i && write_i;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      sel_q          <= '0;
      sel_enabled_q  <= 1'b0;
      enabled_q      <= '0;
      tx_phase_q     <= '0;
      streams_on_q   <= '0;
      reset_valid_q  <= 1'b0;
      reset_stream_q <= '0;
      stage_q        <= '0;
      key_valid_q    <= 1'b0;
      key_slot_q     <= '0;
      key_phase_q    <= 1'b0;
    end else begin
      reset_valid_q <= 1'b0;
      key_valid_q   <= 1'b0;

      // The stage is sent as the key during the commit pulse and cleared at
      // its end. A commit therefore loads only the slot and phase, which
      // keeps the wide stage load off the APB decode.
      if (key_valid_q) begin
        stage_q <= '0;
      end

      if (wr && in_stage) begin
        stage_q[KeyWords-1-32'(addr_i[4:2])] <= wdata_i;
      end

      if (wr) begin
        unique case (addr_i)
          RegStreamSel: begin
            sel_q         <= wdata_i[StreamW-1:0];
            sel_enabled_q <= enabled_q[wdata_i[SelW-1:0]];
          end
          RegStreamCtrl: begin
            tx_phase_q[sel_index] <= wdata_i[TxPhase];
            if (enable_req) begin
              enabled_q[sel_index] <= 1'b1;
              sel_enabled_q        <= 1'b1;
              streams_on_q         <= streams_on_q + 1'b1;
              reset_valid_q        <= 1'b1;
              reset_stream_q       <= sel_q;
            end else if (disable_req) begin
              enabled_q[sel_index] <= 1'b0;
              sel_enabled_q        <= 1'b0;
              streams_on_q         <= streams_on_q - 1'b1;
            end
          end
          RegKeyCmd: begin
            if (wdata_i[KeyCommit]) begin
              key_valid_q <= 1'b1;
              key_slot_q  <= key_slot;
              key_phase_q <= wdata_i[KeyPhase];
            end
          end
          default: ;
        endcase
      end
    end
  end

  assign streams_on_o = streams_on_q;
  assign stream_en_o = enabled_q;
  assign stream_tx_phase_o = tx_phase_q;
  assign stream_reset_valid_o = reset_valid_q;
  assign stream_reset_o = reset_stream_q;
  assign key_wr_valid_o = key_valid_q;

  // Key material is on the bus only during its pulse
  assign key_wr_o = key_valid_q ? '{slot: key_slot_q, phase: key_phase_q, key: stage_q} : '0;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT(a_streams_on, 32'(streams_on_q) == $countones(enabled_q), clk_i, rst_n_i)
  `BPDC_ASSERT(a_sel_range, 32'(sel_q) < NUM_STREAMS, clk_i, rst_n_i)
  `BPDC_ASSERT(a_sel_enabled_copy, sel_enabled_q == enabled_q[sel_index], clk_i, rst_n_i)
  `BPDC_ASSERT(a_reset_pulse, reset_valid_q |=> !reset_valid_q, clk_i, rst_n_i)
  `BPDC_ASSERT(a_key_pulse, key_valid_q |=> !key_valid_q, clk_i, rst_n_i)
  `BPDC_ASSERT(a_key_slot, key_valid_q |-> 32'(key_slot_q) < KeySlots, clk_i, rst_n_i)
  `BPDC_ASSERT(a_reset_enabled, reset_valid_q |-> enabled_q[reset_stream_q[SelW-1:0]], clk_i,
               rst_n_i)
  `BPDC_ASSERT_KNOWN(a_out_known, {enabled_q, reset_valid_q, key_valid_q}, clk_i, rst_n_i)

endmodule
