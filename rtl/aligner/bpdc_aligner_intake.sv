// =============================================================================
// bpdc_aligner_intake.sv : event intake, seconds extension and future limit
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_aligner_intake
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

    input logic                    take_arrival_i,
    input bpdc_arrival_t           arr_i,
    input logic                    take_close_i,
    input bpdc_close_t             close_i,
    // The PHC fraction is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input bpdc_phc_t               phc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [NsW-1:0] future_ns_i,

    output logic                  e4_valid_o,
    output event_tag_t            e4_tag_o,
    output logic       [SecW-1:0] e4_sec_o,
    output logic       [ NsW-1:0] e4_ns_o,
    output bpdc_slot_t            rt_slot_o
);

  // ===========================================================================
  // Capture and seconds difference
  // ===========================================================================

  logic                  e1_valid_q;
  event_tag_t            e1_tag_q;
  logic       [    31:0] e1_sec_q;
  logic       [    31:0] e1_ns_q;
  logic       [SecW-1:0] e1_phc_sec_q;
  logic       [ NsW-1:0] e1_phc_ns_q;
  bpdc_slot_t            rt_slot_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      e1_valid_q <= 1'b0;
    end else begin
      e1_valid_q <= take_arrival_i || take_close_i;
    end
  end

  // The time unit holds the same PHC in a register of its own. The keep
  // attribute stops synthesis from merging this copy into it across the
  // die, so the subtracts below start from a register placed here.
  (* keep *)
  always_ff @(posedge clk_i) begin
    e1_phc_sec_q <= phc_i.sec;
    e1_phc_ns_q  <= phc_i.ns;
  end

  always_ff @(posedge clk_i) begin
    e1_tag_q <= '0;
    if (take_close_i) begin
      e1_tag_q.kind    <= EV_CLOSE;
      e1_tag_q.settled <= close_i.settled;
      e1_sec_q         <= close_i.slot.sec;
      e1_ns_q          <= 32'(close_i.slot.ns);
      if (!close_i.settled) begin
        rt_slot_q <= close_i.slot;
      end
    end else begin
      e1_tag_q.kind   <= EV_ARRIVAL;
      e1_tag_q.stream <= StreamW'(StreamIdW'(arr_i.stream));
      e1_tag_q.index  <= arr_i.index;
      e1_sec_q        <= arr_i.ts.sec;
      e1_ns_q         <= arr_i.ts.ns;
    end
  end

  logic                  e2_valid_q;
  event_tag_t            e2_tag_q;
  logic        [   31:0] e2_sec_q;
  logic        [   32:0] e2_diff_q;
  logic        [   15:0] e2_high_q;
  logic        [   15:0] e2_high_up_q;
  logic        [   15:0] e2_high_down_q;
  logic signed [   32:0] e2_dns_q;
  logic        [NsW-1:0] e2_ns_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      e2_valid_q <= 1'b0;
    end else begin
      e2_valid_q <= e1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    e2_tag_q       <= e1_tag_q;
    e2_sec_q       <= e1_sec_q;
    e2_diff_q      <= {1'b0, e1_sec_q} - {1'b0, e1_phc_sec_q[31:0]};
    e2_high_q      <= e1_phc_sec_q[SecW-1:32];
    e2_high_up_q   <= e1_phc_sec_q[SecW-1:32] + 16'd1;
    e2_high_down_q <= e1_phc_sec_q[SecW-1:32] - 16'd1;
    e2_dns_q       <= signed'({1'b0, e1_ns_q}) - signed'(33'(e1_phc_ns_q));
    e2_ns_q        <= e1_ns_q[NsW-1:0];
    if (e1_ns_q >= NsPerSec) begin
      e2_tag_q.drop <= 1'b1;
      e2_ns_q       <= '0;
    end
  end

  // ===========================================================================
  // Seconds extension
  // ===========================================================================

  // The record's 32-bit seconds take the PHC's upper bits that put it
  // nearest to the PHC
  logic                   e3_valid_q;
  event_tag_t             e3_tag_q;
  logic        [SecW-1:0] e3_sec_q;
  logic        [ NsW-1:0] e3_ns_q;
  logic                   e3_ahead_far_q;
  logic                   e3_behind_q;
  logic signed [    33:0] e3_ahead_ns_q;
  logic                   e2_borrow;
  logic                   e2_behind;
  logic        [    31:0] e2_diff;

  assign e2_borrow = e2_diff_q[32];
  assign e2_diff   = e2_diff_q[31:0];
  assign e2_behind = e2_diff[31];

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      e3_valid_q <= 1'b0;
    end else begin
      e3_valid_q <= e2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    e3_tag_q <= e2_tag_q;
    e3_ns_q  <= e2_ns_q;
    if (e2_behind && !e2_borrow) begin
      e3_sec_q <= {e2_high_down_q, e2_sec_q};
    end else if (!e2_behind && e2_borrow) begin
      e3_sec_q <= {e2_high_up_q, e2_sec_q};
    end else begin
      e3_sec_q <= {e2_high_q, e2_sec_q};
    end
    e3_behind_q    <= e2_behind;
    e3_ahead_far_q <= !e2_behind && (e2_diff > 32'd1);
    e3_ahead_ns_q  <= 34'(e2_dns_q) + ((e2_diff == 32'd1) ? 34'sd1_000_000_000 : 34'sd0);
  end

  // ===========================================================================
  // Future limit
  // ===========================================================================

  // Too far ahead when T - PHC > future_ns. The PHC fraction cannot change
  // the outcome because T is a whole number of ns.
  logic                  e4_valid_q;
  event_tag_t            e4_tag_q;
  logic       [SecW-1:0] e4_sec_q;
  logic       [ NsW-1:0] e4_ns_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      e4_valid_q <= 1'b0;
    end else begin
      e4_valid_q <= e3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    e4_tag_q <= e3_tag_q;
    e4_sec_q <= e3_sec_q;
    e4_ns_q <= e3_ns_q;
    e4_tag_q.future <= (e3_tag_q.kind == EV_ARRIVAL) && (e3_ahead_far_q
                     || (!e3_behind_q && e3_ahead_ns_q > signed'(34'(future_ns_i))));
  end

  assign e4_valid_o = e4_valid_q;
  assign e4_tag_o   = e4_tag_q;
  assign e4_sec_o   = e4_sec_q;
  assign e4_ns_o    = e4_ns_q;
  assign rt_slot_o  = rt_slot_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT(a_one_event, !(take_arrival_i && take_close_i), clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_e4_valid_known, e4_valid_q, clk_i, rst_n_i)

endmodule
