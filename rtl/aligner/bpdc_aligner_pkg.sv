// =============================================================================
// bpdc_aligner_pkg.sv : aligner internal types
// =============================================================================

package bpdc_aligner_pkg;
  import bpdc_pkg::*;

  // ===========================================================================
  // Events
  // ===========================================================================

  typedef enum logic [1:0] {
    EV_ARRIVAL = 2'd0,
    EV_CLOSE   = 2'd1,
    EV_START   = 2'd2
  } event_e;

  // The stream field is sized for the largest build. A smaller build keeps
  // its upper bits at zero.
  typedef struct packed {
    event_e             kind;
    logic               settled;
    logic [StreamW-1:0] stream;
    logic [RecordW-1:0] index;
    logic               drop;
    logic               future;
  } event_tag_t;

  // ===========================================================================
  // Slot table
  // ===========================================================================

  typedef enum logic [1:0] {
    OP_ARRIVAL = 2'd0,
    OP_STEP    = 2'd1,
    OP_DONE    = 2'd2,
    OP_NEXT    = 2'd3
  } op_kind_e;

  // Walks of the two close kinds
  localparam int unsigned WalkRt = 0;
  localparam int unsigned WalkSt = 1;

  typedef enum logic [1:0] {
    WALK_NORMAL = 2'd0,
    WALK_STALE  = 2'd1,
    WALK_SKIP   = 2'd2,
    WALK_SWEEP  = 2'd3
  } walk_mode_e;

  typedef enum logic [1:0] {
    WCTL_IDLE  = 2'd0,
    WCTL_DRAIN = 2'd1,
    WCTL_WALK  = 2'd2
  } walk_ctl_e;

  typedef enum logic [1:0] {
    PLACE_ON_TIME = 2'd0,
    PLACE_LATE    = 2'd1,
    DROP_FUTURE   = 2'd2,
    DROP_PAST     = 2'd3
  } placement_e;

  typedef struct packed {
    logic [RecordW-1:0] index;
    logic               late;
    logic               offnom;
  } entry_t;

  typedef struct packed {
    logic               valid;
    logic [RecordW-1:0] index;
  } anchor_t;

  typedef struct packed {
    logic [15:0] settled_slot;
    anchor_t     settled;
    anchor_t     rt;
  } anchors_t;

  // Serial compare on the 16-bit slot number: a is after b
  function automatic logic number_after(input logic [15:0] a, input logic [15:0] b);
    logic [15:0] diff;
    diff = a - b;
    return (diff != '0) && !diff[15];
  endfunction

endpackage
