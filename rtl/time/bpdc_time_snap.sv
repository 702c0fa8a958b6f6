// =============================================================================
// bpdc_time_snap.sv : PHC snapshots for the MAC-domain shadow counter
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_time_snap
  import bpdc_pkg::*;
  import bpdc_time_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_n_i,
    input  bpdc_phc_t     phc_i,
    input  bpdc_phc_inc_t inc_i,
    input  logic          req_i,
    output logic          push_o,
    output snap_t         snap_o
);

  // ===========================================================================
  // MAC increment and latency compensation
  // ===========================================================================

  // The MAC period is 3.072 core periods. With x the increment in 8.24 format,
  // x * 0.768 is the MAC increment in 10.22 format, written as
  // 1 - 2^-2 + 2^-6 + 2^-9 + 2^-11 - 2^-14 (relative error 5e-6).
  bpdc_phc_inc_t               inc_q;
  logic          [MacIncW-1:0] inc_x;
  logic          [MacIncW-1:0] part_a_q;
  logic          [MacIncW-1:0] part_b_q;
  logic          [MacIncW-1:0] part_c_q;
  logic          [MacIncW-1:0] part_ab_q;
  logic          [MacIncW-1:0] part_c_d_q;
  logic          [MacIncW-1:0] mac_inc_q;
  logic          [MacIncW-1:0] comp_q;

  // The increment comes straight from the register file, so it is
  // registered here before the first adder
  assign inc_x = {inc_q.ns, inc_q.frac[FracW-1:FracW-(MacIncW-8)]};

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      inc_q      <= '0;
      part_a_q   <= '0;
      part_b_q   <= '0;
      part_c_q   <= '0;
      part_ab_q  <= '0;
      part_c_d_q <= '0;
      mac_inc_q  <= '0;
      comp_q     <= '0;
    end else begin
      inc_q      <= inc_i;
      part_a_q   <= add_split(inc_x, ~(inc_x >> 2), 1'b1);
      part_b_q   <= add_split(inc_x >> 6, inc_x >> 9, 1'b0);
      part_c_q   <= add_split(inc_x >> 11, ~(inc_x >> 14), 1'b1);
      part_ab_q  <= add_split(part_a_q, part_b_q, 1'b0);
      part_c_d_q <= part_c_q;
      mac_inc_q  <= add_split(part_ab_q, part_c_d_q, 1'b0);

      // The snapshot is taken 1.5 core cycles after the request on average
      comp_q     <= add_split(inc_x >> 2, inc_x >> 3, 1'b0);
    end
  end

  // ===========================================================================
  // Request edge and snapshot
  // ===========================================================================

  logic      req_sync;
  logic      req_prev_q;
  logic      push_q;
  bpdc_phc_t snap_q;

  bpdc_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_req_sync (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .d_i    (req_i),
      .q_o    (req_sync)
  );

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      req_prev_q <= 1'b0;
      push_q     <= 1'b0;
    end else begin
      req_prev_q <= req_sync;
      push_q     <= req_sync && !req_prev_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_sync && !req_prev_q) begin
      snap_q <= phc_i;
    end
  end

  assign push_o = push_q;
  assign snap_o = {
    snap_q.sec, snap_q.ns, snap_q.frac[FracW-1:FracW-ShadowFracW], mac_inc_q, comp_q
  };

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_push_known, push_o, clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_snap_known, push_o ? snap_o : '0, clk_i, rst_n_i)
  `BPDC_COVER(c_snap, push_o, clk_i, rst_n_i)

endmodule
