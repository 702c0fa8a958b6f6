// =============================================================================
// bpdc_timer_wheel_sva.sv : slot close order, bound for simulation
// =============================================================================

module bpdc_timer_wheel_sva
  import bpdc_pkg::*;
(
    input logic        clk_i,
    input logic        rst_n_i,
    input logic        align_en_i,
    input logic        close_valid_o,
    input logic        close_ready_i,
    input bpdc_close_t close_o
);

  logic [1:0]               seen_q;
  logic [1:0][SecW+NsW-1:0] last_q;
  logic                     taken;
  logic [SecW+NsW-1:0]      slot_time;

  assign taken     = close_valid_o && close_ready_i;
  assign slot_time = {SecW'(close_o.slot.sec), close_o.slot.ns};

  // The trackers restart when alignment is switched off, and so does the order
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      seen_q <= '0;
    end else if (!align_en_i) begin
      seen_q <= '0;
    end else if (taken) begin
      seen_q[close_o.settled] <= 1'b1;
      last_q[close_o.settled] <= slot_time;
    end
  end

  a_close_order :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   !(taken && seen_q[close_o.settled]) || slot_time > last_q[close_o.settled])
  else $error("%m: a_close_order");

endmodule

bind bpdc_timer_wheel bpdc_timer_wheel_sva u_close_order_sva (
    .clk_i        (clk_i),
    .rst_n_i      (rst_n_i),
    .align_en_i   (cfg_glb_i.align_en),
    .close_valid_o(close_valid_o),
    .close_ready_i(close_ready_i),
    .close_o      (close_o)
);
