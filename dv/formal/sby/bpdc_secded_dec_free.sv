// =============================================================================
// bpdc_secded_dec_free.sv : SECDED decoder with free outputs for proofs
// =============================================================================

// Stands in for bpdc_secded_dec in proofs that do not depend on what a word
// decodes to. Every output may take any value in every cycle, so a property
// proved with it holds for the real decoder.
module bpdc_secded_dec
  import bpdc_pkg::*;
(
    // The code is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [CodeW-1:0] code_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [DataW-1:0] data_o,
    output logic             single_o,
    output logic             double_o
);

  (* anyseq *) logic [DataW-1:0] free_data;
  (* anyseq *) logic             free_single;
  (* anyseq *) logic             free_double;

  assign data_o   = free_data;
  assign single_o = free_single;
  assign double_o = free_double;

endmodule
