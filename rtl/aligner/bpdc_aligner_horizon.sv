// =============================================================================
// bpdc_aligner_horizon.sv : settled horizon check of mapped events
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_aligner_horizon
  import bpdc_pkg::*;
#(
    parameter int unsigned TAG_W = 1
) (
    input logic clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n_i,
    /* verilator lint_on SYNCASYNCNET */

    input bpdc_phc_t           phc_i,
    input bpdc_phc_t           start_time_i,
    input logic      [NsW-1:0] horizon_ns_i,

    // Mapped slot of an event
    input logic             in_valid_i,
    input logic [TAG_W-1:0] in_tag_i,
    input logic [ SecW-1:0] in_sec_i,
    input logic [  NsW-1:0] in_ns_i,
    input logic [FracW-1:0] in_frac_i,
    input logic [     15:0] in_number_i,
    input logic             in_offnom_i,

    // Three cycles later, whether the slot is past the horizon and whether it
    // starts after the start time
    output logic             valid_o,
    output logic [TAG_W-1:0] tag_o,
    output logic [     15:0] number_o,
    output logic             offnom_o,
    output logic             past_o,
    output logic             start_after_o
);

  typedef logic [TAG_W-1:0] tag_t;

  // ===========================================================================
  // Differences
  // ===========================================================================

  // Past when PHC - S >= horizon, with S the slot time. Seconds are
  // subtracted modulo 2^48, the low and high words in this stage and the
  // borrow between them in the next.
  logic                   p1_valid_q;
  tag_t                   p1_tag_q;
  logic            [15:0] p1_number_q;
  logic                   p1_offnom_q;
  bpdc_sec_order_t        p1_order_q;
  logic                   p1_high_eq_q;
  logic                   p1_high_one_q;
  logic            [31:0] p1_low_q;
  logic signed     [31:0] p1_dns_q;
  logic                   p1_frac_ge_q;
  bpdc_sec_order_t        p1_start_order_q;
  logic                   p1_start_ns_gt_q;
  logic                   p1_start_ns_eq_q;
  logic                   p1_start_frac_gt_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    p1_tag_q <= in_tag_i;
    p1_number_q <= in_number_i;
    p1_offnom_q <= in_offnom_i;
    p1_order_q <= bpdc_sec_order(phc_i.sec, in_sec_i);
    p1_high_eq_q <= phc_i.sec[SecW-1:32] == in_sec_i[SecW-1:32];
    p1_high_one_q <= phc_i.sec[SecW-1:32] - in_sec_i[SecW-1:32] == (SecW - 32)'(1);
    p1_low_q <= phc_i.sec[31:0] - in_sec_i[31:0];
    p1_dns_q <= signed'(32'(phc_i.ns)) - signed'(32'(in_ns_i));
    p1_frac_ge_q <= phc_i.frac >= in_frac_i;
    p1_start_order_q <= bpdc_sec_order(in_sec_i, start_time_i.sec);
    p1_start_ns_gt_q <= in_ns_i > start_time_i.ns;
    p1_start_ns_eq_q <= in_ns_i == start_time_i.ns;
    p1_start_frac_gt_q <= in_frac_i > start_time_i.frac;
  end

  // ===========================================================================
  // Gap
  // ===========================================================================

  logic               p2_valid_q;
  tag_t               p2_tag_q;
  logic        [15:0] p2_number_q;
  logic               p2_offnom_q;
  logic               p2_far_q;
  logic               p2_behind_q;
  logic signed [33:0] p2_gap_q;
  logic               p2_frac_ge_q;
  logic               p2_start_after_q;
  logic               p1_high_zero;
  logic               p1_one_sec;
  logic               p1_behind;
  logic               p1_start_later;
  logic               p1_start_after;

  assign p1_high_zero = p1_order_q.borrow ? p1_high_one_q : p1_high_eq_q;
  assign p1_one_sec = p1_high_zero && p1_low_q == 32'd1;
  assign p1_behind = bpdc_sec_before(p1_order_q);
  assign p1_start_later = bpdc_sec_after(p1_start_order_q);
  assign p1_start_after = p1_start_later || (p1_start_order_q.equal
                          && (p1_start_ns_gt_q || (p1_start_ns_eq_q && p1_start_frac_gt_q)));

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      p2_valid_q <= 1'b0;
    end else begin
      p2_valid_q <= p1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    p2_tag_q         <= p1_tag_q;
    p2_number_q      <= p1_number_q;
    p2_offnom_q      <= p1_offnom_q;
    p2_far_q         <= !p1_behind && !p1_order_q.equal && !p1_one_sec;
    p2_behind_q      <= p1_behind;
    p2_gap_q         <= 34'(p1_dns_q) + (p1_one_sec ? 34'sd1_000_000_000 : 34'sd0);
    p2_frac_ge_q     <= p1_frac_ge_q;
    p2_start_after_q <= p1_start_after;
  end

  // ===========================================================================
  // Horizon
  // ===========================================================================

  logic               p3_valid_q;
  tag_t               p3_tag_q;
  logic        [15:0] p3_number_q;
  logic               p3_offnom_q;
  logic               p3_past_q;
  logic               p3_start_after_q;
  logic signed [33:0] horizon;

  assign horizon = 34'(horizon_ns_i);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      p3_valid_q <= 1'b0;
    end else begin
      p3_valid_q <= p2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    p3_tag_q <= p2_tag_q;
    p3_number_q <= p2_number_q;
    p3_offnom_q <= p2_offnom_q;
    p3_past_q        <= p2_far_q || (!p2_behind_q && (p2_gap_q > horizon
                        || (p2_gap_q == horizon && p2_frac_ge_q)));
    p3_start_after_q <= p2_start_after_q;
  end

  assign valid_o       = p3_valid_q;
  assign tag_o         = p3_tag_q;
  assign number_o      = p3_number_q;
  assign offnom_o      = p3_offnom_q;
  assign past_o        = p3_past_q;
  assign start_after_o = p3_start_after_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_valid_known, p3_valid_q, clk_i, rst_n_i)

endmodule
