// =============================================================================
// bpdc_secded_tb.sv : SECDED encoder and decoder testbench
// =============================================================================

module bpdc_secded_tb;
  import bpdc_pkg::*;

  localparam int unsigned Words = 400;
  localparam int unsigned PairsEach = 64;
  localparam int unsigned FullPairs = 4;

  int unsigned             passed;
  int unsigned             failed;

  logic        [DataW-1:0] data;
  logic        [CodeW-1:0] code;
  logic        [CodeW-1:0] received;
  logic        [DataW-1:0] decoded;
  logic                    single;
  logic                    double;

  bpdc_secded_enc u_enc (
      .data_i(data),
      .code_o(code)
  );

  bpdc_secded_dec u_dec (
      .code_i  (received),
      .data_o  (decoded),
      .single_o(single),
      .double_o(double)
  );

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  // Decode one received word and check the outcome
  task automatic expect_decode(input logic [CodeW-1:0] word, input int flipped, input string what);
    received = word;
    #1;
    case (flipped)
      0: check(decoded === data && !single && !double, {what, ": clean word"});
      1: check(decoded === data && single && !double, {what, ": single error"});
      default: check(!single && double, {what, ": double error"});
    endcase
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  logic        [EccW-1:0] columns[DataW];
  int unsigned            first;
  int unsigned            second;

  initial begin
    passed = 0;
    failed = 0;

    // Column rules: odd weight of at least three, all distinct
    for (int d = 0; d < DataW; d++) begin
      data = '0;
      data[d] = 1'b1;
      #1;
      columns[d] = code[CodeW-1:DataW];
      check($countones(columns[d]) >= 3 && $countones(columns[d]) % 2 == 1, $sformatf(
            "column %0d has weight %0d", d, $countones(columns[d])));
      for (int e = 0; e < d; e++) begin
        check(columns[e] != columns[d], $sformatf("columns %0d and %0d equal", e, d));
      end
    end

    // Random words, every single flip and a set of double flips
    for (int w = 0; w < Words; w++) begin
      data = {$urandom, $urandom};
      if (w == 0) data = '0;
      if (w == 1) data = '1;
      #1;
      expect_decode(code, 0, $sformatf("word %0d", w));
      for (int b = 0; b < CodeW; b++) begin
        expect_decode(code ^ (CodeW'(1) << b), 1, $sformatf("word %0d bit %0d", w, b));
      end
      if (w < FullPairs) begin
        for (int a = 0; a < CodeW; a++) begin
          for (int b = a + 1; b < CodeW; b++) begin
            expect_decode(code ^ (CodeW'(1) << a) ^ (CodeW'(1) << b), 2, $sformatf(
                          "word %0d bits %0d %0d", w, a, b));
          end
        end
      end else begin
        for (int n = 0; n < PairsEach; n++) begin
          first  = $urandom_range(0, CodeW - 1);
          second = (first + $urandom_range(1, CodeW - 1)) % CodeW;
          expect_decode(code ^ (CodeW'(1) << first) ^ (CodeW'(1) << second), 2, $sformatf(
                        "word %0d bits %0d %0d", w, first, second));
        end
      end
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "bpdc_secded_tb failed");
    end
    $finish;
  end

  initial begin
    #(100_000_000);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog expired");
  end

endmodule
