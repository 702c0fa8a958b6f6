// =============================================================================
// bpdc_mul_pipe_tb.sv : pipelined multiplier testbench
// =============================================================================

module bpdc_mul_pipe_tb #(
    parameter int unsigned A_W        = 48,
    parameter int unsigned B_W        = 32,
    parameter bit          SIGNED_A   = 1'b1,
    parameter int unsigned DIGIT_W    = 8,
    parameter int unsigned ADD_STAGES = (A_W + B_W + 31) / 32
);

  localparam int unsigned P_W = A_W + B_W;
  localparam int unsigned Latency = ADD_STAGES + 2;
  localparam int unsigned Products = 20000;
  localparam int unsigned Corners = 6;

  int unsigned           passed;
  int unsigned           failed;

  logic                  clk;
  logic        [A_W-1:0] a;
  logic        [B_W-1:0] b;
  logic        [P_W-1:0] p;
  logic        [P_W-1:0] expected_q[Latency];

  bpdc_mul_pipe #(
      .A_W       (A_W),
      .B_W       (B_W),
      .SIGNED_A  (SIGNED_A),
      .DIGIT_W   (DIGIT_W),
      .ADD_STAGES(ADD_STAGES)
  ) u_dut (
      .clk_i(clk),
      .a_i  (a),
      .b_i  (b),
      .p_o  (p)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Independent product: a extended by its sign, b by zeros, taken modulo
  // 2^P_W, which holds the exact product.
  function automatic logic [P_W-1:0] reference(input logic [A_W-1:0] x, input logic [B_W-1:0] y);
    logic [P_W-1:0] x_wide;
    x_wide = P_W'(x);
    if (SIGNED_A && x[A_W-1]) begin
      x_wide |= ~P_W'(0) << A_W;
    end
    return x_wide * P_W'(y);
  endfunction

  function automatic logic [A_W-1:0] corner_a(input int unsigned n);
    case (n)
      0: return '0;
      1: return '1;
      2: return {1'b1, {(A_W - 1) {1'b0}}};
      3: return {1'b0, {(A_W - 1) {1'b1}}};
      4: return A_W'(1);
      default: return {A_W{1'b1}} << (A_W / 2);
    endcase
  endfunction

  function automatic logic [B_W-1:0] corner_b(input int unsigned n);
    case (n)
      0: return '0;
      1: return '1;
      2: return {1'b1, {(B_W - 1) {1'b0}}};
      3: return B_W'(1);
      4: return {B_W{1'b1}} >> (B_W / 2);
      default: return '1;
    endcase
  endfunction

  function automatic logic [A_W-1:0] random_a();
    logic [127:0] bits;
    bits = {$urandom, $urandom, $urandom, $urandom};
    return A_W'(bits);
  endfunction

  function automatic logic [B_W-1:0] random_b();
    logic [127:0] bits;
    bits = {$urandom, $urandom, $urandom, $urandom};
    return B_W'(bits);
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================

  // One product enters every cycle, and each is checked exactly Latency
  // cycles later, so a wrong latency fails as well as a wrong product.
  initial begin
    passed = 0;
    failed = 0;
    a = '0;
    b = '0;

    for (int n = 0; n < Corners * Corners + Products + Latency; n++) begin
      @(negedge clk);
      if (n >= Latency) begin
        if (p === expected_q[Latency-1]) begin
          passed++;
        end else begin
          failed++;
          $error("product %0d: got %h, expected %h", n - Latency, p, expected_q[Latency-1]);
        end
      end

      if (n < Corners * Corners) begin
        a = corner_a(n / Corners);
        b = corner_b(n % Corners);
      end else begin
        a = random_a();
        b = random_b();
      end

      @(posedge clk);
      expected_q[0] <= reference(a, b);
      for (int s = 1; s < Latency; s++) begin
        expected_q[s] <= expected_q[s-1];
      end
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "bpdc_mul_pipe_tb failed");
    end
    $finish;
  end

  initial begin
    #(100_000_000);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog expired");
  end

endmodule
