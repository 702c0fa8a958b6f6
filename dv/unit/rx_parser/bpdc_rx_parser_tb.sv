// =============================================================================
// bpdc_rx_parser_tb.sv : unit testbench of the receive parser
// =============================================================================

`timescale 1ns / 1ps

module bpdc_rx_parser_tb;
  import bpdc_pkg::*;

  localparam real CorePeriod = 1000.0 / 480.0;
  localparam longint Watchdog = 64'd3_000_000;

  typedef byte unsigned bytes_t[$];

  typedef enum int {
    EXP_DROP,
    EXP_HOST,
    EXP_PTP,
    EXP_TRANSPORT
  } exp_class_e;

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

  // +mac_period_ps=N runs the MAC clock at another period, to load the core
  // side with up to one beat per core cycle
  real mac_period = 6.4;

  initial begin
    int period_ps;
    if ($value$plusargs("mac_period_ps=%d", period_ps)) mac_period = real'(period_ps) / 1000.0;
    #1.1;
    forever #(mac_period / 2.0) clk_mac = !clk_mac;
  end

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

  // MAC time advances by 6 or 7 ns, so every cycle has its own stamp
  always @(posedge clk_mac) begin
    mac_time.ns <= mac_time.ns + ((mac_time.ns[0]) ? 30'd6 : 30'd7);
  end

  // ===========================================================================
  // Results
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

  // ===========================================================================
  // Frame building
  // ===========================================================================

  localparam logic [47:0] LocalMac = 48'h02_11_22_33_44_55;
  localparam logic [47:0] PeerMac = 48'h02_AA_BB_CC_DD_01;
  localparam logic [31:0] LocalIp4 = 32'h0A_00_00_02;
  localparam logic [31:0] PeerIp4 = 32'h0A_00_07_11;
  localparam logic [127:0] LocalIp6 = 128'hFD00_0000_0000_0000_0000_0000_0000_0002;
  localparam logic [127:0] PeerIp6 = 128'hFD00_0000_0000_0000_0000_0000_0007_0011;
  localparam logic [15:0] LocalPort = 16'd20480;

  typedef struct {
    logic [47:0]  dst_mac;
    bit           vlan;
    bit           ipv6;
    bit           udp;
    logic [15:0]  etype;
    logic [127:0] src_ip;
    logic [127:0] dst_ip;
    logic [15:0]  sport;
    logic [15:0]  dport;
    int           payload_len;
    bit           bad_ip_csum;
    bit           bad_udp_csum;
    bit           zero_udp_csum;
    bit           ip4_options;
    bit           ip4_fragment;
    bit           ip6_ext;
    int           raw_len;
    bit           user;
  } frame_desc_t;

  function automatic frame_desc_t default_desc();
    frame_desc_t s;
    s.dst_mac = LocalMac;
    s.vlan = 0;
    s.ipv6 = 0;
    s.udp = 1;
    s.etype = 16'h0800;
    s.src_ip = 128'(PeerIp4);
    s.dst_ip = 128'(LocalIp4);
    s.sport = 16'd40000;
    s.dport = LocalPort;
    s.payload_len = 64;
    s.bad_ip_csum = 0;
    s.bad_udp_csum = 0;
    s.zero_udp_csum = 0;
    s.ip4_options = 0;
    s.ip4_fragment = 0;
    s.ip6_ext = 0;
    s.raw_len = 60;
    s.user = 0;
    return s;
  endfunction

  function automatic void put16(ref bytes_t b, input int at, input logic [15:0] v);
    b[at]   = v[15:8];
    b[at+1] = v[7:0];
  endfunction

  function automatic logic [15:0] csum_bytes(input bytes_t b, input int from, input int len,
                                             input logic [31:0] start);
    logic [31:0] sum;
    sum = start;
    for (int i = 0; i < len; i += 2) begin
      logic [15:0] w;
      w = {b[from+i], (i + 1 < len) ? b[from+i+1] : 8'd0};
      sum += 32'(w);
    end
    while (sum[31:16] != 0) sum = 32'(sum[15:0]) + 32'(sum[31:16]);
    return sum[15:0];
  endfunction

  function automatic bytes_t build(input frame_desc_t s);
    bytes_t b;
    int     l3;
    int     l4;
    int     ulen;
    b = {};
    for (int i = 0; i < 6; i++) b.push_back(s.dst_mac[8*(5-i)+:8]);
    for (int i = 0; i < 6; i++) b.push_back(PeerMac[8*(5-i)+:8]);
    if (s.vlan) begin
      b.push_back(8'h81);
      b.push_back(8'h00);
      b.push_back(8'h20);
      b.push_back(8'h07);
    end
    l3 = b.size() + 2;
    if (!s.udp) begin
      b.push_back(s.etype[15:8]);
      b.push_back(s.etype[7:0]);
      while (b.size() < s.raw_len) b.push_back(8'($urandom));
      return b;
    end
    b.push_back(s.ipv6 ? 8'h86 : 8'h08);
    b.push_back(s.ipv6 ? 8'hDD : 8'h00);
    ulen = 8 + s.payload_len;
    if (!s.ipv6) begin
      int ihl_bytes;
      logic [15:0] sum;
      ihl_bytes = s.ip4_options ? 24 : 20;
      b.push_back(s.ip4_options ? 8'h46 : 8'h45);
      b.push_back(8'h00);
      b.push_back(8'h00);
      b.push_back(8'h00);
      put16(b, l3 + 2, 16'(ihl_bytes + ulen));
      b.push_back(8'h12);
      b.push_back(8'h34);
      b.push_back(s.ip4_fragment ? 8'h20 : 8'h40);
      b.push_back(8'h00);
      b.push_back(8'd64);
      b.push_back(8'd17);
      b.push_back(8'h00);
      b.push_back(8'h00);
      for (int i = 0; i < 4; i++) b.push_back(s.src_ip[8*(3-i)+:8]);
      for (int i = 0; i < 4; i++) b.push_back(s.dst_ip[8*(3-i)+:8]);
      if (s.ip4_options) for (int i = 0; i < 4; i++) b.push_back(8'h01);
      sum = ~csum_bytes(b, l3, ihl_bytes, 0);
      if (s.bad_ip_csum) sum ^= 16'h0100;
      put16(b, l3 + 10, sum);
      l4 = l3 + ihl_bytes;
    end else begin
      b.push_back(8'h60);
      b.push_back(8'h00);
      b.push_back(8'h00);
      b.push_back(8'h00);
      b.push_back(8'h00);
      b.push_back(8'h00);
      put16(b, l3 + 4, 16'(ulen));
      b.push_back(s.ip6_ext ? 8'd0 : 8'd17);
      b.push_back(8'd64);
      for (int i = 0; i < 16; i++) b.push_back(s.src_ip[8*(15-i)+:8]);
      for (int i = 0; i < 16; i++) b.push_back(s.dst_ip[8*(15-i)+:8]);
      l4 = l3 + 40;
    end
    for (int i = 0; i < 8; i++) b.push_back(8'h00);
    put16(b, l4, s.sport);
    put16(b, l4 + 2, s.dport);
    put16(b, l4 + 4, 16'(ulen));
    for (int i = 0; i < s.payload_len; i++) b.push_back(8'($urandom));
    begin
      logic [31:0] pseudo;
      logic [15:0] sum;
      int addr_at;
      int addr_len;
      addr_at = s.ipv6 ? l3 + 8 : l3 + 12;
      addr_len = s.ipv6 ? 32 : 8;
      pseudo = 32'(ulen) + 32'd17;
      pseudo = 32'(csum_bytes(b, addr_at, addr_len, pseudo));
      sum = ~csum_bytes(b, l4, ulen, pseudo);
      if (sum == 16'h0000) sum = 16'hFFFF;
      if (s.bad_udp_csum) sum ^= 16'h0010;
      if (s.zero_udp_csum) sum = 16'h0000;
      put16(b, l4 + 6, sum);
    end
    while (b.size() < 60) b.push_back(8'h00);
    return b;
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // Classification, verdict, payload and counters of one frame as the MAC
  // delivered it, from the frame bytes alone
  typedef struct {
    exp_class_e        rclass;
    bit                good;
    bytes_t            payload;
    bpdc_peer_t        peer;
    logic [NumCnt-1:0] counts;
  } ref_t;

  function automatic logic [15:0] get16(input bytes_t b, input int at);
    return {b[at], b[at+1]};
  endfunction

  function automatic ref_t reference(input bytes_t b, input bit user);
    ref_t        r;
    int          n;
    logic [47:0] dst;
    bit          mac_local;
    bit          mac_bcast;
    bit          mac_ptp;
    int          l3;
    int          l4;
    logic [15:0] etype;
    bit          ip4;
    bit          ip6;
    bit          is_udp;
    logic [15:0] ulen;
    logic [15:0] dport;
    bit          ip_local;
    bit          ip_mcast;
    bit          check_ip;
    bit          check_udp;
    bit          ip_ok;
    bit          udp_ok;
    bit          malformed;
    r.counts = '0;
    r.payload = {};
    r.peer = '0;
    r.good = 0;
    n = b.size();
    r.counts[CNT_RX_FRAMES] = 1;
    r.counts[CNT_RX_MAC_ERROR] = user;
    if (n < 14) begin
      r.rclass = EXP_DROP;
      r.counts[CNT_RX_MALFORMED] = 1;
      return r;
    end
    for (int i = 0; i < 6; i++) dst[8*(5-i)+:8] = b[i];
    mac_local = (dst == LocalMac);
    mac_bcast = (dst == '1);
    mac_ptp = (dst inside {48'h01_1B_19_00_00_00, 48'h01_80_C2_00_00_0E, 48'h01_00_5E_00_01_81,
                           48'h01_00_5E_00_00_6B, 48'h33_33_00_00_01_81, 48'h33_33_00_00_00_6B});
    l3 = (get16(b, 12) == 16'h8100) ? 18 : 14;
    if (n < l3) begin
      r.rclass = EXP_DROP;
      r.counts[CNT_RX_MALFORMED] = 1;
      return r;
    end
    etype = get16(b, l3 - 2);
    ip4 = (etype == 16'h0800);
    ip6 = (etype == 16'h86DD);
    l4 = l3 + (ip6 ? 40 : 20);
    is_udp = 0;
    ulen = 0;
    dport = 0;
    ip_local = 0;
    ip_mcast = 0;
    if (ip4 && n >= l4 + 8) begin
      is_udp   = (b[l3] == 8'h45) && (get16(b, l3 + 6) & 16'h3FFF) == 0 && b[l3+9] == 8'd17;
      ip_local = ({b[l3+16], b[l3+17], b[l3+18], b[l3+19]} == LocalIp4);
      ip_mcast = (b[l3+16][7:4] == 4'hE);
    end
    if (ip6 && n >= l4 + 8) begin
      logic [127:0] dst6;
      for (int i = 0; i < 16; i++) dst6[8*(15-i)+:8] = b[l3+24+i];
      is_udp   = (b[l3][7:4] == 4'd6) && b[l3+6] == 8'd17;
      ip_local = (dst6 == LocalIp6);
      ip_mcast = (dst6[127:120] == 8'hFF);
    end
    if (is_udp) begin
      ulen  = get16(b, l4 + 4);
      dport = get16(b, l4 + 2);
    end

    if (!(mac_local || mac_bcast || mac_ptp)) r.rclass = EXP_DROP;
    else if (etype == 16'h88F7) r.rclass = EXP_PTP;
    else if (is_udp && ip_local && dport == LocalPort) r.rclass = EXP_TRANSPORT;
    else if (is_udp && (ip_local || ip_mcast) && (dport == 16'd319 || dport == 16'd320))
      r.rclass = EXP_PTP;
    else if (mac_local || mac_bcast) r.rclass = EXP_HOST;
    else r.rclass = EXP_DROP;

    check_ip = ip4 && n >= l3 + 20 && b[l3] == 8'h45 && r.rclass != EXP_DROP;
    ip_ok = !check_ip || (csum_bytes(b, l3, 20, 0) == 16'hFFFF);
    check_udp = is_udp && (r.rclass == EXP_TRANSPORT || (r.rclass == EXP_PTP && etype != 16'h88F7));
    malformed = 0;
    udp_ok = 1;
    if (check_udp) begin
      logic [15:0] ip_len;
      ip_len = ip4 ? get16(b, l3 + 2) : get16(b, l3 + 4);
      malformed = ulen < 8 || (ip4 ? ip_len != ulen + 20 : ip_len != ulen) || n < l4 + int'(ulen);
      if (get16(b, l4 + 6) == 16'h0) begin
        udp_ok = !ip6;
      end else if (!malformed) begin
        logic [31:0] pseudo;
        pseudo = 32'(ulen) + 32'd17;
        pseudo = 32'(csum_bytes(b, ip6 ? l3 + 8 : l3 + 12, ip6 ? 32 : 8, pseudo));
        udp_ok = (csum_bytes(b, l4, int'(ulen), pseudo) == 16'hFFFF);
      end else begin
        udp_ok = 0;
      end
    end
    if (r.rclass == EXP_TRANSPORT) begin
      int pl;
      pl = int'(ulen) - 8;
      if (pl % 8 != 0 || pl < 48) malformed = 1;
      for (int i = 0; i < pl && l4 + 8 + i < n; i++) r.payload.push_back(b[l4+8+i]);
      for (int i = 0; i < 6; i++) r.peer.mac[8*(5-i)+:8] = b[6+i];
      r.peer.ipv6 = ip6;
      if (ip6) for (int i = 0; i < 16; i++) r.peer.ip[8*(15-i)+:8] = b[l3+8+i];
      else for (int i = 0; i < 4; i++) r.peer.ip[8*(3-i)+:8] = b[l3+12+i];
      r.peer.port = get16(b, l4);
    end
    r.good = !user && !malformed && ip_ok && udp_ok;
    r.counts[CNT_RX_IP4_CSUM] = !ip_ok;
    r.counts[CNT_RX_UDP_CSUM] = !udp_ok;
    r.counts[CNT_RX_MALFORMED] = malformed;
    r.counts[CNT_RX_OTHER] = (r.rclass == EXP_DROP);
    r.counts[CNT_RX_HOST] = (r.rclass == EXP_HOST);
    r.counts[CNT_RX_PTP] = (r.rclass == EXP_PTP);
    return r;
  endfunction

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  // An optional frame may be lost or delivered bad (it overlaps a reset, or
  // it is a bad transport frame, which may end before its first word)
  typedef struct {
    int           id;
    bytes_t       frame;
    ref_t         r;
    bpdc_tstamp_t stamp;
    realtime      last_time;
    bit           optional;
  } exp_t;

  exp_t    exp_tp              [     $];
  exp_t    exp_hrx             [     $];
  int      frames_sent = 0;
  int      tp_frames = 0;
  int      tp_bad_frames = 0;
  int      hrx_frames = 0;
  int      tp_errors = 0;
  int      hrx_errors = 0;
  int      stamp_errors = 0;
  realtime latency_max = 0;
  longint  cnt_seen            [NumCnt];
  longint  cnt_expect          [NumCnt];
  bit      optional_window = 0;

  int      hold_max = 0;

  always @(posedge clk_core) begin
    if (rst_core_n) for (int i = 0; i < NumCnt; i++) if (cnt_evt[i] === 1'b1) cnt_seen[i]++;
    if (rst_core_n && int'(dut.u_beat_fifo.count_o) > hold_max)
      hold_max = int'(dut.u_beat_fifo.count_o);
  end

  // Transport output
  logic       [DataW-1:0] tp_words    [$];
  bpdc_peer_t             tp_sop_peer;
  bit                     tp_open = 0;

  // A core reset ends both output streams without an eop, and resets
  // their consumers as well
  always @(negedge clk_core) begin
    if (!rst_core_n) begin
      tp_open  = 0;
      hrx_open = 0;
    end
    if (tp_valid) begin
      if (tp_beat.sop) begin
        if (tp_open) begin
          tp_errors++;
          $error("transport sop inside a frame");
        end
        tp_words = {};
        tp_open = 1;
        tp_sop_peer = tp_peer;
      end else if (!tp_open) begin
        tp_errors++;
        $error("transport beat outside a frame");
      end
      tp_words.push_back(tp_beat.data);
      if (tp_beat.eop) begin
        tp_open = 0;
        tp_frames++;
        if (!tp_beat.good) tp_bad_frames++;
        score_tp(tp_beat.good);
      end
    end
  end

  task automatic score_tp(input bit good);
    forever begin
      exp_t e;
      bit   match;
      if (exp_tp.size() == 0) begin
        tp_errors++;
        $error("unexpected transport frame");
        return;
      end
      e = exp_tp[0];
      match = (good == e.r.good) && (!good || (tp_words.size() == e.r.payload.size() / 8));
      if (match && good) begin
        for (int w = 0; w < tp_words.size(); w++) begin
          logic [63:0] want;
          for (int i = 0; i < 8; i++) want[8*(7-i)+:8] = e.r.payload[8*w+i];
          if (tp_words[w] !== want) match = 0;
        end
        if (tp_sop_peer !== e.r.peer) match = 0;
      end
      if (match && !e.optional && $realtime - e.last_time > latency_max) begin
        latency_max = $realtime - e.last_time;
      end
      if (match || (e.optional && !good)) begin
        void'(exp_tp.pop_front());
        return;
      end
      if (e.optional) begin
        void'(exp_tp.pop_front());
        continue;
      end
      tp_errors++;
      $error("transport frame %0d mismatch (good %0d, %0d words)", e.id, good, tp_words.size());
      void'(exp_tp.pop_front());
      return;
    end
  endtask

  // Host output
  bytes_t          hrx_bytes;
  bpdc_host_beat_t hrx_first;
  bit              hrx_open = 0;
  bit              hrx_stamp_ok;

  always @(negedge clk_core) begin
    if (hrx_valid) begin
      if (hrx_beat.sop) begin
        if (hrx_open) begin
          hrx_errors++;
          $error("host sop inside a frame");
        end
        hrx_bytes = {};
        hrx_open = 1;
        hrx_first = hrx_beat;
        hrx_stamp_ok = 1;
      end
      if (hrx_beat.stamp !== hrx_first.stamp || hrx_beat.hclass !== hrx_first.hclass) begin
        hrx_stamp_ok = 0;
      end
      for (int i = 0; i < KeepW; i++)
      if (hrx_beat.keep[i]) hrx_bytes.push_back(hrx_beat.data[8*i+:8]);
      if (hrx_beat.eop) begin
        hrx_open = 0;
        hrx_frames++;
        score_hrx(hrx_beat.good);
      end
    end
  end

  task automatic score_hrx(input bit good);
    forever begin
      exp_t e;
      bit   match;
      if (exp_hrx.size() == 0) begin
        hrx_errors++;
        $error(
            "unexpected host frame: %0d bytes, class %0d, first %02x %02x %02x %02x %02x %02x etype %02x%02x",
            hrx_bytes.size(), hrx_first.hclass, hrx_bytes[0], hrx_bytes[1], hrx_bytes[2],
            hrx_bytes[3], hrx_bytes[4], hrx_bytes[5], hrx_bytes[12], hrx_bytes[13]);
        return;
      end
      e = exp_hrx[0];
      match = (good == e.r.good) && (hrx_bytes.size() == e.frame.size()) && hrx_stamp_ok
          && (hrx_first.hclass == ((e.r.rclass == EXP_PTP) ? HCLASS_PTP : HCLASS_HOST));
      if (match) begin
        foreach (hrx_bytes[i]) if (hrx_bytes[i] != e.frame[i]) match = 0;
        if (hrx_first.stamp !== e.stamp) begin
          stamp_errors++;
          match = 0;
        end
      end
      if (match && !e.optional && $realtime - e.last_time > latency_max) begin
        latency_max = $realtime - e.last_time;
      end
      if (match || (e.optional && !good)) begin
        void'(exp_hrx.pop_front());
        return;
      end
      if (e.optional) begin
        void'(exp_hrx.pop_front());
        continue;
      end
      hrx_errors++;
      $error("host frame %0d mismatch (good %0d, %0d bytes)", e.id, good, hrx_bytes.size());
      void'(exp_hrx.pop_front());
      return;
    end
  endtask

  // ===========================================================================
  // MAC driver
  // ===========================================================================

  // +dump_frames=FILE lists every frame of send() with its expected class
  // and verdict, for a cross-check with an outside packet decoder
  int dump_fd = 0;

  task automatic dump(input exp_t e);
    if (dump_fd != 0) begin
      $fwrite(dump_fd, "%0d %0d %0d ", e.id, e.r.rclass, e.r.good);
      foreach (e.frame[i]) $fwrite(dump_fd, "%02x", e.frame[i]);
      $fwrite(dump_fd, "\n");
    end
  endtask

  function automatic exp_t expect_frame(input bytes_t b, input bit user);
    exp_t e;
    e.id       = frames_sent++;
    e.frame    = b;
    e.r        = reference(b, user);
    e.optional = optional_window || (e.r.rclass == EXP_TRANSPORT && !e.r.good);
    return e;
  endfunction

  // Beats of one frame, each set just after its MAC edge. The frame is
  // expected from its first beat on, with the stamp of that beat.
  task automatic drive_frame(input exp_t e, input bit user);
    int beats;
    beats = (e.frame.size() + 7) / 8;
    for (int k = 0; k < beats; k++) begin
      @(posedge clk_mac);
      #0.2;
      if (k == 0) begin
        e.stamp = mac_time;
        if (e.r.rclass == EXP_TRANSPORT) exp_tp.push_back(e);
        else if (e.r.rclass != EXP_DROP) exp_hrx.push_back(e);
        if (!optional_window) begin
          for (int i = 0; i < NumCnt; i++) cnt_expect[i] += longint'(e.r.counts[i]);
        end
      end
      rx_tvalid = 1'b1;
      rx_tlast  = (k == beats - 1);
      rx_tuser  = rx_tlast && user;
      if (rx_tlast) begin
        if (e.r.rclass == EXP_TRANSPORT) exp_tp[$].last_time = $realtime;
        else if (e.r.rclass != EXP_DROP) exp_hrx[$].last_time = $realtime;
      end
      rx_tdata = '0;
      rx_tkeep = '0;
      for (int i = 0; i < 8; i++) begin
        if (8 * k + i < e.frame.size()) begin
          rx_tdata[8*i+:8] = e.frame[8*k+i];
          rx_tkeep[i] = 1'b1;
        end
      end
    end
  endtask

  task automatic send(input bytes_t b, input bit user, input int gap);
    exp_t e;
    e = expect_frame(b, user);
    dump(e);
    drive_frame(e, user);
    @(posedge clk_mac);
    #0.2;
    rx_tvalid = 1'b0;
    rx_tlast  = 1'b0;
    rx_tuser  = 1'b0;
    rx_tdata  = 'x;
    rx_tkeep  = 'x;
    if (gap > 1) repeat (gap - 1) @(posedge clk_mac);
  endtask

  // Back-to-back frames with no idle cycle between them
  task automatic send_burst(input bytes_t frames[$]);
    foreach (frames[f]) drive_frame(expect_frame(frames[f], 1'b0), 1'b0);
    @(posedge clk_mac);
    #0.2;
    rx_tvalid = 1'b0;
    rx_tlast  = 1'b0;
  endtask

  // Reset pulses, asserted and released just after an edge of their own clock
  task automatic pulse_core_reset(input int after, input int cycles);
    repeat (after) @(posedge clk_core);
    #0.2;
    rst_core_n = 1'b0;
    repeat (cycles) @(posedge clk_core);
    #0.2;
    rst_core_n = 1'b1;
  endtask

  task automatic pulse_mac_reset(input int after, input int cycles);
    repeat (after) @(posedge clk_mac);
    #0.2;
    rst_mac_n = 1'b0;
    repeat (cycles) @(posedge clk_mac);
    #0.2;
    rst_mac_n = 1'b1;
  endtask

  task automatic drain();
    repeat (200) @(posedge clk_core);
  endtask

  // ===========================================================================
  // Length and padding cases
  // ===========================================================================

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

  // Counters and outputs of one frame, after it has passed
  longint case_cnt     [NumCnt];
  int     case_tp;
  int     case_tp_bad;
  int     case_hrx;

  task automatic case_start();
    foreach (case_cnt[i]) case_cnt[i] = cnt_seen[i];
    case_tp     = tp_frames;
    case_tp_bad = tp_bad_frames;
    case_hrx    = hrx_frames;
  endtask

  function automatic longint case_count(input int index);
    return cnt_seen[index] - case_cnt[index];
  endfunction

  // One frame alone, with the counts taken around it
  task automatic send_case(input bytes_t b);
    case_start();
    send(b, 1'b0, 4);
    drain();
  endtask

  // A UDP length of 2^15 or more never fits a frame, so the frame is
  // malformed whatever the low bits of the length say
  task automatic case_udp_length_beyond_frame(input bit ipv6);
    bytes_t b;
    b = udp_frame(ipv6, LocalPort, 64, 16'(32768 + 8 + 64), 0, 1'b0);
    send_case(b);
    check(case_count(CNT_RX_FRAMES) == 1 && case_count(CNT_RX_MALFORMED) == 1, $sformatf(
          "UDP length 32840 in a %0d-byte frame (ipv6 %0d) counts CNT_RX_MALFORMED", b.size(),
          ipv6));
    check(tp_frames - case_tp == tp_bad_frames - case_tp_bad, $sformatf(
          "UDP length 32840 (ipv6 %0d) never delivered good", ipv6));
  endtask

  // The same with a length that ends one byte past the frame
  task automatic case_udp_length_one_past(input bit ipv6);
    bytes_t b;
    b = udp_frame(ipv6, LocalPort, 64, 16'(8 + 64 + 1), 0, 1'b0);
    send_case(b);
    check(case_count(CNT_RX_MALFORMED) == 1 && tp_frames - case_tp == tp_bad_frames - case_tp_bad,
          $sformatf("UDP length one byte past the frame (ipv6 %0d) is malformed", ipv6));
  endtask

  // PTP over UDP with no payload, padded with nonzero bytes that the UDP
  // length excludes from the checksum
  task automatic case_ptp_padding(input bit ipv6);
    bytes_t b;
    b = udp_frame(ipv6, 16'd319, 0, 16'd8, (ipv6 ? 72 : 60), 1'b1);
    send_case(b);
    check(hrx_frames - case_hrx == 1 && case_count(CNT_RX_PTP) == 1
            && case_count(CNT_RX_UDP_CSUM) == 0 && case_count(CNT_RX_MALFORMED) == 0,
          $sformatf("padded empty PTP over UDP (ipv6 %0d) delivered good", ipv6));
  endtask

  // A good transport frame between the cases, so a stuck state shows
  task automatic case_good_transport(input bit ipv6);
    bytes_t b;
    b = udp_frame(ipv6, LocalPort, 48, 16'd56, 0, 1'b1);
    send_case(b);
    check(tp_frames - case_tp == 1 && tp_bad_frames == case_tp_bad, $sformatf(
          "good 48-byte transport payload (ipv6 %0d)", ipv6));
  endtask

  task automatic length_cases();
    for (int v = 0; v < 2; v++) begin
      case_good_transport(v[0]);
      case_udp_length_beyond_frame(v[0]);
      case_good_transport(v[0]);
      case_udp_length_one_past(v[0]);
      case_ptp_padding(v[0]);
      case_good_transport(v[0]);
    end
  endtask

  // ===========================================================================
  // Frame mixes
  // ===========================================================================

  function automatic frame_desc_t transport_desc(input bit ipv6, input bit vlan, input int len);
    frame_desc_t s;
    s = default_desc();
    s.ipv6 = ipv6;
    s.vlan = vlan;
    s.payload_len = len;
    if (ipv6) begin
      s.src_ip = PeerIp6;
      s.dst_ip = LocalIp6;
    end
    return s;
  endfunction

  // Ethernet frame of raw_len bytes with no UDP
  function automatic frame_desc_t raw_desc(input logic [15:0] etype, input logic [47:0] dst_mac,
                                           input int raw_len);
    frame_desc_t s;
    s = default_desc();
    s.udp = 0;
    s.etype = etype;
    s.dst_mac = dst_mac;
    s.raw_len = raw_len;
    return s;
  endfunction

  // PTP event port at the PTP multicast addresses of the frame's family
  function automatic void to_ptp_multicast(ref frame_desc_t s);
    s.dport = 16'd319;
    s.dst_mac = s.ipv6 ? 48'h33_33_00_00_01_81 : 48'h01_00_5E_00_01_81;
    s.dst_ip = s.ipv6 ? 128'hFF0E_0000_0000_0000_0000_0000_0000_0181 : 128'hE000_0181;
  endfunction

  function automatic bytes_t random_frame();
    frame_desc_t s;
    int    pick;
    pick = $urandom_range(0, 15);
    s = transport_desc($urandom_range(0, 1), $urandom_range(0, 1), 8 * $urandom_range(6, 40));
    s.sport = 16'($urandom);
    case (pick)
      0: s.bad_ip_csum = !s.ipv6;
      1: s.bad_udp_csum = 1;
      2: s.payload_len = $urandom_range(0, 200);
      3: s.dst_mac = 48'h02_00_00_00_00_99;
      4: begin
        s.udp = 0;
        s.etype = 16'h0806;
        s.dst_mac = '1;
        s.raw_len = $urandom_range(60, 120);
      end
      5: begin
        s.udp = 0;
        s.etype = 16'h88F7;
        s.dst_mac = 48'h01_1B_19_00_00_00;
        s.raw_len = $urandom_range(60, 100);
      end
      6: begin
        s.payload_len = $urandom_range(20, 60);
        to_ptp_multicast(s);
      end
      7: s.dport = 16'd5353;
      8: s.zero_udp_csum = 1;
      default: ;
    endcase
    return build(s);
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  // Transport frames of the directed test, sent in table order
  typedef enum int {
    TP_PLAIN,
    TP_BAD_IP_CSUM,
    TP_BAD_UDP_CSUM,
    TP_ZERO_UDP_CSUM,
    TP_FRAME_ERROR
  } tp_case_e;

  // Packed, because Verilator 5.052 crashes on a member of an unpacked
  // struct in a parameter array
  typedef struct packed {
    bit       ipv6;
    bit       vlan;
    int       len;
    tp_case_e kind;
  } tp_case_t;

  localparam tp_case_t TransportCases[16] = '{
      // Header offsets
      '{0, 0, 64, TP_PLAIN},
      '{0, 1, 48, TP_PLAIN},
      '{1, 0, 256, TP_PLAIN},
      '{1, 1, 1024, TP_PLAIN},
      // Checksums
      '{0, 0, 64, TP_BAD_IP_CSUM},
      '{0, 1, 64, TP_BAD_UDP_CSUM},
      '{1, 0, 64, TP_BAD_UDP_CSUM},
      '{0, 0, 64, TP_ZERO_UDP_CSUM},
      '{1, 1, 64, TP_ZERO_UDP_CSUM},
      // Frame error
      '{0, 0, 64, TP_FRAME_ERROR},
      '{1, 0, 128, TP_FRAME_ERROR},
      // Short and odd-length payloads
      '{0, 0, 40, TP_PLAIN},
      '{0, 0, 53, TP_PLAIN},
      '{1, 1, 49, TP_PLAIN},
      '{0, 1, 0, TP_PLAIN},
      '{0, 0, 7, TP_PLAIN}
  };

  task automatic directed();
    frame_desc_t s;

    // The first frame leaves a two-cycle gap behind it
    foreach (TransportCases[i]) begin
      s = transport_desc(TransportCases[i].ipv6, TransportCases[i].vlan, TransportCases[i].len);
      s.bad_ip_csum   = (TransportCases[i].kind == TP_BAD_IP_CSUM);
      s.bad_udp_csum  = (TransportCases[i].kind == TP_BAD_UDP_CSUM);
      s.zero_udp_csum = (TransportCases[i].kind == TP_ZERO_UDP_CSUM);
      send(build(s), TransportCases[i].kind == TP_FRAME_ERROR, (i == 0) ? 2 : 1);
    end

    // PTP over Ethernet, UDP over IPv4 and IPv6, with padding
    s = raw_desc(16'h88F7, 48'h01_1B_19_00_00_00, 58);
    send(build(s), 0, 1);
    s.vlan = 1;
    s.dst_mac = 48'h01_80_C2_00_00_0E;
    send(build(s), 0, 1);
    s = transport_desc(0, 0, 10);
    to_ptp_multicast(s);
    send(build(s), 0, 1);
    s.dport = 16'd320;
    s.payload_len = 44;
    send(build(s), 0, 1);
    s = transport_desc(1, 0, 34);
    to_ptp_multicast(s);
    send(build(s), 0, 1);
    s.bad_udp_csum = 1;
    send(build(s), 0, 1);

    // Host frames
    send(build(raw_desc(16'h0806, '1, 60)), 0, 1);
    s = default_desc();
    s.dport = 16'd5353;
    send(build(s), 0, 1);
    s = default_desc();
    s.ip4_options = 1;
    send(build(s), 0, 1);
    s = default_desc();
    s.ip4_fragment = 1;
    send(build(s), 0, 1);
    s = transport_desc(1, 0, 64);
    s.ip6_ext = 1;
    send(build(s), 0, 1);
    send(build(raw_desc(16'h0806, '1, 60)), 1, 1);
    s = default_desc();
    s.dst_ip = 128'h0A00_0009;
    send(build(s), 0, 1);
    s = raw_desc(16'h1234, LocalMac, 61);
    send(build(s), 0, 1);
    s.raw_len = 9000;
    send(build(s), 0, 1);

    // Not for us
    s = default_desc();
    s.dst_mac = 48'h02_00_00_00_00_99;
    send(build(s), 0, 1);
    send(build(raw_desc(16'h0800, 48'h01_00_5E_00_00_01, 64)), 0, 1);
    s = transport_desc(1, 0, 64);
    s.dst_mac = 48'h33_33_00_00_01_81;
    send(build(s), 0, 1);

    // Runt
    begin
      bytes_t runt;
      runt = {8'h02, 8'h11, 8'h22, 8'h33, 8'h44, 8'h55, 8'h01, 8'h02, 8'h03, 8'h04};
      send(runt, 0, 1);
      runt = {
        8'h02,
        8'h11,
        8'h22,
        8'h33,
        8'h44,
        8'h55,
        8'h01,
        8'h02,
        8'h03,
        8'h04,
        8'h05,
        8'h06,
        8'h81,
        8'h00,
        8'h00,
        8'h01
      };
      send(runt, 0, 1);
    end
    drain();
  endtask

  task automatic line_rate(input int count);
    bytes_t frames[$];
    frames = {};
    for (int i = 0; i < count; i++) frames.push_back(random_frame());
    send_burst(frames);
    for (int i = 0; i < count; i++) send(random_frame(), 0, $urandom_range(1, 3));
    drain();
  endtask

  task automatic mac_reset_mid_frame();
    fork
      begin
        optional_window = 1;
        send(build(transport_desc(0, 0, 512)), 0, 1);
        optional_window = 0;
      end
      pulse_mac_reset(30, 4);
    join
  endtask

  task automatic core_reset_mid_frame();
    fork
      begin
        optional_window = 1;
        send(build(transport_desc(1, 1, 512)), 0, 1);
        send(build(transport_desc(0, 0, 64)), 0, 1);
        send(build(transport_desc(0, 0, 64)), 0, 1);
        optional_window = 0;
      end
      pulse_core_reset(90, 6);
    join
  endtask

  task automatic resets();
    int tp_before;
    int hrx_before;
    int drop_before;
    int reset_drop_before;

    // MAC reset in mid-frame, traffic continues right after the release. The
    // frame in delivery must be closed with a bad eop.
    drain();
    tp_before = tp_bad_frames;
    mac_reset_mid_frame();
    drain();
    check(tp_bad_frames == tp_before + 1 && !tp_open, "frame cut by a MAC reset ends bad");
    send(build(transport_desc(0, 0, 64)), 0, 1);
    send(build(transport_desc(0, 1, 64)), 0, 1);
    drain();
    check(exp_tp.size() == 0 && tp_errors == 0, "frames after a MAC reset");

    // Core reset in mid-frame
    core_reset_mid_frame();
    optional_window = 1;
    send(build(transport_desc(0, 0, 64)), 0, 1);
    optional_window = 0;
    repeat (20) @(posedge clk_mac);
    send(build(transport_desc(0, 0, 64)), 0, 1);
    drain();
    check(exp_tp.size() == 0 && tp_errors == 0, "frames after a core reset");

    // A frame whose first beat is in the first MAC cycle after reset is
    // dropped whole and counted, and the next one is delivered
    tp_before = tp_frames;
    reset_drop_before = cnt_seen[CNT_RX_RESET_DROP];
    @(posedge clk_mac);
    #0.2;
    rst_mac_n = 1'b0;
    repeat (3) @(posedge clk_mac);
    fork
      begin
        #0.2;
        rst_mac_n = 1'b1;
      end
      begin
        exp_t   e;
        bytes_t b;
        b = build(transport_desc(0, 0, 64));
        optional_window = 1;
        e.r = reference(b, 0);
        for (int k = 0; k < (b.size() + 7) / 8; k++) begin
          #0.2;
          rx_tvalid = 1'b1;
          rx_tlast  = (k == (b.size() + 7) / 8 - 1);
          rx_tkeep  = 8'hFF;
          for (int i = 0; i < 8; i++) rx_tdata[8*i+:8] = (8 * k + i < b.size()) ? b[8*k+i] : 8'h0;
          @(posedge clk_mac);
        end
        #0.2;
        rx_tvalid = 1'b0;
        rx_tlast = 1'b0;
        optional_window = 0;
      end
    join
    send(build(transport_desc(0, 0, 64)), 0, 1);
    drain();
    check(tp_frames == tp_before + 1 && exp_tp.size() == 0,
          "frame in the first cycle after a MAC reset is dropped, the next one is kept");
    check(cnt_seen[CNT_RX_RESET_DROP] == reset_drop_before + 1, $sformatf(
          "frame in the first cycle after a MAC reset counted %0d times",
          cnt_seen[CNT_RX_RESET_DROP] - reset_drop_before));

    // First cycle after a core reset: the frame may be dropped whole while the
    // MAC side still sees the core in reset, and is never delivered bad
    pulse_core_reset(1, 6);
    hrx_before = hrx_frames;
    optional_window = 1;
    send(build(transport_desc(0, 0, 64)), 0, 0);
    optional_window = 0;
    repeat (10) @(posedge clk_mac);
    send(build(transport_desc(0, 0, 64)), 0, 1);
    drain();
    check(exp_tp.size() == 0 && tp_errors == 0 && hrx_frames == hrx_before,
          "frame in the first cycle after a core reset");

    // Three frames with idle cycles between them, all inside a long core
    // reset, are reported as three drops once the core side is back
    drain();
    drop_before = cnt_seen[CNT_RX_FIFO_DROP];
    @(posedge clk_core);
    #0.2;
    rst_core_n = 1'b0;
    fork
      begin
        repeat (400) @(posedge clk_core);
        #0.2;
        rst_core_n = 1'b1;
      end
      begin
        repeat (40) @(posedge clk_mac);
        optional_window = 1;
        repeat (3) send(build(transport_desc(0, 0, 64)), 0, 3);
        optional_window = 0;
      end
    join
    repeat (20) @(posedge clk_mac);
    send(build(transport_desc(0, 0, 64)), 0, 1);
    drain();
    check(exp_tp.size() == 0 && tp_errors == 0, "frame after the long core reset");
    check(cnt_seen[CNT_RX_FIFO_DROP] == drop_before + 3, $sformatf(
          "three frames dropped inside a core reset, %0d counted",
          cnt_seen[CNT_RX_FIFO_DROP] - drop_before
          ));

    start_inside_frame(1'b0);
    start_inside_frame(1'b1);
  endtask

  // A start of frame that the core side reads inside an open frame. The MAC
  // side never writes one, so the FIFO's output is forced to a start for
  // one beat, at the fourth beat of a frame or once the frame is on the
  // transport output. An unclassified frame must be dropped and a delivered
  // one must end bad. The beats after the start must be dropped up to the
  // next frame, and each of the two frames counts one FIFO drop.
  bpdc_rx_pkg::rx_entry_t forced_entry;

  task automatic start_inside_frame(input bit classified);
    int tp_before;
    int bad_before;
    int hrx_before;
    int drop_before;
    bit forced;
    drain();
    tp_before   = tp_frames;
    bad_before  = tp_bad_frames;
    hrx_before  = hrx_frames;
    drop_before = cnt_seen[CNT_RX_FIFO_DROP];
    forced      = 1'b0;
    fork
      begin
        optional_window = 1;
        send(build(transport_desc(0, 0, 512)), 0, 1);
        optional_window = 0;
      end
      begin
        while (!forced) begin
          @(negedge clk_core);
          if ((classified ? tp_open : dut.u_header.idx_q == 2) && dut.u_header.in_frame_q
              && !dut.core_empty && !dut.core_entry.sop && !dut.core_entry.marker
              && !dut.core_entry.last) begin
            forced_entry     = dut.core_entry;
            forced_entry.sop = 1'b1;
            force dut.core_entry = forced_entry;
            @(posedge clk_core);
            #0.1;
            release dut.core_entry;
            forced = 1'b1;
          end
        end
      end
    join
    drain();
    check(tp_frames == tp_before + int'(classified) && tp_bad_frames == bad_before + int'(classified)
            && !tp_open && hrx_frames == hrx_before, $sformatf(
          "%s frame cut by a start: %0d frames, %0d bad, %0d host frames",
          classified ? "classified" : "unclassified",
          tp_frames - tp_before,
          tp_bad_frames - bad_before,
          hrx_frames - hrx_before
          ));
    check(cnt_seen[CNT_RX_FIFO_DROP] == drop_before + 2, $sformatf(
          "%s frame cut by a start and the start's frame counted %0d FIFO drops",
          classified ? "classified" : "unclassified",
          cnt_seen[CNT_RX_FIFO_DROP] - drop_before
          ));
    send(build(transport_desc(0, 0, 64)), 0, 1);
    drain();
    check(exp_tp.size() == 0 && tp_errors == 0 && tp_frames == tp_before + int'(classified) + 1,
          "frame after a frame cut by a start");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    string dump_file;
    if ($value$plusargs("dump_frames=%s", dump_file)) dump_fd = $fopen(dump_file, "w");
    cfg_net = '{mac: LocalMac, ip4: LocalIp4, ip6: LocalIp6, port: LocalPort};
    for (int i = 0; i < NumCnt; i++) begin
      cnt_seen[i]   = 0;
      cnt_expect[i] = 0;
    end
    repeat (4) @(posedge clk_core);
    #0.2;
    rst_core_n = 1'b1;
    @(posedge clk_mac);
    #0.2;
    rst_mac_n = 1'b1;
    repeat (20) @(posedge clk_mac);

    directed();
    length_cases();
    check(exp_tp.size() == 0 && exp_hrx.size() == 0, "every directed frame delivered");
    check(tp_errors == 0 && hrx_errors == 0, "directed frames match the reference");
    check(stamp_errors == 0, "ingress stamps of directed frames");
    for (int i = 0; i <= CNT_RX_PTP; i++) begin
      check(cnt_seen[i] == cnt_expect[i], $sformatf(
            "counter %0d: %0d seen, %0d expected", i, cnt_seen[i], cnt_expect[i]));
    end

    line_rate(150);
    check(exp_tp.size() == 0 && exp_hrx.size() == 0, "every line-rate frame delivered");
    check(tp_errors == 0 && hrx_errors == 0 && stamp_errors == 0,
          "line-rate frames match the reference");
    for (int i = 0; i <= CNT_RX_PTP; i++) begin
      check(cnt_seen[i] == cnt_expect[i], $sformatf(
            "counter %0d after line rate: %0d, %0d", i, cnt_seen[i], cnt_expect[i]));
    end

    resets();
    line_rate(40);
    check(exp_tp.size() == 0 && exp_hrx.size() == 0 && tp_errors == 0 && hrx_errors == 0,
          "traffic after the reset tests");
    check(cnt_seen[CNT_RX_FIFO_DROP] > 0, "frames lost to resets are counted");

    $display("%0d frames sent, %0d transport and %0d host frames delivered", frames_sent,
             tp_frames, hrx_frames);
    $display("hold FIFO occupancy at most %0d beats", hold_max);
    $display("last beat at the MAC to eop at the output: at most %0.1f ns", latency_max);
    if (dump_fd != 0) $fclose(dump_fd);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "receive parser test failed");
    $finish;
  end

  initial begin
    #(Watchdog * 1.0 * CorePeriod);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog expired");
  end

endmodule
