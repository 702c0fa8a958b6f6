// =============================================================================
// bpdc_rxt_ctl_build.sv : range extraction for ack and NAK packets
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_rxt_ctl_build
  import bpdc_pkg::*;
#(
    parameter int unsigned WINDOW = 64
) (
    input  logic                       clk_i,
    input  logic                       rst_n_i,
    input  logic                       load_i,
    input  bpdc_thdr_t                 hdr_i,
    input  bpdc_peer_t                 peer_i,
    input  logic          [WINDOW-1:0] vec_i,
    output logic                       busy_o,
    output logic                       ctl_valid_o,
    input  logic                       ctl_ready_i,
    output bpdc_ctl_pkt_t              ctl_pkt_o
);

  localparam int unsigned IdxW = $clog2(WINDOW);
  localparam int unsigned RangeIdxW = $clog2(NumRanges + 1);

  logic                          scan_q;
  logic                          valid_q;
  logic          [   WINDOW-1:0] vec_q;
  logic          [RangeIdxW-1:0] found_q;
  bpdc_ctl_pkt_t                 pkt_q;

  logic          [   WINDOW-1:0] starts;
  logic          [   WINDOW-1:0] ends;
  logic          [     IdxW-1:0] first_start;
  logic          [     IdxW-1:0] first_end;
  logic          [   WINDOW-1:0] below_end;
  logic                          scan_done;
  bpdc_range_t                   range_new;

  // ===========================================================================
  // Lowest run of ones
  // ===========================================================================

  // Bit i of the vector stands for sequence highest - i, so the lowest run is
  // the one nearest the highest sequence.
  assign starts = vec_q & ~(vec_q << 1);
  assign ends   = vec_q & ~(vec_q >> 1);

  always_comb begin
    first_start = '0;
    first_end   = '0;
    for (int i = WINDOW - 1; i >= 0; i--) begin
      if (starts[i]) begin
        first_start = IdxW'(i);
      end
      if (ends[i]) begin
        first_end = IdxW'(i);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < WINDOW; i++) begin
      below_end[i] = (IdxW'(i) <= first_end);
    end
  end

  assign range_new.offset = 8'(first_start);
  assign range_new.length = 8'(first_end) - 8'(first_start) + 8'd1;
  assign scan_done = (vec_q == '0) || (32'(found_q) == NumRanges);

  // ===========================================================================
  // Scan and hold
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      scan_q  <= 1'b0;
      valid_q <= 1'b0;
      found_q <= '0;
    end else begin
      if (load_i) begin
        scan_q  <= 1'b1;
        found_q <= '0;
      end else if (scan_q) begin
        if (scan_done) begin
          scan_q  <= 1'b0;
          valid_q <= 1'b1;
        end else begin
          found_q <= found_q + RangeIdxW'(1);
        end
      end else if (valid_q && ctl_ready_i) begin
        valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      vec_q            <= vec_i;
      pkt_q.hdr        <= hdr_i;
      pkt_q.hdr.count  <= '0;
      pkt_q.hdr.ranges <= '0;
      pkt_q.peer       <= peer_i;
    end else if (scan_q && !scan_done) begin
      vec_q                                      <= vec_q & ~below_end;
      pkt_q.hdr.ranges[NumRanges-1-32'(found_q)] <= range_new;
      pkt_q.hdr.count                            <= 8'(found_q) + 8'd1;
    end
  end

  assign busy_o      = scan_q || valid_q;
  assign ctl_valid_o = valid_q;
  assign ctl_pkt_o   = pkt_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_HANDSHAKE(a_ctl_hs, ctl_valid_o, ctl_ready_i, ctl_pkt_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_load_idle, load_i |-> !busy_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_run_found, scan_q && !scan_done |-> starts != '0 && ends != '0, clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_valid_known, ctl_valid_o, clk_i, rst_n_i)

endmodule
