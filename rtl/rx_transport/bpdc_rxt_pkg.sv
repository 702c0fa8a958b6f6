// =============================================================================
// bpdc_rxt_pkg.sv : receive transport state and pipeline types
// =============================================================================

package bpdc_rxt_pkg;

  import bpdc_pkg::*;

  // ===========================================================================
  // Stream state
  // ===========================================================================

  // The bitmap is last so that the state RAM can store only WINDOW of its
  // bits. Bit i stands for sequence high - i.
  typedef struct packed {
    logic                   sync;
    logic [31:0]            epoch;
    logic [31:0]            high;
    logic [31:0]            nak_floor;
    logic [7:0]             nak_count;
    logic [TimerDelayW-1:0] nak_wait;
    logic                   ack_armed;
    logic                   nak_armed;
    logic                   ack_pend;
    logic                   nak_pend;
    logic                   tail_pend;
    logic                   ctl_valid;
    logic [31:0]            ctl_epoch;
    logic [31:0]            ctl_seq;
    bpdc_peer_t             peer;
    logic [MaxWindow-1:0]   bitmap;
  } bpdc_rxt_state_t;

  // ===========================================================================
  // Serial distances
  // ===========================================================================

  // The difference is a + ~b + 1. The upper half is added with and without
  // the carry, and the carry of the lower half picks one, so no carry runs
  // through more than 16 bits. Synthesis sizes the carry chain of a whole
  // difference to its own estimate, which leaves no room for the wires of
  // placement. The halves are written as sums of the inverted word, because
  // synthesis joins a - b and a - b - 1 into one carry chain again.
  function automatic logic [31:0] serial_diff(input logic [31:0] a, input logic [31:0] b);
    logic [16:0] low;
    logic [15:0] high;
    logic [15:0] high_carry;
    low        = {1'b0, a[15:0]} + {1'b0, ~b[15:0]} + 17'd1;
    high       = a[31:16] + ~b[31:16];
    high_carry = a[31:16] + ~b[31:16] + 16'd1;
    return {low[16] ? high_carry : high, low[15:0]};
  endfunction

  // ===========================================================================
  // Pipeline operations
  // ===========================================================================

  typedef enum logic [1:0] {
    OP_PKT   = 2'd0,
    OP_EXP   = 2'd1,
    OP_BUILD = 2'd2,
    OP_RESET = 2'd3
  } bpdc_rxt_op_e;

  typedef struct packed {
    bpdc_rxt_op_e       kind;
    bpdc_tmr_kind_e     tmr;
    logic [StreamW-1:0] stream;
    bpdc_rx_pkt_t       pkt;
  } bpdc_rxt_op_t;

  typedef enum logic [2:0] {
    CLS_NONE     = 3'd0,
    CLS_ACCEPT   = 3'd1,
    CLS_STALE    = 3'd2,
    CLS_DUP      = 3'd3,
    CLS_TOO_OLD  = 3'd4,
    CLS_DISABLED = 3'd5
  } bpdc_rxt_class_e;

  // Timer arms of one update, indexed by kind
  localparam int unsigned NumArm = 3;
  localparam int unsigned ArmAck = 0;
  localparam int unsigned ArmNak = 1;
  localparam int unsigned ArmWatch = 2;

  typedef struct packed {
    logic [NumArm-1:0]                  valid;
    logic [NumArm-1:0][TimerDelayW-1:0] delay;
  } bpdc_rxt_arms_t;

endpackage
