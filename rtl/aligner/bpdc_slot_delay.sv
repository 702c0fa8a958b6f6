// =============================================================================
// bpdc_slot_delay.sv : fixed delay line for datapath fields
// =============================================================================

module bpdc_slot_delay #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned CYCLES = 1
) (
    input  logic             clk_i,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  if (CYCLES == 0) begin : g_wire
    assign q_o = d_i;
  end else begin : g_flops
    logic [WIDTH-1:0] line_q[CYCLES];

    always_ff @(posedge clk_i) begin
      line_q[0] <= d_i;
      for (int i = 1; i < CYCLES; i++) begin
        line_q[i] <= line_q[i-1];
      end
    end

    assign q_o = line_q[CYCLES-1];
  end

endmodule
