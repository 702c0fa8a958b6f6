// =============================================================================
// bpdc_close_track.sv : next slot and close time of one close kind
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_close_track
  import bpdc_pkg::*;
(
    input  logic                           clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    // Only the rate, base length and period are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  bpdc_cfg_slot_t                 cfg_slot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [      NsW-1:0] offset_ns_i,
    input  bpdc_phc_t                      phc_i,
    input  logic                           clear_i,
    input  logic                           load_i,
    input  logic           [     SecW-1:0] load_sec_i,
    input  logic           [      NsW-1:0] load_base_ns_i,
    input  logic           [NsW+FracW-1:0] load_offset_i,
    input  logic           [          7:0] load_j_i,
    input  logic                           load_skip_i,
    input  logic                           advance_i,
    output logic                           ready_o,
    output logic                           due_o,
    output logic                           jump_o,
    output bpdc_slot_t                     slot_o,
    output logic           [     SecW-1:0] slot_sec_o,
    output bpdc_phc_t                      close_time_o
);

  // ===========================================================================
  // Sequence
  // ===========================================================================

  typedef enum logic [3:0] {
    TRK_IDLE      = 4'd0,
    TRK_STEP_FRAC = 4'd1,
    TRK_STEP_NS   = 4'd2,
    TRK_SLOT      = 4'd3,
    TRK_CLOSE     = 4'd4,
    TRK_NORM      = 4'd5,
    TRK_JUMP_FRAC = 4'd6,
    TRK_JUMP_NS   = 4'd7,
    TRK_JUMP_SEC  = 4'd8,
    TRK_JUMP_FIX  = 4'd9,
    TRK_WARM      = 4'd10,
    TRK_FILL      = 4'd11,
    TRK_READY     = 4'd12
  } track_state_e;

  track_state_e state_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q <= TRK_IDLE;
    end else if (clear_i) begin
      state_q <= TRK_IDLE;
    end else if (load_i) begin
      state_q <= load_skip_i ? TRK_STEP_FRAC : TRK_SLOT;
    end else begin
      unique case (state_q)
        TRK_IDLE:      state_q <= TRK_IDLE;
        TRK_STEP_FRAC: state_q <= TRK_STEP_NS;
        TRK_STEP_NS:   state_q <= TRK_SLOT;
        TRK_SLOT:      state_q <= TRK_CLOSE;
        TRK_CLOSE:     state_q <= TRK_NORM;
        TRK_NORM:      state_q <= TRK_JUMP_FRAC;
        TRK_JUMP_FRAC: state_q <= TRK_JUMP_NS;
        TRK_JUMP_NS:   state_q <= TRK_JUMP_SEC;
        TRK_JUMP_SEC:  state_q <= TRK_JUMP_FIX;
        TRK_JUMP_FIX:  state_q <= TRK_WARM;
        TRK_WARM:      state_q <= TRK_FILL;
        TRK_FILL:      state_q <= TRK_READY;
        TRK_READY:     state_q <= advance_i ? TRK_STEP_FRAC : TRK_READY;
        default:       state_q <= TRK_IDLE;
      endcase
    end
  end

  assign ready_o = (state_q == TRK_READY);

  // ===========================================================================
  // Split sums
  // ===========================================================================

  // Wide sums are built in two halves, the upper half with and without the
  // carry, and the lower half's carry picks one. Synthesis would otherwise
  // size one ripple chain to its own estimate, which leaves no room for the
  // wires of placement.
  function automatic logic [33:0] add_split(input logic [33:0] a, input logic [33:0] b,
                                            input logic carry);
    logic [17:0] low;
    logic [16:0] high;
    logic [16:0] high_carry;
    low        = {1'b0, a[16:0]} + {1'b0, b[16:0]} + 18'(carry);
    high       = a[33:17] + b[33:17];
    high_carry = a[33:17] + b[33:17] + 17'd1;
    return {low[17] ? high_carry : high, low[16:0]};
  endfunction

  // A step of the seconds is added in three parts of 16 bits, and a part
  // above the lowest is either itself or its increment
  function automatic logic [SecW-1:0] sec_add_split(input logic [SecW-1:0] sec,
                                                    input logic [2:0] step);
    logic [16:0] low;
    logic [15:0] mid_carry;
    logic [15:0] high_carry;
    logic        mid_full;
    low        = {1'b0, sec[15:0]} + 17'(step);
    mid_carry  = sec[31:16] + 16'd1;
    high_carry = sec[47:32] + 16'd1;
    mid_full   = &sec[31:16];
    return {
      (low[16] && mid_full) ? high_carry : sec[47:32], low[16] ? mid_carry : sec[31:16], low[15:0]
    };
  endfunction

  // ===========================================================================
  // Slot state
  // ===========================================================================

  logic [ SecW-1:0] sec_q;
  logic [  NsW-1:0] base_ns_q;
  logic [  NsW-1:0] offset_ns_q;
  logic [FracW-1:0] offset_frac_q;
  logic [      7:0] slot_q;
  logic [      8:0] slot_next_q;
  logic [    NsW:0] base_next_q;
  logic [FracW-1:0] frac_sum_q;
  logic             frac_carry_q;
  logic [  NsW-1:0] slot_ns_q;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      sec_q         <= load_sec_i;
      base_ns_q     <= load_base_ns_i;
      offset_ns_q   <= load_offset_i[FracW+:NsW];
      offset_frac_q <= load_offset_i[FracW-1:0];
      slot_q        <= load_j_i;
    end else begin
      unique case (state_q)
        TRK_STEP_FRAC: begin
          {frac_carry_q, frac_sum_q} <= (FracW + 1)'(add_split(
              34'(offset_frac_q), 34'(cfg_slot_i.period_frac), 1'b0
          ));
          slot_next_q <= {1'b0, slot_q} + 9'd1;
          base_next_q <= (NsW + 1)'(add_split(34'(base_ns_q), 34'(cfg_slot_i.base_ns), 1'b0));
        end
        TRK_STEP_NS: begin
          // The base period restarts from its exact start, so rounding in
          // the period never accumulates past one base period
          if (slot_next_q == {1'b0, cfg_slot_i.rate}) begin
            slot_q        <= '0;
            offset_ns_q   <= '0;
            offset_frac_q <= '0;
            if (base_next_q >= (NsW + 1)'(NsPerSec)) begin
              base_ns_q <= '0;
              sec_q     <= sec_add_split(sec_q, 3'd1);
            end else begin
              base_ns_q <= base_next_q[NsW-1:0];
            end
          end else begin
            slot_q <= slot_next_q[7:0];
            offset_ns_q <= NsW'(add_split(
                34'(offset_ns_q), 34'(cfg_slot_i.period_ns), frac_carry_q
            ));
            offset_frac_q <= frac_sum_q;
          end
        end
        TRK_SLOT: slot_ns_q <= NsW'(add_split(34'(base_ns_q), 34'(offset_ns_q), 1'b0));
        default:  ;
      endcase
    end
  end

  assign slot_o.sec   = sec_q[31:0];
  assign slot_sec_o   = sec_q;
  assign slot_o.ns    = slot_ns_q;
  assign slot_o.index = 16'(slot_q);

  // ===========================================================================
  // Close time and ring-jump time
  // ===========================================================================

  logic        [     31:0] ring_ns;
  logic        [FracW-1:0] ring_frac;
  logic        [    NsW:0] close_sum_q;
  logic signed [  NsW+1:0] close_wrapped;
  bpdc_phc_t               close_q;
  bpdc_phc_t               jump_q;
  logic        [     33:0] jump_ns_q;
  logic                    jump_carry_q;
  logic        [      2:0] jump_sec_q;
  logic        [      2:0] jump_seconds;

  assign ring_ns = (32'(cfg_slot_i.period_ns) << 5) | 32'(cfg_slot_i.period_frac >> 27);
  assign ring_frac = cfg_slot_i.period_frac << 5;

  assign close_wrapped = signed'({1'b0, close_sum_q}) - (NsW + 2)'(NsPerSec);

  always_comb begin
    jump_seconds = 3'd0;
    for (int k = 1; k <= 4; k++) begin
      if (jump_ns_q >= 34'(k) * 34'd1_000_000_000) begin
        jump_seconds = 3'(k);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    unique case (state_q)
      TRK_CLOSE: close_sum_q <= (NsW + 1)'(add_split(34'(slot_ns_q), 34'(offset_ns_i), 1'b0));
      TRK_NORM: begin
        close_q.frac <= offset_frac_q;
        if (close_wrapped < 0) begin
          close_q.sec <= sec_q;
          close_q.ns  <= close_sum_q[NsW-1:0];
        end else begin
          close_q.sec <= sec_add_split(sec_q, 3'd1);
          close_q.ns  <= close_wrapped[NsW-1:0];
        end
      end
      TRK_JUMP_FRAC: begin
        {jump_carry_q, jump_q.frac} <=
            (FracW + 1)'(add_split(34'(close_q.frac), 34'(ring_frac), 1'b0));
      end
      TRK_JUMP_NS: begin
        jump_ns_q <= add_split(34'(close_q.ns), 34'(ring_ns), jump_carry_q);
      end
      TRK_JUMP_SEC: jump_sec_q <= jump_seconds;
      TRK_JUMP_FIX: begin
        jump_q.sec <= sec_add_split(close_q.sec, jump_sec_q);
        jump_q.ns  <= NsW'(jump_ns_q - 34'(jump_sec_q) * 34'd1_000_000_000);
      end
      default: ;
    endcase
  end

  assign close_time_o = close_q;

  // ===========================================================================
  // Comparators on the PHC
  // ===========================================================================

  // Seconds compare modulo 2^48, so a carry out of the low word or the
  // wrap of the PHC seconds is like any other second
  typedef struct packed {
    bpdc_sec_order_t sec;
    logic            ns_gt;
    logic            ns_eq;
    logic            frac_ge;
  } part_cmp_t;

  function automatic part_cmp_t compare_parts(input bpdc_phc_t now, input bpdc_phc_t limit);
    part_cmp_t c;
    c.sec     = bpdc_sec_order(now.sec, limit.sec);
    c.ns_gt   = now.ns > limit.ns;
    c.ns_eq   = now.ns == limit.ns;
    c.frac_ge = now.frac >= limit.frac;
    return c;
  endfunction

  function automatic logic at_or_past(input part_cmp_t c);
    return bpdc_sec_after(c.sec) || (c.sec.equal && (c.ns_gt || (c.ns_eq && c.frac_ge)));
  endfunction

  part_cmp_t close_cmp_q;
  part_cmp_t jump_cmp_q;

  always_ff @(posedge clk_i) begin
    close_cmp_q <= compare_parts(phc_i, close_q);
    jump_cmp_q  <= compare_parts(phc_i, jump_q);
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      due_o  <= 1'b0;
      jump_o <= 1'b0;
    end else begin
      due_o  <= at_or_past(close_cmp_q) && (state_q == TRK_FILL || state_q == TRK_READY);
      jump_o <= at_or_past(jump_cmp_q) && (state_q == TRK_FILL || state_q == TRK_READY);
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_state_known, state_q, clk_i, rst_n_i)
  `BPDC_ASSERT(a_advance_ready, !advance_i || ready_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_load_idle, !(load_i && advance_i), clk_i, rst_n_i)
  `BPDC_ASSERT(a_slot_range, !ready_o || slot_q < cfg_slot_i.rate, clk_i, rst_n_i)
  `BPDC_ASSERT(a_jump_after_close, !ready_o || !jump_o || due_o, clk_i, rst_n_i)

endmodule
