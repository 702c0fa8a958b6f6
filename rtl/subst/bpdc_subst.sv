// =============================================================================
// bpdc_subst.sv : substitution datapath
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_subst
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_PHASORS = 12
) (
    input logic          clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic          rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    // Only hold_mode is read
    /* verilator lint_off UNUSEDSIGNAL */
    input bpdc_cfg_glb_t cfg_glb_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Record words from the store
    input  logic         rd_valid_i,
    output logic         rd_ready_o,
    input  bpdc_rec_rd_t rd_i,

    // Output records
    output logic           sub_valid_o,
    input  logic           sub_ready_i,
    output bpdc_sub_word_t sub_o,

    // Job completions to the aligner
    output logic             anc_valid_o,
    input  logic             anc_ready_i,
    output bpdc_anchor_upd_t anc_o,

    output logic [NumCnt-1:0] cnt_evt_o
);

  localparam int unsigned Iters = 24;
  localparam int unsigned CordicW = 38;
  localparam int unsigned CordicFrac = 4;
  localparam int unsigned VectorLatency = Iters + 4;
  localparam int unsigned InterpLatency = 7;
  localparam int unsigned FrontLatency = VectorLatency + InterpLatency;
  localparam int unsigned DrainW = $clog2(FrontLatency + 1);
  localparam int unsigned OutDepth = 64;
  localparam int unsigned OutCntW = $clog2(OutDepth + 1);
  localparam int unsigned JobQueueDepth = 8;
  localparam int unsigned BufAddrW = WordIdxW + 1;
  localparam int unsigned ConstW = 44;
  localparam logic [WordIdxW-1:0] LastWord = WordIdxW'(RecordWords - 1);
  localparam logic [WordIdxW-1:0] FreqWord = WordIdxW'(RecWordFreq);
  localparam logic [WordIdxW-1:0] FirstPhasor = WordIdxW'(RecWordPh0);

  // Angle products of a job
  localparam logic [1:0] AngleTheta = 2'd0;
  localparam logic [1:0] AngleRot = 2'd1;
  localparam logic [1:0] AngleWeightedRot = 2'd2;

  if (NUM_PHASORS < 4 || NUM_PHASORS > MaxPhasors) begin : g_bad_phasors
    $error("NUM_PHASORS out of range");
  end

  typedef struct packed {
    logic        slot;
    bpdc_subst_e code;
    bpdc_job_t   job;
  } desc_t;

  typedef struct packed {
    logic [1:0] kind;
    logic       slot;
  } angle_tag_t;

  // Turns per uHz ns, scaled by 2^93: round(c x 2^93) with c = 1e-15 for the
  // extrapolation angle, 1e-15 / 2 for R and j / (2n) x 1e-15 for w x R
  function automatic logic [ConstW-1:0] turns_of(
      input logic [1:0] kind, input logic [GapW-1:0] gap_len, input logic [GapW-1:0] gap_pos);
    if (kind == AngleTheta) begin
      return 44'h901d7cf73ab;
    end else if (kind == AngleRot) begin
      return 44'h480ebe7b9d6;
    end
    unique case ({
      gap_len, gap_pos
    })
      {4'd2, 4'd1} : return 44'h24075f3dceb;
      {4'd3, 4'd1} : return 44'h1804ea29347;
      {4'd3, 4'd2} : return 44'h3009d45268e;
      {4'd4, 4'd1} : return 44'h1203af9ee75;
      {4'd4, 4'd2} : return 44'h24075f3dceb;
      {4'd4, 4'd3} : return 44'h360b0edcb60;
      {4'd5, 4'd1} : return 44'h0e69594bec4;
      {4'd5, 4'd2} : return 44'h1cd2b297d89;
      {4'd5, 4'd3} : return 44'h2b3c0be3c4d;
      {4'd5, 4'd4} : return 44'h39a5652fb11;
      {4'd6, 4'd1} : return 44'h0c0275149a4;
      {4'd6, 4'd2} : return 44'h1804ea29347;
      {4'd6, 4'd3} : return 44'h24075f3dceb;
      {4'd6, 4'd4} : return 44'h3009d45268e;
      {4'd6, 4'd5} : return 44'h3c0c4967032;
      {4'd7, 4'd1} : return 44'h0a4b3fc8843;
      {4'd7, 4'd2} : return 44'h14967f91086;
      {4'd7, 4'd3} : return 44'h1ee1bf598c9;
      {4'd7, 4'd4} : return 44'h292cff2210c;
      {4'd7, 4'd5} : return 44'h33783eea94f;
      {4'd7, 4'd6} : return 44'h3dc37eb3192;
      {4'd8, 4'd1} : return 44'h0901d7cf73b;
      {4'd8, 4'd2} : return 44'h1203af9ee75;
      {4'd8, 4'd3} : return 44'h1b05876e5b0;
      {4'd8, 4'd4} : return 44'h24075f3dceb;
      {4'd8, 4'd5} : return 44'h2d09370d425;
      {4'd8, 4'd6} : return 44'h360b0edcb60;
      {4'd8, 4'd7} : return 44'h3f0ce6ac29b;
      {4'd9, 4'd1} : return 44'h0801a363118;
      {4'd9, 4'd2} : return 44'h100346c622f;
      {4'd9, 4'd3} : return 44'h1804ea29347;
      {4'd9, 4'd4} : return 44'h20068d8c45f;
      {4'd9, 4'd5} : return 44'h280830ef577;
      {4'd9, 4'd6} : return 44'h3009d45268e;
      {4'd9, 4'd7} : return 44'h380b77b57a6;
      {4'd9, 4'd8} : return 44'h400d1b188be;
      default: return '0;
    endcase
  endfunction

  // ===========================================================================
  // Capture
  // ===========================================================================

  // Two job buffers. The record or anchor goes into buffer A, the later end
  // into buffer B. A poisoned record is overwritten in place by its anchor.
  logic             [1:0] busy_q;
  logic                   slot_in_q;
  logic                   first_q;
  logic                   hold_q;
  logic                   hold_job;
  logic                   anchor_clean_q;
  logic                   record_clean_q;
  logic                   theta_ok_q;
  logic                   span_ok_q;
  bpdc_rsrc_e             last_src_q;
  logic                   anc_full;
  logic                   anc_empty;
  logic                   job_full;
  logic                   job_empty;
  logic                   rd_take;
  logic                   job_end;
  bpdc_subst_e            code;
  logic                   record_ok;
  logic                   anchor_ok;
  logic                   next_ok;
  logic                   gap_ok;
  desc_t                  desc_in;
  bpdc_anchor_upd_t       anc_in;
  logic             [3:0] code_evt_q;

  assign rd_ready_o = !busy_q[slot_in_q] && (!rd_i.job_last || (!anc_full && !job_full));
  assign rd_take = rd_valid_i && rd_ready_o;
  assign job_end = rd_take && rd_i.job_last;
  assign hold_job = first_q ? cfg_glb_i.hold_mode : hold_q;

  // The code is decided at the job's last word, whose poison bit ends the
  // last record of the job
  assign record_ok = ((rd_i.src == RSRC_RECORD) && !rd_i.poison) || record_clean_q;
  assign anchor_ok = (rd_i.src == RSRC_ANCHOR) ? !rd_i.poison : anchor_clean_q;
  assign next_ok = (rd_i.src == RSRC_NEXT) && !rd_i.poison;
  assign gap_ok    = rd_i.job.next_valid && (rd_i.job.gap_len >= GapW'(2))
                  && (rd_i.job.gap_len <= GapW'(MaxGap)) && (rd_i.job.gap_pos != '0)
                  && (rd_i.job.gap_pos < rd_i.job.gap_len);

  always_comb begin
    if (record_ok) begin
      code = SUBST_NONE;
    end else if (rd_i.job.settled && anchor_ok && next_ok && gap_ok && span_ok_q) begin
      code = SUBST_INTERP;
    end else if (anchor_ok && (hold_job || !theta_ok_q)) begin
      code = SUBST_HELD;
    end else if (anchor_ok) begin
      code = SUBST_EXTRAP;
    end else begin
      code = SUBST_NODATA;
    end
  end

  always_comb begin
    desc_in.slot = slot_in_q;
    desc_in.code = code;
    desc_in.job = rd_i.job;

    anc_in.settled = rd_i.job.settled;
    anc_in.stream = rd_i.job.stream;
    anc_in.present = rd_i.job.present;
    anc_in.index = rd_i.job.index;
    anc_in.clean = rd_i.job.present && record_ok;
  end

  // ===========================================================================
  // Angle products
  // ===========================================================================

  // An anchor asks for its extrapolation angle at word 2. A later end asks
  // for R at word 2 and for w x R in the next cycle.
  bpdc_rec_time_t            anchor_time_q;
  bpdc_rec_time_t            next_time_q;
  logic signed    [    31:0] anchor_freq_q;
  logic signed    [    31:0] next_freq_q;
  logic                      weighted_pending_q;
  logic           [GapW-1:0] gap_len_q;
  logic           [GapW-1:0] gap_pos_q;
  logic                      issue_theta;
  logic                      issue_rot;
  logic                      issue;
  logic           [     1:0] issue_kind;
  angle_tag_t                issue_tag;
  logic signed    [    31:0] issue_freq_a;
  logic signed    [    31:0] issue_freq_b;
  bpdc_rec_time_t            issue_late;
  bpdc_rec_time_t            slot_time;
  logic signed    [    31:0] freq_in;
  logic                      span_valid;
  // The span result names its kind, its slot being the current one
  /* verilator lint_off UNUSEDSIGNAL */
  angle_tag_t                span_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      span_ok;
  logic                      angle_valid;
  angle_tag_t                angle_tag;
  logic           [    31:0] angle;

  assign freq_in       = rd_i.data[63:32];
  assign slot_time.sec = rd_i.job.slot.sec;
  assign slot_time.ns  = 32'(rd_i.job.slot.ns);
  assign issue_theta   = rd_take && (rd_i.word == FreqWord) && (rd_i.src == RSRC_ANCHOR);
  assign issue_rot     = rd_take && (rd_i.word == FreqWord) && (rd_i.src == RSRC_NEXT);
  assign issue         = issue_theta || issue_rot || weighted_pending_q;

  always_comb begin
    issue_kind   = AngleWeightedRot;
    issue_freq_a = anchor_freq_q;
    issue_freq_b = next_freq_q;
    issue_late   = next_time_q;
    if (issue_theta) begin
      issue_kind   = AngleTheta;
      issue_freq_a = freq_in;
      issue_freq_b = '0;
      issue_late   = slot_time;
    end else if (issue_rot) begin
      issue_kind   = AngleRot;
      issue_freq_b = freq_in;
    end
    issue_tag.kind = issue_kind;
    issue_tag.slot = slot_in_q;
  end

  bpdc_subst_angle #(
      .TAG_W($bits(angle_tag_t))
  ) u_angle (
      .clk_i        (clk_i),
      .rst_n_i      (rst_n_i),
      .issue_i      (issue),
      .freq_a_i     (issue_freq_a),
      .freq_b_i     (issue_freq_b),
      .late_i       (issue_late),
      .early_i      (anchor_time_q),
      .turns_i      (turns_of(issue_kind, gap_len_q, gap_pos_q)),
      .tag_i        (issue_tag),
      .span_valid_o (span_valid),
      .span_tag_o   (span_tag),
      .span_ok_o    (span_ok),
      .angle_valid_o(angle_valid),
      .angle_tag_o  (angle_tag),
      .angle_o      (angle)
  );

  logic [31:0] theta_q       [2];
  logic [31:0] rot_q         [2];
  logic [31:0] weighted_rot_q[2];

  // Reset so that a job without a product passes known values on
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      theta_q        <= '{default: '0};
      rot_q          <= '{default: '0};
      weighted_rot_q <= '{default: '0};
    end else if (angle_valid) begin
      unique case (angle_tag.kind)
        AngleTheta: theta_q[angle_tag.slot] <= angle;
        AngleRot:   rot_q[angle_tag.slot] <= angle;
        default:    weighted_rot_q[angle_tag.slot] <= angle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_take && rd_i.word == WordIdxW'(RecWordTime)) begin
      if (rd_i.src == RSRC_NEXT) begin
        next_time_q <= rd_i.data;
      end else begin
        anchor_time_q <= rd_i.data;
      end
    end
    if (issue_theta) begin
      anchor_freq_q <= freq_in;
    end
    if (issue_rot) begin
      next_freq_q <= freq_in;
    end
    if (rd_take) begin
      gap_len_q <= rd_i.job.gap_len;
      gap_pos_q <= rd_i.job.gap_pos;
    end
  end

  // ===========================================================================
  // Job buffers
  // ===========================================================================

  logic                buf_re;
  logic [BufAddrW-1:0] buf_raddr;
  logic [   DataW-1:0] buf_a_rdata;
  logic [   DataW-1:0] buf_b_rdata;

  bpdc_ram_1r1w #(
      .DEPTH(2 * RecordWords),
      .WIDTH(DataW)
  ) u_buffer_a (
      .clk_i  (clk_i),
      .we_i   (rd_take && rd_i.src != RSRC_NEXT && !record_clean_q),
      .waddr_i({slot_in_q, rd_i.word}),
      .wdata_i(rd_i.data),
      .re_i   (buf_re),
      .raddr_i(buf_raddr),
      .rdata_o(buf_a_rdata)
  );

  bpdc_ram_1r1w #(
      .DEPTH(2 * RecordWords),
      .WIDTH(DataW)
  ) u_buffer_b (
      .clk_i  (clk_i),
      .we_i   (rd_take && rd_i.src == RSRC_NEXT),
      .waddr_i({slot_in_q, rd_i.word}),
      .wdata_i(rd_i.data),
      .re_i   (buf_re),
      .raddr_i(buf_raddr),
      .rdata_o(buf_b_rdata)
  );

  // ===========================================================================
  // Completed jobs and completions
  // ===========================================================================

  desc_t desc;
  logic desc_pop;
  // Both queues are read through full_o and empty_o
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] job_count;
  logic [1:0] anc_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bpdc_fifo_sync #(
      .WIDTH($bits(desc_t)),
      .DEPTH(2)
  ) u_job_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (job_end),
      .wdata_i(desc_in),
      .full_o (job_full),
      .pop_i  (desc_pop),
      .rdata_o(desc),
      .empty_o(job_empty),
      .count_o(job_count)
  );

  bpdc_fifo_sync #(
      .WIDTH($bits(bpdc_anchor_upd_t)),
      .DEPTH(2)
  ) u_anc_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (job_end),
      .wdata_i(anc_in),
      .full_o (anc_full),
      .pop_i  (anc_valid_o && anc_ready_i),
      .rdata_o(anc_o),
      .empty_o(anc_empty),
      .count_o(anc_count)
  );

  assign anc_valid_o = !anc_empty;

  // ===========================================================================
  // Emit
  // ===========================================================================

  // A word enters the pipeline only if the output queue will have its place,
  // because the pipeline never stalls. A real-time job waits until the last
  // settled word is past the settled front end, so the two never meet.
  logic [WordIdxW-1:0] emit_word_q;
  logic [  DrainW-1:0] drain_q;
  logic [   OutCntW:0] in_flight_q;
  logic [ OutCntW-1:0] out_count;
  logic                out_full;
  logic                out_empty;
  logic                out_push;
  logic                jobs_full;
  logic                jobs_empty;
  logic                context_push;
  logic                emit;

  assign emit = !job_empty && ((32'(in_flight_q) + 32'(out_count)) < OutDepth)
             && (desc.job.settled || drain_q == '0)
             && (emit_word_q != '0 || !jobs_full);
  assign buf_re = emit;
  assign buf_raddr = {desc.slot, emit_word_q};
  assign desc_pop = emit && (emit_word_q == LastWord);
  assign context_push = emit && desc.job.settled && (emit_word_q == FirstPhasor);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      busy_q             <= '0;
      slot_in_q          <= 1'b0;
      first_q            <= 1'b1;
      hold_q             <= 1'b0;
      anchor_clean_q     <= 1'b0;
      record_clean_q     <= 1'b0;
      theta_ok_q         <= 1'b0;
      span_ok_q          <= 1'b0;
      last_src_q         <= RSRC_NONE;
      weighted_pending_q <= 1'b0;
      emit_word_q        <= '0;
      drain_q            <= '0;
      in_flight_q        <= '0;
      code_evt_q         <= '0;
    end else begin
      if (job_end) begin
        busy_q[slot_in_q] <= 1'b1;
        slot_in_q         <= !slot_in_q;
      end
      if (desc_pop) begin
        busy_q[desc.slot] <= 1'b0;
      end

      if (rd_take) begin
        first_q    <= rd_i.job_last;
        last_src_q <= rd_i.src;
        if (first_q) begin
          hold_q <= cfg_glb_i.hold_mode;
        end
      end

      if (job_end) begin
        anchor_clean_q <= 1'b0;
        record_clean_q <= 1'b0;
        theta_ok_q     <= 1'b0;
        span_ok_q      <= 1'b0;
      end else begin
        // Records that follow a clean record are taken and ignored
        if (rd_take && rd_i.src == RSRC_RECORD && rd_i.word == LastWord) begin
          record_clean_q <= !rd_i.poison;
        end
        if (rd_take && rd_i.src == RSRC_ANCHOR && rd_i.word == LastWord) begin
          anchor_clean_q <= !rd_i.poison;
        end
        if (span_valid && span_tag.kind == AngleTheta) begin
          theta_ok_q <= span_ok;
        end
        if (span_valid && span_tag.kind == AngleRot) begin
          span_ok_q <= span_ok;
        end
      end

      weighted_pending_q <= issue_rot;

      if (emit) begin
        emit_word_q <= emit_word_q + WordIdxW'(1);
      end
      if (emit && desc.job.settled) begin
        drain_q <= DrainW'(FrontLatency);
      end else if (drain_q != '0) begin
        drain_q <= drain_q - DrainW'(1);
      end
      in_flight_q <= in_flight_q + (OutCntW + 1)'(emit) - (OutCntW + 1)'(out_push);

      code_evt_q  <= '0;
      if (job_end) begin
        unique case (code)
          SUBST_HELD: code_evt_q[0] <= 1'b1;
          SUBST_EXTRAP: code_evt_q[1] <= 1'b1;
          SUBST_INTERP: code_evt_q[2] <= 1'b1;
          SUBST_NODATA: code_evt_q[3] <= 1'b1;
          default: ;
        endcase
      end
    end
  end

  // ===========================================================================
  // Word rewrite
  // ===========================================================================

  logic                       emit_valid_q;
  bpdc_subst_e                emit_code_q;
  logic        [WordIdxW-1:0] emit_index_q;
  bpdc_job_t                  emit_job_q;
  logic        [        31:0] emit_theta_q;
  logic                       entry_valid;
  logic                       entry_settled;
  logic                       entry_compute;
  logic        [WordIdxW-1:0] entry_word;
  logic        [   DataW-1:0] entry_data;
  logic        [   DataW-1:0] entry_data_b;
  logic        [        31:0] entry_theta;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      emit_valid_q <= 1'b0;
    end else begin
      emit_valid_q <= emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      emit_code_q  <= desc.code;
      emit_index_q <= emit_word_q;
      emit_job_q   <= desc.job;
      emit_theta_q <= theta_q[desc.slot];
    end
  end

  bpdc_subst_fill #(
      .NUM_PHASORS(NUM_PHASORS)
  ) u_fill (
      .clk_i    (clk_i),
      .rst_n_i  (rst_n_i),
      .valid_i  (emit_valid_q),
      .code_i   (emit_code_q),
      .word_i   (emit_index_q),
      .job_i    (emit_job_q),
      .theta_i  (emit_theta_q),
      .data_a_i (buf_a_rdata),
      .data_b_i (buf_b_rdata),
      .valid_o  (entry_valid),
      .settled_o(entry_settled),
      .compute_o(entry_compute),
      .word_o   (entry_word),
      .data_o   (entry_data),
      .data_b_o (entry_data_b),
      .theta_o  (entry_theta)
  );

  // ===========================================================================
  // Settled front end
  // ===========================================================================

  logic                       front_valid;
  logic                       front_bypass;
  logic        [   DataW-1:0] front_data;
  logic signed [ CordicW-1:0] front_mag;
  logic        [        31:0] front_angle;
  logic        [WordIdxW-1:0] front_word;

  bpdc_subst_front #(
      .ITERS(Iters),
      .WIDTH(CordicW),
      .FRAC (CordicFrac)
  ) u_front (
      .clk_i         (clk_i),
      .rst_n_i       (rst_n_i),
      .valid_i       (entry_valid && entry_settled),
      .compute_i     (entry_compute),
      .word_i        (entry_word),
      .data_i        (entry_data),
      .data_b_i      (entry_data_b),
      .push_i        (context_push),
      .interp_i      (desc.code == SUBST_INTERP),
      .gap_len_i     (desc.job.gap_len),
      .gap_pos_i     (desc.job.gap_pos),
      .theta_i       (theta_q[desc.slot]),
      .rot_i         (rot_q[desc.slot]),
      .weighted_rot_i(weighted_rot_q[desc.slot]),
      .valid_o       (front_valid),
      .bypass_o      (front_bypass),
      .data_o        (front_data),
      .mag_o         (front_mag),
      .angle_o       (front_angle),
      .word_o        (front_word)
  );

  // ===========================================================================
  // Rotation and output
  // ===========================================================================

  logic                       back_valid;
  logic                       back_bypass;
  logic        [   DataW-1:0] back_data;
  logic signed [ CordicW-1:0] back_x;
  logic signed [ CordicW-1:0] back_y;
  logic        [        31:0] back_angle;
  logic                       back_double;
  logic        [WordIdxW-1:0] back_word;
  logic        [   DataW-1:0] out_data;
  logic        [WordIdxW-1:0] out_word;
  logic        [WordIdxW-1:0] out_index_q;
  logic                       sub_take;
  logic                       direct_in;

  assign direct_in = entry_valid && !entry_settled;

  always_comb begin
    if (front_valid) begin
      back_valid  = 1'b1;
      back_bypass = front_bypass;
      back_data   = front_data;
      back_x      = front_mag;
      back_y      = '0;
      back_angle  = front_angle;
      back_double = 1'b1;
      back_word   = front_word;
    end else begin
      back_valid  = direct_in;
      back_bypass = !entry_compute;
      back_data   = entry_data;
      back_x      = CordicW'(signed'(entry_data[63:32])) <<< CordicFrac;
      back_y      = CordicW'(signed'(entry_data[31:0])) <<< CordicFrac;
      back_angle  = entry_theta;
      back_double = 1'b0;
      back_word   = entry_word;
    end
  end

  bpdc_subst_back #(
      .ITERS (Iters),
      .WIDTH (CordicW),
      .FRAC  (CordicFrac),
      .SIDE_W(WordIdxW)
  ) u_back (
      .clk_i        (clk_i),
      .rst_n_i      (rst_n_i),
      .valid_i      (back_valid),
      .bypass_i     (back_bypass),
      .data_i       (back_data),
      .x_i          (back_x),
      .y_i          (back_y),
      .angle_i      (back_angle),
      .double_gain_i(back_double),
      .side_i       (back_word),
      .valid_o      (out_push),
      .data_o       (out_data),
      .side_o       (out_word)
  );

  bpdc_fifo_sync #(
      .WIDTH(DataW),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (out_push),
      .wdata_i(out_data),
      .full_o (out_full),
      .pop_i  (sub_take),
      .rdata_o(sub_o.data),
      .empty_o(out_empty),
      .count_o(out_count)
  );

  // Jobs leave the queue below when their word 15 leaves on sub_o
  bpdc_fifo_sync #(
      .WIDTH($bits(bpdc_job_t)),
      .DEPTH(JobQueueDepth)
  ) u_out_jobs (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .push_i (emit && emit_word_q == '0),
      .wdata_i(desc.job),
      .full_o (jobs_full),
      .pop_i  (sub_take && out_index_q == LastWord),
      .rdata_o(sub_o.job),
      .empty_o(jobs_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign sub_valid_o = !out_empty;
  assign sub_take    = sub_valid_o && sub_ready_i;
  assign sub_o.word  = out_index_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      out_index_q <= '0;
    end else if (sub_take) begin
      out_index_q <= out_index_q + WordIdxW'(1);
    end
  end

  always_comb begin
    cnt_evt_o                = '0;
    cnt_evt_o[CNT_SB_HELD]   = code_evt_q[0];
    cnt_evt_o[CNT_SB_EXTRAP] = code_evt_q[1];
    cnt_evt_o[CNT_SB_INTERP] = code_evt_q[2];
    cnt_evt_o[CNT_SB_NODATA] = code_evt_q[3];
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  // Angle products still due for each job buffer, which must be none once
  // the job's first phasor is emitted
  logic [1:0] angles_due_q[2];

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      angles_due_q <= '{default: '0};
    end else begin
      for (int b = 0; b < 2; b++) begin
        angles_due_q[b] <= angles_due_q[b] + 2'(issue && issue_tag.slot == 1'(b))
                         - 2'(angle_valid && angle_tag.slot == 1'(b));
      end
    end
  end

  logic out_word_q_valid;
  logic [WordIdxW-1:0] out_word_next_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      out_word_next_q <= '0;
    end else if (out_push) begin
      out_word_next_q <= out_word + WordIdxW'(1);
    end
  end

  assign out_word_q_valid = !out_push || (out_word == out_word_next_q);

  `BPDC_ASSERT_HANDSHAKE(a_sub_hs, sub_valid_o, sub_ready_i, sub_o, clk_i, rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_anc_hs, anc_valid_o, anc_ready_i, anc_o, clk_i, rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_rd_hs, rd_valid_i, rd_ready_o, rd_i, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_out_room, out_push, out_full, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_job_room, job_end, job_full, clk_i, rst_n_i)
  `BPDC_ASSERT_NO_OVERFLOW(a_anc_room, job_end, anc_full, clk_i, rst_n_i)
  `BPDC_ASSERT(a_desc_slot_busy, job_empty || busy_q[desc.slot], clk_i, rst_n_i)
  `BPDC_ASSERT(a_job_last_on_end, !(rd_take && rd_i.job_last) || rd_i.word == LastWord, clk_i,
               rst_n_i)
  `BPDC_ASSERT(
      a_source_order,
      !rd_take || first_q || rd_i.word != '0 || (rd_i.src == RSRC_ANCHOR && last_src_q == RSRC_RECORD) || (rd_i.src == RSRC_NEXT && last_src_q != RSRC_NEXT),
      clk_i, rst_n_i)
  `BPDC_ASSERT(a_source_steady, !rd_take || rd_i.word == '0 || rd_i.src == last_src_q, clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_back_one_source, !(front_valid && direct_in), clk_i, rst_n_i)
  `BPDC_ASSERT(a_angles_ready,
               !(emit && emit_word_q == FirstPhasor) || angles_due_q[desc.slot] == '0, clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_jobs_ready, !sub_valid_o || !jobs_empty, clk_i, rst_n_i)
  `BPDC_ASSERT(a_words_in_order, out_word_q_valid, clk_i, rst_n_i)
  `BPDC_ASSERT(a_rd_known, !rd_valid_i || !$isunknown(rd_i), clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_valid_known, {sub_valid_o, anc_valid_o, rd_ready_o}, clk_i, rst_n_i)
  `BPDC_COVER(c_reread, job_end && rd_i.src == RSRC_ANCHOR && last_src_q == RSRC_RECORD, clk_i,
              rst_n_i)
  `BPDC_COVER(c_interp, job_end && code == SUBST_INTERP, clk_i, rst_n_i)
  `BPDC_COVER(c_both_busy, busy_q == 2'b11, clk_i, rst_n_i)
  `BPDC_COVER(c_drain_wait, !job_empty && !desc.job.settled && drain_q != '0, clk_i, rst_n_i)

endmodule
