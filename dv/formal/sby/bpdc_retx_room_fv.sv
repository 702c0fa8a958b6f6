// =============================================================================
// bpdc_retx_room_fv.sv : settled grant room proof wrapper, retransmit buffer
// =============================================================================

module bpdc_retx_room_fv
  import bpdc_pkg::*;
#(
    parameter int unsigned RETX_BYTES   = 65536,
    parameter int unsigned TX_ENTRIES   = 128,
    parameter int unsigned READ_LATENCY = 4
) (
    input logic                         clk_i,
    input logic                         rst_n_i,
    input logic                         grant_i,
    input logic                         active_i,
    input logic       [           15:0] send_window_i,
    input logic       [TimerDelayW-1:0] retx_timeout_i,
    input logic       [            7:0] giveup_i,
    input logic       [           31:0] epoch_i,
    input logic                         epoch_wr_i,
    input logic                         app_valid_i,
    input logic       [           10:0] app_word_i,
    input logic                         done_valid_i,
    input logic       [           13:0] done_bytes_i,
    input logic                         done_cancel_i,
    input logic                         ctl_valid_i,
    input bpdc_thdr_t                   ctl_hdr_i,
    input logic                         arm_ready_i,
    input logic                         exp_i,
    input logic       [            1:0] take_i,
    input logic                         rd_ready_i
);

  localparam int unsigned MaxFrameBytes = 9016;
  localparam int unsigned MaxFrameWords = 1127;

  // ===========================================================================
  // Grant rule of the transport
  // ===========================================================================

  logic room;
  logic busy;
  logic alloc;
  logic skip;

  assign alloc = grant_i && room;
  assign skip  = grant_i && !room;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                         ctl_drop;
  logic                         arm_valid;
  logic                         arm_cancel;
  logic [TimerDelayW-1:0]       arm_delay;
  logic [            1:0]       offer_valid;
  logic [            1:0][13:0] offer_bytes;
  logic                         rd_active;
  logic                         rd_valid;
  logic [      DataW-1:0]       rd_data;
  logic [      KeepW-1:0]       rd_keep;
  logic                         rd_last;
  logic                         rd_cut;
  logic                         abandon;
  logic                         giveup;
  logic                         cut;

  bpdc_tx_retx #(
      .RETX_BYTES  (RETX_BYTES),
      .TX_ENTRIES  (TX_ENTRIES),
      .READ_LATENCY(READ_LATENCY)
  ) u_retx (
      .clk_i         (clk_i),
      .rst_n_i       (rst_n_i),
      .active_i      (active_i),
      .send_window_i (send_window_i),
      .retx_timeout_i(retx_timeout_i),
      .giveup_i      (giveup_i),
      .epoch_i       (epoch_i),
      .epoch_wr_i    (epoch_wr_i),
      .room_o        (room),
      .busy_o        (busy),
      .alloc_i       (alloc),
      .skip_i        (skip),
      .app_valid_i   (app_valid_i),
      .app_word_i    (app_word_i),
      .app_data_i    ('0),
      .done_valid_i  (done_valid_i),
      .done_bytes_i  (done_bytes_i),
      .done_cancel_i (done_cancel_i),
      .ctl_valid_i   (ctl_valid_i),
      .ctl_hdr_i     (ctl_hdr_i),
      .ctl_drop_o    (ctl_drop),
      .arm_valid_o   (arm_valid),
      .arm_cancel_o  (arm_cancel),
      .arm_delay_o   (arm_delay),
      .arm_ready_i   (arm_ready_i),
      .exp_i         (exp_i),
      .offer_valid_o (offer_valid),
      .offer_bytes_o (offer_bytes),
      .take_i        (take_i),
      .rd_active_o   (rd_active),
      .rd_valid_o    (rd_valid),
      .rd_data_o     (rd_data),
      .rd_keep_o     (rd_keep),
      .rd_last_o     (rd_last),
      .rd_cut_o      (rd_cut),
      .rd_ready_i    (rd_ready_i && rd_active),
      .abandon_o     (abandon),
      .giveup_o      (giveup),
      .cut_o         (cut)
  );

  // ===========================================================================
  // Assumptions
  // ===========================================================================

  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;

  // The transport grants only to an idle buffer and never with an epoch write.
  // The frame builder writes and commits only the entry being filled.
  always_comb begin
    assume (rst_n_i == !init_q);
    assume (send_window_i != '0);
    if (grant_i) begin
      assume (!busy && !epoch_wr_i);
    end
    if (app_valid_i || done_valid_i) begin
      assume (u_retx.filling_q);
    end
    if (app_valid_i) begin
      assume (32'(app_word_i) < MaxFrameWords);
    end
    if (done_valid_i && !done_cancel_i) begin
      assume (done_bytes_i != '0);
      assume (32'(done_bytes_i) <= MaxFrameBytes);
    end
    assume ((take_i & ~offer_valid) == 2'b00);
    assume (take_i != 2'b11);
    if (ctl_valid_i) begin
      assume (ctl_hdr_i.ptype inside {PTYPE_ACK, PTYPE_NAK});
    end
  end

  // Configuration and the epoch change only with their writes
  logic [           31:0] epoch_q;
  logic [           15:0] window_q;
  logic [TimerDelayW-1:0] timeout_q;
  logic [            7:0] giveup_q;

  always_ff @(posedge clk_i) begin
    epoch_q   <= epoch_i;
    window_q  <= send_window_i;
    timeout_q <= retx_timeout_i;
    giveup_q  <= giveup_i;
    if (!init_q) begin
      if (!epoch_wr_i) assume (epoch_i == epoch_q);
      assume (send_window_i == window_q);
      assume (retx_timeout_i == timeout_q);
      assume (giveup_i == giveup_q);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Pointer order, proved alongside as helpers of the induction
  logic [31:0] used;
  logic [31:0] in_flight;
  logic [31:0] dropped;

  assign used      = u_retx.head_q - u_retx.tail_q;
  assign in_flight = u_retx.send_q - u_retx.tail_q;
  assign dropped   = u_retx.drop - u_retx.tail_q;

  always_comb begin
    if (rst_n_i) begin
      a_head_next : assert (u_retx.head_next_q == u_retx.head_q + 32'd1);
      a_head_last : assert (u_retx.head_last_q == u_retx.head_q - 32'd1);
      a_used : assert (used <= TX_ENTRIES);
      a_in_flight : assert (in_flight <= used);
      a_dropped : assert ((dropped <= used) || (u_retx.u_walk.gap_q <= 32'd2));
      a_gap : assert (u_retx.u_walk.gap_q == u_retx.tail_q - u_retx.drop);
      a_filling_head : assert (!u_retx.filling_q || used != '0);
      a_grant_room : assert (!grant_i || room);
      c_grant : cover (alloc);
    end
  end

endmodule
