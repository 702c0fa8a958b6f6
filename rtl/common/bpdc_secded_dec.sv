// =============================================================================
// bpdc_secded_dec.sv : Hsiao (72,64) SECDED decoder
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_secded_dec
  import bpdc_pkg::*;
(
    input  logic [CodeW-1:0] code_i,
    output logic [DataW-1:0] data_o,
    output logic             single_o,
    output logic             double_o
);

  // ===========================================================================
  // Check matrix
  // ===========================================================================

  // Same column order as bpdc_secded_enc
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
  // Syndrome
  // ===========================================================================

  logic [DataW-1:0] data_in;
  logic [ EccW-1:0] check_in;
  logic [ EccW-1:0] syndrome;
  logic [DataW-1:0] flip;
  logic             check_bit_hit;

  assign data_in  = code_i[DataW-1:0];
  assign check_in = code_i[CodeW-1:DataW];

  always_comb begin
    syndrome = check_in;
    for (int d = 0; d < DataW; d++) begin
      if (data_in[d]) begin
        syndrome = syndrome ^ Columns[d];
      end
    end
  end

  // ===========================================================================
  // Correction
  // ===========================================================================

  always_comb begin
    for (int d = 0; d < DataW; d++) begin
      flip[d] = (syndrome == Columns[d]);
    end
  end

  assign check_bit_hit = $onehot(syndrome);
  assign data_o        = data_in ^ flip;

  // An odd syndrome that matches no column comes from three or more flipped
  // bits and is reported as uncorrectable.
  assign single_o      = (|flip) || check_bit_hit;
  assign double_o      = (syndrome != '0) && !single_o;

endmodule
