// =============================================================================
// bpdc_align_path.sv : record store through output builder
// =============================================================================

module bpdc_align_path
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 512,
    parameter int unsigned NUM_RECORDS = 16384,
    parameter int unsigned NUM_PHASORS = 12
) (
    // Clock and unit releases
    input logic clk_i,
    input logic rst_record_store_n_i,
    input logic [2:0] rst_record_free_n_i,
    input logic rst_record_array_n_i,
    input logic rst_aligner_n_i,
    input logic rst_subst_n_i,
    input logic rst_out_builder_n_i,

    // Configuration and time
    input bpdc_cfg_glb_t         cfg_glb_i,
    input bpdc_cfg_slot_t        cfg_slot_i,
    input bpdc_cfg_out_t         cfg_out_i,
    input logic                  rt_deadline_i,
    input logic           [23:0] rt_slack_ns_i,
    input bpdc_phc_t             phc_i,

    // Streams
    input  logic [NUM_STREAMS-1:0] stream_en_i,
    output logic [NUM_STREAMS-1:0] stream_drained_o,
    output logic                   sweep_o,

    // Record reservation and writes
    input  logic                         resv_valid_i,
    input  logic         [RecCountW-1:0] resv_count_i,
    output logic                         resv_ok_o,
    input  logic                         rec_wr_valid_i,
    output logic                         rec_wr_ready_o,
    input  bpdc_rec_wr_t                 rec_wr_i,

    // Slot closes
    input  logic        close_valid_i,
    output logic        close_ready_o,
    input  bpdc_close_t close_i,

    // Output segments
    output logic                         seg_valid_o,
    input  logic                         seg_ready_i,
    output bpdc_seg_beat_t               seg_beat_o,
    output bpdc_seg_meta_t               seg_meta_o,
    input  logic                         seg_idle_i,
    input  logic                         seg_sealed_i,
    output logic                         ctl_hold_o,
    input  logic           [NumDest-1:0] st_dest_en_i,
    output logic                         st_unbound_o,

    // Error injection and events
    input  logic [         1:0] ecc_mode_i,
    input  logic [WordIdxW-1:0] ecc_word_i,
    output logic                ecc_inject_done_o,
    output logic [  NumCnt-1:0] cnt_evt_o,
    output logic [  NumIrq-1:0] irq_evt_o
);

  logic [NumCnt-1:0] cnt_record_store;
  logic [NumCnt-1:0] cnt_aligner;
  logic [NumCnt-1:0] cnt_subst;
  logic [NumCnt-1:0] cnt_out_builder;
  logic [NumIrq-1:0] irq_record_store;
  logic [NumIrq-1:0] irq_subst;

  // Every unit drives only its own counter bits
  assign cnt_evt_o = cnt_record_store | cnt_aligner | cnt_subst | cnt_out_builder;
  assign irq_evt_o = irq_record_store | irq_subst;

  // ===========================================================================
  // Record store
  // ===========================================================================

  logic          arr_valid;
  logic          arr_ready;
  bpdc_arrival_t arr;
  logic          ref_valid;
  logic          ref_ready;
  bpdc_ref_op_t  ref_op;
  logic          job_valid;
  logic          job_ready;
  bpdc_job_t     job;
  logic          rd_valid;
  logic          rd_ready;
  bpdc_rec_rd_t  rd;

  bpdc_record_store #(
      .NUM_RECORDS(NUM_RECORDS)
  ) u_record_store (
      .clk_i            (clk_i),
      .rst_n_i          (rst_record_store_n_i),
      .rst_free_n_i     (rst_record_free_n_i),
      .rst_array_n_i    (rst_record_array_n_i),
      .resv_valid_i     (resv_valid_i),
      .resv_count_i     (resv_count_i),
      .resv_ok_o        (resv_ok_o),
      .rec_wr_valid_i   (rec_wr_valid_i),
      .rec_wr_ready_o   (rec_wr_ready_o),
      .rec_wr_i         (rec_wr_i),
      .arr_valid_o      (arr_valid),
      .arr_ready_i      (arr_ready),
      .arr_o            (arr),
      .ref_valid_i      (ref_valid),
      .ref_ready_o      (ref_ready),
      .ref_i            (ref_op),
      .job_valid_i      (job_valid),
      .job_ready_o      (job_ready),
      .job_i            (job),
      .rd_valid_o       (rd_valid),
      .rd_ready_i       (rd_ready),
      .rd_o             (rd),
      .ecc_mode_i       (ecc_mode_i),
      .ecc_word_i       (ecc_word_i),
      .ecc_inject_done_o(ecc_inject_done_o),
      .cnt_evt_o        (cnt_record_store),
      .irq_evt_o        (irq_record_store)
  );

  // ===========================================================================
  // Aligner
  // ===========================================================================

  logic                             anc_valid;
  logic                             anc_ready;
  bpdc_anchor_upd_t                 anc;
  logic                             record_built;
  logic                             cut_valid;
  logic             [RecCountW-1:0] cut_records;

  bpdc_aligner #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_RECORDS(NUM_RECORDS)
  ) u_aligner (
      .clk_i           (clk_i),
      .rst_n_i         (rst_aligner_n_i),
      .cfg_glb_i       (cfg_glb_i),
      .cfg_slot_i      (cfg_slot_i),
      .cfg_out_i       (cfg_out_i),
      .rt_slack_ns_i   (rt_slack_ns_i),
      .phc_i           (phc_i),
      .stream_en_i     (stream_en_i),
      .stream_drained_o(stream_drained_o),
      .sweep_o         (sweep_o),
      .arr_valid_i     (arr_valid),
      .arr_ready_o     (arr_ready),
      .arr_i           (arr),
      .ref_valid_o     (ref_valid),
      .ref_ready_i     (ref_ready),
      .ref_o           (ref_op),
      .close_valid_i   (close_valid_i),
      .close_ready_o   (close_ready_o),
      .close_i         (close_i),
      .job_valid_o     (job_valid),
      .job_ready_i     (job_ready),
      .job_o           (job),
      .anc_valid_i     (anc_valid),
      .anc_ready_o     (anc_ready),
      .anc_i           (anc),
      .record_built_i  (record_built),
      .seg_idle_i      (seg_idle_i),
      .seg_sealed_i    (seg_sealed_i),
      .st_dest_en_i    (st_dest_en_i),
      .st_unbound_o    (st_unbound_o),
      .ctl_hold_o      (ctl_hold_o),
      .cut_valid_o     (cut_valid),
      .cut_records_o   (cut_records),
      .cnt_evt_o       (cnt_aligner)
  );

  // ===========================================================================
  // Substitution datapath
  // ===========================================================================

  logic           sub_valid;
  logic           sub_ready;
  bpdc_sub_word_t sub_word;

  bpdc_subst #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_PHASORS(NUM_PHASORS)
  ) u_subst (
      .clk_i      (clk_i),
      .rst_n_i    (rst_subst_n_i),
      .cfg_glb_i  (cfg_glb_i),
      .rd_valid_i (rd_valid),
      .rd_ready_o (rd_ready),
      .rd_i       (rd),
      .sub_valid_o(sub_valid),
      .sub_ready_i(sub_ready),
      .sub_o      (sub_word),
      .anc_valid_o(anc_valid),
      .anc_ready_i(anc_ready),
      .anc_o      (anc),
      .cnt_evt_o  (cnt_subst),
      .irq_evt_o  (irq_subst)
  );

  // ===========================================================================
  // Output builder
  // ===========================================================================

  bpdc_out_builder u_out_builder (
      .clk_i         (clk_i),
      .rst_n_i       (rst_out_builder_n_i),
      .cfg_out_i     (cfg_out_i),
      .cfg_slot_i    (cfg_slot_i),
      .rt_deadline_i (rt_deadline_i),
      .rt_slack_ns_i (rt_slack_ns_i),
      .cut_valid_i   (cut_valid),
      .cut_records_i (cut_records),
      .sub_valid_i   (sub_valid),
      .sub_ready_o   (sub_ready),
      .sub_i         (sub_word),
      .seg_valid_o   (seg_valid_o),
      .seg_ready_i   (seg_ready_i),
      .seg_beat_o    (seg_beat_o),
      .seg_meta_o    (seg_meta_o),
      .record_built_o(record_built),
      .cnt_evt_o     (cnt_out_builder)
  );

endmodule
