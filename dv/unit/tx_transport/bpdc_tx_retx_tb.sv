// =============================================================================
// bpdc_tx_retx_tb.sv : retransmit buffer, freed entries and epoch acks
// =============================================================================

`timescale 1ns / 1ps

module bpdc_tx_retx_tb
  import bpdc_pkg::*;
#(
    parameter int unsigned READ_LATENCY = 1
);

  localparam int unsigned Entries = 128;
  localparam int unsigned RingBytes = 65536;
  localparam int unsigned WatchdogCycles = 200_000;
  localparam logic [13:0] OldBytes = 14'd64;
  localparam logic [13:0] NewBytes = 14'd72;
  localparam logic [13:0] FlushBytes = 14'd128;

  // ===========================================================================
  // Clock, reset and the unit
  // ===========================================================================

  logic                   clk = 1'b0;
  logic                   rst_n;
  logic [            7:0] giveup;
  logic [           31:0] epoch;
  logic                   epoch_wr;
  logic                   room;
  logic                   busy;
  logic                   alloc;
  logic                   app_valid;
  logic [           10:0] app_word;
  logic                   done_valid;
  logic [           13:0] done_bytes;
  logic                   ctl_valid;
  bpdc_thdr_t             ctl_hdr;
  logic                   ctl_drop;
  logic                   arm_valid;
  logic                   arm_cancel;
  logic [TimerDelayW-1:0] arm_delay;
  logic                   exp;
  logic [            1:0] offer_valid;
  logic [1:0][      13:0] offer_bytes;
  logic [            1:0] take;
  logic                   rd_active;
  logic                   rd_valid;
  logic [      DataW-1:0] rd_data;
  logic [      KeepW-1:0] rd_keep;
  logic                   rd_last;
  logic                   rd_cut;
  logic                   cut;
  logic                   abandon;
  logic                   giveup_evt;

  always #1.0415 clk = !clk;

  bpdc_tx_retx #(
      .RETX_BYTES  (RingBytes),
      .TX_ENTRIES  (Entries),
      .READ_LATENCY(READ_LATENCY)
  ) u_dut (
      .clk_i         (clk),
      .rst_n_i       (rst_n),
      .active_i      (1'b1),
      .send_window_i (16'(Entries)),
      .retx_timeout_i(TimerDelayW'(100)),
      .giveup_i      (giveup),
      .epoch_i       (epoch),
      .epoch_wr_i    (epoch_wr),
      .room_o        (room),
      .busy_o        (busy),
      .alloc_i       (alloc),
      .skip_i        (1'b0),
      .app_valid_i   (app_valid),
      .app_word_i    (app_word),
      .app_data_i    ({53'd0, app_word}),
      .done_valid_i  (done_valid),
      .done_bytes_i  (done_bytes),
      .done_cancel_i (1'b0),
      .ctl_valid_i   (ctl_valid),
      .ctl_hdr_i     (ctl_hdr),
      .ctl_drop_o    (ctl_drop),
      .arm_valid_o   (arm_valid),
      .arm_cancel_o  (arm_cancel),
      .arm_delay_o   (arm_delay),
      .arm_ready_i   (1'b1),
      .exp_i         (exp),
      .offer_valid_o (offer_valid),
      .offer_bytes_o (offer_bytes),
      .take_i        (take),
      .rd_active_o   (rd_active),
      .rd_valid_o    (rd_valid),
      .rd_data_o     (rd_data),
      .rd_keep_o     (rd_keep),
      .rd_last_o     (rd_last),
      .rd_cut_o      (rd_cut),
      .rd_ready_i    (1'b1),
      .abandon_o     (abandon),
      .giveup_o      (giveup_evt),
      .cut_o         (cut)
  );

  // ===========================================================================
  // Checks and tasks
  // ===========================================================================

  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("FAIL %s", what);
    end
  endtask

  task automatic tick();
    @(posedge clk);
    #0.1;
  endtask

  task automatic add_entry(input logic [13:0] bytes);
    int waited = 0;
    while (!(room && !busy)) begin
      tick();
      waited++;
      if (waited > 5000) $fatal(1, "%0d passed, %0d failed: no room", passed, failed + 1);
    end
    alloc = 1'b1;
    tick();
    alloc = 1'b0;
    for (int w = 0; w < (int'(bytes) + 7) / 8; w++) begin
      app_valid = 1'b1;
      app_word  = 11'(w);
      tick();
    end
    app_valid  = 1'b0;
    done_valid = 1'b1;
    done_bytes = bytes;
    tick();
    done_valid = 1'b0;
  endtask

  // First send of the entry at send, then wait for its read to end
  task automatic first_send();
    int waited = 0;
    while (!offer_valid[1]) begin
      tick();
      waited++;
      if (waited > 200) $fatal(1, "%0d passed, %0d failed: no first send", passed, failed + 1);
    end
    take = 2'b10;
    tick();
    take = 2'b00;
    repeat (2) tick();
    while (rd_active) tick();
  endtask

  task automatic expire();
    while (arm_valid) tick();
    exp = 1'b1;
    tick();
    exp = 1'b0;
    tick();
  endtask

  task automatic send_ack(input logic [31:0] ack_epoch, input logic [31:0] ack_high);
    ctl_hdr           = '0;
    ctl_hdr.ptype     = PTYPE_ACK;
    ctl_hdr.ack_epoch = ack_epoch;
    ctl_hdr.ack_high  = ack_high;
    ctl_valid         = 1'b1;
    tick();
    ctl_valid = 1'b0;
    repeat (40) tick();
  endtask

  task automatic reset_unit();
    rst_n = 1'b0;
    repeat (3) tick();
    rst_n = 1'b1;
    repeat (3) tick();
  endtask

  // ===========================================================================
  // Cases
  // ===========================================================================

  // A resend candidate is loaded for entry 0 and not taken, entry 0 is
  // given up, and its slot is reused by entry 128 after 127 more entries.
  // The first resend offer of slot 0 must carry entry 128's length.
  task automatic case_freed_resend();
    logic [13:0] first_bytes;
    int          cycles;

    giveup = 8'd1;
    add_entry(OldBytes);
    first_send();
    expire();
    repeat (6) tick();
    check(!offer_valid[0] || offer_bytes[0] == OldBytes, "resend offer of entry 0");
    expire();
    repeat (6) tick();
    check(!u_dut.live_q[0], "entry 0 given up");

    giveup = 8'd0;
    for (int k = 1; k < Entries; k++) begin
      add_entry(NewBytes);
      first_send();
      expire();
      repeat (4) tick();
    end
    add_entry(NewBytes);
    first_send();
    repeat (30) tick();
    check(u_dut.live_q[0] && u_dut.head_q == 32'(Entries + 1), "slot 0 holds entry 128");

    giveup = 8'd8;
    while (arm_valid) tick();
    exp         = 1'b1;
    first_bytes = '0;
    cycles      = 0;
    tick();
    exp = 1'b0;
    while (first_bytes == '0 && cycles < 20) begin
      if (offer_valid[0]) first_bytes = offer_bytes[0];
      tick();
      cycles++;
    end
    check(first_bytes == NewBytes, $sformatf("first resend offer of slot 0 has %0d bytes", first_bytes));
  endtask

  // Entry 0 belongs to epoch 5. After a write of epoch 6, an ack of epoch 6
  // for sequence 2^32 - 1 names no entry and must leave entry 0 live, and an
  // ack of epoch 5 for sequence 0 frees it.
  task automatic case_epoch_ack();
    giveup = 8'd8;
    epoch  = 32'd5;
    add_entry(OldBytes);
    first_send();
    epoch    = 32'd6;
    epoch_wr = 1'b1;
    tick();
    epoch_wr = 1'b0;
    repeat (4) tick();
    send_ack(32'd6, 32'hFFFF_FFFF);
    check(u_dut.live_q[0], "old-epoch entry live after an ack of the new epoch");
    send_ack(32'd5, 32'd0);
    check(!u_dut.live_q[0], "old-epoch entry freed by its own ack");
  endtask

  // Entry 0 is filled with two epoch writes, the second lead cycles before
  // the commit, so the walk forces entry 0 out near the end of its fill or
  // while its header words flush. The walk's next read is of slot 1, which
  // still holds the first ring word of an entry 1 from before the reset, set
  // up by the caller to equal the ring head after entry 0. Entry 0 holds 4 of
  // the 2,048 ring words, so room must be known and high from the second
  // cycle after the commit, busy or not. The entry must be freed by one
  // abandon, and the emptied buffer must offer room again.
  task automatic case_abandon_flushing(input int lead);
    int abandons;
    bit room_known;
    int room_low;
    int waited;

    epoch = 32'd5;
    while (!(room && !busy)) tick();
    alloc = 1'b1;
    tick();
    alloc = 1'b0;

    abandons   = 0;
    room_known = 1'b1;
    room_low   = 0;
    for (int w = 0; w < int'(FlushBytes) / 8; w++) begin
      app_valid = 1'b1;
      app_word  = 11'(w);
      epoch_wr  = (w == 0) || (w == int'(FlushBytes) / 8 - lead);
      if (epoch_wr) epoch = epoch + 32'd1;
      tick();
      if (abandon) abandons++;
      if ($isunknown(room)) room_known = 1'b0;
    end
    app_valid  = 1'b0;
    epoch_wr   = 1'b0;
    done_valid = 1'b1;
    done_bytes = FlushBytes;
    tick();
    done_valid = 1'b0;

    waited = 0;
    while (waited < 60) begin
      if (abandon) abandons++;
      if ($isunknown(room)) room_known = 1'b0;
      if (waited >= 1 && room !== 1'b1) room_low++;
      tick();
      waited++;
    end
    while (busy && waited < 2000) begin
      tick();
      waited++;
    end

    check(room_known, $sformatf("room known with the second epoch write %0d cycles ahead", lead));
    check(room_low == 0, $sformatf("room high after the commit (%0d cycles low)", room_low));
    check(abandons == 1 && !u_dut.live_q[0], $sformatf("entry 0 abandoned once (%0d)", abandons));
    check(!busy && room && (u_dut.head_q == u_dut.tail_q), "buffer empty with room");
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    rst_n      = 1'b0;
    giveup     = 8'd1;
    epoch      = 32'd5;
    epoch_wr   = 1'b0;
    alloc      = 1'b0;
    app_valid  = 1'b0;
    app_word   = '0;
    done_valid = 1'b0;
    done_bytes = '0;
    ctl_valid  = 1'b0;
    ctl_hdr    = '0;
    exp        = 1'b0;
    take       = 2'b00;

    reset_unit();
    case_freed_resend();
    reset_unit();
    case_epoch_ack();
    // Entry 1's first ring word stays in slot 1 across the resets below
    reset_unit();
    add_entry(FlushBytes);
    add_entry(FlushBytes);
    for (int lead = 1; lead <= 8; lead++) begin
      reset_unit();
      case_abandon_flushing(lead);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "bpdc_tx_retx_tb failed");
    end
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "%0d passed, %0d failed: watchdog", passed, failed + 1);
  end

endmodule
