// =============================================================================
// bpdc_tx_settle.sv : settled frame writer into the retransmit ring
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_tx_settle
  import bpdc_pkg::*;
#(
    localparam int unsigned FrameWordW  = 11,
    localparam int unsigned FrameBytesW = 14
) (
    input logic           clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic           rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    // The block's UDP port is for control packets only
    /* verilator lint_off UNUSEDSIGNAL */
    input bpdc_cfg_net_t  cfg_net_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Enables and stream numbers are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input bpdc_cfg_dest_t cfg_dest_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Sealed words of this destination's settled packet
    input logic            in_valid_i,
    // The associated-data marker is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input bpdc_seal_beat_t in_beat_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Ring words and commit
    output logic                   app_valid_o,
    output logic [ FrameWordW-1:0] app_word_o,
    output logic [      DataW-1:0] app_data_o,
    output logic                   done_valid_o,
    output logic [FrameBytesW-1:0] done_bytes_o,
    output logic                   busy_o
);

  localparam int unsigned UdpTerms = 21;
  localparam int unsigned IpTerms = 9;
  localparam logic [15:0] Ip4Fixed = 16'hC511;

  typedef enum logic [2:0] {
    ST_PAY,
    ST_TAIL,
    ST_WAIT,
    ST_SUM,
    ST_FOLD,
    ST_HDR,
    ST_DONE
  } state_e;

  // ===========================================================================
  // Fields latched at the first word
  // ===========================================================================

  state_e                  state_q;
  logic                    open_q;
  logic                    ipv6_q;
  logic   [          47:0] dst_mac_q;
  logic   [          47:0] src_mac_q;
  logic   [         127:0] dst_ip_q;
  logic   [         127:0] src_ip6_q;
  logic   [          31:0] src_ip4_q;
  logic   [          15:0] src_port_q;
  logic   [          15:0] dst_port_q;
  logic   [          47:0] first_q;
  logic   [          47:0] carry_q;
  logic   [FrameWordW-1:0] count_q;
  logic                    in_fire;
  logic   [FrameWordW-1:0] head_words;

  assign in_fire    = in_valid_i && (state_q == ST_PAY);
  assign head_words = ipv6_q ? FrameWordW'(7) : FrameWordW'(5);

  always_ff @(posedge clk_i) begin
    if (in_fire && in_beat_i.sop) begin
      ipv6_q     <= cfg_dest_i.peer.ipv6;
      dst_mac_q  <= cfg_dest_i.peer.mac;
      src_mac_q  <= cfg_net_i.mac;
      dst_ip_q   <= cfg_dest_i.peer.ip;
      src_ip6_q  <= cfg_net_i.ip6;
      src_ip4_q  <= cfg_net_i.ip4;
      src_port_q <= cfg_dest_i.src_port;
      dst_port_q <= cfg_dest_i.peer.port;
      first_q    <= in_beat_i.data[63:16];
    end
    if (in_fire) begin
      carry_q <= in_beat_i.data[47:0];
    end
  end

  // ===========================================================================
  // Payload words
  // ===========================================================================

  // The headers end 2 (IPv4) or 6 (IPv6) bytes into a word, so each payload
  // word is split across two ring words. Word 0 of the payload waits for the
  // header.
  logic [DataW-1:0] joined;
  logic [DataW-1:0] tail_word;

  assign joined    = ipv6_q ? {carry_q[47:0], in_beat_i.data[63:48]}
                            : {carry_q[15:0], in_beat_i.data[63:16]};
  assign tail_word = ipv6_q ? {carry_q[47:0], 16'd0} : {carry_q[15:0], 48'd0};

  logic        sum_valid;
  logic [31:0] pay_sum;

  bpdc_tx_csum_acc u_pay_sum (
      .clk_i      (clk_i),
      .rst_n_i    (rst_n_i),
      .valid_i    (in_fire),
      .first_i    (in_beat_i.sop),
      .last_i     (in_beat_i.eop),
      .data_i     (in_beat_i.data),
      .sum_valid_o(sum_valid),
      .sum_o      (pay_sum)
  );

  // ===========================================================================
  // Checksums, one term per cycle
  // ===========================================================================

  logic [15:0] udp_len;
  logic [15:0] ip_len;
  logic [ 4:0] term_q;
  logic [31:0] udp_acc_q;
  logic [31:0] ip_acc_q;
  logic [16:0] udp_fold_q;
  logic [16:0] ip_fold_q;
  logic [15:0] udp_term;
  logic [15:0] ip_term;
  logic [15:0] udp_sum;
  logic [15:0] ip_sum;
  logic [15:0] udp_csum;
  logic [15:0] ip_csum;
  logic [ 2:0] hdr_index_q;
  logic        fold_step_q;

  assign udp_len = {2'd0, count_q, 3'd0} + 16'd8;
  assign ip_len  = udp_len + 16'd20;

  // Pseudo-header addresses, protocol and length, then the UDP header
  always_comb begin
    udp_term = 16'd0;
    if (term_q < 5'd8) begin
      udp_term = ipv6_q ? src_ip6_q[127-16*term_q[2:0]-:16]
                        : ((term_q < 5'd2) ? src_ip4_q[31-16*term_q[0]-:16] : 16'd0);
    end else if (term_q < 5'd16) begin
      udp_term = ipv6_q ? dst_ip_q[127-16*term_q[2:0]-:16]
                        : ((term_q < 5'd10) ? dst_ip_q[31-16*term_q[2:0]-:16] : 16'd0);
    end else begin
      case (term_q)
        5'd16:   udp_term = udp_len;
        5'd17:   udp_term = 16'd17;
        5'd18:   udp_term = src_port_q;
        5'd19:   udp_term = dst_port_q;
        default: udp_term = udp_len;
      endcase
    end
  end

  always_comb begin
    case (term_q)
      5'd0:    ip_term = Ip4Fixed;
      5'd1:    ip_term = ip_len;
      5'd2:    ip_term = src_ip4_q[31:16];
      5'd3:    ip_term = src_ip4_q[15:0];
      5'd4:    ip_term = dst_ip_q[31:16];
      5'd5:    ip_term = dst_ip_q[15:0];
      default: ip_term = 16'd0;
    endcase
  end

  assign udp_sum  = udp_fold_q[15:0] + {15'd0, udp_fold_q[16]};
  assign ip_sum   = ip_fold_q[15:0] + {15'd0, ip_fold_q[16]};
  assign udp_csum = (udp_sum == 16'hFFFF) ? 16'hFFFF : ~udp_sum;
  assign ip_csum  = ~ip_sum;

  // ===========================================================================
  // Header words
  // ===========================================================================

  logic [511:0] hdr;

  always_comb begin
    if (ipv6_q) begin
      hdr = {
        dst_mac_q,
        src_mac_q,
        16'h86DD,
        32'h6000_0000,
        udp_len,
        8'd17,
        8'd64,
        src_ip6_q,
        dst_ip_q,
        src_port_q,
        dst_port_q,
        udp_len,
        udp_csum,
        first_q[47:32]
      };
    end else begin
      hdr = {
        dst_mac_q,
        src_mac_q,
        16'h0800,
        8'h45,
        8'h00,
        ip_len,
        16'h0000,
        16'h4000,
        8'd64,
        8'd17,
        ip_csum,
        src_ip4_q,
        dst_ip_q[31:0],
        src_port_q,
        dst_port_q,
        udp_len,
        udp_csum,
        first_q,
        128'd0
      };
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q     <= ST_PAY;
      open_q      <= 1'b0;
      count_q     <= '0;
      term_q      <= '0;
      hdr_index_q <= '0;
      fold_step_q <= 1'b0;
    end else begin
      case (state_q)
        ST_PAY: begin
          if (in_fire) begin
            open_q  <= !in_beat_i.eop;
            count_q <= in_beat_i.sop ? FrameWordW'(1) : count_q + FrameWordW'(1);
            if (in_beat_i.eop) begin
              state_q <= ST_TAIL;
            end
          end
        end
        ST_TAIL: state_q <= ST_WAIT;
        ST_WAIT: begin
          if (sum_valid) begin
            state_q <= ST_SUM;
            term_q  <= '0;
          end
        end
        ST_SUM: begin
          term_q <= term_q + 5'd1;
          if (32'(term_q) == UdpTerms - 1) begin
            state_q     <= ST_FOLD;
            fold_step_q <= 1'b0;
          end
        end
        ST_FOLD: begin
          fold_step_q <= 1'b1;
          if (fold_step_q) begin
            state_q     <= ST_HDR;
            hdr_index_q <= '0;
          end
        end
        ST_HDR: begin
          hdr_index_q <= hdr_index_q + 3'd1;
          if (FrameWordW'(hdr_index_q) == head_words) begin
            state_q <= ST_DONE;
          end
        end
        default: state_q <= ST_PAY;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ST_WAIT && sum_valid) begin
      udp_acc_q <= pay_sum;
      ip_acc_q  <= '0;
    end else if (state_q == ST_SUM) begin
      udp_acc_q <= udp_acc_q + {16'd0, udp_term};
      if (32'(term_q) < IpTerms) begin
        ip_acc_q <= ip_acc_q + {16'd0, ip_term};
      end
    end
    if (state_q == ST_FOLD && !fold_step_q) begin
      udp_fold_q <= {1'b0, udp_acc_q[31:16]} + {1'b0, udp_acc_q[15:0]};
      ip_fold_q  <= {1'b0, ip_acc_q[31:16]} + {1'b0, ip_acc_q[15:0]};
    end
  end

  // ===========================================================================
  // Ring writes
  // ===========================================================================

  always_comb begin
    app_valid_o = 1'b0;
    app_word_o  = '0;
    app_data_o  = joined;
    case (state_q)
      ST_PAY: begin
        app_valid_o = in_fire && !in_beat_i.sop;
        app_word_o  = head_words + count_q;
      end
      ST_TAIL: begin
        app_valid_o = 1'b1;
        app_word_o  = head_words + count_q;
        app_data_o  = tail_word;
      end
      ST_HDR: begin
        app_valid_o = 1'b1;
        app_word_o  = FrameWordW'(hdr_index_q);
        app_data_o  = hdr[511-64*hdr_index_q-:64];
      end
      default: ;
    endcase
  end

  assign done_valid_o = (state_q == ST_DONE);
  assign done_bytes_o = FrameBytesW'({count_q, 3'd0}) + (ipv6_q ? FrameBytesW'(62)
                                                                 : FrameBytesW'(42));
  assign busy_o = open_q || (state_q != ST_PAY);

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_app_known, {app_valid_o, done_valid_o}, clk_i, rst_n_i)
  `BPDC_ASSERT(a_in_when_ready, !in_valid_i || (state_q == ST_PAY), clk_i, rst_n_i)
  `BPDC_ASSERT(a_sop_first, !(in_fire && !open_q) || in_beat_i.sop, clk_i, rst_n_i)
  `BPDC_ASSERT(a_frame_fits, !app_valid_o || (32'(app_word_o) < 1127), clk_i, rst_n_i)

endmodule
