// =============================================================================
// bpdc_ctrl_time.sv : PHC, PPS and egress timestamp registers
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_ctrl_time
  import bpdc_pkg::*;
(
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
    input  logic                check_i,
    input  logic                commit_i,
    output logic                hit_o,
    output logic                wr_ok_o,
    output logic [ApbDataW-1:0] rdata_o,

    // PHC
    output logic          phc_cmd_valid_o,
    output bpdc_phc_cmd_t phc_cmd_o,
    output bpdc_phc_inc_t phc_inc_o,
    input  bpdc_phc_t     phc_i,

    // PPS
    output bpdc_cfg_pps_t cfg_pps_o,
    input  logic          pps_cap_valid_i,
    input  bpdc_tstamp_t  pps_cap_i,

    // Egress timestamps
    input  logic            ets_rd_valid_i,
    input  bpdc_egress_ts_t ets_rd_i,
    output logic            ets_pop_o
);

  localparam logic [7:0] IncNsReset = 8'd2;
  localparam logic [FracW-1:0] IncFracReset = 32'h1555_5555;

  localparam int unsigned CmdSnapshot = 0;
  localparam int unsigned CmdSet = 1;
  localparam int unsigned CmdAdd = 2;
  localparam int unsigned CmdNegative = 3;

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic          [ SecW-1:0] stage_sec_q;
  logic          [  NsW-1:0] stage_ns_q;
  logic          [FracW-1:0] stage_frac_q;
  bpdc_phc_t                 snapshot_q;
  bpdc_phc_inc_t             inc_q;
  logic                      cmd_valid_q;
  bpdc_phc_cmd_t             cmd_q;
  bpdc_cfg_pps_t             pps_q;
  bpdc_tstamp_t              pps_cap_q;

  // ===========================================================================
  // Read data and access rules
  // ===========================================================================

  logic                      stage_ns_ok;

  assign stage_ns_ok = (32'(stage_ns_q) < NsPerSec);

  always_comb begin
    hit_o   = 1'b0;
    wr_ok_o = 1'b0;
    unique case (addr_i)
      RegPhcCmd: begin
        // Set and add together, or a staged time past one second, is refused
        hit_o = 1'b1;
        wr_ok_o = !(wdata_i[CmdSet] && wdata_i[CmdAdd])
               && (!(wdata_i[CmdSet] || wdata_i[CmdAdd]) || stage_ns_ok);
      end
      RegPhcSecHi, RegPhcSecLo, RegPhcNs, RegPhcFrac, RegPhcIncNs, RegPhcIncFrac, RegPpsCtrl,
          RegEtsPop: begin
        hit_o   = 1'b1;
        wr_ok_o = 1'b1;
      end
      RegPpsCapSecHi, RegPpsCapSecLo, RegPpsCapNs, RegEtsStatus, RegEtsInfo, RegEtsSecHi,
          RegEtsSecLo, RegEtsNs: begin
        hit_o = 1'b1;
      end
      default: ;
    endcase
  end

  // Read data
  always_comb begin
    rdata_o = '0;
    unique case (raddr_i)
      RegPhcSecHi:    rdata_o = {16'd0, snapshot_q.sec[47:32]};
      RegPhcSecLo:    rdata_o = snapshot_q.sec[31:0];
      RegPhcNs:       rdata_o = {2'd0, snapshot_q.ns};
      RegPhcFrac:     rdata_o = snapshot_q.frac;
      RegPhcIncNs:    rdata_o = {24'd0, inc_q.ns};
      RegPhcIncFrac:  rdata_o = inc_q.frac;
      RegPpsCtrl:     rdata_o = {30'd0, pps_q.pps_cap_en, pps_q.pps_out_en};
      RegPpsCapSecHi: rdata_o = {16'd0, pps_cap_q.sec[47:32]};
      RegPpsCapSecLo: rdata_o = pps_cap_q.sec[31:0];
      RegPpsCapNs:    rdata_o = {2'd0, pps_cap_q.ns};
      RegEtsStatus:   rdata_o = {31'd0, ets_rd_valid_i};
      RegEtsInfo:     rdata_o = {12'd0, ets_rd_i.msg_type, ets_rd_i.seq_id};
      RegEtsSecHi:    rdata_o = {16'd0, ets_rd_i.stamp.sec[47:32]};
      RegEtsSecLo:    rdata_o = ets_rd_i.stamp.sec[31:0];
      RegEtsNs:       rdata_o = {2'd0, ets_rd_i.stamp.ns};
      default:        ;
    endcase
  end

  // ===========================================================================
  // Register writes
  // ===========================================================================

  logic wr;

  assign wr = commit_i && write_i;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      stage_sec_q  <= '0;
      stage_ns_q   <= '0;
      stage_frac_q <= '0;
      snapshot_q   <= '0;
      inc_q        <= '{ns: IncNsReset, frac: IncFracReset};
      cmd_valid_q  <= 1'b0;
      cmd_q        <= '{op: PHC_CMD_NONE, negative: 1'b0, sec: '0, ns: '0, frac: '0};
      pps_q        <= '0;
      pps_cap_q    <= '0;
    end else begin
      cmd_valid_q <= 1'b0;

      if (pps_cap_valid_i) begin
        pps_cap_q <= pps_cap_i;
      end

      if (wr) begin
        unique case (addr_i)
          RegPhcCmd: begin
            if (wdata_i[CmdSnapshot]) begin
              snapshot_q <= phc_i;
            end
            if (wdata_i[CmdSet] || wdata_i[CmdAdd]) begin
              cmd_valid_q <= 1'b1;
              cmd_q <= '{
                  op: wdata_i[CmdSet] ? PHC_CMD_SET : PHC_CMD_ADD,
                  negative: wdata_i[CmdAdd] && wdata_i[CmdNegative],
                  sec: stage_sec_q,
                  ns: stage_ns_q,
                  frac: stage_frac_q
              };
            end
          end
          RegPhcSecHi:   stage_sec_q[47:32] <= wdata_i[15:0];
          RegPhcSecLo:   stage_sec_q[31:0] <= wdata_i;
          RegPhcNs:      stage_ns_q <= wdata_i[NsW-1:0];
          RegPhcFrac:    stage_frac_q <= wdata_i;
          RegPhcIncNs:   inc_q.ns <= wdata_i[7:0];
          RegPhcIncFrac: inc_q.frac <= wdata_i;
          RegPpsCtrl:    pps_q <= '{pps_out_en: wdata_i[0], pps_cap_en: wdata_i[1]};
          default:       ;
        endcase
      end
    end
  end

  // An entry can arrive between the check and the completion of ETS_POP, and
  // only one that the check saw is removed
  logic ets_seen_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      ets_seen_q <= 1'b0;
    end else if (check_i) begin
      ets_seen_q <= ets_rd_valid_i;
    end
  end

  // The pop leaves in the completing cycle, so the next access already sees
  // the following entry.
  assign ets_pop_o       = commit_i && write_i && (addr_i == RegEtsPop) && ets_seen_q;
  assign phc_cmd_valid_o = cmd_valid_q;
  assign phc_cmd_o       = cmd_q;
  assign phc_inc_o       = inc_q;
  assign cfg_pps_o       = pps_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT(a_cmd_pulse, cmd_valid_q |=> !cmd_valid_q, clk_i, rst_n_i)
  `BPDC_ASSERT(a_cmd_op, cmd_valid_q |-> cmd_q.op != PHC_CMD_NONE, clk_i, rst_n_i)
  `BPDC_ASSERT(a_cmd_ns, cmd_valid_q |-> 32'(cmd_q.ns) < NsPerSec, clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_out_known, {cmd_valid_q, inc_q, pps_q, ets_pop_o}, clk_i, rst_n_i)

endmodule
