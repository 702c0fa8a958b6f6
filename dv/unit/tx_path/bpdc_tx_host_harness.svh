// =============================================================================
// bpdc_tx_host_harness.svh : host frames and MAC port hold check
// =============================================================================

// The including testbench declares bytes_t, the counters failed and phase,
// and the unit's nets rst_mac_n, clk_mac and tx_t*.

  // ===========================================================================
  // Host frames
  // ===========================================================================

  // Broadcast frame of the local experimental type, numbered in bytes 14, 15
  function automatic bytes_t host_frame(input int id, input int length);
    bytes_t frame;
    for (int i = 0; i < 6; i++) frame.push_back(8'hFF);
    for (int i = 0; i < 6; i++) frame.push_back(8'h02 + 8'(i));
    frame.push_back(8'h88);
    frame.push_back(8'hB5);
    frame.push_back(8'(id >> 8));
    frame.push_back(8'(id));
    while (frame.size() < length) frame.push_back(8'(frame.size() * 13 + id));
    return frame;
  endfunction

  // Beat of a host frame in the MAC's lane order
  function automatic bpdc_host_tx_beat_t host_beat(input bytes_t frame, input int beat,
                                                   input bpdc_hclass_e hclass);
    bpdc_host_tx_beat_t word;
    int beats = (frame.size() + 7) / 8;
    word        = '0;
    word.hclass = hclass;
    word.length = HostLenW'(frame.size());
    word.last   = (beat == beats - 1);
    for (int b = 0; b < KeepW; b++) begin
      if (8 * beat + b < frame.size()) begin
        word.data[8*b+:8] = frame[8*beat+b];
        word.keep[b]      = 1'b1;
      end
    end
    return word;
  endfunction

  // ===========================================================================
  // MAC port hold check
  // ===========================================================================

  bit                     port_stall = 1'b0;
  logic [DataW+KeepW+1:0] port_beat;

  always @(posedge clk_mac) begin
    if (!rst_mac_n) begin
      port_stall = 1'b0;
    end else begin
      if (port_stall && (!tx_tvalid || {tx_tdata, tx_tkeep, tx_tlast, tx_tuser} != port_beat)) begin
        failed++;
        $error("FAIL %s: beat withdrawn or changed under backpressure", phase);
      end
      port_stall = tx_tvalid && !tx_tready;
      port_beat  = {tx_tdata, tx_tkeep, tx_tlast, tx_tuser};
    end
  end
