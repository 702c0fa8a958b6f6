// =============================================================================
// bpdc_tx_len_verdict.sv : wire guard verdict on one offered length
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_tx_len_verdict #(
    parameter int unsigned LEN_W  = 14,
    parameter int unsigned ROOM_W = 27,
    parameter int unsigned FLOOR  = 0,
    parameter int unsigned STEADY = 1
) (
    input logic clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n_i,
    /* verilator lint_on SYNCASYNCNET */

    input logic                     valid_i,
    input logic        [ LEN_W-1:0] length_i,
    input logic signed [ROOM_W-1:0] room_i,

    output logic stands_o,
    output logic ok_o,
    output logic go_o
);

  localparam int unsigned AgeW = $clog2(STEADY + 1);

  logic [LEN_W-1:0] len_q;
  logic [LEN_W-1:0] wire_len;
  logic [ AgeW-1:0] age_q;
  logic             ok_q;
  logic             same;

  // The length is taken only with valid, because the source behind an idle
  // offer may never have been written
  assign same = valid_i && (length_i == len_q);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      len_q <= '0;
      age_q <= '0;
      ok_q  <= 1'b0;
    end else begin
      len_q <= valid_i ? length_i : '0;
      ok_q  <= (room_i >= $signed(ROOM_W'(wire_len)));
      if (!same) begin
        age_q <= '0;
      end else if (age_q != AgeW'(STEADY)) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  // Wire length, raised to the pad length of the MAC
  if (FLOOR == 0) begin : g_no_floor
    assign wire_len = len_q;
  end else begin : g_floor
    logic [LEN_W-1:0] wire_q;

    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        wire_q <= LEN_W'(FLOOR);
      end else if (valid_i && length_i > LEN_W'(FLOOR)) begin
        wire_q <= length_i;
      end else begin
        wire_q <= LEN_W'(FLOOR);
      end
    end

    assign wire_len = wire_q;
  end

  // The verdict counts once the length has stood for STEADY cycles after it
  // was taken and still stands
  assign stands_o = same && (age_q == AgeW'(STEADY));
  assign ok_o     = ok_q;
  assign go_o     = stands_o && ok_q;

  `BPDC_ASSERT_KNOWN(a_state_known, {len_q, age_q, ok_q}, clk_i, rst_n_i)
  `BPDC_ASSERT(a_age_range, 32'(age_q) <= STEADY, clk_i, rst_n_i)
  `BPDC_ASSERT(a_go_offered, go_o |-> valid_i, clk_i, rst_n_i)

endmodule
