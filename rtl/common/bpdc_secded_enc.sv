// =============================================================================
// bpdc_secded_enc.sv : Hsiao (72,64) SECDED encoder
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_secded_enc
  import bpdc_pkg::*;
(
    input  logic [DataW-1:0] data_i,
    output logic [CodeW-1:0] code_o
);

  // ===========================================================================
  // Check matrix
  // ===========================================================================

  // Data column d is the d-th 8-bit value of odd weight, taking the 56 of
  // weight three first and then the first eight of weight five. Every column
  // is distinct and odd, which is what the decoder relies on.
  function automatic logic [DataW-1:0][EccW-1:0] hsiao_columns();
    logic        [DataW-1:0][EccW-1:0] columns;
    int unsigned                       next;
    next = 0;
    for (int weight = 3; weight <= 5; weight += 2) begin
      for (int value = 0; value < 256; value++) begin
        if ($countones(value) == weight && next < DataW) begin
          columns[next] = EccW'(value);
          next++;
        end
      end
    end
    return columns;
  endfunction

  localparam logic [DataW-1:0][EccW-1:0] Columns = hsiao_columns();

  // ===========================================================================
  // Check bits
  // ===========================================================================

  logic [EccW-1:0] check;

  always_comb begin
    check = '0;
    for (int d = 0; d < DataW; d++) begin
      if (data_i[d]) begin
        check = check ^ Columns[d];
      end
    end
  end

  assign code_o = {check, data_i};

endmodule
