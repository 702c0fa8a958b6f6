// =============================================================================
// tb_rx_parser_probe.sv : receive parser length and padding corner cases
// =============================================================================

`timescale 1ns / 1ps

module tb_rx_parser_probe;
  import bpdc_pkg::*;

  localparam real CorePeriod = 1000.0 / 480.0;
  localparam real MacPeriod = 6.4;
  localparam longint Watchdog = 64'd200_000;

  typedef byte unsigned bytes_t[$];

  // ===========================================================================
  // Clocks, resets and the unit
  // ===========================================================================

  logic                         clk_core = 1'b0;
  logic                         clk_mac = 1'b0;
  logic                         rst_core_n = 1'b0;
  logic                         rst_mac_n = 1'b0;
  logic                         rx_tvalid = 1'b0;
  logic            [ DataW-1:0] rx_tdata = '0;
  logic            [ KeepW-1:0] rx_tkeep = '0;
  logic                         rx_tlast = 1'b0;
  logic                         rx_tuser = 1'b0;
  bpdc_tstamp_t                 mac_time = '0;
  bpdc_cfg_net_t                cfg_net;
  logic                         tp_valid;
  bpdc_tp_beat_t                tp_beat;
  bpdc_peer_t                   tp_peer;
  logic                         hrx_valid;
  bpdc_host_beat_t              hrx_beat;
  logic            [NumCnt-1:0] cnt_evt;

  initial begin
    #0.4;
    forever #(CorePeriod / 2.0) clk_core = !clk_core;
  end

  initial begin
    #1.1;
    forever #(MacPeriod / 2.0) clk_mac = !clk_mac;
  end

  always @(posedge clk_mac) mac_time.ns <= mac_time.ns + 30'd6;

  bpdc_rx_parser dut (
      .clk_mac_i   (clk_mac),
      .rst_mac_n_i (rst_mac_n),
      .clk_core_i  (clk_core),
      .rst_core_n_i(rst_core_n),
      .rx_tvalid_i (rx_tvalid),
      .rx_tdata_i  (rx_tdata),
      .rx_tkeep_i  (rx_tkeep),
      .rx_tlast_i  (rx_tlast),
      .rx_tuser_i  (rx_tuser),
      .mac_time_i  (mac_time),
      .cfg_net_i   (cfg_net),
      .tp_valid_o  (tp_valid),
      .tp_beat_o   (tp_beat),
      .tp_peer_o   (tp_peer),
      .hrx_valid_o (hrx_valid),
      .hrx_beat_o  (hrx_beat),
      .cnt_evt_o   (cnt_evt)
  );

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

  initial begin
    #(Watchdog * CorePeriod);
    $display("watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog expired");
  end

  // ===========================================================================
  // Frames
  // ===========================================================================

  localparam logic [47:0] LocalMac = 48'h02_11_22_33_44_55;
  localparam logic [47:0] PeerMac = 48'h02_AA_BB_CC_DD_01;
  localparam logic [31:0] LocalIp4 = 32'h0A_00_00_02;
  localparam logic [31:0] PeerIp4 = 32'h0A_00_07_11;
  localparam logic [127:0] LocalIp6 = 128'hFD00_0000_0000_0000_0000_0000_0000_0002;
  localparam logic [127:0] PeerIp6 = 128'hFD00_0000_0000_0000_0000_0000_0007_0011;
  localparam logic [15:0] LocalPort = 16'd20480;

  function automatic void put16(ref bytes_t b, input int at, input logic [15:0] v);
    b[at]   = v[15:8];
    b[at+1] = v[7:0];
  endfunction

  function automatic logic [15:0] ones_sum(input bytes_t b, input int from, input int len,
                                           input logic [31:0] start);
    logic [31:0] sum;
    sum = start;
    for (int i = 0; i < len; i += 2) begin
      sum += 32'({b[from+i], (i + 1 < len) ? b[from+i+1] : 8'd0});
    end
    while (sum[31:16] != 0) sum = 32'(sum[15:0]) + 32'(sum[31:16]);
    return sum[15:0];
  endfunction

  // UDP frame with payload bytes, the UDP length field given apart from the
  // bytes actually present, and the IP length fields consistent with it.
  // With csum set the UDP checksum is computed over the bytes in the frame.
  function automatic bytes_t udp_frame(input bit ipv6, input logic [15:0] dport, input int payload,
                                       input logic [15:0] udp_len, input int pad_to,
                                       input bit csum);
    bytes_t b;
    int     l3;
    int     l4;
    b = {};
    for (int i = 0; i < 6; i++) b.push_back(LocalMac[8*(5-i)+:8]);
    for (int i = 0; i < 6; i++) b.push_back(PeerMac[8*(5-i)+:8]);
    b.push_back(ipv6 ? 8'h86 : 8'h08);
    b.push_back(ipv6 ? 8'hDD : 8'h00);
    l3 = 14;
    if (!ipv6) begin
      b = {b, 8'h45, 8'h00, 8'h00, 8'h00, 8'h12, 8'h34, 8'h40, 8'h00, 8'd64, 8'd17, 8'h00, 8'h00};
      for (int i = 0; i < 4; i++) b.push_back(PeerIp4[8*(3-i)+:8]);
      for (int i = 0; i < 4; i++) b.push_back(LocalIp4[8*(3-i)+:8]);
      put16(b, l3 + 2, udp_len + 16'd20);
      put16(b, l3 + 10, ~ones_sum(b, l3, 20, 0));
      l4 = l3 + 20;
    end else begin
      b = {b, 8'h60, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'd17, 8'd64};
      put16(b, l3 + 4, udp_len);
      for (int i = 0; i < 16; i++) b.push_back(PeerIp6[8*(15-i)+:8]);
      for (int i = 0; i < 16; i++) b.push_back(LocalIp6[8*(15-i)+:8]);
      l4 = l3 + 40;
    end
    for (int i = 0; i < 8; i++) b.push_back(8'h00);
    put16(b, l4, 16'd40000);
    put16(b, l4 + 2, dport);
    put16(b, l4 + 4, udp_len);
    for (int i = 0; i < payload; i++) b.push_back(8'(8'h31 + i));
    if (csum) begin
      logic [31:0] pseudo;
      logic [15:0] sum;
      pseudo = 32'(udp_len) + 32'd17;
      pseudo = 32'(ones_sum(b, ipv6 ? l3 + 8 : l3 + 12, ipv6 ? 32 : 8, pseudo));
      sum = ~ones_sum(b, l4, 8 + payload, pseudo);
      put16(b, l4 + 6, (sum == 16'h0000) ? 16'hFFFF : sum);
    end
    while (b.size() < pad_to) b.push_back(8'hA5);
    return b;
  endfunction

  // ===========================================================================
  // MAC driver and monitors
  // ===========================================================================

  task automatic send(input bytes_t b);
    int beats;
    beats = (b.size() + 7) / 8;
    for (int k = 0; k < beats; k++) begin
      @(posedge clk_mac);
      #0.2;
      rx_tvalid = 1'b1;
      rx_tlast  = (k == beats - 1);
      rx_tuser  = 1'b0;
      rx_tdata  = '0;
      rx_tkeep  = '0;
      for (int i = 0; i < 8; i++) begin
        if (8 * k + i < b.size()) begin
          rx_tdata[8*i+:8] = b[8*k+i];
          rx_tkeep[i] = 1'b1;
        end
      end
    end
    @(posedge clk_mac);
    #0.2;
    rx_tvalid = 1'b0;
    rx_tlast  = 1'b0;
    repeat (4) @(posedge clk_mac);
  endtask

  longint cnt_seen   [NumCnt];
  int     tp_frames;
  int     tp_good;
  int     tp_words;
  int     hrx_frames;
  int     hrx_good;
  int     hrx_class;

  always @(posedge clk_core) begin
    if (rst_core_n) begin
      for (int i = 0; i < NumCnt; i++) if (cnt_evt[i] === 1'b1) cnt_seen[i]++;
      if (tp_valid) begin
        tp_words++;
        if (tp_beat.eop) begin
          tp_frames++;
          if (tp_beat.good) tp_good++;
        end
      end
      if (hrx_valid && hrx_beat.eop) begin
        hrx_frames++;
        hrx_class = int'(hrx_beat.hclass);
        if (hrx_beat.good) hrx_good++;
      end
    end
  end

  task automatic clear_seen();
    foreach (cnt_seen[i]) cnt_seen[i] = 0;
    tp_frames  = 0;
    tp_good    = 0;
    tp_words   = 0;
    hrx_frames = 0;
    hrx_good   = 0;
    hrx_class  = -1;
  endtask

  task automatic settle();
    repeat (120) @(posedge clk_core);
  endtask

  // ===========================================================================
  // Cases
  // ===========================================================================

  // A UDP length of 2^15 or more never fits a frame, so the frame is
  // malformed whatever the low bits of the length say
  task automatic case_udp_length_beyond_frame(input bit ipv6);
    bytes_t b;
    string  name;
    name = ipv6 ? "IPv6" : "IPv4";
    clear_seen();
    b = udp_frame(ipv6, LocalPort, 64, 16'(32768 + 8 + 64), 0, 1'b0);
    send(b);
    settle();
    check(cnt_seen[CNT_RX_FRAMES] == 1, $sformatf("%s long UDP length: frame counted", name));
    check(cnt_seen[CNT_RX_MALFORMED] == 1, $sformatf(
          "%s UDP length 32840 in a %0d-byte frame counts CNT_RX_MALFORMED (got %0d)",
          name,
          b.size(),
          cnt_seen[CNT_RX_MALFORMED]
          ));
    check(tp_good == 0, $sformatf(
          "%s UDP length 32840 in a %0d-byte frame delivered good", name, b.size()));
  endtask

  // The same with a length that ends one byte past the frame
  task automatic case_udp_length_one_past(input bit ipv6);
    bytes_t b;
    clear_seen();
    b = udp_frame(ipv6, LocalPort, 64, 16'(8 + 64 + 1), 0, 1'b0);
    send(b);
    settle();
    check(cnt_seen[CNT_RX_MALFORMED] == 1 && tp_good == 0, $sformatf(
          "UDP length one byte past the frame (ipv6 %0d) is malformed", ipv6));
  endtask

  // PTP over UDP with no payload, padded with nonzero bytes that the UDP
  // length excludes from the checksum
  task automatic case_ptp_padding(input bit ipv6);
    bytes_t b;
    clear_seen();
    b = udp_frame(ipv6, 16'd319, 0, 16'd8, (ipv6 ? 72 : 60), 1'b1);
    send(b);
    settle();
    check(hrx_frames == 1 && hrx_good == 1 && hrx_class == int'(HCLASS_PTP), $sformatf(
          "padded empty PTP over UDP (ipv6 %0d) delivered good", ipv6));
    check(
        cnt_seen[CNT_RX_UDP_CSUM] == 0 && cnt_seen[CNT_RX_MALFORMED] == 0
          && cnt_seen[CNT_RX_PTP] == 1,
        $sformatf("padded empty PTP (ipv6 %0d) counters", ipv6));
  endtask

  // A good transport frame between the probes, so a stuck state shows
  task automatic case_good_transport(input bit ipv6);
    bytes_t b;
    clear_seen();
    b = udp_frame(ipv6, LocalPort, 48, 16'd56, 0, 1'b1);
    send(b);
    settle();
    check(tp_frames == 1 && tp_good == 1 && tp_words == 6, $sformatf(
          "good 48-byte transport payload (ipv6 %0d)", ipv6));
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    cfg_net      = '0;
    cfg_net.mac  = LocalMac;
    cfg_net.ip4  = LocalIp4;
    cfg_net.ip6  = LocalIp6;
    cfg_net.port = LocalPort;
    clear_seen();
    repeat (4) @(posedge clk_mac);
    rst_mac_n  = 1'b1;
    rst_core_n = 1'b1;
    repeat (40) @(posedge clk_mac);

    for (int v = 0; v < 2; v++) begin
      case_good_transport(v[0]);
      case_udp_length_beyond_frame(v[0]);
      case_good_transport(v[0]);
      case_udp_length_one_past(v[0]);
      case_ptp_padding(v[0]);
      case_good_transport(v[0]);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "probe failed");
    $finish;
  end

endmodule
