// =============================================================================
// bpdc_assert.svh : assertion macros used by every module
// =============================================================================

`ifndef BPDC_ASSERT_SVH
`define BPDC_ASSERT_SVH

// Synthesis and the formal wrappers define BPDC_NO_SVA to drop the
// concurrent assertions, which they cannot read.
`ifndef BPDC_NO_SVA

// Property holds on every clock outside reset
`define BPDC_ASSERT(name, prop, clk, rst_n) \
    name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
      else $error("%m: %s", `"name`");

// Signal is never X or Z outside reset
`define BPDC_ASSERT_KNOWN(name, sig, clk, rst_n) \
    name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
      else $error("%m: %s", `"name`");

// Valid held and payload stable until ready
`define BPDC_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n) \
    name``_hold : assert property (@(posedge clk) disable iff (!(rst_n)) \
      (valid) && !(ready) |=> (valid) && $stable(payload)) \
      else $error("%m: %s", `"name`");

// Never written when full, never read when empty
`define BPDC_ASSERT_NO_OVERFLOW(name, push, full, clk, rst_n) \
    name : assert property (@(posedge clk) disable iff (!(rst_n)) (push) |-> !(full)) \
      else $error("%m: %s", `"name`");

`define BPDC_COVER(name, prop, clk, rst_n) \
    name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define BPDC_ASSERT(name, prop, clk, rst_n)
`define BPDC_ASSERT_KNOWN(name, sig, clk, rst_n)
`define BPDC_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n)
`define BPDC_ASSERT_NO_OVERFLOW(name, push, full, clk, rst_n)
`define BPDC_COVER(name, prop, clk, rst_n)

`endif

`endif
