// =============================================================================
// bpdc_rxt_rules.sv : window, epoch and timer rules of one update
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_rxt_rules
  import bpdc_pkg::*;
  import bpdc_rxt_pkg::*;
#(
    parameter int unsigned WINDOW = 64
) (
    // Tick, allowance, retransmit and send-window settings are not read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  bpdc_cfg_tmr_t                                      cfg_tmr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [TimerDelayW-1:0]                  watch_delay_i,
    input  bpdc_rxt_op_e                                       op_kind_i,
    input  bpdc_tmr_kind_e                                     op_tmr_i,
    input  logic            [    StreamW-1:0]                  stream_i,
    input  bpdc_rx_pkt_t                                       pkt_i,
    input  bpdc_rxt_state_t                                    state_i,
    input  logic                                               en_i,
    input  logic                                               ep_newer_i,
    input  logic                                               ep_older_i,
    input  logic            [           31:0]                  ahead_i,
    input  logic            [           31:0]                  behind_i,
    input  logic            [           31:0]                  span_i,
    input  logic            [           31:0]                  ctl_seq_i,
    input  logic            [           31:0]                  epoch_now_i,
    input  logic                                               epoch_ok_i,
    output bpdc_rxt_state_t                                    state_o,
    output bpdc_rxt_class_e                                    class_o,
    output logic            [     NumArm-1:0]                  arm_valid_o,
    output logic            [     NumArm-1:0][TimerDelayW-1:0] arm_delay_o,
    output logic                                               we_o,
    output logic                                               req_o,
    output logic                                               req_nak_o,
    output logic                                               send_o,
    output logic            [     WINDOW-1:0]                  vec_o,
    output bpdc_thdr_t                                         hdr_o
);

  localparam int unsigned IdxW = $clog2(WINDOW);
  localparam int unsigned MaxIdxW = $clog2(MaxWindow);

  logic                   seq_ahead;
  logic                   ahead_far;
  logic                   behind_in;
  logic [    MaxIdxW-1:0] behind_idx;
  logic [  MaxWindow-1:0] window_mask;
  logic [  MaxWindow-1:0] nak_mask;
  logic [  MaxWindow-1:0] missing;
  logic [  MaxWindow-1:0] shifted;
  logic                   live;
  logic [  TimerDelayW:0] doubled;
  logic [TimerDelayW-1:0] backoff;

  // ===========================================================================
  // Window arithmetic
  // ===========================================================================

  assign seq_ahead  = (ahead_i != 32'd0) && !ahead_i[31];
  assign ahead_far  = ahead_i >= 32'(WINDOW);
  assign behind_in  = behind_i < 32'(WINDOW);
  assign behind_idx = MaxIdxW'(behind_i);
  assign shifted    = ahead_far ? '0 : (state_i.bitmap << ahead_i[IdxW-1:0]);

  // Sequences newer than the NAK floor may be NAKed
  always_comb begin
    for (int i = 0; i < MaxWindow; i++) begin
      window_mask[i] = (i < WINDOW);
      nak_mask[i]    = (i < WINDOW) && (span_i > 32'(i));
    end
  end

  assign missing = ~state_i.bitmap & nak_mask;
  assign live = state_i.sync && en_i;

  assign doubled = {state_i.nak_wait, 1'b0};
  assign backoff = (doubled > {1'b0, cfg_tmr_i.nak_backoff_max}) ? cfg_tmr_i.nak_backoff_max :
      doubled[TimerDelayW-1:0];

  // ===========================================================================
  // Outcome and next state
  // ===========================================================================

  always_comb begin
    state_o               = state_i;
    class_o               = CLS_NONE;
    arm_valid_o           = '0;
    arm_delay_o           = '0;
    we_o                  = 1'b0;
    req_o                 = 1'b0;
    req_nak_o             = 1'b0;
    send_o                = 1'b0;
    vec_o                 = '0;

    arm_delay_o[ArmAck]   = cfg_tmr_i.ack_delay;
    arm_delay_o[ArmNak]   = cfg_tmr_i.nak_delay;
    arm_delay_o[ArmWatch] = watch_delay_i;

    hdr_o                 = '0;
    hdr_o.version         = ThdrVersion;
    hdr_o.ptype           = (op_tmr_i == TMR_NAK) ? PTYPE_NAK : PTYPE_ACK;
    hdr_o.stream          = 16'(stream_i);
    hdr_o.flags.dir_out   = 1'b1;
    hdr_o.flags.clear     = 1'b1;
    hdr_o.epoch           = epoch_now_i;
    hdr_o.seq             = ctl_seq_i;
    hdr_o.ack_epoch       = state_i.epoch;
    hdr_o.ack_high        = state_i.high;

    unique case (op_kind_i)

      // Data packet
      OP_PKT: begin
        if (!en_i) begin
          class_o = CLS_DISABLED;
        end else if (!state_i.sync || ep_newer_i) begin
          class_o           = CLS_ACCEPT;
          state_o.sync      = 1'b1;
          state_o.epoch     = pkt_i.hdr.epoch;
          state_o.high      = pkt_i.hdr.seq;
          state_o.bitmap    = MaxWindow'(1);
          state_o.nak_floor = pkt_i.hdr.seq;
          state_o.nak_count = '0;
          state_o.tail_pend = 1'b0;
        end else if (ep_older_i) begin
          class_o = CLS_STALE;
        end else if (seq_ahead) begin
          class_o        = CLS_ACCEPT;
          state_o.high   = pkt_i.hdr.seq;
          state_o.bitmap = (shifted | MaxWindow'(1)) & window_mask;
          if (ahead_i != 32'd1) begin
            state_o.nak_count = '0;
            state_o.nak_wait  = cfg_tmr_i.nak_delay;
            if (!state_i.nak_armed) begin
              arm_valid_o[ArmNak] = 1'b1;
              state_o.nak_armed   = 1'b1;
            end
          end
        end else if (behind_in && !state_i.bitmap[behind_idx]) begin
          class_o                    = CLS_ACCEPT;
          state_o.bitmap[behind_idx] = 1'b1;
          state_o.nak_count          = '0;
        end else begin
          class_o = behind_in ? CLS_DUP : CLS_TOO_OLD;
        end

        if (class_o == CLS_ACCEPT) begin
          we_o                  = 1'b1;
          state_o.peer          = pkt_i.peer;
          arm_valid_o[ArmWatch] = 1'b1;
        end

        // A duplicate or an old packet of the current epoch means an ack was
        // lost, so it restarts the ack timer like new data.
        if (class_o inside {CLS_ACCEPT, CLS_DUP, CLS_TOO_OLD} && !state_i.ack_armed) begin
          we_o                = 1'b1;
          arm_valid_o[ArmAck] = 1'b1;
          state_o.ack_armed   = 1'b1;
        end
      end

      // Timer expiry
      OP_EXP: begin
        we_o = 1'b1;
        unique case (op_tmr_i)
          TMR_ACK: begin
            state_o.ack_armed = 1'b0;
            if (live && !state_i.ack_pend) begin
              state_o.ack_pend = 1'b1;
              req_o            = 1'b1;
            end
          end
          TMR_NAK: begin
            state_o.nak_armed = 1'b0;
            if (live && missing != '0) begin
              if (state_i.nak_count >= cfg_tmr_i.giveup) begin
                state_o.nak_floor = state_i.high;
                state_o.nak_count = '0;
              end else begin
                state_o.nak_count   = state_i.nak_count + 8'd1;
                state_o.nak_wait    = backoff;
                state_o.nak_armed   = 1'b1;
                arm_valid_o[ArmNak] = 1'b1;
                arm_delay_o[ArmNak] = backoff;
                if (!state_i.nak_pend) begin
                  state_o.nak_pend = 1'b1;
                  req_o            = 1'b1;
                  req_nak_o        = 1'b1;
                end
              end
            end
          end
          default: begin
            if (live) begin
              state_o.tail_pend = 1'b1;
              if (!state_i.nak_pend) begin
                state_o.nak_pend = 1'b1;
                req_o            = 1'b1;
                req_nak_o        = 1'b1;
              end
            end
          end
        endcase
      end

      // Control packet build
      OP_BUILD: begin
        we_o = 1'b1;
        if (op_tmr_i == TMR_NAK) begin
          state_o.nak_pend  = 1'b0;
          state_o.tail_pend = 1'b0;
          vec_o             = missing[WINDOW-1:0];
          hdr_o.flags.tail  = state_i.tail_pend;
          send_o            = live && epoch_ok_i && (missing != '0 || state_i.tail_pend);
        end else begin
          state_o.ack_pend = 1'b0;
          vec_o            = state_i.bitmap[WINDOW-1:0];
          send_o           = live && epoch_ok_i;
        end
        if (send_o) begin
          state_o.ctl_valid = 1'b1;
          state_o.ctl_epoch = epoch_now_i;
          state_o.ctl_seq   = ctl_seq_i + 32'd1;
        end
      end

      // Stream enabled again
      default: begin
        we_o              = 1'b1;
        state_o.sync      = 1'b0;
        state_o.tail_pend = 1'b0;
      end

    endcase
  end

endmodule
