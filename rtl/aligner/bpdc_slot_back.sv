// =============================================================================
// bpdc_slot_back.sv : PHC minus a close offset, for slot searches
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_slot_back
  import bpdc_pkg::*;
(
    input  logic                     clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    // Only the period is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  bpdc_cfg_slot_t           cfg_slot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     start_i,
    input  bpdc_phc_t                phc_i,
    input  logic           [NsW-1:0] offset_ns_i,
    input  logic                     ring_back_i,
    output logic                     done_o,
    output bpdc_phc_t                time_o
);

  // ===========================================================================
  // Ring span in time
  // ===========================================================================

  // RingSlots periods reach at most 3.2 s at 10 reports per second
  logic [     31:0] ring_ns;
  logic [FracW-1:0] ring_frac;

  assign ring_ns   = (32'(cfg_slot_i.period_ns) << 5) | 32'(cfg_slot_i.period_frac >> 27);
  assign ring_frac = cfg_slot_i.period_frac << 5;

  // ===========================================================================
  // Split differences
  // ===========================================================================

  // The difference a + ~b + carry is built in two halves, the upper half
  // with and without the carry, and the lower half's carry picks one. The
  // ring span comes from the slot registers, and one ripple chain over the
  // whole word leaves no room for the wires of placement.
  function automatic logic [35:0] diff_split(input logic [35:0] a, input logic [35:0] b,
                                             input logic carry);
    logic [18:0] low;
    logic [17:0] high;
    logic [17:0] high_carry;
    low        = {1'b0, a[17:0]} + {1'b0, ~b[17:0]} + 19'(carry);
    high       = a[35:18] + ~b[35:18];
    high_carry = a[35:18] + ~b[35:18] + 18'd1;
    return {low[18] ? high_carry : high, low[17:0]};
  endfunction

  // ===========================================================================
  // Subtract in five steps
  // ===========================================================================

  typedef enum logic [2:0] {
    BACK_IDLE  = 3'd0,
    BACK_FRAC  = 3'd1,
    BACK_NS    = 3'd2,
    BACK_RING  = 3'd3,
    BACK_COUNT = 3'd4,
    BACK_FIX   = 3'd5
  } back_state_e;

  back_state_e             state_q;
  bpdc_phc_t               sample_q;
  logic                    ring_q;
  logic                    borrow_q;
  logic signed [     35:0] ns_q;
  logic        [      2:0] seconds_q;
  logic        [FracW-1:0] frac_q;
  logic signed [     35:0] ns_fixed;
  logic        [      2:0] seconds;

  always_comb begin
    seconds = 3'd0;
    for (int k = 1; k <= 5; k++) begin
      if (ns_q < -36'(k - 1) * 36'sd1_000_000_000) begin
        seconds = 3'(k);
      end
    end
  end

  assign ns_fixed = ns_q + 36'(seconds_q) * 36'sd1_000_000_000;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q <= BACK_IDLE;
      done_o  <= 1'b0;
    end else begin
      done_o <= 1'b0;
      unique case (state_q)
        BACK_IDLE:  if (start_i) state_q <= BACK_FRAC;
        BACK_FRAC:  state_q <= BACK_NS;
        BACK_NS:    state_q <= BACK_RING;
        BACK_RING:  state_q <= BACK_COUNT;
        BACK_COUNT: state_q <= BACK_FIX;
        BACK_FIX: begin
          state_q <= BACK_IDLE;
          done_o  <= 1'b1;
        end
        default:    state_q <= BACK_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    unique case (state_q)
      BACK_IDLE: begin
        sample_q <= phc_i;
        ring_q   <= ring_back_i;
      end
      BACK_FRAC: begin
        frac_q   <= sample_q.frac - (ring_q ? ring_frac : '0);
        borrow_q <= ring_q && (sample_q.frac < ring_frac);
      end
      BACK_NS: begin
        ns_q <= signed'(diff_split(36'(sample_q.ns), 36'(offset_ns_i), !borrow_q));
      end
      BACK_RING: begin
        ns_q <= signed'(diff_split(ns_q, ring_q ? 36'(ring_ns) : '0, 1'b1));
      end
      BACK_COUNT: begin
        seconds_q <= seconds;
      end
      BACK_FIX: begin
        time_o.sec  <= sample_q.sec - SecW'(seconds_q);
        time_o.ns   <= ns_fixed[NsW-1:0];
        time_o.frac <= frac_q;
      end
      default: ;
    endcase
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_start_known, start_i, clk_i, rst_n_i)
  `BPDC_ASSERT(a_start_idle, !start_i || state_q == BACK_IDLE, clk_i, rst_n_i)
  `BPDC_ASSERT(a_fixed_range,
               state_q != BACK_FIX || (ns_fixed >= 0 && ns_fixed < 36'sd1_000_000_000), clk_i,
               rst_n_i)

endmodule
