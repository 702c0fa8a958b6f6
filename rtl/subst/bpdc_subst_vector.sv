// =============================================================================
// bpdc_subst_vector.sv : vectoring CORDIC giving magnitude and angle
// =============================================================================

module bpdc_subst_vector #(
    parameter int unsigned ITERS  = 24,
    parameter int unsigned WIDTH  = 38,
    parameter int unsigned FRAC   = 4,
    parameter int unsigned SIDE_W = 1
) (
    input logic clk_i,
    input logic rst_n_i,

    input logic              valid_i,
    input logic              bypass_i,
    input logic [      63:0] data_i,
    input logic [SIDE_W-1:0] side_i,

    output logic                     valid_o,
    output logic                     bypass_o,
    output logic        [      63:0] data_o,
    output logic signed [ WIDTH-1:0] magnitude_o,
    output logic        [      31:0] angle_o,
    output logic        [SIDE_W-1:0] side_o
);

  localparam int unsigned ShiftW = 5;

  typedef struct packed {
    logic              bypass;
    logic              zero;
    logic              axis;
    logic [31:0]       axis_angle;
    logic [ShiftW-1:0] shift;
    logic [SIDE_W-1:0] side;
  } tag_t;

  // ===========================================================================
  // Normalization
  // ===========================================================================

  // Both parts are shifted left together until the larger one fills 31 bits.
  // Without it a small anchor's angle would carry only the few bits of its
  // value, and interpolation weighs that angle against the other end.
  logic signed [      31:0] re_in;
  logic signed [      31:0] im_in;
  logic        [      31:0] span;
  logic        [ShiftW-1:0] lead;
  logic                     valid_n1_q;
  tag_t                     tag_n1_q;
  logic        [      63:0] data_n1_q;

  assign re_in = data_i[63:32];
  assign im_in = data_i[31:0];
  assign span  = (re_in ^ {32{re_in[31]}}) | (im_in ^ {32{im_in[31]}});

  always_comb begin
    lead = ShiftW'(31);
    for (int b = 0; b < 31; b++) begin
      if (span[b]) begin
        lead = ShiftW'(30 - b);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      valid_n1_q <= 1'b0;
    end else begin
      valid_n1_q <= valid_i;
    end
  end

  // A phasor on an axis gets its exact angle, so two ends half a turn apart
  // wrap the same way as in the float model
  logic [31:0] axis_angle;

  always_comb begin
    if (im_in == '0) begin
      axis_angle = re_in[31] ? 32'h8000_0000 : 32'h0;
    end else begin
      axis_angle = im_in[31] ? 32'hc000_0000 : 32'h4000_0000;
    end
  end

  always_ff @(posedge clk_i) begin
    tag_n1_q.bypass     <= bypass_i;
    tag_n1_q.zero       <= (data_i == '0);
    tag_n1_q.axis       <= (re_in == '0) || (im_in == '0);
    tag_n1_q.axis_angle <= axis_angle;
    tag_n1_q.shift      <= bypass_i ? '0 : lead;
    tag_n1_q.side       <= side_i;
    data_n1_q           <= data_i;
  end

  logic                    valid_n2_q;
  tag_t                    tag_n2_q;
  logic signed [WIDTH-1:0] x_n2_q;
  logic signed [WIDTH-1:0] y_n2_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      valid_n2_q <= 1'b0;
    end else begin
      valid_n2_q <= valid_n1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    tag_n2_q <= tag_n1_q;
    x_n2_q <= WIDTH'(signed'(data_n1_q[63:32] << tag_n1_q.shift)) <<< (tag_n1_q.bypass ? 0 : FRAC);
    y_n2_q <= WIDTH'(signed'(data_n1_q[31:0] << tag_n1_q.shift)) <<< (tag_n1_q.bypass ? 0 : FRAC);
  end

  // ===========================================================================
  // Half-turn into the right half-plane
  // ===========================================================================

  logic                    valid_h_q;
  tag_t                    tag_h_q;
  logic signed [WIDTH-1:0] x_h_q;
  logic signed [WIDTH-1:0] y_h_q;
  logic        [     31:0] z_h_q;
  logic                    left;

  assign left = x_n2_q[WIDTH-1] && !tag_n2_q.bypass;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      valid_h_q <= 1'b0;
    end else begin
      valid_h_q <= valid_n2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    tag_h_q <= tag_n2_q;
    x_h_q   <= left ? -x_n2_q : x_n2_q;
    y_h_q   <= left ? -y_n2_q : y_n2_q;
    z_h_q   <= left ? 32'h8000_0000 : 32'h0;
  end

  // ===========================================================================
  // Iterations
  // ===========================================================================

  logic                    stage_valid [ITERS+1];
  logic                    stage_bypass[ITERS+1];
  logic signed [WIDTH-1:0] stage_x     [ITERS+1];
  logic signed [WIDTH-1:0] stage_y     [ITERS+1];
  logic        [     31:0] stage_z     [ITERS+1];
  tag_t                    stage_tag   [ITERS+1];

  assign stage_valid[0]  = valid_h_q;
  assign stage_bypass[0] = tag_h_q.bypass;
  assign stage_x[0]      = x_h_q;
  assign stage_y[0]      = y_h_q;
  assign stage_z[0]      = z_h_q;
  assign stage_tag[0]    = tag_h_q;

  for (genvar i = 0; i < ITERS; i++) begin : g_iter
    bpdc_subst_cordic_stage #(
        .ITER  (i),
        .VECTOR(1'b1),
        .WIDTH (WIDTH),
        .SIDE_W($bits(tag_t))
    ) u_stage (
        .clk_i   (clk_i),
        .rst_n_i (rst_n_i),
        .valid_i (stage_valid[i]),
        .bypass_i(stage_bypass[i]),
        .x_i     (stage_x[i]),
        .y_i     (stage_y[i]),
        .z_i     (stage_z[i]),
        .side_i  (stage_tag[i]),
        .valid_o (stage_valid[i+1]),
        .bypass_o(stage_bypass[i+1]),
        .x_o     (stage_x[i+1]),
        .y_o     (stage_y[i+1]),
        .z_o     (stage_z[i+1]),
        .side_o  (stage_tag[i+1])
    );
  end

  // ===========================================================================
  // Scale back
  // ===========================================================================

  tag_t last;

  assign last = stage_tag[ITERS];

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= stage_valid[ITERS];
    end
  end

  // An all-zero phasor has angle 0, as atan2(0, 0)
  always_ff @(posedge clk_i) begin
    bypass_o    <= last.bypass;
    side_o      <= last.side;
    data_o      <= {stage_x[ITERS][31:0], stage_y[ITERS][31:0]};
    magnitude_o <= last.zero ? '0 : stage_x[ITERS] >>> last.shift;
    angle_o     <= last.zero ? '0 : last.axis ? last.axis_angle : stage_z[ITERS];
  end

endmodule
