// =============================================================================
// bpdc_rx_align.sv : transport payload realignment and host delivery
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_rx_align
  import bpdc_pkg::*;
  import bpdc_rx_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n_i,
    /* verilator lint_on SYNCASYNCNET */

    // Held beats, records and verdicts
    input  logic        beat_empty_i,
    // Status and cut are already folded into the verdict
    /* verilator lint_off UNUSEDSIGNAL */
    input  rx_beat_t    beat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        beat_pop_o,
    input  logic        record_empty_i,
    input  rx_record_t  record_i,
    output logic        record_pop_o,
    input  logic        verdict_empty_i,
    input  rx_verdict_t verdict_i,
    output logic        verdict_pop_o,

    // Outputs
    output logic            tp_valid_o,
    output bpdc_tp_beat_t   tp_beat_o,
    output bpdc_peer_t      tp_peer_o,
    output logic            hrx_valid_o,
    output bpdc_host_beat_t hrx_beat_o
);

  // ===========================================================================
  // Release
  // ===========================================================================

  // A beat leaves once its frame is classified, and the last beat also
  // waits for the frame verdict
  logic take;
  logic to_host;
  logic to_transport;

  assign take          = !beat_empty_i && !record_empty_i && (!beat_i.last || !verdict_empty_i);
  assign beat_pop_o    = take;
  assign record_pop_o  = take && beat_i.last;
  assign verdict_pop_o = take && beat_i.last;
  assign to_host       = take && (record_i.rclass == RCLASS_HOST || record_i.rclass == RCLASS_PTP);
  assign to_transport  = take && (record_i.rclass == RCLASS_TRANSPORT);

  // ===========================================================================
  // Host and PTP frames
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      hrx_valid_o <= 1'b0;
    end else begin
      hrx_valid_o <= to_host;
    end
  end

  always_ff @(posedge clk_i) begin
    if (to_host) begin
      hrx_beat_o.data   <= beat_i.data;
      hrx_beat_o.keep   <= beat_i.keep;
      hrx_beat_o.sop    <= (beat_i.idx == '0);
      hrx_beat_o.eop    <= beat_i.last;
      hrx_beat_o.good   <= beat_i.last && verdict_i.good;
      hrx_beat_o.hclass <= (record_i.rclass == RCLASS_PTP) ? HCLASS_PTP : HCLASS_HOST;
      hrx_beat_o.stamp  <= record_i.stamp;
    end
  end

  // ===========================================================================
  // Transport payload
  // ===========================================================================

  // Word i of the payload is complete at beat first_beat + 1 + i. The last
  // word is held back when beats follow it (padding), so that its eop can
  // carry the verdict of the whole frame.
  logic [  DataW-1:16] prev_q;
  logic [WordCntW-1:0] words_q;
  logic                held_q;
  logic                held_sop_q;
  logic [   DataW-1:0] held_word_q;
  logic                form;
  logic                final_word;
  logic [   DataW-1:0] word;
  logic                emit;
  logic                emit_sop;
  logic                emit_eop;
  logic                emit_good;
  logic [   DataW-1:0] emit_word;

  assign form = (beat_i.idx > record_i.first_beat) && (words_q < record_i.words);
  assign final_word = (words_q == record_i.words - WordCntW'(1));
  assign word = bpdc_lane_swap(
      record_i.shift6 ? {beat_i.data[47:0], prev_q[63:48]} : {beat_i.data[15:0], prev_q[63:16]}
  );

  always_comb begin
    emit      = 1'b0;
    emit_sop  = (words_q == '0);
    emit_eop  = 1'b0;
    emit_good = 1'b0;
    emit_word = word;
    if (to_transport) begin
      if (beat_i.last && held_q) begin
        emit      = 1'b1;
        emit_sop  = held_sop_q;
        emit_eop  = 1'b1;
        emit_good = verdict_i.good;
        emit_word = held_word_q;
      end else if (beat_i.last) begin
        emit      = form;
        emit_eop  = 1'b1;
        emit_good = verdict_i.good && final_word;
      end else begin
        emit = form && !final_word;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      words_q    <= '0;
      held_q     <= 1'b0;
      tp_valid_o <= 1'b0;
    end else begin
      tp_valid_o <= emit;
      if (to_transport) begin
        if (beat_i.last) begin
          words_q <= '0;
          held_q  <= 1'b0;
        end else if (form) begin
          words_q <= words_q + WordCntW'(1);
          held_q  <= final_word;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (to_transport) begin
      prev_q <= beat_i.data[DataW-1:16];
    end
    if (to_transport && !beat_i.last && form && final_word) begin
      held_word_q <= word;
      held_sop_q  <= (words_q == '0);
    end
    if (emit) begin
      tp_beat_o.data <= emit_word;
      tp_beat_o.sop  <= emit_sop;
      tp_beat_o.eop  <= emit_eop;
      tp_beat_o.good <= emit_good;
    end
    if (emit && emit_sop) begin
      tp_peer_o <= record_i.peer;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_valid_known, {tp_valid_o, hrx_valid_o}, clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_tp_known, tp_valid_o ? {tp_beat_o.sop, tp_beat_o.eop, tp_beat_o.good} : '0,
                     clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_hrx_known,
                     hrx_valid_o ? {hrx_beat_o.sop, hrx_beat_o.eop, hrx_beat_o.good} : '0, clk_i,
                     rst_n_i)
  `BPDC_ASSERT(a_good_on_eop, !tp_valid_o || tp_beat_o.eop || !tp_beat_o.good, clk_i, rst_n_i)
  `BPDC_COVER(c_held_word, to_transport && beat_i.last && held_q, clk_i, rst_n_i)
  `BPDC_COVER(c_tp_eop_good, tp_valid_o && tp_beat_o.eop && tp_beat_o.good, clk_i, rst_n_i)

endmodule
