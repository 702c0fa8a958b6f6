// =============================================================================
// bpdc_rx_csum.sv : IPv4 header and UDP checksums, frame verdict
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_rx_csum
  import bpdc_pkg::*;
  import bpdc_rx_pkg::*;
(
    input  logic                       clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                       beat_valid_i,
    // Keep and status are not needed, since the regions bound both sums
    /* verilator lint_off UNUSEDSIGNAL */
    input  rx_beat_t                   beat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  rx_regions_t                regions_i,
    input  rx_frame_end_t              frame_end_i,
    output logic                       verdict_valid_o,
    output rx_verdict_t                verdict_o,
    output logic          [NumCnt-1:0] cnt_evt_o
);

  localparam int unsigned AccW = 28;

  // ===========================================================================
  // Masked words of one beat
  // ===========================================================================

  logic [KeepW-1:0] in_ip;
  logic [KeepW-1:0] in_udp;
  logic [3:0][15:0] ip_word;
  logic [3:0][15:0] udp_word;

  always_comb begin
    for (int b = 0; b < KeepW; b++) begin
      logic [PosW-1:0] pos;
      pos = {beat_i.idx, 3'(b)};
      in_ip[b] = (pos >= regions_i.ip_start) && (pos < regions_i.ip_end);
      in_udp[b] = (pos >= regions_i.udp_start) && (pos < regions_i.udp_end);
    end
    for (int w = 0; w < 4; w++) begin
      ip_word[w] = {
        in_ip[2*w] ? beat_i.data[16*w+:8] : 8'd0, in_ip[2*w+1] ? beat_i.data[16*w+8+:8] : 8'd0
      };
      udp_word[w] = {
        in_udp[2*w] ? beat_i.data[16*w+:8] : 8'd0, in_udp[2*w+1] ? beat_i.data[16*w+8+:8] : 8'd0
      };
    end
  end

  // ===========================================================================
  // Pair sums
  // ===========================================================================

  logic                 pair_valid_q;
  logic                 pair_first_q;
  logic                 pair_last_q;
  logic          [16:0] ip_pair_a_q;
  logic          [16:0] ip_pair_b_q;
  logic          [16:0] udp_pair_a_q;
  logic          [16:0] udp_pair_b_q;
  rx_frame_end_t        pair_end_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      pair_valid_q <= 1'b0;
    end else begin
      pair_valid_q <= beat_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    pair_first_q <= (beat_i.idx == '0) && !beat_i.cut;
    pair_last_q  <= beat_i.last;
    ip_pair_a_q  <= 17'(ip_word[0]) + 17'(ip_word[1]);
    ip_pair_b_q  <= 17'(ip_word[2]) + 17'(ip_word[3]);
    udp_pair_a_q <= 17'(udp_word[0]) + 17'(udp_word[1]);
    udp_pair_b_q <= 17'(udp_word[2]) + 17'(udp_word[3]);
    pair_end_q   <= frame_end_i;
  end

  // ===========================================================================
  // Accumulators
  // ===========================================================================

  logic          [AccW-1:0] ip_acc_a_q;
  logic          [AccW-1:0] ip_acc_b_q;
  logic          [AccW-1:0] udp_acc_a_q;
  logic          [AccW-1:0] udp_acc_b_q;
  logic                     acc_done_q;
  rx_frame_end_t            acc_end_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      acc_done_q <= 1'b0;
    end else begin
      acc_done_q <= pair_valid_q && pair_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_valid_q) begin
      ip_acc_a_q  <= (pair_first_q ? '0 : ip_acc_a_q) + AccW'(ip_pair_a_q);
      ip_acc_b_q  <= (pair_first_q ? '0 : ip_acc_b_q) + AccW'(ip_pair_b_q);
      udp_acc_a_q <= (pair_first_q ? '0 : udp_acc_a_q) + AccW'(udp_pair_a_q);
      udp_acc_b_q <= (pair_first_q ? '0 : udp_acc_b_q) + AccW'(udp_pair_b_q);
    end
    if (pair_valid_q && pair_last_q) begin
      acc_end_q <= pair_end_q;
    end
  end

  // ===========================================================================
  // Folding
  // ===========================================================================

  // A correct sum folds to 0xFFFF. The pseudo-header adds the UDP length
  // and the protocol number to the addresses already in the UDP region.
  logic                     sum_done_q;
  logic                     fold_done_q;
  logic                     fold2_done_q;
  logic          [AccW-1:0] ip_sum_q;
  logic          [AccW-1:0] udp_sum_q;
  logic          [    16:0] pseudo_q;
  logic          [    16:0] ip_fold_q;
  logic          [AccW-1:0] udp_total_q;
  logic          [    15:0] ip_fold2_q;
  logic          [    16:0] udp_fold_q;
  rx_frame_end_t            sum_end_q;
  rx_frame_end_t            fold_end_q;
  rx_frame_end_t            fold2_end_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      sum_done_q   <= 1'b0;
      fold_done_q  <= 1'b0;
      fold2_done_q <= 1'b0;
    end else begin
      sum_done_q   <= acc_done_q;
      fold_done_q  <= sum_done_q;
      fold2_done_q <= fold_done_q;
    end
  end

  always_ff @(posedge clk_i) begin
    ip_sum_q    <= ip_acc_a_q + ip_acc_b_q;
    udp_sum_q   <= udp_acc_a_q + udp_acc_b_q;
    pseudo_q    <= 17'(acc_end_q.udp_len) + 17'(ProtoUdp);
    sum_end_q   <= acc_end_q;

    ip_fold_q   <= 17'(ip_sum_q[15:0]) + 17'(ip_sum_q[AccW-1:16]);
    udp_total_q <= udp_sum_q + AccW'(pseudo_q);
    fold_end_q  <= sum_end_q;

    ip_fold2_q  <= ip_fold_q[15:0] + 16'(ip_fold_q[16]);
    udp_fold_q  <= 17'(udp_total_q[15:0]) + 17'(udp_total_q[AccW-1:16]);
    fold2_end_q <= fold_end_q;
  end

  // ===========================================================================
  // Verdict and counters
  // ===========================================================================

  logic                 ip_ok;
  logic                 udp_ok;
  logic          [15:0] udp_fold2;
  // The UDP length has been used by the pseudo-header sum
  /* verilator lint_off UNUSEDSIGNAL */
  rx_frame_end_t        fin;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fin       = fold2_end_q;
  assign udp_fold2 = udp_fold_q[15:0] + 16'(udp_fold_q[16]);
  assign ip_ok     = !fin.check_ip4 || (ip_fold2_q == '1);
  assign udp_ok    = !fin.check_udp || (fin.udp_zero ? !fin.ipv6 : (udp_fold2 == '1));

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      verdict_valid_o <= 1'b0;
      cnt_evt_o       <= '0;
    end else begin
      verdict_valid_o <= fold2_done_q;
      cnt_evt_o       <= '0;
      if (fold2_done_q && !fin.cut) begin
        cnt_evt_o[CNT_RX_FRAMES]    <= 1'b1;
        cnt_evt_o[CNT_RX_MAC_ERROR] <= fin.user;
        cnt_evt_o[CNT_RX_IP4_CSUM]  <= !ip_ok;
        cnt_evt_o[CNT_RX_UDP_CSUM]  <= !udp_ok;
        cnt_evt_o[CNT_RX_MALFORMED] <= fin.malformed || fin.runt;
        cnt_evt_o[CNT_RX_OTHER]     <= (fin.rclass == RCLASS_DROP) && !fin.runt;
        cnt_evt_o[CNT_RX_HOST]      <= (fin.rclass == RCLASS_HOST);
        cnt_evt_o[CNT_RX_PTP]       <= (fin.rclass == RCLASS_PTP);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    verdict_o.good <= !fin.cut && !fin.user && !fin.malformed && ip_ok && udp_ok;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_ctrl_known, {verdict_valid_o, cnt_evt_o}, clk_i, rst_n_i)

  // A 9,000-byte frame brings an accumulator to about 2^27.1, so the check is
  // on the carry out of the add, not on spare top bits
  `BPDC_ASSERT(
      a_acc_no_wrap,
      !pair_valid_q || pair_first_q || ({1'b0, udp_acc_a_q} + (AccW + 1)'(udp_pair_a_q) < 2 ** AccW),
      clk_i, rst_n_i)
  `BPDC_COVER(c_ip_bad, fold2_done_q && !ip_ok, clk_i, rst_n_i)
  `BPDC_COVER(c_udp_bad, fold2_done_q && !udp_ok, clk_i, rst_n_i)
  `BPDC_COVER(c_udp_zero, fold2_done_q && fin.check_udp && fin.udp_zero, clk_i, rst_n_i)

endmodule
