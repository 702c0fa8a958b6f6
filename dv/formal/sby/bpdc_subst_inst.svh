// =============================================================================
// bpdc_subst_inst.svh : substitution unit under proof, shared instance
// =============================================================================

// The including wrapper has the parameter NUM_PHASORS and the inputs
// clk_i, rst_n_i, cfg_glb_i, rd_valid_i, rd_i, sub_ready_i and
// anc_ready_i as its own ports.

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                          rd_ready;
  logic                          sub_valid;
  bpdc_sub_word_t                sub;
  logic                          anc_valid;
  bpdc_anchor_upd_t              anc;
  logic             [NumCnt-1:0] cnt_evt;
  logic             [NumIrq-1:0] irq_evt;

  // The anchor copies at the proof size of four streams
  bpdc_subst #(
      .NUM_STREAMS(4),
      .NUM_PHASORS(NUM_PHASORS)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_n_i    (rst_n_i),
      .cfg_glb_i  (cfg_glb_i),
      .rd_valid_i (rd_valid_i),
      .rd_ready_o (rd_ready),
      .rd_i       (rd_i),
      .sub_valid_o(sub_valid),
      .sub_ready_i(sub_ready_i),
      .sub_o      (sub),
      .anc_valid_o(anc_valid),
      .anc_ready_i(anc_ready_i),
      .anc_o      (anc),
      .cnt_evt_o  (cnt_evt),
      .irq_evt_o  (irq_evt)
  );

  // ===========================================================================
  // Input contract
  // ===========================================================================

  localparam logic [WordIdxW-1:0] LastWord = WordIdxW'(RecordWords - 1);

  logic started_q = 1'b0;
  logic take;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign take = rd_valid_i && rd_ready;

  // The record reader's word order, as the unit asserts it: a job ends on
  // a record's last word, and only word 0 may change the source
  always_comb begin
    assume (rst_n_i == started_q);
    if (take && rd_i.job_last) begin
      assume (rd_i.word == LastWord);
    end
    if (take && (rd_i.word != '0)) begin
      assume (rd_i.src == u_dut.last_src_q);
    end
  end
