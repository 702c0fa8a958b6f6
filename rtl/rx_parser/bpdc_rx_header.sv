// =============================================================================
// bpdc_rx_header.sv : frame delineation, header fields and classification
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_rx_header
  import bpdc_pkg::*;
  import bpdc_rx_pkg::*;
(
    input logic          clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic          rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    input bpdc_cfg_net_t cfg_net_i,

    // From the MAC-side FIFO
    input  logic      fifo_empty_i,
    input  rx_entry_t fifo_rdata_i,
    input  logic      fifo_peer_rst_i,
    output logic      fifo_pop_o,

    // Beats with their checksum regions
    output logic          beat_valid_o,
    output rx_beat_t      beat_o,
    output rx_regions_t   regions_o,
    output rx_frame_end_t frame_end_o,

    // One record per frame, at its decision
    output logic       record_valid_o,
    output rx_record_t record_o,

    // One pulse per frame lost to a reset of either side
    output logic fifo_drop_o,
    output logic reset_drop_o
);

  // ===========================================================================
  // FIFO read
  // ===========================================================================

  logic      read_valid_q;
  rx_entry_t read_q;

  assign fifo_pop_o = !fifo_empty_i;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= !fifo_empty_i;
    end
  end

  always_ff @(posedge clk_i) begin
    read_q <= fifo_rdata_i;
  end

  // ===========================================================================
  // Frame delineation
  // ===========================================================================

  // The core side drops beats until a start of frame. A start inside an open
  // frame, or a MAC reset during one, closes that frame with a cut beat. A
  // start that arrives inside an open frame is itself dropped, since its
  // slot carries the cut beat.
  logic                        in_frame_q;
  logic         [BeatIdxW-1:0] idx_q;
  bpdc_tstamp_t                stamp_q;
  logic         [  DropCntW:0] drop_pending_q;
  logic                        is_beat;
  logic                        take_beat;
  logic                        cut_by_start;
  logic                        cut_by_reset;
  logic                        next_valid;
  rx_beat_t                    next_beat;
  logic         [BeatIdxW-1:0] idx_inc;
  logic         [  DropCntW:0] drop_add;

  assign is_beat      = read_valid_q && !read_q.marker;
  assign cut_by_start = is_beat && read_q.sop && in_frame_q;
  assign cut_by_reset = !is_beat && in_frame_q && fifo_peer_rst_i;
  assign take_beat    = is_beat && !cut_by_start && (read_q.sop || in_frame_q);
  assign idx_inc      = (idx_q == '1) ? idx_q : idx_q + BeatIdxW'(1);

  always_comb begin
    next_valid     = take_beat || cut_by_start || cut_by_reset;
    next_beat      = '0;
    next_beat.data = read_q.data;
    next_beat.keep = read_q.keep;
    next_beat.last = read_q.last;
    next_beat.user = read_q.user;
    next_beat.idx  = read_q.sop ? '0 : idx_inc;
    if (cut_by_start || cut_by_reset) begin
      next_beat      = '0;
      next_beat.last = 1'b1;
      next_beat.cut  = 1'b1;
      next_beat.idx  = idx_inc;
    end
  end

  always_comb begin
    drop_add = '0;
    if (read_valid_q && read_q.marker) begin
      drop_add = (DropCntW + 1)'(read_q.data[DropCntW-1:0]);
    end
    if (cut_by_start) begin
      drop_add = (DropCntW + 1)'(2);
    end
    if (cut_by_reset) begin
      drop_add = drop_add + (DropCntW + 1)'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      in_frame_q     <= 1'b0;
      idx_q          <= '0;
      drop_pending_q <= '0;
    end else begin
      if (cut_by_start || cut_by_reset) begin
        in_frame_q <= 1'b0;
      end else if (take_beat) begin
        in_frame_q <= !read_q.last;
        idx_q      <= next_beat.idx;
      end

      // The marker count is released one pulse per cycle
      drop_pending_q <= drop_pending_q + drop_add - (DropCntW + 1)'(drop_pending_q != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_beat && read_q.sop) begin
      stamp_q <= read_q.stamp;
    end
  end

  assign fifo_drop_o = (drop_pending_q != '0);

  // A frame lost while the MAC side looked for a start after its reset
  logic reset_drop_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      reset_drop_q <= 1'b0;
    end else begin
      reset_drop_q <= read_valid_q && read_q.marker && read_q.data[DropCntW];
    end
  end

  assign reset_drop_o = reset_drop_q;

  // ===========================================================================
  // Header capture
  // ===========================================================================

  logic                             beat1_valid_q;
  rx_beat_t                         beat1_q;
  logic                             beat2_valid_q;
  rx_beat_t                         beat2_q;
  bpdc_tstamp_t                     stamp2_q;
  logic         [HdrBytes-1:0][7:0] hdr_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      beat1_valid_q <= 1'b0;
      beat2_valid_q <= 1'b0;
    end else begin
      beat1_valid_q <= next_valid;
      beat2_valid_q <= beat1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    beat1_q  <= next_beat;
    beat2_q  <= beat1_q;
    stamp2_q <= stamp_q;
  end

  // The header is reset, because the checksum regions of a frame are decoded
  // while bytes that the frame has not written yet still hold old values.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      hdr_q <= '0;
    end else begin
      for (int i = 0; i < HdrBytes; i++) begin
        if (beat1_valid_q && !beat1_q.cut && beat1_q.idx == BeatIdxW'(i / 8)) begin
          hdr_q[i] <= beat1_q.data[8*(i%8)+:8];
        end
      end
    end
  end

  // ===========================================================================
  // Header fields
  // ===========================================================================

  function automatic logic [15:0] field16(input logic [HdrBytes-1:0][7:0] hdr, input int offset);
    return {hdr[offset], hdr[offset+1]};
  endfunction

  logic [    47:0] dst_mac;
  logic [    47:0] src_mac;
  logic            vlan;
  logic [    15:0] etype;
  logic            is_ip4;
  logic            is_ip6;
  logic [     7:0] ip4_ver_ihl;
  logic [    15:0] ip4_total;
  logic [    13:0] ip4_frag;
  logic [     7:0] ip4_proto;
  logic [    31:0] ip4_src;
  logic [    31:0] ip4_dst;
  logic [     3:0] ip6_ver;
  logic [    15:0] ip6_plen;
  logic [     7:0] ip6_next;
  logic [   127:0] ip6_src;
  logic [   127:0] ip6_dst;
  logic [    15:0] udp_sport;
  logic [    15:0] udp_dport;
  logic [    15:0] udp_len;
  logic [    15:0] udp_csum;
  logic [PosW-1:0] l3_pos;
  logic [PosW-1:0] l4_pos;

  always_comb begin
    int l3;
    int l4;
    dst_mac     = {hdr_q[0], hdr_q[1], hdr_q[2], hdr_q[3], hdr_q[4], hdr_q[5]};
    src_mac     = {hdr_q[6], hdr_q[7], hdr_q[8], hdr_q[9], hdr_q[10], hdr_q[11]};
    vlan        = (field16(hdr_q, 12) == EtypeVlan);
    etype       = vlan ? field16(hdr_q, 16) : field16(hdr_q, 12);
    is_ip4      = (etype == EtypeIp4);
    is_ip6      = (etype == EtypeIp6);

    // IPv4 and IPv6 fields at both network header offsets
    l3          = vlan ? 18 : 14;
    ip4_ver_ihl = hdr_q[l3];
    ip4_total   = field16(hdr_q, l3 + 2);
    ip4_frag    = 14'(field16(hdr_q, l3 + 6));
    ip4_proto   = hdr_q[l3+9];
    ip6_ver     = hdr_q[l3][7:4];
    ip6_plen    = field16(hdr_q, l3 + 4);
    ip6_next    = hdr_q[l3+6];
    for (int i = 0; i < 4; i++) begin
      ip4_src[8*(3-i)+:8] = hdr_q[l3+12+i];
      ip4_dst[8*(3-i)+:8] = hdr_q[l3+16+i];
    end
    for (int i = 0; i < 16; i++) begin
      ip6_src[8*(15-i)+:8] = hdr_q[l3+8+i];
      ip6_dst[8*(15-i)+:8] = hdr_q[l3+24+i];
    end

    // UDP fields at one of four transport header offsets
    l4 = l3 + (is_ip6 ? 40 : 20);
    udp_sport = field16(hdr_q, l4);
    udp_dport = field16(hdr_q, l4 + 2);
    udp_len   = field16(hdr_q, l4 + 4);
    udp_csum  = field16(hdr_q, l4 + 6);
    l3_pos    = PosW'(l3);
    l4_pos    = PosW'(l4);
  end

  // ===========================================================================
  // Checksum regions
  // ===========================================================================

  logic [PosW-1:0] beat_pos;
  logic            len_seen;

  assign beat_pos = {beat2_q.idx, 3'd0};
  assign len_seen = (beat_pos + PosW'(7) >= l4_pos + PosW'(5));

  // The UDP sum covers the addresses of the pseudo-header, which sit just
  // before the UDP header in both IP versions, so one region holds both
  always_comb begin
    regions_o = '0;
    if (is_ip4) begin
      regions_o.ip_start  = l3_pos;
      regions_o.ip_end    = l3_pos + PosW'(20);
      regions_o.udp_start = l3_pos + PosW'(12);
    end else if (is_ip6) begin
      regions_o.udp_start = l3_pos + PosW'(8);
    end
    if (is_ip4 || is_ip6) begin
      regions_o.udp_end = len_seen ? l4_pos + PosW'(udp_len) : '1;
    end
  end

  // ===========================================================================
  // Classification
  // ===========================================================================

  logic      [PosW-1:0] frame_len;
  logic      [     3:0] keep_bytes;
  logic                 decide;
  logic                 decided_q;
  logic                 mac_local;
  logic                 mac_bcast;
  logic                 mac_ptp;
  logic                 ip4_udp;
  logic                 ip6_udp;
  logic                 ip_local;
  logic                 ip_mcast;
  logic                 ptp_port;
  logic                 runt;
  rx_class_e            rclass;
  logic                 bad_lengths;
  logic      [    15:0] payload_len;

  always_comb begin
    keep_bytes = '0;
    for (int b = 0; b < KeepW; b++) begin
      if (beat2_q.keep[b]) keep_bytes = 4'(b + 1);
    end
  end

  assign frame_len = beat_pos + PosW'(keep_bytes);
  assign decide    = beat2_valid_q && !decided_q && (beat2_q.last || beat2_q.idx == BeatIdxW'(DecideBeat));

  always_comb begin
    mac_local = (dst_mac == cfg_net_i.mac);
    mac_bcast = (dst_mac == '1);
    mac_ptp   = 1'b0;
    for (int i = 0; i < NumPtpMac; i++) begin
      if (dst_mac == PtpMac[i]) mac_ptp = 1'b1;
    end

    ip4_udp = is_ip4 && (ip4_ver_ihl == 8'h45) && (ip4_frag == '0)
        && (ip4_proto == ProtoUdp) && (frame_len >= l4_pos + PosW'(8));
    ip6_udp = is_ip6 && (ip6_ver == 4'd6) && (ip6_next == ProtoUdp)
        && (frame_len >= l4_pos + PosW'(8));
    ip_local = is_ip6 ? (ip6_dst == cfg_net_i.ip6) : (ip4_dst == cfg_net_i.ip4);
    ip_mcast = is_ip6 ? (ip6_dst[127:120] == 8'hFF) : (ip4_dst[31:28] == 4'hE);
    ptp_port = (udp_dport == PortPtpEvent) || (udp_dport == PortPtpGeneral);
    runt = (frame_len < l3_pos);

    if (beat2_q.cut || runt || !(mac_local || mac_bcast || mac_ptp)) begin
      rclass = RCLASS_DROP;
    end else if (etype == EtypePtp) begin
      rclass = RCLASS_PTP;
    end else if ((ip4_udp || ip6_udp) && ip_local && (udp_dport == cfg_net_i.port)) begin
      rclass = RCLASS_TRANSPORT;
    end else if ((ip4_udp || ip6_udp) && (ip_local || ip_mcast) && ptp_port) begin
      rclass = RCLASS_PTP;
    end else if (mac_local || mac_bcast) begin
      rclass = RCLASS_HOST;
    end else begin
      rclass = RCLASS_DROP;
    end

    payload_len = udp_len - 16'd8;
    bad_lengths = (udp_len < 16'd8) || (is_ip4 && (ip4_total != udp_len + 16'd20))
        || (is_ip6 && (ip6_plen != udp_len));
  end

  // ===========================================================================
  // Frame state and record
  // ===========================================================================

  // The decision is held for the rest of the frame so that the end of frame
  // sees it even when it comes in a later beat
  rx_class_e            class_q;
  logic                 check_udp_q;
  logic                 check_ip4_q;
  logic                 malformed_q;
  logic      [PosW-1:0] udp_end_q;
  logic      [    15:0] udp_len_q;
  logic                 ipv6_q;
  rx_class_e            frame_class;
  logic                 frame_check_udp;
  logic                 frame_check_ip4;
  logic                 frame_malformed;
  logic      [PosW-1:0] frame_udp_end;
  logic      [    15:0] frame_udp_len;
  logic                 frame_ipv6;
  logic                 udp_checked;
  logic      [PosW-1:0] payload_pos;

  assign udp_checked = (ip4_udp || ip6_udp) && (rclass == RCLASS_TRANSPORT || (rclass == RCLASS_PTP
      && etype != EtypePtp));
  assign payload_pos = l4_pos + PosW'(8);

  // A UDP length can end past the widest frame position, where the end wraps
  // in PosW bits. The carry marks such a length as too long.
  logic [1:0] udp_end_carry;
  logic       udp_end_far;

  assign udp_end_carry = 2'(((PosW + 2)'(l4_pos) + (PosW + 2)'(udp_len)) >> PosW);
  assign udp_end_far   = (udp_end_carry != '0);

  always_comb begin
    if (decide) begin
      frame_class = rclass;
      frame_check_udp = udp_checked;
      frame_check_ip4 = is_ip4 && (ip4_ver_ihl == 8'h45) && (frame_len >= l3_pos + PosW'(20))
          && (rclass != RCLASS_DROP);
      frame_malformed = (udp_checked && (bad_lengths || udp_end_far)) || (rclass == RCLASS_TRANSPORT
          && ((payload_len[2:0] != '0) || (payload_len < 16'(MinTransportPayload))));
      frame_udp_end = l4_pos + PosW'(udp_len);
      frame_udp_len = udp_len;
      frame_ipv6 = is_ip6;
    end else begin
      frame_class     = class_q;
      frame_check_udp = check_udp_q;
      frame_check_ip4 = check_ip4_q;
      frame_malformed = malformed_q;
      frame_udp_end   = udp_end_q;
      frame_udp_len   = udp_len_q;
      frame_ipv6      = ipv6_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      decided_q      <= 1'b0;
      record_valid_o <= 1'b0;
    end else begin
      record_valid_o <= decide;
      if (beat2_valid_q) begin
        decided_q <= (decided_q || decide) && !beat2_q.last;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (decide) begin
      class_q             <= frame_class;
      check_udp_q         <= frame_check_udp;
      check_ip4_q         <= frame_check_ip4;
      malformed_q         <= frame_malformed;
      udp_end_q           <= frame_udp_end;
      udp_len_q           <= frame_udp_len;
      ipv6_q              <= frame_ipv6;

      record_o.rclass     <= rclass;
      record_o.peer.ipv6  <= is_ip6;
      record_o.peer.mac   <= src_mac;
      record_o.peer.ip    <= is_ip6 ? ip6_src : 128'(ip4_src);
      record_o.peer.port  <= udp_sport;
      record_o.stamp      <= stamp2_q;
      record_o.first_beat <= BeatIdxW'(payload_pos >> 3);
      record_o.shift6     <= (payload_pos[2:0] == 3'd6);
      record_o.words      <= WordCntW'((payload_len + 16'd7) >> 3);
    end
  end

  // ===========================================================================
  // Beat and end of frame
  // ===========================================================================

  always_comb begin
    frame_end_o           = '0;
    frame_end_o.rclass    = frame_class;
    frame_end_o.runt      = runt;
    frame_end_o.cut       = beat2_q.cut;
    frame_end_o.user      = beat2_q.user;
    frame_end_o.malformed = frame_malformed || (frame_check_udp && (frame_len < frame_udp_end));
    frame_end_o.check_ip4 = frame_check_ip4;
    frame_end_o.check_udp = frame_check_udp;
    frame_end_o.ipv6      = frame_ipv6;
    frame_end_o.udp_zero  = (udp_csum == '0);
    frame_end_o.udp_len   = frame_udp_len;
  end

  assign beat_valid_o = beat2_valid_q;
  assign beat_o       = beat2_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_ctrl_known, {beat_valid_o, record_valid_o, fifo_drop_o, reset_drop_o},
                     clk_i, rst_n_i)
  `BPDC_ASSERT(a_record_per_frame, !(beat_valid_o && beat_o.last) || decided_q || decide, clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_drop_no_wrap, drop_pending_q != '1, clk_i, rst_n_i)
  `BPDC_COVER(c_cut_by_reset, cut_by_reset, clk_i, rst_n_i)
  `BPDC_COVER(c_cut_by_start, cut_by_start, clk_i, rst_n_i)
  `BPDC_COVER(c_vlan, decide && vlan, clk_i, rst_n_i)
  `BPDC_COVER(c_ip6_udp, decide && ip6_udp, clk_i, rst_n_i)

endmodule
