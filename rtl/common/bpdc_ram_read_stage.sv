// =============================================================================
// bpdc_ram_read_stage.sv : registered read stages after a RAM array
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_ram_read_stage #(
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned STAGES = 1
) (
    input  logic             clk_i,
    input  logic             rst_n_i,
    input  logic             read_i,
    input  logic [WIDTH-1:0] rdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  // Index 0 is the array itself, with read_i one cycle ahead of its data.
  // Every stage loads only when a read reaches it, so rdata_o keeps the last
  // word read as the array does.
  logic             valid[STAGES+1];
  logic [WIDTH-1:0] word [STAGES+1];

  assign valid[0] = read_i;
  assign word[0]  = rdata_i;

  for (genvar s = 1; s <= STAGES; s++) begin : g_stage
    logic             valid_q;
    logic [WIDTH-1:0] word_q;

    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= valid[s-1];
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_q) begin
        word_q <= word[s-1];
      end
    end

    assign valid[s] = valid_q;
    assign word[s]  = word_q;
  end

  assign rdata_o = word[STAGES];

  // ===========================================================================
  // Checks
  // ===========================================================================

  if (STAGES < 1 || STAGES > 2) begin : g_bad_stages
    $error("STAGES out of range");
  end

  `BPDC_ASSERT_KNOWN(a_read_known, read_i, clk_i, rst_n_i)

endmodule
