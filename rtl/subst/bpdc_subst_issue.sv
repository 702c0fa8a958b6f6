// =============================================================================
// bpdc_subst_issue.sv : angle product requests and held results
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_subst_issue
  import bpdc_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n_i,
    /* verilator lint_on SYNCASYNCNET */

    // Record words taken into the job buffer slot_i
    input logic         take_i,
    // Only the word, source, data, slot and gap fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input bpdc_rec_rd_t rd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         slot_i,

    // Anchor copy of the job being taken: its time and frequency, and the
    // job's slot time
    input logic                  copy_valid_i,
    input bpdc_rec_time_t        copy_time_i,
    input logic signed    [31:0] copy_freq_i,
    input bpdc_rec_time_t        copy_slot_i,

    // Span checks of the extrapolation angle and of R
    output logic theta_span_o,
    output logic rot_span_o,
    output logic span_ok_o,

    // Angles of the job buffer read_slot_i, due by its first phasor
    input  logic        read_slot_i,
    input  logic        first_phasor_i,
    output logic [31:0] theta_o,
    output logic [31:0] rot_o,
    output logic [31:0] weighted_rot_o
);

  localparam int unsigned ConstW = 44;
  localparam logic [WordIdxW-1:0] FreqWord = WordIdxW'(RecWordFreq);

  // Angle products of a job
  localparam logic [1:0] AngleTheta = 2'd0;
  localparam logic [1:0] AngleRot = 2'd1;
  localparam logic [1:0] AngleWeightedRot = 2'd2;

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
  // Requests
  // ===========================================================================

  // An anchor asks for its extrapolation angle at word 2, and the anchor
  // copy of a real-time record as soon as its first row is decoded. A later
  // end asks for R at word 2 and for w x R in the next cycle.
  bpdc_rec_time_t            anchor_time_q;
  bpdc_rec_time_t            next_time_q;
  logic signed    [    31:0] anchor_freq_q;
  logic signed    [    31:0] next_freq_q;
  logic                      weighted_pending_q;
  logic           [GapW-1:0] gap_len_q;
  logic           [GapW-1:0] gap_pos_q;
  logic                      anchor_theta;
  logic                      issue_theta;
  logic                      issue_rot;
  logic                      issue;
  logic           [     1:0] issue_kind;
  angle_tag_t                issue_tag;
  logic signed    [    31:0] issue_freq_a;
  logic signed    [    31:0] issue_freq_b;
  bpdc_rec_time_t            slot_time;
  logic signed    [    31:0] freq_in;
  logic                      span_valid;
  // The span result names its kind, its slot being the current one
  /* verilator lint_off UNUSEDSIGNAL */
  angle_tag_t                span_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      angle_valid;
  angle_tag_t                angle_tag;
  logic           [    31:0] angle;

  assign anchor_theta  = take_i && (rd_i.word == FreqWord) && (rd_i.src == RSRC_ANCHOR);
  assign freq_in       = copy_valid_i ? copy_freq_i : rd_i.data[63:32];
  assign slot_time.sec = rd_i.job.slot.sec;
  assign slot_time.ns  = 32'(rd_i.job.slot.ns);
  assign issue_theta   = copy_valid_i || anchor_theta;
  assign issue_rot     = take_i && (rd_i.word == FreqWord) && (rd_i.src == RSRC_NEXT);
  assign issue         = issue_theta || issue_rot || weighted_pending_q;

  always_comb begin
    issue_kind   = AngleWeightedRot;
    issue_freq_a = anchor_freq_q;
    issue_freq_b = next_freq_q;
    if (issue_theta) begin
      issue_kind   = AngleTheta;
      issue_freq_a = freq_in;
      issue_freq_b = '0;
    end else if (issue_rot) begin
      issue_kind   = AngleRot;
      issue_freq_b = freq_in;
    end
    issue_tag.kind = issue_kind;
    issue_tag.slot = slot_i;
  end

  bpdc_subst_angle #(
      .TAG_W($bits(angle_tag_t))
  ) u_angle (
      .clk_i        (clk_i),
      .rst_n_i      (rst_n_i),
      .issue_i      (issue),
      .freq_a_i     (issue_freq_a),
      .freq_b_i     (issue_freq_b),
      .copy_late_i  (copy_slot_i),
      .copy_early_i (copy_time_i),
      .read_late_i  (slot_time),
      .read_early_i (anchor_time_q),
      .rot_late_i   (next_time_q),
      .rot_early_i  (anchor_time_q),
      .pick_theta_i (issue_theta),
      .pick_copy_i  (copy_valid_i),
      .turns_i      (turns_of(issue_kind, gap_len_q, gap_pos_q)),
      .tag_i        (issue_tag),
      .span_valid_o (span_valid),
      .span_tag_o   (span_tag),
      .span_ok_o    (span_ok_o),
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
    if (take_i && rd_i.word == WordIdxW'(RecWordTime)) begin
      if (rd_i.src == RSRC_NEXT) begin
        next_time_q <= rd_i.data;
      end else if (rd_i.src == RSRC_ANCHOR) begin
        anchor_time_q <= rd_i.data;
      end
    end
    if (issue_theta) begin
      anchor_freq_q <= freq_in;
    end
    if (issue_rot) begin
      next_freq_q <= freq_in;
    end
    if (take_i) begin
      gap_len_q <= rd_i.job.gap_len;
      gap_pos_q <= rd_i.job.gap_pos;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      weighted_pending_q <= 1'b0;
    end else begin
      weighted_pending_q <= issue_rot;
    end
  end

  // ===========================================================================
  // Results
  // ===========================================================================

  assign theta_span_o   = span_valid && span_tag.kind == AngleTheta;
  assign rot_span_o     = span_valid && span_tag.kind == AngleRot;
  assign theta_o        = theta_q[read_slot_i];
  assign rot_o          = rot_q[read_slot_i];
  assign weighted_rot_o = weighted_rot_q[read_slot_i];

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

  `BPDC_ASSERT(a_angles_ready, !first_phasor_i || angles_due_q[read_slot_i] == '0, clk_i, rst_n_i)
  `BPDC_ASSERT(a_one_issue, !copy_valid_i || !(anchor_theta || issue_rot || weighted_pending_q),
               clk_i, rst_n_i)

endmodule
