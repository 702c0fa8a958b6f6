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
    input bpdc_close_t close_o,
    // Trackers
    input logic        rt_ready,
    input bpdc_slot_t  rt_slot,
    input logic        st_ready,
    input bpdc_slot_t  st_slot
);

  // Slot seconds are compared as serial numbers, because the slot carries
  // only the low 32 bits of the PHC seconds
  logic       [1:0] seen_q;
  bpdc_slot_t [1:0] last_q;
  logic             taken;

  assign taken = close_valid_o && close_ready_i;

  // The trackers restart when alignment is switched off, and so does the order
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      seen_q <= '0;
    end else if (!align_en_i) begin
      seen_q <= '0;
    end else if (taken) begin
      seen_q[close_o.settled] <= 1'b1;
      last_q[close_o.settled] <= close_o.slot;
    end
  end

  a_close_order :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   !(taken && seen_q[close_o.settled]) || bpdc_slot_later(
                   close_o.slot.sec, close_o.slot.ns, last_q[close_o.settled].sec,
                   last_q[close_o.settled].ns))
  else $error("%m: a_close_order");

  // ===========================================================================
  // Invariants of the induction proof
  // ===========================================================================

  // An offered close is the slot its tracker holds, and a ready tracker
  // holds a slot after the last one its kind closed
  logic       [1:0] ready;
  bpdc_slot_t [1:0] held;

  assign ready = {st_ready, rt_ready};
  assign held  = {st_slot, rt_slot};

  a_offered_held :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   !close_valid_o || (ready[close_o.settled]
                   && held[close_o.settled].sec == close_o.slot.sec
                   && held[close_o.settled].ns == close_o.slot.ns))
  else $error("%m: a_offered_held");

  a_rt_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   !(align_en_i && seen_q[0] && rt_ready) || bpdc_slot_later(
                   held[0].sec, held[0].ns, last_q[0].sec, last_q[0].ns))
  else $error("%m: a_rt_ahead");

  a_st_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   !(align_en_i && seen_q[1] && st_ready) || bpdc_slot_later(
                   held[1].sec, held[1].ns, last_q[1].sec, last_q[1].ns))
  else $error("%m: a_st_ahead");

endmodule

bind bpdc_timer_wheel bpdc_timer_wheel_sva u_close_order_sva (
    .clk_i        (clk_i),
    .rst_n_i      (rst_n_i),
    .align_en_i   (cfg_glb_i.align_en),
    .close_valid_o(close_valid_o),
    .close_ready_i(close_ready_i),
    .close_o      (close_o),
    .rt_ready     (rt_ready),
    .rt_slot      (rt_slot),
    .st_ready     (st_ready),
    .st_slot      (st_slot)
);
