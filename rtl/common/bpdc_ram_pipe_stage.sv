// =============================================================================
// bpdc_ram_pipe_stage.sv : optional register without load enable
// =============================================================================

module bpdc_ram_pipe_stage #(
    parameter int unsigned WIDTH    = 64,
    parameter bit          REGISTER = 1'b1
) (
    input  logic             clk_i,
    input  logic [WIDTH-1:0] data_i,
    output logic [WIDTH-1:0] data_o
);

  // Used only where data_i holds between reads, so the register needs no
  // load enable, which would reach across the array.
  if (REGISTER) begin : g_stage
    logic [WIDTH-1:0] data_q;

    always_ff @(posedge clk_i) begin
      data_q <= data_i;
    end

    assign data_o = data_q;
  end else begin : g_direct
    assign data_o = data_i;
  end

endmodule
