// =============================================================================
// bpdc_subst_angle.sv : per-job rotation angles from frequency and time
// =============================================================================

module bpdc_subst_angle
  import bpdc_pkg::*;
#(
    parameter  int unsigned TAG_W  = 1,
    localparam int unsigned ConstW = 44
) (
    input logic clk_i,
    input logic rst_n_i,

    // Angle = (freq_a + freq_b) x (late - early) x turns x 2^-93, in turns,
    // the times being the copy pair when pick_theta_i and pick_copy_i are
    // set, the read pair when pick_theta_i alone is set, and the rotation
    // pair otherwise
    input logic                        issue_i,
    input logic signed    [      31:0] freq_a_i,
    input logic signed    [      31:0] freq_b_i,
    input bpdc_rec_time_t              copy_late_i,
    input bpdc_rec_time_t              copy_early_i,
    input bpdc_rec_time_t              read_late_i,
    input bpdc_rec_time_t              read_early_i,
    input bpdc_rec_time_t              rot_late_i,
    input bpdc_rec_time_t              rot_early_i,
    input logic                        pick_theta_i,
    input logic                        pick_copy_i,
    input logic           [ConstW-1:0] turns_i,
    input logic           [ TAG_W-1:0] tag_i,

    // Whether late - early is within 0 to 2^30 ns, two cycles after issue
    output logic             span_valid_o,
    output logic [TAG_W-1:0] span_tag_o,
    output logic             span_ok_o,

    output logic             angle_valid_o,
    output logic [TAG_W-1:0] angle_tag_o,
    output logic [     31:0] angle_o
);

  localparam int unsigned FreqW = 33;
  localparam int unsigned SpanW = 34;
  localparam int unsigned Mul1Latency = 4;
  localparam int unsigned Mul2Latency = 6;
  localparam int unsigned ProductW = FreqW + 30;

  typedef logic [TAG_W-1:0] tag_t;

  // ===========================================================================
  // Differences
  // ===========================================================================

  logic                     valid_d1_q;
  tag_t                     tag_d1_q;
  logic signed [ FreqW-1:0] freq_d1_q;
  logic        [      31:0] sec_d1_q;
  logic signed [      32:0] ns_d1_q;
  logic        [ConstW-1:0] turns_d1_q;
  logic        [      31:0] sec_diff_copy;
  logic        [      31:0] sec_diff_read;
  logic        [      31:0] sec_diff_rot;
  logic signed [      32:0] ns_diff_copy;
  logic signed [      32:0] ns_diff_read;
  logic signed [      32:0] ns_diff_rot;

  // Every pair is subtracted and the result picked after, because the picks
  // follow the record handshake and the anchor copy queue and come late in
  // the cycle
  assign sec_diff_copy = copy_late_i.sec - copy_early_i.sec;
  assign sec_diff_read = read_late_i.sec - read_early_i.sec;
  assign sec_diff_rot  = rot_late_i.sec - rot_early_i.sec;
  assign ns_diff_copy  = {1'b0, copy_late_i.ns} - {1'b0, copy_early_i.ns};
  assign ns_diff_read  = {1'b0, read_late_i.ns} - {1'b0, read_early_i.ns};
  assign ns_diff_rot   = {1'b0, rot_late_i.ns} - {1'b0, rot_early_i.ns};

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      valid_d1_q <= 1'b0;
    end else begin
      valid_d1_q <= issue_i;
    end
  end

  always_ff @(posedge clk_i) begin
    tag_d1_q  <= tag_i;
    freq_d1_q <= FreqW'(freq_a_i) + FreqW'(freq_b_i);
    if (!pick_theta_i) begin
      sec_d1_q <= sec_diff_rot;
      ns_d1_q  <= ns_diff_rot;
    end else if (pick_copy_i) begin
      sec_d1_q <= sec_diff_copy;
      ns_d1_q  <= ns_diff_copy;
    end else begin
      sec_d1_q <= sec_diff_read;
      ns_d1_q  <= ns_diff_read;
    end
    turns_d1_q <= turns_i;
  end

  // ===========================================================================
  // Span in ns and its limit
  // ===========================================================================

  logic signed [ SpanW-1:0] second_ns;
  logic signed [ SpanW-1:0] span;
  logic                     valid_d2_q;
  tag_t                     tag_d2_q;
  logic signed [ FreqW-1:0] freq_d2_q;
  logic        [      29:0] span_d2_q;
  logic        [ConstW-1:0] turns_d2_q;

  always_comb begin
    unique case (sec_d1_q[1:0])
      2'd1:    second_ns = SpanW'(NsPerSec);
      2'd2:    second_ns = SpanW'(2 * NsPerSec);
      default: second_ns = '0;
    endcase
  end

  assign span = SpanW'(ns_d1_q) + second_ns;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      valid_d2_q   <= 1'b0;
      span_valid_o <= 1'b0;
    end else begin
      valid_d2_q   <= valid_d1_q;
      span_valid_o <= valid_d1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    tag_d2_q   <= tag_d1_q;
    freq_d2_q  <= freq_d1_q;
    span_d2_q  <= span[29:0];
    turns_d2_q <= turns_d1_q;
    span_tag_o <= tag_d1_q;
    span_ok_o  <= (sec_d1_q <= 32'd2) && (span[SpanW-1:30] == '0);
  end

  // ===========================================================================
  // Products
  // ===========================================================================

  // The first product is exact. The second keeps the fraction of a turn,
  // bits 92 to 61, because whole turns do not change the angle.
  logic signed [ProductW-1:0] product;
  // Whole turns and the bits below 2^-32 turn are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [ProductW+ConstW-1:0] scaled;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ConstW-1:0] turns_d[Mul1Latency+1];
  logic valid_d[Mul1Latency+Mul2Latency+1];
  tag_t tag_d[Mul1Latency+Mul2Latency+1];

  bpdc_mul_pipe #(
      .A_W     (FreqW),
      .B_W     (30),
      .SIGNED_A(1'b1),
      .DIGIT_W (8)
  ) u_span_mul (
      .clk_i(clk_i),
      .a_i  (freq_d2_q),
      .b_i  (span_d2_q),
      .p_o  (product)
  );

  bpdc_mul_pipe #(
      .A_W     (ProductW),
      .B_W     (ConstW),
      .SIGNED_A(1'b1),
      .DIGIT_W (8)
  ) u_turns_mul (
      .clk_i(clk_i),
      .a_i  (product),
      .b_i  (turns_d[Mul1Latency]),
      .p_o  (scaled)
  );

  assign turns_d[0] = turns_d2_q;
  assign valid_d[0] = valid_d2_q;
  assign tag_d[0]   = tag_d2_q;

  for (genvar s = 0; s < Mul1Latency; s++) begin : g_turns
    always_ff @(posedge clk_i) begin
      turns_d[s+1] <= turns_d[s];
    end
  end

  for (genvar s = 0; s < Mul1Latency + Mul2Latency; s++) begin : g_tag
    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        valid_d[s+1] <= 1'b0;
      end else begin
        valid_d[s+1] <= valid_d[s];
      end
    end

    always_ff @(posedge clk_i) begin
      tag_d[s+1] <= tag_d[s];
    end
  end

  assign angle_valid_o = valid_d[Mul1Latency+Mul2Latency];
  assign angle_tag_o   = tag_d[Mul1Latency+Mul2Latency];
  assign angle_o       = scaled[92:61];

endmodule
