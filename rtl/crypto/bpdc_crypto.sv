// =============================================================================
// bpdc_crypto.sv : key slots, receive hold buffer and sealing
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_crypto
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 512
) (
    input  logic                           clk_i,
    input  logic                           rst_n_i,
    // Only the clear-mode bit concerns this unit
    /* verilator lint_off UNUSEDSIGNAL */
    input  bpdc_cfg_glb_t                  cfg_glb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bpdc_cfg_dest_t   [NumDest-1:0] cfg_dest_i,
    input  logic                           key_wr_valid_i,
    input  bpdc_key_wr_t                   key_wr_i,
    output logic                           key_busy_o,
    input  logic                           tp_valid_i,
    input  bpdc_tp_beat_t                  tp_beat_i,
    input  bpdc_peer_t                     tp_peer_i,
    output logic                           rxd_valid_o,
    input  logic                           rxd_ready_i,
    output bpdc_rx_pkt_t                   rxd_pkt_o,
    input  logic                           verdict_valid_i,
    input  bpdc_rx_verdict_t               verdict_i,
    output logic                           rec_wr_valid_o,
    input  logic                           rec_wr_ready_i,
    output bpdc_rec_wr_t                   rec_wr_o,
    output logic                           rxc_valid_o,
    input  logic                           rxc_ready_i,
    output bpdc_rx_pkt_t                   rxc_pkt_o,
    input  logic                           seal_in_valid_i,
    output logic                           seal_in_ready_o,
    input  bpdc_seal_beat_t                seal_in_beat_i,
    input  bpdc_seal_ctx_t                 seal_in_ctx_i,
    output logic                           seal_out_valid_o,
    input  logic                           seal_out_ready_i,
    output bpdc_seal_beat_t                seal_out_beat_o,
    output logic                           seal_out_fail_o,
    input  logic                           ctl_seal_valid_i,
    output logic                           ctl_seal_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  bpdc_thdr_t                     ctl_seal_hdr_i,
    input  bpdc_seal_ctx_t                 ctl_seal_ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           ctl_tag_valid_o,
    input  logic                           ctl_tag_ready_i,
    output logic             [      127:0] ctl_tag_o,
    output logic                           ctl_tag_fail_o,
    output logic             [ NumCnt-1:0] cnt_evt_o
);

  localparam int unsigned NumSlots = NUM_STREAMS + NumDest;
  localparam int unsigned HoldWords = 32768 / 8;
  localparam int unsigned DescDepth = 32;
  localparam int unsigned PtrW = $clog2(HoldWords) + 1;

  logic                        lookup;
  logic         [KeySlotW-1:0] lookup_slot;
  logic                        lookup_phase;
  logic                        key_valid;

  logic                        hold_we;
  logic         [    PtrW-2:0] hold_waddr;
  logic         [   DataW-1:0] hold_wdata;
  logic                        hold_re;
  logic         [    PtrW-2:0] hold_raddr;
  logic         [   DataW-1:0] hold_rdata;
  logic         [    PtrW-1:0] rd_ptr;

  logic                        desc_push;
  bpdc_rx_pkt_t                desc_in;
  logic                        desc_full;
  logic                        desc_pop;
  bpdc_rx_pkt_t                desc_head;
  logic                        desc_empty;

  // ===========================================================================
  // Key slots
  // ===========================================================================

  bpdc_crypto_keys #(
      .NUM_SLOTS(NumSlots)
  ) u_keys (
      .clk_i         (clk_i),
      .rst_n_i       (rst_n_i),
      .key_wr_valid_i(key_wr_valid_i),
      .key_wr_i      (key_wr_i),
      .lookup_i      (lookup),
      .lookup_slot_i (lookup_slot),
      .lookup_phase_i(lookup_phase),
      .key_valid_o   (key_valid),
      // Only the GCM datapath reads the key itself
      /* verilator lint_off PINCONNECTEMPTY */
      .key_o         ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ===========================================================================
  // Receive checks and hold buffer
  // ===========================================================================

  bpdc_crypto_rx #(
      .NUM_STREAMS(NUM_STREAMS),
      .HOLD_WORDS (HoldWords)
  ) u_rx (
      .clk_i         (clk_i),
      .rst_n_i       (rst_n_i),
      .clear_en_i    (cfg_glb_i.clear_en),
      .cfg_dest_i    (cfg_dest_i),
      .tp_valid_i    (tp_valid_i),
      .tp_beat_i     (tp_beat_i),
      .tp_peer_i     (tp_peer_i),
      .lookup_o      (lookup),
      .lookup_slot_o (lookup_slot),
      .lookup_phase_o(lookup_phase),
      .key_valid_i   (key_valid),
      .hold_we_o     (hold_we),
      .hold_waddr_o  (hold_waddr),
      .hold_wdata_o  (hold_wdata),
      .rd_ptr_i      (rd_ptr),
      .desc_push_o   (desc_push),
      .desc_o        (desc_in),
      .desc_full_i   (desc_full),
      .cnt_evt_o     (cnt_evt_o)
  );

  bpdc_ram_1r1w #(
      .DEPTH(HoldWords),
      .WIDTH(DataW)
  ) u_hold_ram (
      .clk_i  (clk_i),
      .we_i   (hold_we),
      .waddr_i(hold_waddr),
      .wdata_i(hold_wdata),
      .re_i   (hold_re),
      .raddr_i(hold_raddr),
      .rdata_o(hold_rdata)
  );

  bpdc_fifo_sync #(
      .WIDTH($bits(bpdc_rx_pkt_t)),
      .DEPTH(DescDepth)
  ) u_desc_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (desc_push),
      .wdata_i(desc_in),
      .full_o (desc_full),
      .pop_i  (desc_pop),
      .rdata_o(desc_head),
      .empty_o(desc_empty),
      // Occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  bpdc_crypto_drain #(
      .HOLD_WORDS(HoldWords)
  ) u_drain (
      .clk_i          (clk_i),
      .rst_n_i        (rst_n_i),
      .desc_empty_i   (desc_empty),
      .desc_i         (desc_head),
      .desc_pop_o     (desc_pop),
      .hold_re_o      (hold_re),
      .hold_raddr_o   (hold_raddr),
      .hold_rdata_i   (hold_rdata),
      .rd_ptr_o       (rd_ptr),
      .rxd_valid_o    (rxd_valid_o),
      .rxd_ready_i    (rxd_ready_i),
      .rxd_pkt_o      (rxd_pkt_o),
      .verdict_valid_i(verdict_valid_i),
      .verdict_i      (verdict_i),
      .rec_wr_valid_o (rec_wr_valid_o),
      .rec_wr_ready_i (rec_wr_ready_i),
      .rec_wr_o       (rec_wr_o),
      .rxc_valid_o    (rxc_valid_o),
      .rxc_ready_i    (rxc_ready_i),
      .rxc_pkt_o      (rxc_pkt_o)
  );

  // ===========================================================================
  // Sealing
  // ===========================================================================

  bpdc_crypto_seal u_seal (
      .clk_i           (clk_i),
      .rst_n_i         (rst_n_i),
      .seal_in_valid_i (seal_in_valid_i),
      .seal_in_ready_o (seal_in_ready_o),
      .seal_in_beat_i  (seal_in_beat_i),
      .seal_in_ctx_i   (seal_in_ctx_i),
      .seal_out_valid_o(seal_out_valid_o),
      .seal_out_ready_i(seal_out_ready_i),
      .seal_out_beat_o (seal_out_beat_o)
  );

  // Placeholder until the GCM datapath is in: control headers get a zero tag
  logic ctl_tag_valid_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      ctl_tag_valid_q <= 1'b0;
    end else if (ctl_seal_valid_i && ctl_seal_ready_o) begin
      ctl_tag_valid_q <= 1'b1;
    end else if (ctl_tag_ready_i) begin
      ctl_tag_valid_q <= 1'b0;
    end
  end

  assign ctl_seal_ready_o = !ctl_tag_valid_q;
  assign ctl_tag_valid_o  = ctl_tag_valid_q;
  assign ctl_tag_o        = '0;
  assign ctl_tag_fail_o   = 1'b0;
  assign seal_out_fail_o  = 1'b0;
  assign key_busy_o       = 1'b0;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_outputs_known, {rxd_valid_o, rec_wr_valid_o, rxc_valid_o, seal_in_ready_o,
                                       seal_out_valid_o, cnt_evt_o}, clk_i, rst_n_i)

endmodule
