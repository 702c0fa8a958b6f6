// =============================================================================
// bpdc_ctrl_cfg.sv : global, network, slot, timer and destination registers
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_ctrl_cfg
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 512,
    parameter int unsigned WINDOW      = 64,
    parameter int unsigned NUM_RECORDS = 16384,
    parameter int unsigned NUM_PHASORS = 12
) (
    input logic clk_i,
    // The assertions' disable iff reads the reset as data
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n_i,
    /* verilator lint_on SYNCASYNCNET */

    // Register access
    input  logic [ApbAddrW-1:0] addr_i,
    input  logic [ApbAddrW-1:0] raddr_i,
    input  logic                write_i,
    input  logic [ApbDataW-1:0] wdata_i,
    input  logic                commit_i,
    output logic                hit_o,
    output logic                wr_ok_o,
    output logic [ApbDataW-1:0] rdata_o,

    // Span check of an aligner enable
    output logic             span_slow_o,
    input  logic             span_start_i,
    output logic             span_done_o,
    output logic             span_err_o,
    input  logic [StreamW:0] streams_on_i,

    // Status sources
    input logic phc_step_i,
    input logic hrx_avail_i,
    input logic ets_avail_i,
    input logic htx_busy_i,
    input logic align_sweep_i,
    input logic [NumDest-1:0] dest_sent_i,

    // Configuration
    output logic                              align_en_o,
    output logic            [        RingW:0] span_o,
    output bpdc_cfg_glb_t                     cfg_glb_o,
    output bpdc_cfg_net_t                     cfg_net_o,
    output bpdc_cfg_slot_t                    cfg_slot_o,
    output bpdc_cfg_tmr_t                     cfg_tmr_o,
    output logic            [TimerDelayW-1:0] slot_ticks_o,
    output bpdc_cfg_out_t                     cfg_out_o,
    output bpdc_cfg_epoch_t                   cfg_epoch_o,
    output bpdc_cfg_dest_t  [    NumDest-1:0] cfg_dest_o,
    output logic                              epoch_wr_o,

    // Error injection into the record store
    output logic [         1:0] ecc_mode_o,
    output logic [WordIdxW-1:0] ecc_word_o,
    input  logic                ecc_done_i
);

  // ===========================================================================
  // Reset values
  // ===========================================================================

  localparam logic [7:0] RateReset = 8'd50;
  localparam logic [NsW-1:0] BaseReset = NsW'(NsPerSec);
  localparam logic [NsW-1:0] PeriodReset = NsW'(20_000_000);
  localparam logic [NsW-1:0] DeadlineReset = NsW'(20_000_000);
  localparam logic [NsW-1:0] HorizonReset = NsW'(100_000_000);
  localparam logic [NsW-1:0] FutureReset = NsW'(20_000_000);
  localparam logic [NsW-1:0] OffnomReset = NsW'(1_000_000);
  localparam logic [15:0] TickDivReset = 16'd480;
  localparam logic [TimerDelayW-1:0] AckDelayReset = TimerDelayW'(1000);
  localparam logic [TimerDelayW-1:0] NakDelayReset = TimerDelayW'(2000);
  localparam logic [TimerDelayW-1:0] BackoffReset = TimerDelayW'(16000);
  localparam logic [7:0] GiveupReset = 8'd8;
  localparam logic [TimerDelayW-1:0] ArrivalReset = TimerDelayW'(5000);
  localparam logic [TimerDelayW-1:0] RetxReset = TimerDelayW'(20000);
  localparam logic [15:0] WindowReset = 16'd64;
  localparam logic [MtuW-1:0] MtuReset = MtuW'(1500);
  localparam logic [RecCountW-1:0] LeadReset = RecCountW'(4);

  localparam int unsigned DestShift = $clog2(RegDestStride);
  localparam int unsigned SpanSteps = RingSlots;
  localparam int unsigned AccW = NsW + 2;

  // Streams whose records fit at each span, NUM_RECORDS / (span + 2) capped
  // at NUM_STREAMS. The record rule then needs a table read and a compare
  // in place of a product in the access check.
  localparam int unsigned SpanValues = 2 ** (RingW + 1);

  function automatic logic [SpanValues-1:0][StreamW:0] stream_limits();
    logic [SpanValues-1:0][StreamW:0] limits;
    for (int unsigned span = 0; span < SpanValues; span++) begin
      limits[span] = (StreamW + 1)'((NUM_RECORDS / (span + 2) > NUM_STREAMS) ? NUM_STREAMS
                                    : NUM_RECORDS / (span + 2));
    end
    return limits;
  endfunction

  localparam logic [SpanValues-1:0][StreamW:0] StreamLimit = stream_limits();

  localparam logic [ApbDataW-1:0] Build0 = {8'(WINDOW), 7'd0, 10'(NUM_STREAMS), 7'(NumCnt)};
  localparam logic [ApbDataW-1:0] Build1 = {8'(NUM_PHASORS), 8'(NumIrq), 16'(NUM_RECORDS)};

  // ===========================================================================
  // Registers
  // ===========================================================================

  bpdc_cfg_glb_t                         glb_q;
  bpdc_cfg_net_t                         net_q;
  bpdc_cfg_slot_t                        slot_q;
  bpdc_cfg_tmr_t                         tmr_q;
  bpdc_cfg_out_t                         out_q;
  bpdc_cfg_epoch_t                       epoch_q;
  logic                                  epoch_wr_q;
  logic                                  phc_stepped_q;
  logic            [         1:0]        ecc_mode_q;
  logic            [WordIdxW-1:0]        ecc_word_q;
  logic                                  ecc_wr_q;

  logic            [ NumDest-1:0]        dest_en_q;
  logic            [ NumDest-1:0]        dest_ipv6_q;
  logic            [ NumDest-1:0]        dest_rt_en_q;
  logic            [ NumDest-1:0]        dest_settled_en_q;
  logic            [ NumDest-1:0]        dest_key_phase_q;
  logic            [ NumDest-1:0][ 47:0] dest_mac_q;
  logic            [ NumDest-1:0][ 31:0] dest_ip4_q;
  logic            [ NumDest-1:0][127:0] dest_ip6_q;
  logic            [ NumDest-1:0][ 15:0] dest_port_q;
  logic            [ NumDest-1:0][ 15:0] dest_src_port_q;
  logic            [ NumDest-1:0][ 15:0] dest_rt_stream_q;
  logic            [ NumDest-1:0][ 15:0] dest_settled_stream_q;

  // ===========================================================================
  // Address decode
  // ===========================================================================

  logic                                  in_dest;
  logic            [   DestW-1:0]        dest;
  logic            [ApbAddrW-1:0]        dest_offset;
  logic            [ApbAddrW-1:0]        dest_rel;
  logic                                  slot_shaping;
  logic                                  align_rise;

  assign dest_rel     = addr_i - RegDestBase;
  assign in_dest      = (addr_i >= RegDestBase) && (32'(dest_rel) < NumDest * 32'(RegDestStride));
  assign dest         = DestW'(dest_rel >> DestShift);
  assign dest_offset  = dest_rel & (RegDestStride - 1'b1);
  assign slot_shaping = (addr_i >= RegSlotRate) && (addr_i <= RegOffnomTol);
  assign align_rise   = !glb_q.align_en && wdata_i[1];

  assign span_slow_o  = write_i && (addr_i == RegCtrl) && align_rise;

  // Packets sent to each destination, wrapping
  logic [NumDest-1:0][31:0] dest_tx_count_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      dest_tx_count_q <= '0;
    end else begin
      for (int d = 0; d < NumDest; d++) begin
        if (dest_sent_i[d]) begin
          dest_tx_count_q[d] <= dest_tx_count_q[d] + 32'd1;
        end
      end
    end
  end

  logic                read_in_dest;
  logic [   DestW-1:0] read_dest;
  logic [ApbAddrW-1:0] read_dest_offset;
  logic [ApbAddrW-1:0] read_dest_rel;

  assign read_dest_rel = raddr_i - RegDestBase;
  assign read_in_dest     = (raddr_i >= RegDestBase)
                         && (32'(read_dest_rel) < NumDest * 32'(RegDestStride));
  assign read_dest = DestW'(read_dest_rel >> DestShift);
  assign read_dest_offset = read_dest_rel & (RegDestStride - 1'b1);

  // Access rules
  always_comb begin
    hit_o   = 1'b1;
    wr_ok_o = 1'b1;
    if (in_dest) begin
      unique case (dest_offset)
        DestCtrl, DestMacLo, DestMacHi, DestIp4, DestIp6Base, DestIp6Base + 4, DestIp6Base + 8,
            DestIp6Base + 12, DestPorts, DestStreams: begin
        end
        DestTxCount: wr_ok_o = 1'b0;
        default: hit_o = 1'b0;
      endcase
    end else begin
      unique case (addr_i)
        RegId, RegBuild0, RegBuild1, RegSlotSpan: wr_ok_o = 1'b0;
        RegCtrl, RegStatus, RegEpoch, RegEccInject, RegMacLo, RegMacHi, RegIp4, RegUdpPort, RegIp6Base,
            RegIp6Base + 4, RegIp6Base + 8, RegIp6Base + 12, RegSlotRate, RegSlotBase,
            RegSlotRecip, RegSlotPeriod, RegSlotFrac, RegDeadline, RegHorizon, RegFuture,
            RegOffnomTol, RegTickDiv, RegAckDelay, RegNakDelay, RegNakBackoff, RegGiveup,
            RegArrivalAllow, RegRetxTimeout, RegSendWindow, RegMtu, RegLeadRecords: begin
        end
        default: hit_o = 1'b0;
      endcase
      if (slot_shaping && glb_q.align_en) begin
        wr_ok_o = 1'b0;
      end
      if (addr_i == RegCtrl && align_rise && align_sweep_i) begin
        wr_ok_o = 1'b0;
      end
    end
  end

  // Read data
  always_comb begin
    rdata_o = '0;
    if (read_in_dest) begin
      unique case (read_dest_offset)
        DestCtrl:
        rdata_o = {
          27'd0,
          dest_key_phase_q[read_dest],
          dest_settled_en_q[read_dest],
          dest_rt_en_q[read_dest],
          dest_ipv6_q[read_dest],
          dest_en_q[read_dest]
        };
        DestMacLo: rdata_o = dest_mac_q[read_dest][31:0];
        DestMacHi: rdata_o = {16'd0, dest_mac_q[read_dest][47:32]};
        DestIp4: rdata_o = dest_ip4_q[read_dest];
        DestIp6Base: rdata_o = dest_ip6_q[read_dest][127:96];
        DestIp6Base + 4: rdata_o = dest_ip6_q[read_dest][95:64];
        DestIp6Base + 8: rdata_o = dest_ip6_q[read_dest][63:32];
        DestIp6Base + 12: rdata_o = dest_ip6_q[read_dest][31:0];
        DestPorts: rdata_o = {dest_port_q[read_dest], dest_src_port_q[read_dest]};
        DestStreams: rdata_o = {dest_settled_stream_q[read_dest], dest_rt_stream_q[read_dest]};
        DestTxCount: rdata_o = dest_tx_count_q[read_dest];
        default: ;
      endcase
    end else begin
      unique case (raddr_i)
        RegId: rdata_o = BlockId;
        RegBuild0: rdata_o = Build0;
        RegBuild1: rdata_o = Build1;
        RegCtrl: rdata_o = {28'd0, glb_q.hold_mode, glb_q.tx_en, glb_q.align_en, glb_q.clear_en};
        RegStatus: begin
          rdata_o = {
            27'd0, epoch_q.epoch_valid, phc_stepped_q, htx_busy_i, ets_avail_i, hrx_avail_i
          };
          rdata_o[StatusAlignSweep] = align_sweep_i;
        end
        RegEpoch: rdata_o = epoch_q.epoch;
        RegEccInject: rdata_o = {12'd0, ecc_word_q, 14'd0, ecc_mode_q};
        RegMacLo: rdata_o = net_q.mac[31:0];
        RegMacHi: rdata_o = {16'd0, net_q.mac[47:32]};
        RegIp4: rdata_o = net_q.ip4;
        RegUdpPort: rdata_o = {16'd0, net_q.port};
        RegIp6Base: rdata_o = net_q.ip6[127:96];
        RegIp6Base + 4: rdata_o = net_q.ip6[95:64];
        RegIp6Base + 8: rdata_o = net_q.ip6[63:32];
        RegIp6Base + 12: rdata_o = net_q.ip6[31:0];
        RegSlotRate: rdata_o = {24'd0, slot_q.rate};
        RegSlotBase: rdata_o = {2'd0, slot_q.base_ns};
        RegSlotRecip: rdata_o = slot_q.recip;
        RegSlotPeriod: rdata_o = {2'd0, slot_q.period_ns};
        RegSlotFrac: rdata_o = slot_q.period_frac;
        RegDeadline: rdata_o = {2'd0, slot_q.deadline_ns};
        RegHorizon: rdata_o = {2'd0, slot_q.horizon_ns};
        RegFuture: rdata_o = {2'd0, slot_q.future_ns};
        RegOffnomTol: rdata_o = {2'd0, slot_q.offnom_ns};
        RegSlotSpan: rdata_o = {26'd0, slot_q.span};
        RegTickDiv: rdata_o = {16'd0, tmr_q.tick_div};
        RegAckDelay: rdata_o = {8'd0, tmr_q.ack_delay};
        RegNakDelay: rdata_o = {8'd0, tmr_q.nak_delay};
        RegNakBackoff: rdata_o = {8'd0, tmr_q.nak_backoff_max};
        RegGiveup: rdata_o = {24'd0, tmr_q.giveup};
        RegArrivalAllow: rdata_o = {8'd0, tmr_q.arrival_allow};
        RegRetxTimeout: rdata_o = {8'd0, tmr_q.retx_timeout};
        RegSendWindow: rdata_o = {16'd0, tmr_q.send_window};
        RegMtu: rdata_o = {18'd0, out_q.mtu};
        RegLeadRecords: rdata_o = {25'd0, out_q.lead_records};
        default: ;
      endcase
    end
  end

  // ===========================================================================
  // Span engine
  // ===========================================================================

  // The span ceil((H + F) / P) is found by adding P up to 32 times while
  // PREADY is held low, because no divider is allowed.
  typedef enum logic [1:0] {
    SPAN_IDLE  = 2'd0,
    SPAN_RUN   = 2'd1,
    SPAN_CHECK = 2'd2
  } span_state_e;

  span_state_e            span_state_q;
  logic        [AccW-1:0] span_sum_q;
  logic        [AccW-1:0] span_acc_q;
  logic        [ RingW:0] span_count_q;
  logic                   horizon_short_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      span_state_q <= SPAN_IDLE;
      span_count_q <= '0;
    end else begin
      unique case (span_state_q)
        SPAN_IDLE: begin
          if (span_start_i) begin
            span_state_q <= SPAN_RUN;
            span_count_q <= '0;
          end
        end
        SPAN_RUN: begin
          if (span_acc_q >= span_sum_q || 32'(span_count_q) == SpanSteps) begin
            span_state_q <= SPAN_CHECK;
          end else begin
            span_count_q <= span_count_q + 1'b1;
          end
        end
        SPAN_CHECK: span_state_q <= SPAN_IDLE;
        default:    span_state_q <= SPAN_IDLE;
      endcase
    end
  end

  // Target in two carry-select halves, to keep the adds from the wide
  // configuration register to the span engine in one cycle
  logic [  AccW/2:0] span_sum_low;
  logic [AccW/2-1:0] span_sum_high_plain;
  logic [AccW/2-1:0] span_sum_high_carry;
  logic [AccW/2-1:0] span_sum_high;

  assign span_sum_low = (AccW / 2 + 1)'(slot_q.horizon_ns[AccW/2-1:0])
                      + (AccW / 2 + 1)'(slot_q.future_ns[AccW/2-1:0]);
  assign span_sum_high_plain = (AccW / 2)'(slot_q.horizon_ns[NsW-1:AccW/2])
                             + (AccW / 2)'(slot_q.future_ns[NsW-1:AccW/2]);
  assign span_sum_high_carry = (AccW / 2)'(slot_q.horizon_ns[NsW-1:AccW/2])
                             + (AccW / 2)'(slot_q.future_ns[NsW-1:AccW/2]) + (AccW / 2)'(1);
  assign span_sum_high = span_sum_low[AccW/2] ? span_sum_high_carry : span_sum_high_plain;

  // Running total in two carry-select halves too
  logic [  AccW/2:0] span_acc_low;
  logic [AccW/2-1:0] span_acc_high_plain;
  logic [AccW/2-1:0] span_acc_high_carry;
  logic [AccW/2-1:0] span_acc_high;

  assign span_acc_low = {1'b0, span_acc_q[AccW/2-1:0]}
                      + (AccW / 2 + 1)'(slot_q.period_ns[AccW/2-1:0]);
  assign span_acc_high_plain = span_acc_q[AccW-1:AccW/2]
                             + (AccW / 2)'(slot_q.period_ns[NsW-1:AccW/2]);
  assign span_acc_high_carry = span_acc_q[AccW-1:AccW/2]
                             + (AccW / 2)'(slot_q.period_ns[NsW-1:AccW/2]) + (AccW / 2)'(1);
  assign span_acc_high = span_acc_low[AccW/2] ? span_acc_high_carry : span_acc_high_plain;

  // The target is below 2^31 and the period below 2^30, and the run stops
  // one add after the total reaches the target, so 32 bits cannot overflow.
  // The operands are loaded in every idle cycle to keep span_start_i, which
  // comes late from the access checks, off the adder. The horizon compare is
  // registered there too, so that it stays off the PSLVERR path.
  always_ff @(posedge clk_i) begin
    if (span_state_q == SPAN_IDLE) begin
      span_sum_q      <= {span_sum_high, span_sum_low[AccW/2-1:0]};
      span_acc_q      <= '0;
      horizon_short_q <= slot_q.horizon_ns < slot_q.deadline_ns;
    end else if (span_state_q == SPAN_RUN) begin
      span_acc_q <= {span_acc_high, span_acc_low[AccW/2-1:0]};
    end
  end

  assign span_done_o = (span_state_q == SPAN_CHECK);
  // A period of 0 is refused even when horizon and future are 0 and the
  // adder stops at once with a span of 0. A horizon below the deadline is
  // refused because each settled close would then retag its ring position
  // ahead of the real-time close, which is skipped.
  assign span_err_o     = (32'(span_count_q) >= RingSlots) || (32'(span_count_q) >= WINDOW)
                       || (streams_on_i > StreamLimit[span_count_q]) || (slot_q.period_ns == '0)
                       || horizon_short_q;

  // ===========================================================================
  // Slot period in ticks
  // ===========================================================================

  bpdc_ctrl_slot_ticks #(
      .PERIOD_RESET  (PeriodReset),
      .TICK_DIV_RESET(TickDivReset)
  ) u_slot_ticks (
      .clk_i        (clk_i),
      .rst_n_i      (rst_n_i),
      .period_ns_i  (slot_q.period_ns),
      .period_frac_i(slot_q.period_frac),
      .tick_div_i   (tmr_q.tick_div),
      .slot_ticks_o (slot_ticks_o)
  );

  // ===========================================================================
  // Register writes
  // ===========================================================================

  logic wr;

  assign wr = commit_i && write_i;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      glb_q <= '0;
      net_q <= '0;
      slot_q <= '{
          rate: RateReset,
          base_ns: BaseReset,
          recip: '0,
          period_ns: PeriodReset,
          period_frac: '0,
          deadline_ns: DeadlineReset,
          horizon_ns: HorizonReset,
          future_ns: FutureReset,
          offnom_ns: OffnomReset,
          span: '0
      };
      tmr_q <= '{
          tick_div: TickDivReset,
          ack_delay: AckDelayReset,
          nak_delay: NakDelayReset,
          nak_backoff_max: BackoffReset,
          giveup: GiveupReset,
          arrival_allow: ArrivalReset,
          retx_timeout: RetxReset,
          send_window: WindowReset
      };
      out_q <= '{mtu: MtuReset, lead_records: LeadReset};
      epoch_q <= '0;
      epoch_wr_q <= 1'b0;
      phc_stepped_q <= 1'b0;
      ecc_mode_q <= '0;
      ecc_word_q <= '0;
      ecc_wr_q <= 1'b0;
    end else begin
      epoch_wr_q <= 1'b0;
      ecc_wr_q   <= wr && !in_dest && addr_i == RegEccInject;

      // The store answers a cycle after it takes the request. A write in the
      // cycle of the take or of the answer wins, so the answer is ignored
      // after a write.
      if (ecc_done_i && !ecc_wr_q) begin
        ecc_mode_q <= '0;
      end

      // Sticky step flag, set wins over clear
      if (phc_step_i) begin
        phc_stepped_q <= 1'b1;
      end else if (wr && addr_i == RegStatus && wdata_i[3]) begin
        phc_stepped_q <= 1'b0;
      end

      if (wr && !in_dest) begin
        unique case (addr_i)
          RegCtrl: begin
            glb_q <= '{
                clear_en: wdata_i[0],
                align_en: wdata_i[1],
                tx_en: wdata_i[2],
                hold_mode: wdata_i[3]
            };
            if (align_rise) begin
              slot_q.span <= span_count_q;
            end
          end
          RegEpoch: begin
            epoch_q    <= '{epoch_valid: 1'b1, epoch: wdata_i};
            epoch_wr_q <= 1'b1;
          end
          RegEccInject: begin
            ecc_mode_q <= (wdata_i[1:0] == 2'd3) ? 2'd0 : wdata_i[1:0];
            ecc_word_q <= wdata_i[19:16];
          end
          RegMacLo:        net_q.mac[31:0] <= wdata_i;
          RegMacHi:        net_q.mac[47:32] <= wdata_i[15:0];
          RegIp4:          net_q.ip4 <= wdata_i;
          RegUdpPort:      net_q.port <= wdata_i[15:0];
          RegIp6Base:      net_q.ip6[127:96] <= wdata_i;
          RegIp6Base + 4:  net_q.ip6[95:64] <= wdata_i;
          RegIp6Base + 8:  net_q.ip6[63:32] <= wdata_i;
          RegIp6Base + 12: net_q.ip6[31:0] <= wdata_i;
          RegSlotRate:     slot_q.rate <= wdata_i[7:0];
          RegSlotBase:     slot_q.base_ns <= wdata_i[NsW-1:0];
          RegSlotRecip:    slot_q.recip <= wdata_i;
          RegSlotPeriod:   slot_q.period_ns <= wdata_i[NsW-1:0];
          RegSlotFrac:     slot_q.period_frac <= wdata_i;
          RegDeadline:     slot_q.deadline_ns <= wdata_i[NsW-1:0];
          RegHorizon:      slot_q.horizon_ns <= wdata_i[NsW-1:0];
          RegFuture:       slot_q.future_ns <= wdata_i[NsW-1:0];
          RegOffnomTol:    slot_q.offnom_ns <= wdata_i[NsW-1:0];
          RegTickDiv:      tmr_q.tick_div <= wdata_i[15:0];
          RegAckDelay:     tmr_q.ack_delay <= wdata_i[TimerDelayW-1:0];
          RegNakDelay:     tmr_q.nak_delay <= wdata_i[TimerDelayW-1:0];
          RegNakBackoff:   tmr_q.nak_backoff_max <= wdata_i[TimerDelayW-1:0];
          RegGiveup:       tmr_q.giveup <= wdata_i[7:0];
          RegArrivalAllow: tmr_q.arrival_allow <= wdata_i[TimerDelayW-1:0];
          RegRetxTimeout:  tmr_q.retx_timeout <= wdata_i[TimerDelayW-1:0];
          RegSendWindow:   tmr_q.send_window <= wdata_i[15:0];
          RegMtu:          out_q.mtu <= wdata_i[MtuW-1:0];
          RegLeadRecords:  out_q.lead_records <= wdata_i[RecCountW-1:0];
          default:         ;
        endcase
      end
    end
  end

  // Destinations
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      dest_en_q             <= '0;
      dest_ipv6_q           <= '0;
      dest_rt_en_q          <= '0;
      dest_settled_en_q     <= '0;
      dest_key_phase_q      <= '0;
      dest_mac_q            <= '0;
      dest_ip4_q            <= '0;
      dest_ip6_q            <= '0;
      dest_port_q           <= '0;
      dest_src_port_q       <= '0;
      dest_rt_stream_q      <= '0;
      dest_settled_stream_q <= '0;
    end else if (wr && in_dest) begin
      unique case (dest_offset)
        DestCtrl: begin
          dest_en_q[dest]         <= wdata_i[0];
          dest_ipv6_q[dest]       <= wdata_i[1];
          dest_rt_en_q[dest]      <= wdata_i[2];
          dest_settled_en_q[dest] <= wdata_i[3];
          dest_key_phase_q[dest]  <= wdata_i[4];
        end
        DestMacLo:        dest_mac_q[dest][31:0] <= wdata_i;
        DestMacHi:        dest_mac_q[dest][47:32] <= wdata_i[15:0];
        DestIp4:          dest_ip4_q[dest] <= wdata_i;
        DestIp6Base:      dest_ip6_q[dest][127:96] <= wdata_i;
        DestIp6Base + 4:  dest_ip6_q[dest][95:64] <= wdata_i;
        DestIp6Base + 8:  dest_ip6_q[dest][63:32] <= wdata_i;
        DestIp6Base + 12: dest_ip6_q[dest][31:0] <= wdata_i;
        DestPorts: begin
          dest_port_q[dest]     <= wdata_i[31:16];
          dest_src_port_q[dest] <= wdata_i[15:0];
        end
        DestStreams: begin
          dest_settled_stream_q[dest] <= wdata_i[31:16];
          dest_rt_stream_q[dest]      <= wdata_i[15:0];
        end
        default:          ;
      endcase
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    for (int d = 0; d < NumDest; d++) begin
      cfg_dest_o[d] = '{
          enable: dest_en_q[d],
          rt_en: dest_rt_en_q[d],
          settled_en: dest_settled_en_q[d],
          peer: '{
              ipv6: dest_ipv6_q[d],
              mac: dest_mac_q[d],
              ip: dest_ipv6_q[d] ? dest_ip6_q[d] : {96'd0, dest_ip4_q[d]},
              port: dest_port_q[d]
          },
          src_port: dest_src_port_q[d],
          rt_stream: dest_rt_stream_q[d],
          settled_stream: dest_settled_stream_q[d],
          key_phase: dest_key_phase_q[d]
      };
    end
  end

  assign align_en_o  = glb_q.align_en;
  assign span_o      = slot_q.span;
  assign cfg_glb_o   = glb_q;
  assign cfg_net_o   = net_q;
  assign cfg_slot_o  = slot_q;
  assign cfg_tmr_o   = tmr_q;
  assign cfg_out_o   = out_q;
  assign cfg_epoch_o = epoch_q;
  assign epoch_wr_o  = epoch_wr_q;
  assign ecc_mode_o  = ecc_mode_q;
  assign ecc_word_o  = ecc_word_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT(a_enable_not_in_sweep, span_start_i |-> !$past(align_sweep_i), clk_i, rst_n_i)
  `BPDC_ASSERT(a_span_start_idle, span_start_i |-> span_state_q == SPAN_IDLE, clk_i, rst_n_i)
  `BPDC_ASSERT(a_span_bounded, 32'(span_count_q) <= SpanSteps, clk_i, rst_n_i)
  `BPDC_ASSERT(a_span_no_wrap, span_state_q != SPAN_RUN || span_acc_q[AccW-1-:2] != 2'b11, clk_i,
               rst_n_i)
  `BPDC_ASSERT(a_slot_frozen, glb_q.align_en && $past(glb_q.align_en) |-> $stable
                              ({slot_q.period_ns, slot_q.horizon_ns, slot_q.future_ns, slot_q.span}
                                  ), clk_i, rst_n_i)
  `BPDC_ASSERT(a_span_rules,
               glb_q.align_en |-> (32'(slot_q.span) < RingSlots) && (32'(slot_q.span) < WINDOW),
               clk_i, rst_n_i)
  `BPDC_ASSERT(a_horizon_rule, glb_q.align_en |-> slot_q.horizon_ns >= slot_q.deadline_ns, clk_i,
               rst_n_i)
  `BPDC_ASSERT_KNOWN(a_cfg_known, {glb_q, epoch_q, epoch_wr_q, slot_q.span}, clk_i, rst_n_i)
  `BPDC_COVER(c_span_over, span_state_q == SPAN_CHECK && span_err_o, clk_i, rst_n_i)
  `BPDC_COVER(c_horizon_short, span_state_q == SPAN_CHECK && horizon_short_q, clk_i, rst_n_i)

endmodule
