// =============================================================================
// bpdc_tx_framer.sv : Ethernet, IP and UDP framing with checksums
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_tx_framer
  import bpdc_pkg::*;
#(
    localparam int unsigned FifoW = DataW + KeepW + 2
) (
    input logic                         clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic                         rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    input bpdc_cfg_net_t                cfg_net_i,
    input bpdc_cfg_dest_t [NumDest-1:0] cfg_dest_i,

    // Frame starts from the scheduler
    input  logic start_rt_i,
    input  logic start_ctl_i,
    input  logic start_htx_i,
    input  logic start_ring_i,
    output logic idle_o,

    // Sealed real-time packet
    input  logic [DestW-1:0] rt_dest_i,
    input  logic [     11:0] rt_words_i,
    // The packet's sum is rt_sum_new_i when rt_sum_pick_new_i is set, and
    // rt_sum_held_i otherwise
    input  logic [     31:0] rt_sum_new_i,
    input  logic [     31:0] rt_sum_held_i,
    input  logic             rt_sum_pick_new_i,
    input  logic             rt_pay_valid_i,
    output logic             rt_pay_ready_o,
    input  logic [DataW-1:0] rt_pay_data_i,
    input  logic             rt_pay_last_i,

    // Control packet
    input bpdc_ctl_pkt_t         ctl_pkt_i,
    input logic          [ 31:0] ctl_sum_i,
    input logic          [127:0] ctl_tag_i,

    // Stored settled frame, complete and big-endian
    input  logic             ring_valid_i,
    output logic             ring_ready_o,
    input  logic [DataW-1:0] ring_data_i,
    input  logic [KeepW-1:0] ring_keep_i,
    input  logic             ring_last_i,
    // A cut read ends with one beat that keeps no byte
    input  logic             ring_cut_i,

    // Host and PTP frames
    input  logic               htx_valid_i,
    output logic               htx_ready_o,
    input  bpdc_host_tx_beat_t htx_beat_i,

    // Clock-crossing FIFO
    output logic             push_o,
    output logic [FifoW-1:0] push_data_o,
    input  logic             fifo_full_i,
    input  logic             mac_rst_i,

    // Frame finished
    output logic done_o,
    output logic done_dropped_o,
    output logic done_rt_o,
    output logic done_ctl_o,
    output logic done_ptp_o,
    output logic done_ring_o
);

  // ===========================================================================
  // Address sums
  // ===========================================================================

  localparam logic [15:0] Ip4Fixed = 16'hC511;

  // Addresses are summed continuously, so a register write reaches the
  // checksums a few cycles later
  logic                     cfg_step_q;
  logic [       31:0]       src6_sum;
  logic [       31:0]       src6_sum_q;
  logic [       16:0]       src4_sum_q;
  logic                     src6_valid;
  logic [NumDest-1:0]       dst_valid;
  logic [NumDest-1:0][31:0] dst_sum;
  logic [NumDest-1:0][31:0] dst_sum_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      cfg_step_q <= 1'b0;
    end else begin
      cfg_step_q <= !cfg_step_q;
    end
  end

  bpdc_tx_csum_acc u_src6_sum (
      .clk_i      (clk_i),
      .rst_n_i    (rst_n_i),
      .valid_i    (1'b1),
      .first_i    (!cfg_step_q),
      .last_i     (cfg_step_q),
      .data_i     (cfg_step_q ? cfg_net_i.ip6[63:0] : cfg_net_i.ip6[127:64]),
      .sum_valid_o(src6_valid),
      .sum_o      (src6_sum)
  );

  for (genvar d = 0; d < NumDest; d++) begin : g_dst_sum
    logic [63:0] high;
    logic [63:0] low;

    assign high = cfg_dest_i[d].peer.ipv6 ? cfg_dest_i[d].peer.ip[127:64] : 64'd0;
    assign low  = cfg_dest_i[d].peer.ipv6 ? cfg_dest_i[d].peer.ip[63:0]
                                          : {32'd0, cfg_dest_i[d].peer.ip[31:0]};

    bpdc_tx_csum_acc u_sum (
        .clk_i      (clk_i),
        .rst_n_i    (rst_n_i),
        .valid_i    (1'b1),
        .first_i    (!cfg_step_q),
        .last_i     (cfg_step_q),
        .data_i     (cfg_step_q ? low : high),
        .sum_valid_o(dst_valid[d]),
        .sum_o      (dst_sum[d])
    );

    always_ff @(posedge clk_i) begin
      if (dst_valid[d]) begin
        dst_sum_q[d] <= dst_sum[d];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    src4_sum_q <= {1'b0, cfg_net_i.ip4[31:16]} + {1'b0, cfg_net_i.ip4[15:0]};
    if (src6_valid) begin
      src6_sum_q <= src6_sum;
    end
  end

  // Per destination, the UDP sum without payload and length, and the IPv4
  // header sum without length
  logic [NumDest-1:0][31:0] rt_pair_q;
  logic [NumDest-1:0][17:0] rt_ports_q;
  logic [NumDest-1:0][31:0] rt_udp_base_q;
  logic [NumDest-1:0][16:0] rt_dst4_q;
  logic [NumDest-1:0][18:0] rt_ip_base_q;

  for (genvar d = 0; d < NumDest; d++) begin : g_rt_base
    always_ff @(posedge clk_i) begin
      rt_pair_q[d] <= (cfg_dest_i[d].peer.ipv6 ? src6_sum_q : {15'd0, src4_sum_q}) + dst_sum_q[d];
      rt_ports_q[d] <= {2'b0, cfg_dest_i[d].src_port} + {2'b0, cfg_dest_i[d].peer.port} + 18'd17;
      rt_udp_base_q[d] <= rt_pair_q[d] + {14'd0, rt_ports_q[d]};
      rt_dst4_q[d] <= {1'b0, cfg_dest_i[d].peer.ip[31:16]} + {1'b0, cfg_dest_i[d].peer.ip[15:0]};
      rt_ip_base_q[d] <= {2'b0, src4_sum_q} + {2'b0, rt_dst4_q[d]} + {3'b0, Ip4Fixed};
    end
  end

  // ===========================================================================
  // Frame state
  // ===========================================================================

  typedef enum logic [2:0] {
    FR_IDLE,
    FR_HDR,
    FR_PAY,
    FR_TAIL,
    FR_HTX,
    FR_RING
  } frame_state_e;

  frame_state_e         state_q;
  logic                 is_rt_q;
  logic                 is_ptp_q;
  logic                 dropped_q;
  logic         [  2:0] hdr_index_q;
  logic         [  2:0] ctl_index_q;
  logic         [ 47:0] carry_q;

  // Fields latched at the start
  logic                 ipv6_q;
  logic         [ 47:0] dst_mac_q;
  logic         [127:0] dst_ip_q;
  logic         [ 15:0] src_port_q;
  logic         [ 15:0] dst_port_q;
  logic         [ 15:0] udp_len_q;
  logic         [ 31:0] src_sum_q;
  logic         [ 31:0] var_sum_q;
  logic         [255:0] ctl_hdr_q;
  logic         [127:0] ctl_tag_q;

  logic                 start;
  logic         [ 11:0] words;
  logic         [ 15:0] start_sport;
  logic         [ 15:0] start_dport;
  logic         [ 31:0] start_dst4;

  assign start = start_rt_i || start_ctl_i;
  assign words = start_rt_i ? rt_words_i : 12'd6;
  assign start_sport = start_rt_i ? cfg_dest_i[rt_dest_i].src_port : cfg_net_i.port;
  assign start_dport = start_rt_i ? cfg_dest_i[rt_dest_i].peer.port : ctl_pkt_i.peer.port;
  assign start_dst4 = start_rt_i ? cfg_dest_i[rt_dest_i].peer.ip[31:0] : ctl_pkt_i.peer.ip[31:0];

  // The first header word holds only MAC addresses, so it leaves in the
  // cycle the frame is chosen
  logic [63:0] start_word;

  assign start_word = {
    start_rt_i ? cfg_dest_i[rt_dest_i].peer.mac : ctl_pkt_i.peer.mac, cfg_net_i.mac[47:32]
  };

  // Checksum terms
  logic [17:0] ctl_ports_q;
  logic [16:0] ip_dst_q;
  logic [16:0] udp_len2_q;
  logic [15:0] ip_len_q;

  always_ff @(posedge clk_i) begin
    if (start) begin
      if (start_rt_i) begin
        ipv6_q     <= cfg_dest_i[rt_dest_i].peer.ipv6;
        dst_mac_q  <= cfg_dest_i[rt_dest_i].peer.mac;
        dst_ip_q   <= cfg_dest_i[rt_dest_i].peer.ip;
        src_port_q <= cfg_dest_i[rt_dest_i].src_port;
        dst_port_q <= cfg_dest_i[rt_dest_i].peer.port;
      end else begin
        ipv6_q     <= ctl_pkt_i.peer.ipv6;
        dst_mac_q  <= ctl_pkt_i.peer.mac;
        dst_ip_q   <= ctl_pkt_i.peer.ip;
        src_port_q <= cfg_net_i.port;
        dst_port_q <= ctl_pkt_i.peer.port;
        var_sum_q  <= ctl_sum_i;
      end
      src_sum_q <= (start_rt_i ? cfg_dest_i[rt_dest_i].peer.ipv6 : ctl_pkt_i.peer.ipv6)
                 ? src6_sum_q : {15'd0, src4_sum_q};
      udp_len_q <= {1'b0, words, 3'd0} + 16'd8;
      ctl_hdr_q <= ctl_pkt_i.hdr;
      ctl_tag_q <= ctl_tag_i;

      ctl_ports_q <= {2'b0, start_sport} + {2'b0, start_dport} + 18'd17;
      ip_dst_q <= {1'b0, start_dst4[31:16]} + {1'b0, start_dst4[15:0]};
      udp_len2_q <= {{1'b0, words} + 13'd1, 4'd0};
      ip_len_q <= {1'b0, words, 3'd0} + 16'd28;
    end
  end

  // ===========================================================================
  // Checksum pipeline
  // ===========================================================================

  // UDP covers both addresses, the ports, the protocol, the length twice
  // and the sealed payload; IPv4 covers its fixed fields, length and addresses.
  // A real-time frame takes its base sums from the destination, so both
  // checksums are ready four cycles after its start. A control frame builds
  // its base sums in two more cycles. Header words from 3 on wait for the
  // sums. The MAC takes word 3 some nine cycles after word 0, so the wait
  // cannot starve it.
  logic [ 1:0] ctl_step_q;
  logic [31:0] ctl_udp_q;
  logic [18:0] ctl_ip_q;
  logic [31:0] udp_base_q;
  logic [18:0] ip_base_q;
  logic [31:0] udp_s_q;
  logic [16:0] udp_f_q;
  logic [15:0] udp_g_q;
  logic [18:0] ip_s_q;
  logic [16:0] ip_f_q;
  logic [15:0] ip_g_q;
  logic [15:0] udp_csum;
  logic [15:0] ip_csum;

  // Cycles since the base sums were loaded
  logic [ 1:0] base_age_q;
  logic        sums_ready;

  assign sums_ready = (base_age_q == 2'd3);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      ctl_step_q <= '0;
      base_age_q <= '0;
    end else begin
      ctl_step_q <= {ctl_step_q[0], start_ctl_i};
      if (start || ctl_step_q[1]) begin
        base_age_q <= '0;
      end else if (base_age_q != 2'd3) begin
        base_age_q <= base_age_q + 2'd1;
      end
    end
  end

  // Control base sums
  always_ff @(posedge clk_i) begin
    if (ctl_step_q[0]) begin
      ctl_udp_q <= src_sum_q + var_sum_q;
      ctl_ip_q  <= {2'b0, src4_sum_q} + {2'b0, ip_dst_q} + {3'b0, Ip4Fixed};
    end
  end

  // Both candidate sums of a real-time packet are added to the base and the
  // result picked after, because the sealed buffer's pick comes late
  logic [31:0] rt_base_new;
  logic [31:0] rt_base_held;

  assign rt_base_new  = rt_sum_new_i + rt_udp_base_q[rt_dest_i];
  assign rt_base_held = rt_sum_held_i + rt_udp_base_q[rt_dest_i];

  always_ff @(posedge clk_i) begin
    if (start_rt_i) begin
      udp_base_q <= rt_sum_pick_new_i ? rt_base_new : rt_base_held;
      ip_base_q  <= rt_ip_base_q[rt_dest_i];
    end else if (ctl_step_q[1]) begin
      udp_base_q <= ctl_udp_q + {14'd0, ctl_ports_q};
      ip_base_q  <= ctl_ip_q;
    end
  end

  // Length and fold
  always_ff @(posedge clk_i) begin
    udp_s_q <= udp_base_q + {15'd0, udp_len2_q};
    ip_s_q  <= ip_base_q + {3'd0, ip_len_q};

    udp_f_q <= {1'b0, udp_s_q[31:16]} + {1'b0, udp_s_q[15:0]};
    ip_f_q  <= {1'b0, 13'd0, ip_s_q[18:16]} + {1'b0, ip_s_q[15:0]};

    udp_g_q <= udp_f_q[15:0] + {15'd0, udp_f_q[16]};
    ip_g_q  <= ip_f_q[15:0] + {15'd0, ip_f_q[16]};
  end

  // A computed UDP checksum of zero is sent as all ones
  assign udp_csum = (udp_g_q == 16'hFFFF) ? 16'hFFFF : ~udp_g_q;
  assign ip_csum  = ~ip_g_q;

  // ===========================================================================
  // Header bytes
  // ===========================================================================

  logic [511:0] hdr;
  logic [  2:0] hdr_last;
  logic [ 47:0] hdr_carry;
  logic [ 63:0] hdr_word;

  always_comb begin
    if (ipv6_q) begin
      hdr = {
        dst_mac_q,
        cfg_net_i.mac,
        16'h86DD,
        32'h6000_0000,
        udp_len_q,
        8'd17,
        8'd64,
        cfg_net_i.ip6,
        dst_ip_q,
        src_port_q,
        dst_port_q,
        udp_len_q,
        udp_csum,
        16'd0
      };
    end else begin
      hdr = {
        dst_mac_q,
        cfg_net_i.mac,
        16'h0800,
        8'h45,
        8'h00,
        ip_len_q,
        16'h0000,
        16'h4000,
        8'd64,
        8'd17,
        ip_csum,
        cfg_net_i.ip4,
        dst_ip_q[31:0],
        src_port_q,
        dst_port_q,
        udp_len_q,
        udp_csum,
        176'd0
      };
    end
  end

  assign hdr_last  = ipv6_q ? 3'd6 : 3'd4;
  assign hdr_carry = ipv6_q ? hdr[63:16] : {32'd0, hdr[191:176]};
  assign hdr_word  = hdr[511-64*hdr_index_q-:64];

  // ===========================================================================
  // Payload
  // ===========================================================================

  logic        pay_valid;
  logic [63:0] pay_data;
  logic        pay_last;
  logic [63:0] ctl_word;
  logic [63:0] pay_out;
  logic [47:0] pay_carry;
  logic [63:0] tail_out;
  logic [ 7:0] tail_keep;

  always_comb begin
    case (ctl_index_q)
      3'd0:    ctl_word = ctl_hdr_q[255:192];
      3'd1:    ctl_word = ctl_hdr_q[191:128];
      3'd2:    ctl_word = ctl_hdr_q[127:64];
      3'd3:    ctl_word = ctl_hdr_q[63:0];
      3'd4:    ctl_word = ctl_tag_q[127:64];
      default: ctl_word = ctl_tag_q[63:0];
    endcase
  end

  assign pay_valid = is_rt_q ? rt_pay_valid_i : 1'b1;
  assign pay_data  = is_rt_q ? rt_pay_data_i : ctl_word;
  assign pay_last  = is_rt_q ? rt_pay_last_i : (ctl_index_q == 3'd5);

  // The header leaves 2 (IPv4) or 6 (IPv6) bytes in the last word, so
  // every payload word is split across two output words
  assign pay_out   = ipv6_q ? {carry_q, pay_data[63:48]} : {carry_q[15:0], pay_data[63:16]};
  assign pay_carry = ipv6_q ? pay_data[47:0] : {32'd0, pay_data[15:0]};
  assign tail_out  = ipv6_q ? {carry_q, 16'd0} : {carry_q[15:0], 48'd0};
  assign tail_keep = ipv6_q ? 8'h3F : 8'h03;

  // ===========================================================================
  // Output
  // ===========================================================================

  logic [63:0] out_data;
  logic [ 7:0] out_keep;
  logic        out_sop;
  logic        out_last;
  logic        pay_fire;
  logic        htx_fire;
  logic        ring_fire;
  logic        hdr_go;
  logic        start_push;

  assign rt_pay_ready_o = (state_q == FR_PAY) && is_rt_q && !fifo_full_i;
  assign htx_ready_o    = (state_q == FR_HTX) && !fifo_full_i;
  assign pay_fire       = (state_q == FR_PAY) && pay_valid && !fifo_full_i;
  assign htx_fire       = htx_valid_i && htx_ready_o;
  assign ring_ready_o   = (state_q == FR_RING) && !fifo_full_i;
  assign ring_fire      = ring_valid_i && ring_ready_o;
  assign hdr_go         = !fifo_full_i && (hdr_index_q < 3'd3 || sums_ready);
  assign start_push     = start && !fifo_full_i;

  always_comb begin
    push_o   = 1'b0;
    out_data = bpdc_lane_swap(hdr_word);
    out_keep = 8'hFF;
    out_sop  = 1'b0;
    out_last = 1'b0;
    case (state_q)
      FR_IDLE: begin
        push_o   = start_push;
        out_data = bpdc_lane_swap(start_word);
        out_sop  = 1'b1;
      end
      FR_HDR: begin
        push_o  = hdr_go;
        out_sop = (hdr_index_q == 3'd0);
      end
      FR_PAY: begin
        push_o   = pay_fire;
        out_data = bpdc_lane_swap(pay_out);
      end
      FR_TAIL: begin
        push_o   = !fifo_full_i;
        out_data = bpdc_lane_swap(tail_out);
        out_keep = tail_keep;
        out_last = 1'b1;
      end
      FR_HTX: begin
        push_o   = htx_fire;
        out_data = htx_beat_i.data;
        out_keep = htx_beat_i.keep;
        out_sop  = (hdr_index_q == 3'd0);
        out_last = htx_beat_i.last;
      end
      FR_RING: begin
        // A cut before the first word leaves nothing to abort
        push_o   = ring_fire && !(ring_cut_i && hdr_index_q == 3'd0);
        out_data = bpdc_lane_swap(ring_data_i);
        out_keep = ring_keep_i;
        out_sop  = (hdr_index_q == 3'd0);
        out_last = ring_last_i;
      end
      default: ;
    endcase
  end

  assign push_data_o = {out_sop, out_last, out_keep, out_data};

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q     <= FR_IDLE;
      is_rt_q     <= 1'b0;
      is_ptp_q    <= 1'b0;
      dropped_q   <= 1'b0;
      hdr_index_q <= '0;
      ctl_index_q <= '0;
    end else begin
      if (push_o && mac_rst_i) begin
        dropped_q <= 1'b1;
      end
      case (state_q)
        FR_IDLE: begin
          dropped_q   <= push_o && mac_rst_i;
          hdr_index_q <= start_push ? 3'd1 : 3'd0;
          ctl_index_q <= '0;
          if (start) begin
            state_q <= FR_HDR;
            is_rt_q <= start_rt_i;
          end else if (start_htx_i) begin
            state_q  <= FR_HTX;
            is_ptp_q <= (htx_beat_i.hclass == HCLASS_PTP);
          end else if (start_ring_i) begin
            state_q <= FR_RING;
          end
        end
        FR_HDR: begin
          if (hdr_go) begin
            hdr_index_q <= hdr_index_q + 3'd1;
            if (hdr_index_q == hdr_last) begin
              state_q <= FR_PAY;
              carry_q <= hdr_carry;
            end
          end
        end
        FR_PAY: begin
          if (pay_fire) begin
            carry_q     <= pay_carry;
            ctl_index_q <= ctl_index_q + 3'd1;
            if (pay_last) begin
              state_q <= FR_TAIL;
            end
          end
        end
        FR_TAIL: begin
          if (!fifo_full_i) begin
            state_q <= FR_IDLE;
          end
        end
        FR_RING: begin
          if (ring_fire) begin
            hdr_index_q <= 3'd1;
            if (ring_last_i) begin
              state_q <= FR_IDLE;
            end
          end
        end
        default: begin
          if (htx_fire) begin
            hdr_index_q <= 3'd1;
            if (htx_beat_i.last) begin
              state_q <= FR_IDLE;
            end
          end
        end
      endcase
    end
  end

  assign idle_o         = (state_q == FR_IDLE);
  assign done_o         = push_o && out_last && !((state_q == FR_RING) && ring_cut_i);
  assign done_dropped_o = dropped_q || mac_rst_i;
  assign done_rt_o      = (state_q == FR_TAIL) && is_rt_q;
  assign done_ctl_o     = (state_q == FR_TAIL) && !is_rt_q;
  assign done_ptp_o     = (state_q == FR_HTX) && is_ptp_q;
  assign done_ring_o    = (state_q == FR_RING);

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_push_known, push_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_start_idle, !(start_rt_i || start_ctl_i || start_htx_i || start_ring_i) || idle_o,
               clk_i, rst_n_i)
  `BPDC_ASSERT(a_start_one, $onehot0({start_rt_i, start_ctl_i, start_htx_i, start_ring_i}), clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_htx_start_valid, !start_htx_i || htx_valid_i, clk_i, rst_n_i)
  `BPDC_ASSERT(a_rt_words, !start_rt_i || (rt_words_i >= 12'd8), clk_i, rst_n_i)
  `BPDC_ASSERT(a_sums_ready,
               !(push_o && state_q == FR_HDR && hdr_index_q >= 3'd3) || base_age_q == 2'd3, clk_i,
               rst_n_i)
  `BPDC_ASSERT_HANDSHAKE(a_htx_in, htx_valid_i, htx_ready_o, htx_beat_i, clk_i, rst_n_i)
  `BPDC_ASSERT(a_keep_last, !push_o || out_last || out_keep == 8'hFF, clk_i, rst_n_i)
  `BPDC_COVER(c_pay_stall, (state_q == FR_PAY) && fifo_full_i, clk_i, rst_n_i)
  `BPDC_COVER(c_drop_in_frame, push_o && mac_rst_i, clk_i, rst_n_i)
  `BPDC_ASSERT(a_ring_cut_last,
               !(ring_valid_i && ring_cut_i) || (ring_last_i && ring_keep_i == '0), clk_i, rst_n_i)

endmodule
