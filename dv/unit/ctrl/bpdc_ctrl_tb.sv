// =============================================================================
// bpdc_ctrl_tb.sv : control unit testbench
// =============================================================================

module bpdc_ctrl_tb
  import bpdc_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 512,
    parameter int unsigned WINDOW      = 128,
    parameter int unsigned NUM_RECORDS = 16384,
    parameter int unsigned NUM_PHASORS = 12
);

  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned Watchdog = 3_000_000;
  localparam int unsigned HostBytes = 16384;
  localparam int unsigned HostBeats = HostBytes / 8;
  localparam int unsigned HrxFrames = 32;
  localparam int unsigned HrxCutBeats[3] = '{1, 60, 137};
  localparam int unsigned LengthSet[2] = '{8, 20};
  // Span of the corner cases' slot shape, below every window
  localparam int unsigned CornerSpan = (WINDOW > 16) ? 15 : WINDOW - 1;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                                 clk;
  logic                                 rst_n;
  logic                                 psel;
  logic                                 penable;
  logic                                 pwrite;
  logic               [   ApbAddrW-1:0] paddr;
  logic               [   ApbDataW-1:0] pwdata;
  logic               [            3:0] pstrb;
  logic               [            2:0] pprot;
  logic               [   ApbDataW-1:0] prdata;
  logic                                 pready;
  logic                                 pslverr;
  logic                                 irq;
  bpdc_cfg_glb_t                        cfg_glb;
  bpdc_cfg_net_t                        cfg_net;
  bpdc_cfg_slot_t                       cfg_slot;
  bpdc_cfg_tmr_t                        cfg_tmr;
  logic               [TimerDelayW-1:0] slot_ticks;
  bpdc_cfg_out_t                        cfg_out;
  bpdc_cfg_epoch_t                      cfg_epoch;
  bpdc_cfg_pps_t                        cfg_pps;
  bpdc_cfg_dest_t     [    NumDest-1:0] cfg_dest;
  logic                                 epoch_wr;
  logic                                 phc_cmd_valid;
  bpdc_phc_cmd_t                        phc_cmd;
  bpdc_phc_inc_t                        phc_inc;
  bpdc_phc_t                            phc;
  logic                                 phc_step;
  logic                                 pps_cap_valid;
  bpdc_tstamp_t                         pps_cap;
  logic                                 ets_rd_valid;
  bpdc_egress_ts_t                      ets_rd;
  logic                                 ets_pop;
  logic               [NUM_STREAMS-1:0] stream_en;
  logic               [NUM_STREAMS-1:0] stream_drained;
  logic                                 align_sweep;
  logic                                 stream_reset_valid;
  logic               [    StreamW-1:0] stream_reset;
  logic                                 key_wr_valid;
  bpdc_key_wr_t                         key_wr;
  logic                                 hrx_valid;
  bpdc_host_beat_t                      hrx_beat;
  logic                                 htx_valid;
  logic                                 htx_ready;
  bpdc_host_tx_beat_t                   htx_beat;
  logic               [     NumCnt-1:0] cnt_evt;
  logic               [    NumDest-1:0] dest_sent;
  logic               [            1:0] ecc_mode;
  logic               [   WordIdxW-1:0] ecc_word;
  logic                                 ecc_done = 1'b0;
  logic               [     NumIrq-1:0] irq_evt;

  bpdc_ctrl #(
      .NUM_STREAMS(NUM_STREAMS),
      .WINDOW     (WINDOW),
      .NUM_RECORDS(NUM_RECORDS),
      .NUM_PHASORS(NUM_PHASORS)
  ) u_dut (
      .clk_i               (clk),
      .rst_n_i             (rst_n),
      .psel_i              (psel),
      .penable_i           (penable),
      .pwrite_i            (pwrite),
      .paddr_i             (paddr),
      .pwdata_i            (pwdata),
      .pstrb_i             (pstrb),
      .pprot_i             (pprot),
      .prdata_o            (prdata),
      .pready_o            (pready),
      .pslverr_o           (pslverr),
      .irq_o               (irq),
      .cfg_glb_o           (cfg_glb),
      .cfg_net_o           (cfg_net),
      .cfg_slot_o          (cfg_slot),
      .cfg_tmr_o           (cfg_tmr),
      .slot_ticks_o        (slot_ticks),
      .cfg_out_o           (cfg_out),
      .cfg_epoch_o         (cfg_epoch),
      .cfg_pps_o           (cfg_pps),
      .cfg_dest_o          (cfg_dest),
      .epoch_wr_o          (epoch_wr),
      .ecc_mode_o          (ecc_mode),
      .ecc_word_o          (ecc_word),
      .ecc_done_i          (ecc_done),
      .phc_cmd_valid_o     (phc_cmd_valid),
      .phc_cmd_o           (phc_cmd),
      .phc_inc_o           (phc_inc),
      .phc_i               (phc),
      .phc_step_i          (phc_step),
      .pps_cap_valid_i     (pps_cap_valid),
      .pps_cap_i           (pps_cap),
      .ets_rd_valid_i      (ets_rd_valid),
      .ets_rd_i            (ets_rd),
      .ets_pop_o           (ets_pop),
      .stream_en_o         (stream_en),
      .stream_drained_i    (stream_drained),
      .align_sweep_i       (align_sweep),
      .stream_reset_valid_o(stream_reset_valid),
      .stream_reset_o      (stream_reset),
      .key_wr_valid_o      (key_wr_valid),
      .key_wr_o            (key_wr),
      .key_busy_i          (1'b0),
      .hrx_valid_i         (hrx_valid),
      .hrx_beat_i          (hrx_beat),
      .htx_valid_o         (htx_valid),
      .htx_ready_i         (htx_ready),
      .htx_beat_o          (htx_beat),
      .cnt_evt_i           (cnt_evt),
      .dest_sent_i         (dest_sent),
      .irq_evt_i           (irq_evt)
  );

  // ===========================================================================
  // Clock, cycle count and results
  // ===========================================================================

  longint unsigned cycle;
  int unsigned     passed;
  int unsigned     failed;

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  task automatic check_eq(input logic [63:0] got, input logic [63:0] want, input string what);
    check(got === want, $sformatf("%s: got %h, expected %h", what, got, want));
  endtask

  // ===========================================================================
  // Register table
  // ===========================================================================

  // Access kinds of the register map
  typedef enum int {
    ACC_RW,   // read and write, value reads back under the mask
    ACC_RO,   // write refused
    ACC_WO,   // reads 0, write accepted
    ACC_W1C,  // write 1 to clear
    ACC_SKIP  // checked by its own test only
  } access_e;

  typedef struct {
    logic [15:0]     addr;
    string           name;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     mask;
  } reg_t;

  reg_t regs[$];

  function automatic void add(input logic [15:0] addr, input string name, input access_e access,
                              input logic [31:0] reset, input logic [31:0] mask);
    regs.push_back('{addr, name, access, reset, mask});
  endfunction

  function automatic void build_table();
    logic [31:0] build0;
    logic [31:0] build1;
    build0 = (32'(WINDOW) << 24) | (32'(NUM_STREAMS) << 7) | 32'(NumCnt);
    build1 = (32'(NUM_PHASORS) << 24) | (32'(NumIrq) << 16) | 32'(NUM_RECORDS);
    add(16'h0000, "ID", ACC_RO, 32'h4250_4443, '0);
    add(16'h0004, "BUILD0", ACC_RO, build0, '0);
    add(16'h0008, "BUILD1", ACC_RO, build1, '0);
    add(16'h0010, "CTRL", ACC_RW, 32'h0, 32'h0000_000D);
    add(16'h0014, "STATUS", ACC_W1C, 32'h0, '0);
    add(16'h0018, "IRQ_STATUS", ACC_W1C, 32'h0, '0);
    add(16'h001C, "IRQ_ENABLE", ACC_RW, 32'h0, 32'h0000_00FF);
    add(16'h0020, "EPOCH", ACC_RW, 32'h0, 32'hFFFF_FFFF);
    add(16'h0040, "MAC_LO", ACC_RW, 32'h0, 32'hFFFF_FFFF);
    add(16'h0044, "MAC_HI", ACC_RW, 32'h0, 32'h0000_FFFF);
    add(16'h0048, "IP4", ACC_RW, 32'h0, 32'hFFFF_FFFF);
    add(16'h004C, "UDP_PORT", ACC_RW, 32'h0, 32'h0000_FFFF);
    for (int i = 0; i < 4; i++) begin
      add(16'h0050 + 16'(4 * i), $sformatf("IP6_%0d", i), ACC_RW, 32'h0, 32'hFFFF_FFFF);
    end
    add(16'h0080, "SLOT_RATE", ACC_RW, 32'd50, 32'h0000_00FF);
    add(16'h0084, "SLOT_BASE", ACC_RW, 32'd1_000_000_000, 32'h3FFF_FFFF);
    add(16'h0088, "SLOT_RECIP", ACC_RW, 32'h0, 32'hFFFF_FFFF);
    add(16'h008C, "SLOT_PERIOD", ACC_RW, 32'd20_000_000, 32'h3FFF_FFFF);
    add(16'h0090, "SLOT_FRAC", ACC_RW, 32'h0, 32'hFFFF_FFFF);
    add(16'h0094, "DEADLINE", ACC_RW, 32'd20_000_000, 32'h3FFF_FFFF);
    add(16'h0098, "HORIZON", ACC_RW, 32'd100_000_000, 32'h3FFF_FFFF);
    add(16'h009C, "FUTURE", ACC_RW, 32'd20_000_000, 32'h3FFF_FFFF);
    add(16'h00A0, "OFFNOM_TOL", ACC_RW, 32'd1_000_000, 32'h3FFF_FFFF);
    add(16'h00A4, "SLOT_SPAN", ACC_RO, 32'h0, '0);
    add(16'h00C0, "TICK_DIV", ACC_RW, 32'd480, 32'h0000_FFFF);
    add(16'h00C4, "ACK_DELAY", ACC_RW, 32'd1000, 32'h00FF_FFFF);
    add(16'h00C8, "NAK_DELAY", ACC_RW, 32'd2000, 32'h00FF_FFFF);
    add(16'h00CC, "NAK_BACKOFF", ACC_RW, 32'd16000, 32'h00FF_FFFF);
    add(16'h00D0, "GIVEUP", ACC_RW, 32'd8, 32'h0000_00FF);
    add(16'h00D4, "ARRIVAL_ALLOW", ACC_RW, 32'd5000, 32'h00FF_FFFF);
    add(16'h00D8, "RETX_TIMEOUT", ACC_RW, 32'd20000, 32'h00FF_FFFF);
    add(16'h00DC, "SEND_WINDOW", ACC_RW, 32'd64, 32'h0000_FFFF);
    add(16'h00E0, "MTU", ACC_RW, 32'd1500, 32'h0000_3FFF);
    add(16'h00E4, "LEAD_RECORDS", ACC_RW, 32'd4, 32'h0000_007F);
    for (int d = 0; d < NumDest; d++) begin
      logic [15:0] base;
      base = 16'h0100 + 16'(d * 16'h0040);
      add(base + 16'h00, $sformatf("DEST%0d_CTRL", d), ACC_RW, 32'h0, 32'h0000_001F);
      add(base + 16'h04, $sformatf("DEST%0d_MAC_LO", d), ACC_RW, 32'h0, 32'hFFFF_FFFF);
      add(base + 16'h08, $sformatf("DEST%0d_MAC_HI", d), ACC_RW, 32'h0, 32'h0000_FFFF);
      add(base + 16'h0C, $sformatf("DEST%0d_IP4", d), ACC_RW, 32'h0, 32'hFFFF_FFFF);
      for (int i = 0; i < 4; i++) begin
        add(base + 16'h10 + 16'(4 * i), $sformatf("DEST%0d_IP6_%0d", d, i), ACC_RW, 32'h0,
            32'hFFFF_FFFF);
      end
      add(base + 16'h20, $sformatf("DEST%0d_PORTS", d), ACC_RW, 32'h0, 32'hFFFF_FFFF);
      add(base + 16'h24, $sformatf("DEST%0d_STREAMS", d), ACC_RW, 32'h0, 32'hFFFF_FFFF);
      add(base + 16'h28, $sformatf("DEST%0d_TX_COUNT", d), ACC_RO, 32'h0, '0);
    end
    add(16'h0200, "PHC_CMD", ACC_WO, 32'h0, '0);
    add(16'h0204, "PHC_SEC_HI", ACC_SKIP, 32'h0, '0);
    add(16'h0208, "PHC_SEC_LO", ACC_SKIP, 32'h0, '0);
    add(16'h020C, "PHC_NS", ACC_SKIP, 32'h0, '0);
    add(16'h0210, "PHC_FRAC", ACC_SKIP, 32'h0, '0);
    add(16'h0214, "PHC_INC_NS", ACC_RW, 32'd2, 32'h0000_00FF);
    add(16'h0218, "PHC_INC_FRAC", ACC_RW, 32'h1555_5555, 32'hFFFF_FFFF);
    add(16'h0220, "PPS_CTRL", ACC_RW, 32'h0, 32'h0000_0003);
    add(16'h0224, "PPS_CAP_SEC_HI", ACC_RO, 32'h0, '0);
    add(16'h0228, "PPS_CAP_SEC_LO", ACC_RO, 32'h0, '0);
    add(16'h022C, "PPS_CAP_NS", ACC_RO, 32'h0, '0);
    add(16'h0230, "ETS_STATUS", ACC_RO, 32'h0, '0);
    add(16'h0234, "ETS_INFO", ACC_RO, 32'h0, '0);
    add(16'h0238, "ETS_SEC_HI", ACC_RO, 32'h0, '0);
    add(16'h023C, "ETS_SEC_LO", ACC_RO, 32'h0, '0);
    add(16'h0240, "ETS_NS", ACC_RO, 32'h0, '0);
    add(16'h0244, "ETS_POP", ACC_WO, 32'h0, '0);
    add(16'h0300, "STREAM_SEL", ACC_RW, 32'h0, 32'(NUM_STREAMS - 1));
    add(16'h0304, "STREAM_CTRL", ACC_SKIP, 32'h0, '0);
    add(16'h0308, "STREAMS_ON", ACC_RO, 32'h0, '0);
    for (int i = 0; i < 8; i++) begin
      add(16'h0400 + 16'(4 * i), $sformatf("KEY_STAGE%0d", i), ACC_WO, 32'h0, '0);
    end
    add(16'h0420, "KEY_CMD", ACC_WO, 32'h0, '0);
    for (int i = 0; i < NumCnt; i++) begin
      add(16'h0800 + 16'(4 * i), $sformatf("CNT%0d", i), ACC_RO, 32'h0, '0);
    end
    add(16'h0C00, "HRX_STATUS", ACC_RO, 32'h0, '0);
    add(16'h0C04, "HRX_DATA", ACC_RO, 32'h0, '0);
    add(16'h0C08, "HRX_SEC_HI", ACC_RO, 32'h0, '0);
    add(16'h0C0C, "HRX_SEC_LO", ACC_RO, 32'h0, '0);
    add(16'h0C10, "HRX_NS", ACC_RO, 32'h0, '0);
    add(16'h0C14, "HRX_POP", ACC_WO, 32'h0, '0);
    add(16'h0C20, "HTX_DATA", ACC_SKIP, 32'h0, '0);
    add(16'h0C24, "HTX_SEND", ACC_SKIP, 32'h0, '0);
    add(16'h0C28, "HTX_STATUS", ACC_RO, 32'd16384, '0);
  endfunction

  function automatic int find_reg(input logic [15:0] addr);
    foreach (regs[i]) begin
      if (regs[i].addr == addr) return i;
    end
    return -1;
  endfunction

  // Configuration output field behind a register, for the read-back check
  function automatic logic [31:0] cfg_field(input logic [15:0] addr, output bit known);
    int d;
    known = 1'b1;
    if (addr >= 16'h0100 && addr < 16'h0100 + 16'(NumDest * 16'h40)) begin
      d = int'((addr - 16'h0100) >> 6);
      case ((addr - 16'h0100) & 16'h3F)
        16'h00:
        return {
          27'd0,
          cfg_dest[d].key_phase,
          cfg_dest[d].settled_en,
          cfg_dest[d].rt_en,
          cfg_dest[d].peer.ipv6,
          cfg_dest[d].enable
        };
        16'h04: return cfg_dest[d].peer.mac[31:0];
        16'h08: return {16'd0, cfg_dest[d].peer.mac[47:32]};
        16'h20: return {cfg_dest[d].peer.port, cfg_dest[d].src_port};
        16'h24: return {cfg_dest[d].settled_stream, cfg_dest[d].rt_stream};
        default: known = 1'b0;
      endcase
      return '0;
    end
    case (addr)
      16'h0010:
      return {28'd0, cfg_glb.hold_mode, cfg_glb.tx_en, cfg_glb.align_en, cfg_glb.clear_en};
      16'h0020: return cfg_epoch.epoch;
      16'h0040: return cfg_net.mac[31:0];
      16'h0044: return {16'd0, cfg_net.mac[47:32]};
      16'h0048: return cfg_net.ip4;
      16'h004C: return {16'd0, cfg_net.port};
      16'h0050: return cfg_net.ip6[127:96];
      16'h005C: return cfg_net.ip6[31:0];
      16'h0080: return {24'd0, cfg_slot.rate};
      16'h0084: return {2'd0, cfg_slot.base_ns};
      16'h0088: return cfg_slot.recip;
      16'h008C: return {2'd0, cfg_slot.period_ns};
      16'h0090: return cfg_slot.period_frac;
      16'h0094: return {2'd0, cfg_slot.deadline_ns};
      16'h0098: return {2'd0, cfg_slot.horizon_ns};
      16'h009C: return {2'd0, cfg_slot.future_ns};
      16'h00A0: return {2'd0, cfg_slot.offnom_ns};
      16'h00A4: return {26'd0, cfg_slot.span};
      16'h00C0: return {16'd0, cfg_tmr.tick_div};
      16'h00C4: return {8'd0, cfg_tmr.ack_delay};
      16'h00C8: return {8'd0, cfg_tmr.nak_delay};
      16'h00CC: return {8'd0, cfg_tmr.nak_backoff_max};
      16'h00D0: return {24'd0, cfg_tmr.giveup};
      16'h00D4: return {8'd0, cfg_tmr.arrival_allow};
      16'h00D8: return {8'd0, cfg_tmr.retx_timeout};
      16'h00DC: return {16'd0, cfg_tmr.send_window};
      16'h00E0: return {18'd0, cfg_out.mtu};
      16'h00E4: return {25'd0, cfg_out.lead_records};
      16'h0214: return {24'd0, phc_inc.ns};
      16'h0218: return phc_inc.frac;
      16'h0220: return {30'd0, cfg_pps.pps_cap_en, cfg_pps.pps_out_en};
      default: known = 1'b0;
    endcase
    return '0;
  endfunction

  // ===========================================================================
  // APB master
  // ===========================================================================

  int unsigned last_waits;

  // Inputs change at the falling edge, and the transfer ends at the rising
  // edge after PREADY is seen high.
  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? wdata : 32'($urandom);
    pstrb   = write ? strb : 4'b0000;
    pprot   = 3'($urandom);
    @(negedge clk);
    penable    = 1'b1;
    last_waits = 0;
    while (pready !== 1'b1) begin
      @(negedge clk);
      last_waits++;
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input bit want_err = 1'b0,
                    input string what = "");
    logic [31:0] unused;
    bit          err;
    apb(1'b1, addr, data, 4'hF, unused, err);
    check(err == want_err, $sformatf(
          "write %h (%s) PSLVERR %0d, expected %0d", addr, what, err, want_err));

    // Only a CTRL write can start the span check and wait longer
    check(last_waits == 1 || (addr == RegCtrl && last_waits > 1), $sformatf(
          "write %h (%s) took %0d wait states", addr, what, last_waits));
  endtask

  // Every read takes exactly one wait state
  task automatic rd(input logic [15:0] addr, output logic [31:0] data, input bit want_err = 1'b0);
    bit err;
    apb(1'b0, addr, '0, 4'h0, data, err);
    check(err == want_err, $sformatf("read %h PSLVERR %0d, expected %0d", addr, err, want_err));
    check(last_waits == 1, $sformatf("read %h took %0d wait states", addr, last_waits));
  endtask

  // A read that returns its error instead of checking it
  task automatic rd_err(input logic [15:0] addr, output logic [31:0] data, output bit err);
    apb(1'b0, addr, '0, 4'h0, data, err);
    check(last_waits == 1, $sformatf("read %h took %0d wait states", addr, last_waits));
  endtask

  task automatic rd_check(input logic [15:0] addr, input logic [31:0] want, input string what);
    logic [31:0] data;
    rd(addr, data);
    check_eq(64'(data), 64'(want), $sformatf("read %h (%s)", addr, what));
  endtask

  // ===========================================================================
  // Pulse monitors
  // ===========================================================================

  int unsigned                 epoch_pulses;
  int unsigned                 cmd_pulses;
  int unsigned                 key_pulses;
  int unsigned                 reset_pulses;
  int unsigned                 pop_pulses;
  bpdc_phc_cmd_t               last_cmd;
  bpdc_key_wr_t                last_key;
  logic          [StreamW-1:0] last_reset;
  bpdc_phc_t                   phc_at_edge  [longint unsigned];

  always @(posedge clk) begin
    if (rst_n) begin
      if (epoch_wr) epoch_pulses++;
      if (phc_cmd_valid) begin
        cmd_pulses++;
        last_cmd = phc_cmd;
      end
      if (key_wr_valid) begin
        key_pulses++;
        last_key = key_wr;
      end
      if (stream_reset_valid) begin
        reset_pulses++;
        last_reset = stream_reset;
      end
      if (ets_pop) pop_pulses++;
    end
  end

  // PHC runs on its own: each cycle a new value
  always @(negedge clk) begin
    phc.sec  = 48'h0001_0000_0000 + 48'(cycle);
    phc.ns   = 30'(cycle * 7);
    phc.frac = 32'(cycle * 13);
  end

  // ===========================================================================
  // Egress timestamp source model
  // ===========================================================================

  bpdc_egress_ts_t ets_queue[$];

  always @(negedge clk) begin
    ets_rd_valid = (ets_queue.size() != 0);
    ets_rd       = (ets_queue.size() != 0) ? ets_queue[0] : '0;
  end

  always @(posedge clk) begin
    if (rst_n && ets_pop) begin
      check(ets_queue.size() != 0, "egress pop with no entry");
      if (ets_queue.size() != 0) void'(ets_queue.pop_front());
    end
  end

  // ===========================================================================
  // Host transmit sink
  // ===========================================================================

  byte unsigned tx_bytes       [$];
  int unsigned  tx_frames;
  int unsigned  tx_lengths     [$];
  bit           tx_ptp         [$];
  int unsigned  tx_current;
  // LENGTH as the beats carry it, or all ones when the beats of a frame differ
  int unsigned  tx_carried     [$];
  int unsigned  tx_carried_now;
  bit           tx_carried_bad;
  int unsigned  tx_ready_pct;

  always @(negedge clk) begin
    htx_ready = ($urandom_range(0, 99) < tx_ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n && htx_valid && htx_ready) begin
      if (tx_current == 0) begin
        tx_carried_now = int'(htx_beat.length);
        tx_carried_bad = 1'b0;
      end else if (int'(htx_beat.length) != tx_carried_now) begin
        tx_carried_bad = 1'b1;
      end
      for (int b = 0; b < KeepW; b++) begin
        if (htx_beat.keep[b]) begin
          tx_bytes.push_back(htx_beat.data[8*b+:8]);
          tx_current++;
        end
      end
      if (htx_beat.last) begin
        tx_lengths.push_back(tx_current);
        tx_carried.push_back(tx_carried_bad ? 32'hFFFF_FFFF : tx_carried_now);
        tx_ptp.push_back(htx_beat.hclass == HCLASS_PTP);
        tx_current = 0;
        tx_frames++;
      end
    end
  end

  // Wait until count frames have left, or limit cycles
  task automatic wait_tx_frames(input int unsigned count, input int unsigned limit);
    for (int t = 0; t < limit && tx_frames < count; t++) @(posedge clk);
  endtask

  // ===========================================================================
  // Host receive driver
  // ===========================================================================

  task automatic hrx_send(input byte unsigned bytes[$], input bit good, input bit ptp,
                          input bpdc_tstamp_t stamp);
    int unsigned beats;
    beats = (bytes.size() + 7) / 8;
    for (int i = 0; i < beats; i++) begin
      @(negedge clk);
      hrx_valid       = 1'b1;
      hrx_beat        = '0;
      hrx_beat.data   = {$urandom, $urandom};
      hrx_beat.sop    = (i == 0);
      hrx_beat.eop    = (i == beats - 1);
      hrx_beat.good   = good;
      hrx_beat.hclass = ptp ? HCLASS_PTP : HCLASS_HOST;
      hrx_beat.stamp  = (i == 0) ? stamp : bpdc_tstamp_t'({$urandom, $urandom, $urandom});
      for (int b = 0; b < KeepW; b++) begin
        if (8 * i + b < bytes.size()) begin
          hrx_beat.data[8*b+:8] = bytes[8*i+b];
          hrx_beat.keep[b]      = 1'b1;
        end
      end
    end
    @(negedge clk);
    hrx_valid = 1'b0;
    hrx_beat  = '0;
  endtask

  // The first beats of a frame, then the closing beat of a MAC reset cut
  task automatic hrx_cut(input byte unsigned bytes[$], input int unsigned beats,
                         input bpdc_tstamp_t stamp);
    for (int i = 0; i <= beats; i++) begin
      @(negedge clk);
      hrx_valid       = 1'b1;
      hrx_beat        = '0;
      hrx_beat.data   = {$urandom, $urandom};
      hrx_beat.sop    = (i == 0);
      hrx_beat.eop    = (i == beats);
      hrx_beat.hclass = HCLASS_HOST;
      hrx_beat.stamp  = (i == 0) ? stamp : bpdc_tstamp_t'({$urandom, $urandom, $urandom});
      if (i < beats) begin
        hrx_beat.good = 1'b1;
        hrx_beat.keep = '1;
        for (int b = 0; b < KeepW; b++) hrx_beat.data[8*b+:8] = bytes[8*i+b];
      end
    end
    @(negedge clk);
    hrx_valid = 1'b0;
    hrx_beat  = '0;
  endtask

  function automatic void random_frame(output byte unsigned bytes[$], input int unsigned length);
    bytes.delete();
    for (int i = 0; i < length; i++) bytes.push_back(8'($urandom));
  endfunction

  // Read one whole frame from the queue and compare it
  task automatic hrx_expect(input byte unsigned bytes[$], input bit ptp, input bpdc_tstamp_t stamp,
                            input string what);
    logic        [31:0] data;
    logic        [31:0] want;
    int unsigned        words;
    bit                 same;
    rd(RegHrxStatus, data);
    check_eq(64'(data), 64'({ptp, 1'b0, 14'(bytes.size()), 15'd0, 1'b1}), {what, ": HRX_STATUS"});
    rd_check(RegHrxSecHi, {16'd0, stamp.sec[47:32]}, {what, ": HRX_SEC_HI"});
    rd_check(RegHrxSecLo, stamp.sec[31:0], {what, ": HRX_SEC_LO"});
    rd_check(RegHrxNs, {2'd0, stamp.ns}, {what, ": HRX_NS"});
    words = (bytes.size() + 3) / 4;
    same  = 1'b1;
    for (int w = 0; w < words; w++) begin
      want = '0;
      for (int b = 0; b < 4; b++) begin
        if (4 * w + b < bytes.size()) want[8*b+:8] = bytes[4*w+b];
      end
      rd(RegHrxData, data);
      if (data !== want) begin
        same = 1'b0;
        $display("%s: word %0d got %h expected %h", what, w, data, want);
      end
    end
    check(same, {what, ": frame data"});
    rd_check(RegHrxData, 32'h0, {what, ": read past the end"});
    wr(RegHrxPop, 32'h1, 1'b0, "HRX_POP");
  endtask

  // ===========================================================================
  // Span and record rules
  // ===========================================================================

  int unsigned streams_on_model;

  function automatic int unsigned span_of(
      input longint unsigned horizon, input longint unsigned future, input longint unsigned period);
    if (period == 0) return 99;
    return int'((horizon + future + period - 1) / period);
  endfunction

  function automatic bit align_allowed(input int unsigned span, input int unsigned streams);
    return (span < 32) && (span < WINDOW) && (streams * (span + 2) <= NUM_RECORDS);
  endfunction

  // Deadline as the test last wrote it
  int unsigned deadline_model;

  task automatic set_deadline(input int unsigned deadline);
    wr(RegDeadline, deadline);
    deadline_model = deadline;
  endtask

  // Try ALIGN_EN with the given slot shape and check the outcome
  task automatic try_align(input int unsigned horizon, input int unsigned future,
                           input int unsigned period, input string what);
    int unsigned        span;
    bit                 ok;
    logic        [31:0] old_span;
    rd(RegSlotSpan, old_span);
    wr(RegHorizon, horizon);
    wr(RegFuture, future);
    wr(RegSlotPeriod, period);
    span = span_of(horizon, future, period);
    ok   = align_allowed(span, streams_on_model) && (horizon >= deadline_model);
    $display("%s: span %0d, %0d streams, deadline %0d, expected %s", what, span, streams_on_model,
             deadline_model, ok ? "accepted" : "refused");
    wr(RegCtrl, 32'h2, !ok, $sformatf("%s span %0d streams %0d", what, span, streams_on_model));
    check(last_waits > 0 && last_waits <= 36, $sformatf(
          "%s: PREADY low for %0d cycles", what, last_waits));
    rd_check(RegCtrl, ok ? 32'h2 : 32'h0, {what, ": CTRL"});
    rd_check(RegSlotSpan, ok ? span : old_span, {what, ": SLOT_SPAN"});
    if (ok) begin
      check_eq(64'(cfg_slot.span), 64'(span), {what, ": cfg_slot_o.span"});
      wr(RegCtrl, 32'h0);
    end
  endtask

  // Enable or disable the selected stream and check the outcome
  task automatic stream_set(input int unsigned stream, input bit enable, input bit want_err,
                            input string what);
    int unsigned pulses;
    wr(RegStreamSel, stream);
    pulses = reset_pulses;
    wr(RegStreamCtrl, {31'd0, enable}, want_err, what);
    repeat (2) @(posedge clk);
    if (!want_err && enable) begin
      check(reset_pulses == pulses + 1 && last_reset == StreamW'(stream), {
            what, ": one stream reset pulse"});
      streams_on_model++;
    end else begin
      check(reset_pulses == pulses, {what, ": no stream reset pulse"});
      if (!want_err && !enable) streams_on_model--;
    end
    check(stream_en[stream] == (want_err ? !enable : enable), {what, ": stream_en_o"});
    rd_check(RegStreamsOn, streams_on_model, {what, ": STREAMS_ON"});
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_reset_values();
    logic [31:0] data;
    bit          known;
    logic [31:0] field;
    foreach (regs[i]) begin
      if (regs[i].access == ACC_SKIP) continue;
      rd(regs[i].addr, data);
      check_eq(64'(data), 64'(regs[i].reset), {"reset value of ", regs[i].name});
      field = cfg_field(regs[i].addr, known);
      if (known) check_eq(64'(field), 64'(regs[i].reset), {"reset output of ", regs[i].name});
    end
    check_eq(64'(cfg_epoch.epoch_valid), 64'(0), "epoch_valid after reset");
    rd_check(RegStreamCtrl, 32'h2, "STREAM_CTRL of drained stream 0");
  endtask

  task automatic test_access_types();
    logic [31:0] value;
    logic [31:0] data;
    bit          known;
    logic [31:0] field;
    foreach (regs[i]) begin
      case (regs[i].access)
        ACC_RW: begin
          value = $urandom & regs[i].mask;
          // Bits outside the fields are ignored, except where they carry a rule
          if (regs[i].addr == RegStreamSel) begin
            value = $urandom_range(0, NUM_STREAMS - 1);
            wr(regs[i].addr, value, 1'b0, regs[i].name);
          end else if (regs[i].addr == RegCtrl) begin
            wr(regs[i].addr, value, 1'b0, regs[i].name);
          end else begin
            wr(regs[i].addr, value | ~regs[i].mask, 1'b0, regs[i].name);
          end
          rd_check(regs[i].addr, value, {"read back ", regs[i].name});
          field = cfg_field(regs[i].addr, known);
          if (known) check_eq(64'(field), 64'(value), {"output of ", regs[i].name});
          wr(regs[i].addr, regs[i].reset);
        end
        ACC_RO: begin
          rd(regs[i].addr, value);
          wr(regs[i].addr, ~value, 1'b1, {"read-only ", regs[i].name});
          rd_check(regs[i].addr, value, {"unchanged ", regs[i].name});
        end
        ACC_WO: begin
          if (regs[i].name.substr(0, 4) == "KEY_S") wr(regs[i].addr, $urandom);
          else wr(regs[i].addr, 32'h0);
          rd_check(regs[i].addr, 32'h0, {"write-only reads 0 ", regs[i].name});
        end
        ACC_W1C: begin
          wr(regs[i].addr, 32'hFFFF_FFFF);
          rd_check(regs[i].addr, 32'h0, {"W1C stays 0 ", regs[i].name});
        end
        default: ;
      endcase
    end

    // Partial strobes are refused on any register
    foreach (regs[i]) begin
      logic [3:0] strb;
      logic [31:0] previous;
      bit err;
      if (regs[i].access != ACC_RW) continue;
      rd(regs[i].addr, previous);
      strb = 4'($urandom_range(0, 14));
      apb(1'b1, regs[i].addr, ~previous, strb, data, err);
      check(err, $sformatf("PSTRB %b on %s refused", strb, regs[i].name));
      rd_check(regs[i].addr, previous, {"partial strobe left ", regs[i].name});
    end
  endtask

  task automatic test_unmapped();
    logic [15:0] holes[$];
    logic [31:0] data;
    holes = '{
        16'h000C,
        16'h0028,
        16'h003C,
        16'h0060,
        16'h00A8,
        16'h00BC,
        16'h00E8,
        16'h00FC,
        16'h0100 + 16'h002C,
        16'h0100 + 16'h003C,
        16'h0100 + 16'(NumDest * 16'h40),
        16'h01FC,
        16'h021C,
        16'h0248,
        16'h02FC,
        16'h030C,
        16'h0428,
        16'h0800 + 16'(4 * NumCnt),
        16'h0BFC,
        16'h0C18,
        16'h0C1C,
        16'h0C2C,
        16'h1000,
        16'hFFFC,
        16'h0011,
        16'h0012,
        16'h0013,
        16'h0C06,
        16'h0401,
        16'h0802,
        16'h0103,
        16'h0206
    };
    foreach (holes[i]) begin
      rd(holes[i], data, 1'b1);
      check_eq(64'(data), 64'(0), $sformatf("unmapped read %h data", holes[i]));
      wr(holes[i], $urandom, 1'b1, "unmapped");
    end
  endtask

  task automatic test_slot_rules();
    logic [31:0] data;

    // A deadline of 0 leaves the span rules alone to decide
    set_deadline(0);

    // Slot-shaping registers are frozen while aligned
    wr(RegHorizon, 1000);
    wr(RegFuture, 0);
    wr(RegSlotPeriod, 1000);
    wr(RegCtrl, 32'h2);
    for (logic [15:0] a = RegSlotRate; a <= RegOffnomTol; a += 4) begin
      rd(a, data);
      wr(a, ~data, 1'b1, "slot shaping while aligned");
      rd_check(a, data, "slot shaping unchanged");
    end
    wr(RegCtrl, 32'hF);
    rd_check(RegCtrl, 32'hF, "CTRL while aligned");
    check(cfg_glb.clear_en && cfg_glb.align_en && cfg_glb.tx_en && cfg_glb.hold_mode,
          "cfg_glb_o while aligned");
    wr(RegCtrl, 32'h0);
    wr(RegOffnomTol, 12345);
    rd_check(RegOffnomTol, 12345, "slot shaping after ALIGN_EN cleared");

    // Span below 32 and below WINDOW, with no stream enabled
    try_align(31_000, 0, 1000, "span 31");
    try_align(31_000, 1, 1000, "span 32");
    try_align(15_000, 16_000, 1000, "split span 31");
    try_align(15_000, 16_001, 1000, "split span 32");
    try_align(WINDOW * 1000 - 1000, 0, 1000, "span WINDOW-1");
    try_align(WINDOW * 1000 - 999, 0, 1000, "span WINDOW");
    try_align(0, 0, 1000, "span 0");
    try_align(1, 0, 1000, "span 1");
    try_align(1_000_000, 0, 0, "period 0");
    try_align(30'h3FFF_FFFF, 30'h3FFF_FFFF, 1, "huge span");
    try_align(30'h3FFF_FFFF, 30'h3FFF_FFFF, 30'h3FFF_FFFF, "span 2 at full width");

    // Horizon against the deadline, alone and with a span rule broken
    set_deadline(5000);
    try_align(5000, 0, 1000, "horizon at the deadline");
    try_align(4999, 0, 1000, "horizon one below the deadline");
    try_align(4999, 2, 1000, "horizon below the deadline, span kept");
    try_align(5001, 0, 1000, "horizon one above the deadline");
    try_align(4999, 0, 100, "horizon below the deadline and span over");
    try_align(0, 0, 1000, "horizon 0 below the deadline");
    set_deadline(1);
    try_align(0, 1000, 1000, "horizon 0 against a deadline of 1");
    set_deadline(30'h3FFF_FFFF);
    try_align(30'h3FFF_FFFF, 0, 30'h3FFF_FFFF, "horizon at the largest deadline");
    try_align(30'h3FFF_FFFE, 0, 30'h3FFF_FFFF, "horizon one below the largest deadline");

    // A refused enable sets none of the other CTRL bits
    set_deadline(5000);
    wr(RegSlotPeriod, 1000);
    wr(RegFuture, 0);
    wr(RegHorizon, 4999);
    wr(RegCtrl, 32'hF, 1'b1, "CTRL with a horizon below the deadline");
    rd_check(RegCtrl, 32'h0, "CTRL after a refused horizon");
    check(!cfg_glb.clear_en && !cfg_glb.align_en && !cfg_glb.tx_en && !cfg_glb.hold_mode,
          "cfg_glb_o after a refused horizon");
    rd_check(RegHorizon, 4999, "HORIZON after a refused enable");
    rd_check(RegDeadline, 5000, "DEADLINE after a refused enable");

    // Deadline lowered after the refusal, then the enable goes through
    set_deadline(4999);
    wr(RegCtrl, 32'hF, 1'b0, "CTRL with the horizon at the deadline");
    rd_check(RegCtrl, 32'hF, "CTRL after an accepted horizon");
    rd_check(RegSlotSpan, 5, "SLOT_SPAN at the horizon rule's edge");
    wr(RegDeadline, 5000, 1'b1, "DEADLINE while aligned");
    rd_check(RegDeadline, 4999, "DEADLINE unchanged while aligned");
    wr(RegCtrl, 32'h0);
    set_deadline(0);
  endtask

  task automatic test_record_rule();
    int unsigned span_max;
    int unsigned streams;
    int unsigned limit;
    int          aligned_span;

    // Enable as many streams as the record rule allows at span 0
    streams = (NUM_RECORDS / 2 < NUM_STREAMS) ? NUM_RECORDS / 2 : NUM_STREAMS;
    for (int s = 0; s < streams; s++) begin
      stream_drained[s] = 1'b1;
      stream_set(s, 1'b1, 1'b0, $sformatf("enable %0d", s));
    end

    // Largest span the record rule allows for this many streams
    span_max = NUM_RECORDS / streams - 2;
    limit    = (WINDOW < 32) ? WINDOW - 1 : 31;
    if (span_max <= limit) begin
      try_align(span_max * 1000, 0, 1000, "record rule at the limit");
      try_align(span_max * 1000 + 1, 0, 1000, "record rule one over");
    end
    if (span_max > 0 && span_max - 1 <= limit) begin
      try_align(span_max * 1000 - 1000, 0, 1000, "record rule below the limit");
    end

    // While aligned, an enable must keep the rule: find a span at which
    // fewer streams than the build has fill the records exactly
    aligned_span = -1;
    for (int s = limit; s >= 0 && aligned_span < 0; s--) begin
      if (NUM_RECORDS / (s + 2) < streams && NUM_RECORDS % (s + 2) == 0) aligned_span = s;
    end
    for (int s = limit; s >= 0 && aligned_span < 0; s--) begin
      if (NUM_RECORDS / (s + 2) < streams) aligned_span = s;
    end
    if (aligned_span >= 0) begin
      int unsigned fit;
      fit = NUM_RECORDS / (aligned_span + 2);
      for (int s = streams - 1; s >= int'(fit); s--) begin
        stream_set(s, 1'b0, 1'b0, $sformatf("disable %0d", s));
      end
      stream_set(fit - 1, 1'b0, 1'b0, "disable one below the fit");
      wr(RegHorizon, aligned_span * 1000);
      wr(RegFuture, 0);
      wr(RegSlotPeriod, 1000);
      wr(RegCtrl, 32'h2, 1'b0, "align with one stream below the fit");
      stream_set(fit - 1, 1'b1, 1'b0, "enable up to the fit while aligned");
      stream_set(fit, 1'b1, 1'b1, "enable past the fit while aligned");
      $display("aligned enable rule checked at span %0d with %0d streams", aligned_span, fit);
      wr(RegCtrl, 32'h0);
      streams = fit;
    end

    // Draining and not drained streams
    stream_set(0, 1'b0, 1'b0, "disable 0");
    stream_drained[0] = 1'b0;
    stream_set(0, 1'b1, 1'b1, "enable of a stream not drained");
    rd_check(RegStreamCtrl, 32'h0, "STREAM_CTRL not drained");
    stream_drained[0] = 1'b1;
    stream_set(0, 1'b1, 1'b0, "enable once drained");
    wr(RegStreamCtrl, 32'h1, 1'b0, "enable of an enabled stream");
    rd_check(RegStreamsOn, streams_on_model, "STREAMS_ON after repeated enable");
    wr(RegStreamSel, NUM_STREAMS, 1'b1, "STREAM_SEL out of range");
    rd_check(RegStreamSel, 0, "STREAM_SEL unchanged");
    wr(RegStreamSel, NUM_STREAMS - 1, 1'b0, "STREAM_SEL last");
    for (int s = 0; s < int'(streams); s++) begin
      wr(RegStreamSel, s);
      wr(RegStreamCtrl, 32'h0);
    end
    streams_on_model = 0;
    rd_check(RegStreamsOn, 0, "all streams disabled");
  endtask

  task automatic test_epoch_keys();
    logic [255:0] key;
    int unsigned pulses;

    pulses = epoch_pulses;
    wr(RegEpoch, 32'h9000_0001);
    repeat (2) @(posedge clk);
    check(epoch_pulses == pulses + 1, "one epoch pulse");
    check(cfg_epoch.epoch_valid && cfg_epoch.epoch == 32'h9000_0001, "cfg_epoch_o");

    // Stage, commit to an input stream, a destination and a bad slot
    for (int n = 0; n < 3; n++) begin
      logic [9:0] slot;
      bit         bad;
      key = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      for (int i = 0; i < 8; i++) wr(RegKeyStage + 16'(4 * i), key[255-32*i-:32]);
      slot = (n == 0) ? 10'(NUM_STREAMS - 1) : (n == 1) ? 10'(NUM_STREAMS + NumDest - 1)
                                                        : 10'(NUM_STREAMS + NumDest);
      bad = (n == 2);
      pulses = key_pulses;
      wr(RegKeyCmd, 32'h8000_0000 | (32'(n[0]) << 16) | 32'(slot), bad, "KEY_CMD");
      repeat (2) @(posedge clk);
      if (bad) begin
        check(key_pulses == pulses, "no key pulse for a bad slot");
      end else begin
        check(key_pulses == pulses + 1, "one key pulse");
        check(last_key.key == key && last_key.slot == slot && last_key.phase == n[0],
              "key_wr_o contents");
      end
    end
    pulses = key_pulses;
    wr(RegKeyCmd, 32'h0000_0001);
    repeat (2) @(posedge clk);
    check(key_pulses == pulses, "KEY_CMD without COMMIT");
    for (int i = 0; i < 8; i++) rd_check(RegKeyStage + 16'(4 * i), 0, "KEY_STAGE reads 0");
  endtask

  task automatic test_time();
    logic            [31:0] data;
    longint unsigned        start;
    bpdc_phc_t              want;
    int unsigned            pulses;

    // Snapshot latches the PHC of the completing cycle
    @(negedge clk);
    fork
      begin
        wr(RegPhcCmd, 32'h1);
      end
      begin
        @(posedge clk);
        @(posedge clk);
        while (!(psel && penable && pready)) @(posedge clk);
        want = phc;
      end
    join
    rd_check(RegPhcSecHi, {16'd0, want.sec[47:32]}, "PHC snapshot sec hi");
    rd_check(RegPhcSecLo, want.sec[31:0], "PHC snapshot sec lo");
    rd_check(RegPhcNs, {2'd0, want.ns}, "PHC snapshot ns");
    rd_check(RegPhcFrac, want.frac, "PHC snapshot frac");

    // Set, add and the refused forms
    wr(RegPhcSecHi, 32'h0000_1234);
    wr(RegPhcSecLo, 32'h5678_9ABC);
    wr(RegPhcNs, 999_999_999);
    rd_check(RegPhcSecLo, want.sec[31:0], "staging does not change the snapshot");
    pulses = cmd_pulses;
    wr(RegPhcCmd, 32'h2);
    repeat (2) @(posedge clk);
    check(
        cmd_pulses == pulses + 1 && last_cmd.op == PHC_CMD_SET && last_cmd.sec == 48'h1234_5678_9ABC
          && last_cmd.ns == 999_999_999 && !last_cmd.negative,
        "PHC set command");
    wr(RegPhcCmd, 32'hC);
    repeat (2) @(posedge clk);
    check(cmd_pulses == pulses + 2 && last_cmd.op == PHC_CMD_ADD && last_cmd.negative,
          "PHC add negative command");
    wr(RegPhcCmd, 32'h6, 1'b1, "set and add together");
    wr(RegPhcNs, 1_000_000_000);
    wr(RegPhcCmd, 32'h2, 1'b1, "set with ns past one second");
    wr(RegPhcCmd, 32'h4, 1'b1, "add with ns past one second");
    repeat (2) @(posedge clk);
    check(cmd_pulses == pulses + 2, "no PHC command from refused writes");

    // PHC step flag
    @(negedge clk);
    phc_step = 1'b1;
    @(negedge clk);
    phc_step = 1'b0;
    rd_check(RegStatus, 32'h18, "STATUS PHC_STEP");
    wr(RegStatus, 32'h8);
    rd_check(RegStatus, 32'h10, "STATUS PHC_STEP cleared");
    fork
      wr(RegStatus, 32'h8);
      begin
        repeat (3) @(negedge clk);
        phc_step = 1'b1;
        @(negedge clk);
        phc_step = 1'b0;
      end
    join
    rd_check(RegStatus, 32'h18, "PHC step in the cycle of its clear");
    wr(RegStatus, 32'h8);

    // PPS capture
    @(negedge clk);
    pps_cap_valid = 1'b1;
    pps_cap       = '{sec: 48'hABCD_0000_0042, ns: 30'd123_456_789};
    @(negedge clk);
    pps_cap_valid = 1'b0;
    pps_cap       = '0;
    rd_check(RegPpsCapSecHi, 32'h0000_ABCD, "PPS capture sec hi");
    rd_check(RegPpsCapSecLo, 32'h0000_0042, "PPS capture sec lo");
    rd_check(RegPpsCapNs, 123_456_789, "PPS capture ns");

    // Egress timestamps, popped back to back
    for (int i = 0; i < 3; i++) begin
      ets_queue.push_back('{msg_type: 4'(i), seq_id: 16'(16'h100 + i),
                          stamp: '{sec: 48'(i + 5), ns: 30'(i + 7)}});
    end
    repeat (2) @(posedge clk);
    start = pop_pulses;
    for (int i = 0; i < 3; i++) begin
      rd_check(RegEtsStatus, 32'h1, "ETS_STATUS valid");
      rd_check(RegEtsInfo, {12'd0, 4'(i), 16'(16'h100 + i)}, "ETS_INFO");
      rd_check(RegEtsSecLo, 32'(i + 5), "ETS_SEC_LO");
      rd_check(RegEtsNs, 32'(i + 7), "ETS_NS");
      wr(RegEtsPop, 32'h1);
    end
    rd_check(RegEtsStatus, 32'h0, "ETS_STATUS empty");
    wr(RegEtsPop, 32'h1);
    check(pop_pulses == start + 3, "one pop per entry and none when empty");
  endtask

  // DEST_TX_COUNT counts the transmit path's pulses per destination
  task automatic test_dest_tx_count();
    int pulses[NumDest];
    for (int d = 0; d < NumDest; d++) pulses[d] = 0;
    for (int c = 0; c < 40; c++) begin
      @(negedge clk);
      dest_sent = NumDest'($urandom);
      for (int d = 0; d < NumDest; d++) pulses[d] += int'(dest_sent[d]);
    end
    @(negedge clk);
    dest_sent = '0;
    for (int d = 0; d < NumDest; d++) begin
      rd_check(RegDestBase + RegDestStride * 16'(d) + DestTxCount, 32'(pulses[d]), $sformatf(
               "DEST%0d_TX_COUNT", d));
    end
  endtask

  // ECC_INJECT holds its request until the store takes it, and MODE 3 is
  // taken as off
  task automatic test_ecc_inject();
    rd_check(RegEccInject, 32'h0, "ECC_INJECT at reset");
    wr(RegEccInject, 32'h000B_0002);
    rd_check(RegEccInject, 32'h000B_0002, "ECC_INJECT armed");
    check(ecc_mode == 2'd2 && ecc_word == WordIdxW'(11), $sformatf(
          "ECC request %0d word %0d, expected 2 word 11", ecc_mode, ecc_word));
    @(negedge clk);
    ecc_done = 1'b1;
    @(negedge clk);
    ecc_done = 1'b0;
    rd_check(RegEccInject, 32'h000B_0000, "ECC_INJECT MODE cleared once taken");
    wr(RegEccInject, 32'h0003_0003);
    rd_check(RegEccInject, 32'h0003_0000, "ECC_INJECT MODE 3 taken as off");
    wr(RegEccInject, 32'h0);
  endtask

  task automatic test_counters();
    int unsigned expect_count[NumCnt];
    logic [31:0] data;
    int unsigned previous;

    for (int i = 0; i < NumCnt; i++) begin
      rd(RegCntBase + 16'(4 * i), data);
      expect_count[i] = data;
    end

    // Random pulses, many at once
    for (int c = 0; c < 2000; c++) begin
      @(negedge clk);
      cnt_evt = {$urandom, $urandom} & {$urandom, $urandom};
      if (c % 100 == 0) cnt_evt = '1;
      cnt_evt[63:60] = '0;
      for (int i = 0; i < NumCnt; i++) expect_count[i] += cnt_evt[i];
    end
    @(negedge clk);
    cnt_evt = '0;
    for (int i = 0; i < NumCnt; i++) begin
      rd_check(RegCntBase + 16'(4 * i), expect_count[i], $sformatf("counter %0d", i));
    end

    // The read samples in its first access cycle, so a pulse in the cycle
    // before the setup cycle is in the value read, and pulses in the setup
    // cycle and both access cycles are not
    previous = expect_count[CNT_AL_RECORDS];
    @(negedge clk);
    cnt_evt[CNT_AL_RECORDS] = 1'b1;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = RegCntBase + 16'(4 * CNT_AL_RECORDS);
    pstrb   = '0;
    @(negedge clk);
    penable = 1'b1;
    check(pready === 1'b0, "counter read waits in its first access cycle");
    @(negedge clk);
    check(pready === 1'b1, "counter read completes after one wait state");
    check_eq(64'(prdata), 64'(previous + 1), "counter read in the cycle it increments");
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    @(negedge clk);
    cnt_evt = '0;
    rd_check(RegCntBase + 16'(4 * CNT_AL_RECORDS), previous + 4, "counter after the read");
    rd_check(RegCntBase + 16'(4 * (NumCnt - 1)), expect_count[NumCnt-1], "last counter");

    // Carry into the high half, read at each distance from the last pulse.
    // Counters 60 to 63 have no source, so only this test moves them.
    @(negedge clk);
    for (int c = 0; c < 65535; c++) begin
      cnt_evt[63:60] = 4'hF;
      @(negedge clk);
    end
    cnt_evt = '0;
    for (int k = 0; k < 4; k++) begin
      @(negedge clk);
      cnt_evt[60+k] = 1'b1;
      @(negedge clk);
      cnt_evt = '0;
      repeat (k) @(negedge clk);
      rd(RegCntBase + 16'(4 * (60 + k)), data);
      check_eq(64'(data), 64'(32'h0001_0000), $sformatf(
               "counter carry read %0d cycles after the pulse", k + 2));
      rd_check(RegCntBase + 16'(4 * (60 + k)), 32'h0001_0000, "counter after the carry");
    end
  endtask

  task automatic test_irq();
    logic [31:0] data;

    wr(RegIrqStatus, 32'hFF);
    rd_check(RegIrqStatus, 32'h0, "IRQ_STATUS clear");
    wr(RegIrqEnable, 32'h0);

    // Each event sets its bit, masked from irq_o until enabled
    for (int i = 0; i < NumIrq; i++) begin
      @(negedge clk);
      irq_evt[i] = 1'b1;
      @(negedge clk);
      irq_evt = '0;
      repeat (2) @(negedge clk);
      check(!irq, $sformatf("irq_o masked for %0d", i));
      rd_check(RegIrqStatus, 32'(1 << i), $sformatf("IRQ_STATUS bit %0d", i));
      wr(RegIrqEnable, 32'(1 << i));
      @(negedge clk);
      check(!irq, $sformatf("irq_o one cycle after the enable for %0d", i));
      @(negedge clk);
      check(irq, $sformatf("irq_o for %0d", i));
      wr(RegIrqStatus, 32'(1 << i));
      repeat (2) @(negedge clk);
      check(!irq, $sformatf("irq_o cleared for %0d", i));
    end

    // A set in the cycle of its clear wins
    wr(RegIrqEnable, 32'hFF);
    @(negedge clk);
    irq_evt[IRQ_POISON] = 1'b1;
    @(negedge clk);
    irq_evt = '0;
    fork
      wr(RegIrqStatus, 32'(1 << IRQ_POISON));
      begin
        repeat (3) @(negedge clk);
        irq_evt[IRQ_POISON] = 1'b1;
        @(negedge clk);
        irq_evt = '0;
      end
    join
    rd_check(RegIrqStatus, 32'(1 << IRQ_POISON), "set wins over clear");
    wr(RegIrqStatus, 32'hFF);

    // Conditions: PPS capture and egress timestamp
    @(negedge clk);
    pps_cap_valid = 1'b1;
    @(negedge clk);
    pps_cap_valid = 1'b0;
    ets_queue.push_back('0);
    repeat (3) @(negedge clk);
    rd_check(RegIrqStatus, 32'(1 << IRQ_PPS | 1 << IRQ_EGRESS_TS), "PPS and egress interrupts");
    check(irq, "irq_o with both enabled");
    wr(RegEtsPop, 32'h1);
    wr(RegIrqStatus, 32'hFF);
    wr(RegIrqEnable, 32'h0);
    repeat (2) @(negedge clk);
    check(!irq, "irq_o after clear");
  endtask

  task automatic test_host_rx();
    byte unsigned        frames[$] [$];
    bit                  ptps  [$];
    bpdc_tstamp_t        stamps[$];
    byte unsigned        bytes [$];
    bpdc_tstamp_t        stamp;
    logic         [31:0] drops;
    logic         [31:0] data;
    int unsigned         total;
    logic         [31:0] base;

    rd(RegCntBase + 16'(4 * CNT_RX_HOST_DROP), base);

    // Good frames of random sizes, a bad frame between them
    for (int n = 0; n < 12; n++) begin
      random_frame(bytes, (n == 0) ? 1 : (n == 1) ? 8 : (n == 2) ? 9 : $urandom_range(14, 1600));
      stamp = '{sec: 48'({$urandom, $urandom}), ns: 30'($urandom)};
      hrx_send(bytes, 1'b1, n[0], stamp);
      frames.push_back(bytes);
      ptps.push_back(n[0]);
      stamps.push_back(stamp);
      if (n == 4) begin
        random_frame(bytes, 300);
        hrx_send(bytes, 1'b0, 1'b0, stamp);
      end
    end
    rd_check(RegStatus, 32'h11, "STATUS frame available");
    rd(RegIrqStatus, data);
    check(data[IRQ_HOST_RX], "host receive interrupt");
    wr(RegIrqStatus, 32'hFF);
    while (frames.size() != 0) begin
      hrx_expect(frames[0], ptps[0], stamps[0], $sformatf("frame of %0d bytes", frames[0].size()));
      void'(frames.pop_front());
      void'(ptps.pop_front());
      void'(stamps.pop_front());
    end
    rd_check(RegHrxStatus, 32'h0, "queue empty");
    rd_check(RegCntBase + 16'(4 * CNT_RX_HOST_DROP), base, "no drops so far");

    // Partial read then pop
    random_frame(bytes, 100);
    hrx_send(bytes, 1'b1, 1'b0, stamp);
    random_frame(bytes, 64);
    hrx_send(bytes, 1'b1, 1'b1, stamp);
    rd(RegHrxData, data);
    rd(RegHrxData, data);
    wr(RegHrxPop, 32'h1);
    hrx_expect(bytes, 1'b1, stamp, "frame after a partial read");

    // Fill the data space, then one more frame is dropped whole
    total = 0;
    while (total + 1600 <= HostBytes) begin
      random_frame(bytes, 1600);
      hrx_send(bytes, 1'b1, 1'b0, stamp);
      frames.push_back(bytes);
      total += 1600;
    end
    random_frame(bytes, HostBytes - total + 8);
    hrx_send(bytes, 1'b1, 1'b0, stamp);
    repeat (4) @(negedge clk);
    rd_check(RegCntBase + 16'(4 * CNT_RX_HOST_DROP), base + 1, "drop of a frame that does not fit");
    random_frame(bytes, HostBytes - total);
    hrx_send(bytes, 1'b1, 1'b0, stamp);
    frames.push_back(bytes);
    repeat (4) @(negedge clk);
    rd_check(RegCntBase + 16'(4 * CNT_RX_HOST_DROP), base + 1, "frame that fits exactly");
    while (frames.size() != 0) begin
      hrx_expect(frames[0], 1'b0, stamp, "frame from a full queue");
      void'(frames.pop_front());
    end

    // A frame longer than the length field allows is dropped on an empty queue
    random_frame(bytes, HostBytes - 4);
    hrx_send(bytes, 1'b1, 1'b0, stamp);
    repeat (4) @(negedge clk);
    rd_check(RegCntBase + 16'(4 * CNT_RX_HOST_DROP), base + 2, "drop of an over-long frame");
    rd_check(RegHrxStatus, 32'h0, "no over-long frame queued");
    random_frame(bytes, 16376);
    hrx_send(bytes, 1'b1, 1'b0, stamp);
    hrx_expect(bytes, 1'b0, stamp, "frame of the largest length");

    // Descriptor limit: small frames past the limit are dropped
    for (int n = 0; n < HrxFrames + 2; n++) begin
      random_frame(bytes, 60);
      hrx_send(bytes, 1'b1, 1'b0, stamp);
      if (n < HrxFrames) frames.push_back(bytes);
    end
    repeat (4) @(negedge clk);
    rd(RegCntBase + 16'(4 * CNT_RX_HOST_DROP), drops);
    check_eq(64'(drops), 64'(base + 4), "drops past the frame limit");
    while (frames.size() != 0) begin
      hrx_expect(frames[0], 1'b0, stamp, "frame at the frame limit");
      void'(frames.pop_front());
    end

    // Streaming traffic past two laps of the pointers
    for (int n = 0; n < 48; n++) begin
      random_frame(bytes, $urandom_range(60, 1518));
      stamp = '{sec: 48'({$urandom, $urandom}), ns: 30'($urandom)};
      hrx_send(bytes, 1'b1, n[1], stamp);
      frames.push_back(bytes);
      ptps.push_back(n[1]);
      stamps.push_back(stamp);
      if (frames.size() > 3) begin
        hrx_expect(frames[0], ptps[0], stamps[0], "streamed frame");
        void'(frames.pop_front());
        void'(ptps.pop_front());
        void'(stamps.pop_front());
      end
    end
    while (frames.size() != 0) begin
      hrx_expect(frames[0], ptps[0], stamps[0], "streamed frame");
      void'(frames.pop_front());
      void'(ptps.pop_front());
      void'(stamps.pop_front());
    end
    rd_check(RegCntBase + 16'(4 * CNT_RX_HOST_DROP), base + 4, "no drops while streaming");

    // A frame cut by a new start is discarded
    random_frame(bytes, 200);
    begin
      byte unsigned cut[$];
      cut = bytes[0:39];
      fork
        hrx_send(bytes, 1'b1, 1'b0, stamp);
      join_none
      repeat (3) @(negedge clk);
      disable fork;
      hrx_send(cut, 1'b1, 1'b1, stamp);
      hrx_expect(cut, 1'b1, stamp, "frame after an unfinished one");
    end

    // Frames cut by a MAC reset end on a bad beat that keeps no byte
    foreach (HrxCutBeats[n]) begin
      random_frame(bytes, 1200);
      hrx_cut(bytes, HrxCutBeats[n], stamp);
      random_frame(bytes, $urandom_range(60, 1518));
      hrx_send(bytes, 1'b1, 1'b0, stamp);
      repeat (4) @(negedge clk);
      hrx_expect(bytes, 1'b0, stamp, $sformatf("frame after a cut at beat %0d", HrxCutBeats[n]));
      rd_check(RegHrxStatus, 32'h0, "no cut frame queued");
    end
    rd_check(RegCntBase + 16'(4 * CNT_RX_HOST_DROP), base + 4, "cut frames not counted");
  endtask

  task automatic test_host_tx();
    byte unsigned        sent   [$];
    int unsigned         lengths[$];
    bit                  ptps   [$];
    logic         [31:0] word;
    logic         [31:0] data;
    int unsigned         words;
    int unsigned         length;
    bit                  same;

    tx_ready_pct = 60;
    rd_check(RegHtxStatus, HostBytes, "HTX_STATUS empty");

    // Frames of random length, some words pushed past the length
    for (int n = 0; n < 40; n++) begin
      length = (n == 0) ? 14 : (n == 1) ? 16 : (n == 2) ? 17 : $urandom_range(14, 1500);
      words  = (length + 3) / 4 + ((n % 3 == 0) ? 1 : 0);
      for (int w = 0; w < words; w++) begin
        word = $urandom;
        wr(RegHtxData, word);
        for (int b = 0; b < 4; b++) begin
          if (4 * w + b < length) sent.push_back(word[8*b+:8]);
        end
      end
      wr(RegHtxSend, 32'(length) | (32'(n[0]) << 16));
      lengths.push_back(length);
      ptps.push_back(n[0]);
    end

    // Refused sends
    for (int w = 1; w <= 4; w++) wr(RegHtxData, 32'(w));
    wr(RegHtxSend, 13, 1'b1, "send below 14 bytes");
    wr(RegHtxSend, 17, 1'b1, "send past the pushed words");
    wr(RegHtxSend, 16, 1'b0, "send of the pushed words");
    for (int w = 1; w <= 4; w++) begin
      sent.push_back(8'(w));
      repeat (3) sent.push_back(8'h00);
    end
    lengths.push_back(16);
    ptps.push_back(1'b0);
    wr(RegHtxSend, 14, 1'b1, "send with nothing pushed");
    wr(RegHtxData, 32'h4);
    wr(RegHtxSend, 16'h0005, 1'b1, "send of five bytes");

    // Wait for the frames and compare
    wait_tx_frames(lengths.size(), 20000);
    check_eq(64'(tx_frames), 64'(lengths.size()), "frames sent");
    check(tx_lengths == lengths, "frame lengths");
    check(tx_carried == lengths, "LENGTH carried on every beat");
    check(tx_ptp == ptps, "frame classes");
    same = (tx_bytes.size() == sent.size());
    for (int i = 0; same && i < sent.size(); i++) same = (tx_bytes[i] == sent[i]);
    check(same, "transmitted bytes");
    rd(RegHtxStatus, data);
    check_eq(64'(data), 64'(HostBytes - 4), "HTX_STATUS with one word pending");

    // Fill the queue: the push past the space is refused
    tx_ready_pct = 0;
    wr(RegHtxData, 32'h5);
    for (int w = 0; w < HostBytes / 4 - 2; w++) wr(RegHtxData, w);
    rd_check(RegHtxStatus, 0, "HTX_STATUS full");
    wr(RegHtxData, 32'h0, 1'b1, "push to a full queue");
    wr(RegHtxSend, HostBytes - 4, 1'b0, "send of a full queue");
    tx_ready_pct = 100;
    wait_tx_frames(lengths.size() + 1, 5000);
    check_eq(64'(tx_frames), 64'(lengths.size() + 1), "full-size frame sent");
    check_eq(64'(tx_lengths[$]), 64'(HostBytes - 4), "full-size frame length");
    check_eq(64'(tx_carried[$]), 64'(HostBytes - 4), "full-size frame LENGTH on every beat");
    same = (tx_bytes.size() == sent.size() + HostBytes - 4);
    for (int w = 0; same && w < HostBytes / 4 - 1; w++) begin
      word = (w == 0) ? 32'h4 : (w == 1) ? 32'h5 : 32'(w - 2);
      for (int b = 0; b < 4; b++) same = same && (tx_bytes[sent.size()+4*w+b] == word[8*b+:8]);
    end
    check(same, "full-size frame bytes");
    rd_check(RegHtxStatus, HostBytes, "HTX_STATUS after the queue drained");

    // Sixteen frames wait behind the two that fill the output stage
    sent    = tx_bytes;
    lengths = tx_lengths;
    ptps    = tx_ptp;
    tx_ready_pct = 0;
    repeat (20) @(posedge clk);
    rd_check(RegHtxData, 32'h0, "HTX_DATA reads 0");
    for (int n = 0; n < 19; n++) begin
      for (int w = 0; w < 4; w++) begin
        word = $urandom;
        wr(RegHtxData, word);
        if (n < 18) for (int b = 0; b < 4; b++) sent.push_back(word[8*b+:8]);
      end
      wr(RegHtxSend, 16, n >= 18, $sformatf("send of frame %0d while the transmit path waits", n));
      if (n < 18) begin
        lengths.push_back(16);
        ptps.push_back(1'b0);
      end
    end
    tx_ready_pct = 100;
    wait_tx_frames(lengths.size(), 2000);
    check_eq(64'(tx_frames), 64'(lengths.size()), "frames sent after the frame limit");
    wr(RegHtxSend, 16, 1'b0, "send of the words left by the refused send");
    lengths.push_back(16);
    ptps.push_back(1'b0);
    for (int i = 0; i < 16; i++) sent.push_back(8'hxx);
    wait_tx_frames(lengths.size(), 2000);
    same = (tx_bytes.size() == sent.size());
    for (int i = 0; same && i < sent.size() - 16; i++) same = (tx_bytes[i] == sent[i]);
    check(same, "bytes of the frames around the frame limit");

  endtask

  task automatic test_reset_access();
    byte unsigned bytes  [$];
    bpdc_tstamp_t stamp;
    int unsigned  frames;
    bit           same;

    // Traffic in both queues when the reset comes
    tx_ready_pct = 5;
    for (int w = 0; w < 250; w++) wr(RegHtxData, $urandom);
    wr(RegHtxSend, 1000);
    wr(RegIrqEnable, 32'hFF);
    stamp = '{sec: 48'h1234, ns: 30'd5678};
    random_frame(bytes, 1500);
    fork
      hrx_send(bytes, 1'b1, 1'b0, stamp);
    join_none
    repeat (40) @(negedge clk);
    check(htx_valid && hrx_valid, "traffic in both queues before the reset");
    rst_n = 1'b0;
    #1;
    check(pready === 1'b0 && !htx_valid && !irq, "outputs low at once in reset");
    repeat (3) @(negedge clk);
    check(pready === 1'b0, "PREADY low during reset");
    tx_bytes.delete();
    tx_lengths.delete();
    tx_carried.delete();
    tx_ptp.delete();
    tx_current = 0;
    frames     = tx_frames;
    rd_check_after_reset();

    // The frame cut by the reset is never delivered, and its tail is ignored
    wait fork;
    repeat (4) @(negedge clk);
    rd_check(RegHrxStatus, 32'h0, "no frame from the tail of a cut frame");
    rd_check(RegCntBase + 16'(4 * CNT_RX_HOST_DROP), 0, "drop counter cleared by reset");
    rd_check(RegIrqEnable, 32'h0, "IRQ_ENABLE cleared by reset");
    check(tx_frames == frames && tx_current == 0, "no host frame leaves after the reset");

    // Both queues work again
    random_frame(bytes, 77);
    hrx_send(bytes, 1'b1, 1'b1, stamp);
    hrx_expect(bytes, 1'b1, stamp, "frame after reset");
    tx_ready_pct = 100;
    for (int w = 0; w < 5; w++) wr(RegHtxData, 32'h0101_0101 * (w + 1));
    wr(RegHtxSend, 20 | (1 << 16));
    wait_tx_frames(frames + 1, 200);
    check(tx_frames == frames + 1 && tx_lengths.size() == 1 && tx_lengths[0] == 20 && tx_ptp[0],
          "frame sent after reset");
    check(tx_carried.size() == 1 && tx_carried[0] == 20, "LENGTH of the frame sent after reset");
    same = (tx_bytes.size() == 20);
    for (int i = 0; same && i < 20; i++) same = (tx_bytes[i] == 8'(i / 4 + 1));
    check(same, "bytes of the frame sent after reset");
  endtask

  task automatic rd_check_after_reset();
    logic [31:0] data;
    bit          err;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    apb(1'b0, RegId, '0, 4'h0, data, err);
    check(!err && data == BlockId, "ID read in the first cycle after reset");
    streams_on_model = 0;
    deadline_model   = 20_000_000;
    rd_check(RegCtrl, 32'h0, "CTRL after reset");
    rd_check(RegMtu, 1500, "MTU after reset");
    rd_check(RegHtxStatus, HostBytes, "HTX_STATUS after reset");
    wr(RegMtu, 9000);
    rd_check(RegMtu, 9000, "write after reset");
  endtask

  // ===========================================================================
  // Corner cases
  // ===========================================================================

  // Host receive frame of a fill pattern

  task automatic hrx_frame(input int unsigned length, input logic [7:0] fill, input bit good);
    int unsigned beats;
    beats = (length + 7) / 8;
    for (int i = 0; i < beats; i++) begin
      @(negedge clk);
      hrx_valid     = 1'b1;
      hrx_beat      = '0;
      hrx_beat.sop  = (i == 0);
      hrx_beat.eop  = (i == beats - 1);
      hrx_beat.good = good;
      for (int b = 0; b < KeepW; b++) begin
        if (8 * i + b < length) begin
          hrx_beat.data[8*b+:8] = fill ^ 8'(8 * i + b);
          hrx_beat.keep[b]      = 1'b1;
        end
      end
    end
    @(negedge clk);
    hrx_valid = 1'b0;
    hrx_beat  = '0;
  endtask

  function automatic logic [31:0] hrx_word(input logic [7:0] fill, input int unsigned word,
                                           input int unsigned length);
    logic [31:0] value;
    value = '0;
    for (int b = 0; b < 4; b++) begin
      if (4 * word + b < length) value[8*b+:8] = fill ^ 8'(4 * word + b);
    end
    return value;
  endfunction

  // Slot shape in the order period, deadline, horizon, future
  task automatic write_shape(input logic [31:0] period, input logic [31:0] deadline,
                             input logic [31:0] horizon, input logic [31:0] future,
                             input string what);
    wr(RegSlotPeriod, period, 1'b0, what);
    wr(RegDeadline, deadline, 1'b0, what);
    deadline_model = deadline;
    wr(RegHorizon, horizon, 1'b0, what);
    wr(RegFuture, future, 1'b0, what);
  endtask

  // The corner cases' shape, whose span check holds PREADY low for a while
  task automatic corner_shape(input string what);
    write_shape(32'd1000, 32'd1000, 32'(1000 * (CornerSpan - 1)), 32'd500, what);
  endtask

  task automatic reset_shape(input string what);
    write_shape(32'd20_000_000, 32'd20_000_000, 32'd100_000_000, 32'd20_000_000, what);
  endtask

  // Slot period in ticks, rounded up, with the wheel's shortest tick of 16
  // cycles and 12 core cycles in 25 ns
  localparam int unsigned SlotTicksLatency = 38;

  function automatic longint unsigned period_ticks(input longint unsigned period,
                                                   input bit frac, input longint unsigned tick);
    longint unsigned cycles_x25;
    longint unsigned ticks;
    cycles_x25 = (period + frac) * 12;
    tick       = (tick < 16) ? 16 : tick;
    ticks      = (cycles_x25 + 25 * tick - 1) / (25 * tick);
    return (ticks > 2 ** TimerDelayW - 1) ? 2 ** TimerDelayW - 1 : ticks;
  endfunction

  // The output keeps its old value until the stated latency after the last
  // write, then holds the new one
  task automatic expect_slot_ticks(input longint unsigned old, input longint unsigned want,
                                   input string what);
    int unsigned seen = 0;
    bit          held = 1'b1;
    for (int unsigned i = 1; i <= SlotTicksLatency; i++) begin
      @(posedge clk);
      #1;
      if (i < SlotTicksLatency && 64'(slot_ticks) != old) held = 1'b0;
    end
    check(held, $sformatf("%s: old period held until the conversion ends", what));
    check_eq(64'(slot_ticks), 64'(want), $sformatf("%s: period in ticks", what));
  endtask

  task automatic case_slot_ticks();
    longint unsigned periods[6] = '{10_000, 1_000, 100_000_000, 559_240_466, 559_240_501,
                                    2 ** 30 - 1};
    bit              fracs  [6] = '{0, 1, 0, 0, 0, 1};
    int unsigned     ticks  [6] = '{48, 16, 16, 16, 16, 5};
    longint unsigned old;
    longint unsigned want;
    check_eq(64'(slot_ticks), period_ticks(20_000_000, 0, 480), "period in ticks after reset");
    old = slot_ticks;
    foreach (periods[i]) begin
      wr(RegSlotFrac, fracs[i] ? 32'h8000_0000 : 32'h0, 1'b0, "period in ticks");
      wr(RegTickDiv, ticks[i], 1'b0, "period in ticks");
      wr(RegSlotPeriod, 32'(periods[i]), 1'b0, "period in ticks");
      want = period_ticks(periods[i], fracs[i], ticks[i]);
      expect_slot_ticks(old, want, $sformatf("period %0d ns, tick %0d", periods[i], ticks[i]));
      old = want;
    end

    // A write in mid-conversion restarts it
    wr(RegSlotPeriod, 32'd2_000_000, 1'b0, "restart");
    repeat (10) @(negedge clk);
    wr(RegTickDiv, 32'd480, 1'b0, "restart");
    want = period_ticks(2_000_000, 1, 480);
    expect_slot_ticks(old, want, "rewrite in mid-conversion");

    wr(RegSlotFrac, 32'h0, 1'b0, "period in ticks cleanup");
    reset_shape("period in ticks cleanup");
  endtask

  // A period of 0 must be refused even when horizon and future are 0
  task automatic case_period_zero();
    set_deadline(0);
    wr(RegHorizon, 32'd0, 1'b0, "period zero");
    wr(RegFuture, 32'd0, 1'b0, "period zero");
    wr(RegSlotPeriod, 32'd0, 1'b0, "period zero");
    wr(RegCtrl, 32'h2, 1'b1, "ALIGN_EN with a period of 0");
    rd_check(RegCtrl, 32'h0, "CTRL after a refused ALIGN_EN");
    if (cfg_glb.align_en) wr(RegCtrl, 32'h0, 1'b0, "period zero cleanup");
    reset_shape("period zero cleanup");
  endtask

  // Span found by the adder at exact multiples and one past them
  task automatic case_span_edges();
    int unsigned            period;
    int unsigned            sums   [6];
    int unsigned            want   [6];
    logic            [31:0] data;
    bit                     err;
    bit                     ok;
    longint unsigned        total;
    period = 1_000_003;
    sums   = '{0, 1, period, period + 1, 31 * period, 31 * period + 1};
    foreach (sums[i]) begin
      total   = longint'(sums[i]);
      want[i] = int'((total + period - 1) / period);
    end
    wr(RegSlotPeriod, period, 1'b0, "span edges");
    set_deadline(0);
    foreach (sums[i]) begin
      wr(RegHorizon, sums[i] / 2, 1'b0, "span edges");
      wr(RegFuture, sums[i] - sums[i] / 2, 1'b0, "span edges");
      ok = (want[i] < 32) && (want[i] < WINDOW);
      wr(RegCtrl, 32'h2, !ok, $sformatf("ALIGN_EN at H+F = %0d", sums[i]));
      check(last_waits <= 36, $sformatf("span wait %0d cycles", last_waits));
      if (ok) begin
        rd_err(RegSlotSpan, data, err);
        check(!err && data == want[i], $sformatf(
              "SLOT_SPAN %0d at H+F = %0d, want %0d", data, sums[i], want[i]));
        wr(RegCtrl, 32'h0, 1'b0, "span edges");
      end
    end

    // Largest horizon and future with the largest period
    write_shape(32'h3FFF_FFFF, 32'h3FFF_FFFF, 32'h3FFF_FFFF, 32'h3FFF_FFFF, "span edges");
    wr(RegCtrl, 32'h2, 1'b0, "ALIGN_EN at the largest times");
    rd_check(RegSlotSpan, 32'd2, "span at the largest times");
    wr(RegCtrl, 32'h0, 1'b0, "span edges");

    reset_shape("span edges");
  endtask

  // A host drop and a counter pulse on the same bit in one cycle count twice
  task automatic case_host_drop_merge();
    logic        [31:0] count_before;
    logic        [31:0] after;
    bit                 err;
    int unsigned        pulses;
    logic        [15:0] addr;
    addr = RegCntBase + 16'(4 * CNT_RX_HOST_DROP);
    rd_err(addr, count_before, err);

    // Hold the counter input high over the whole fill, so one of its pulses
    // meets the drop of the 33rd frame
    pulses = 0;
    fork
      begin
        for (int f = 0; f <= HrxFrames; f++) hrx_frame(16, 8'(f), 1'b1);
        repeat (8) @(negedge clk);
      end
      begin
        @(negedge clk);
        cnt_evt[CNT_RX_HOST_DROP] = 1'b1;
        repeat (3 * (HrxFrames + 1) + 20) begin
          @(posedge clk);
          pulses++;
          @(negedge clk);
        end
        cnt_evt[CNT_RX_HOST_DROP] = 1'b0;
      end
    join
    repeat (4) @(negedge clk);
    rd_err(addr, after, err);
    check(after - count_before == pulses + 1, $sformatf(
          "CNT_RX_HOST_DROP rose by %0d for %0d input pulses and one queue drop",
          after - count_before,
          pulses
          ));

    // Empty the queue
    for (int f = 0; f < HrxFrames; f++) wr(RegHrxPop, 32'h1, 1'b0, "host drop cleanup");
  endtask

  // Accesses whose first access cycle falls just before or after a frame
  // commits. A status read samples the queue in the cycle where a data read
  // or pop is checked, so a status read at the same offset tells whether the
  // check of a data read or pop saw the frame, and they must agree with it.
  task automatic hrx_race(input int unsigned length, input int unsigned delay, input bit write,
                          input logic [15:0] addr, input logic [7:0] fill, output logic [31:0] data,
                          output bit err);
    fork
      begin
        hrx_frame(length, fill, 1'b1);
      end
      begin
        repeat (delay) @(negedge clk);
        apb(write, addr, 32'h1, 4'hF, data, err);
      end
    join
    repeat (4) @(negedge clk);
  endtask

  task automatic case_hrx_race();
    logic        [31:0] data;
    logic        [31:0] status;
    bit                 err;
    bit                 seen;
    logic        [ 7:0] fill;
    int unsigned        length;

    // Fill the whole frame memory with a pattern so a stale beat is visible
    for (int pass = 0; pass < 2; pass++) begin
      hrx_frame(8 * HostBeats / 2, 8'hA5, 1'b1);
      repeat (4) @(negedge clk);
      rd_err(RegHrxStatus, status, err);
      check(status[0], "pattern frame queued");
      wr(RegHrxPop, 32'h1, 1'b0, "pattern frame pop");
    end

    foreach (LengthSet[l]) begin
      length = LengthSet[l];
      for (int delay = 0; delay < 3 + (length + 7) / 8; delay++) begin
        fill = 8'(16 * delay + l);

        // Status read at this offset
        hrx_race(length, delay, 1'b0, RegHrxStatus, fill, status, err);
        seen = status[0];
        wr(RegHrxPop, 32'h1, 1'b0, "status probe pop");

        // Data read at the same offset
        hrx_race(length, delay, 1'b0, RegHrxData, fill, data, err);
        check(!err && data == (seen ? hrx_word(fill, 0, length) : 32'h0), $sformatf(
              "%0d-byte frame: HRX_DATA %h with its setup %0d cycles in, want %h",
              length,
              data,
              delay,
              seen ? hrx_word(
                  fill, 0, length
              ) : 32'h0
              ));
        rd_check(RegHrxData, hrx_word(fill, seen ? 1 : 0, length), $sformatf(
                 "%0d-byte frame: next HRX_DATA after a read %0d cycles in", length, delay));
        wr(RegHrxPop, 32'h1, 1'b0, "data probe pop");

        // Pop at the same offset removes the frame only if the check saw it
        hrx_race(length, delay, 1'b1, RegHrxPop, fill, data, err);
        rd_err(RegHrxStatus, status, err);
        check(status[0] == !seen, $sformatf(
              "%0d-byte frame: HRX_POP %0d cycles in left AVAIL %0d, want %0d",
              length,
              delay,
              status[0],
              !seen
              ));
        if (status[0]) wr(RegHrxPop, 32'h1, 1'b0, "pop probe cleanup");
      end
    end
  endtask

  // Counter reads at the carry into the upper half
  task automatic case_counter_wrap();
    logic        [31:0] data;
    bit                 err;
    int unsigned        index[4];
    index = '{CNT_CR_DATA, CNT_CR_CONTROL, CNT_RXT_ACCEPT, CNT_TX_FRAMES};

    // Bring four counters to 0xFFFF together
    @(negedge clk);
    foreach (index[i]) cnt_evt[index[i]] = 1'b1;
    repeat (16'hFFFF) @(negedge clk);
    cnt_evt = '0;
    repeat (4) @(negedge clk);
    foreach (index[i]) begin
      rd_check(RegCntBase + 16'(4 * index[i]), 32'h0000_FFFF, "counter at 0xFFFF");
    end

    // One pulse, then a read whose setup cycle is 0 to 3 cycles later. The
    // read includes pulses up to the cycle before its setup cycle.
    foreach (index[d]) begin
      fork
        begin
          @(negedge clk);
          cnt_evt[index[d]] = 1'b1;
          @(negedge clk);
          cnt_evt[index[d]] = 1'b0;
        end
        begin
          repeat (d) @(negedge clk);
          rd_err(RegCntBase + 16'(4 * index[d]), data, err);
        end
      join
      check(!err && data == ((d >= 1) ? 32'h0001_0000 : 32'h0000_FFFF), $sformatf(
            "counter read %h with its setup %0d cycles after the wrapping pulse", data, d));
      rd_check(RegCntBase + 16'(4 * index[d]), 32'h0001_0000, "counter after the wrap");
    end
  endtask

  // A drained flag that changes around the check cycle
  task automatic case_drain_edge();
    logic [31:0] unused;
    bit          err;
    wr(RegStreamSel, 32'd3, 1'b0, "drain edge");

    // Not drained in the check cycle, drained in the completing cycle
    stream_drained[3] = 1'b0;
    fork
      apb(1'b1, RegStreamCtrl, 32'h1, 4'hF, unused, err);
      begin
        repeat (3) @(negedge clk);
        stream_drained[3] = 1'b1;
      end
    join
    check(err && !stream_en[3], "enable refused when not drained in the check cycle");

    // Drained up to the check cycle only
    fork
      apb(1'b1, RegStreamCtrl, 32'h1, 4'hF, unused, err);
      begin
        repeat (3) @(negedge clk);
        stream_drained[3] = 1'b0;
      end
    join
    check(!err && stream_en[3], "enable taken when drained in the check cycle");
    stream_drained[3] = 1'b1;
    wr(RegStreamCtrl, 32'h0, 1'b0, "drain edge cleanup");
  endtask

  // An aligner enable while the aligner still sweeps its ring
  task automatic case_align_sweep();
    logic [31:0] unused;
    logic [31:0] status;
    bit          err;
    bit          ok;
    wr(RegHorizon, 32'd40_000_000);
    wr(RegFuture, 32'd20_000_000);
    wr(RegSlotPeriod, 32'd20_000_000);
    ok = align_allowed(3, streams_on_model);
    $display("sweep case: %0d streams on, enable %s", streams_on_model, ok ? "allowed" : "refused");

    align_sweep = 1'b1;
    rd(RegStatus, status);
    check(status[5], "STATUS.ALIGN_SWEEP during the sweep");
    wr(RegCtrl, 32'h2, 1'b1, "enable during the sweep");
    check(!cfg_glb.align_en, "ALIGN_EN set by a refused enable");
    rd_check(RegCtrl, 32'h0, "CTRL after the refused enable");
    wr(RegCtrl, 32'h5, 1'b0, "other CTRL bits during the sweep");
    rd_check(RegCtrl, 32'h5, "CTRL bits other than ALIGN_EN");
    wr(RegSlotPeriod, 32'd10_000_000, 1'b0, "slot period during the sweep");

    // Sweep still running in the check cycle, over in the completing cycle
    fork
      apb(1'b1, RegCtrl, 32'h2, 4'hF, unused, err);
      begin
        repeat (3) @(negedge clk);
        align_sweep = 1'b0;
      end
    join
    check(err && !cfg_glb.align_en, "enable refused when the sweep ran in the check cycle");

    rd(RegStatus, status);
    check(!status[5], "STATUS.ALIGN_SWEEP after the sweep");
    wr(RegCtrl, 32'h2, !ok, "enable after the sweep");
    check(cfg_glb.align_en == ok, "ALIGN_EN after the sweep");
    wr(RegCtrl, 32'h0, 1'b0, "disable");
    wr(RegSlotPeriod, 32'd20_000_000);
  endtask

  // Unaligned and unlisted addresses in every decoded region
  task automatic case_unaligned();
    logic [15:0] addrs[8];
    logic [31:0] data;
    bit          err;
    addrs = '{16'h0011, 16'h0102, 16'h0141, 16'h0803, 16'h0C05, 16'h0401, 16'h0213, 16'h012C};
    foreach (addrs[i]) begin
      rd_err(addrs[i], data, err);
      check(err && data == 32'h0, $sformatf("read of %h: err %0d data %h", addrs[i], err, data));
      wr(addrs[i], 32'hFFFF_FFFF, 1'b1, $sformatf("write of %h", addrs[i]));
    end
    rd_check(RegCtrl, 32'h0, "CTRL after unaligned writes");
    rd_check(RegDestBase, 32'h0, "DEST_CTRL after unaligned writes");
  endtask

  // Hardware events while PREADY is held low by a span check
  task automatic case_events_in_span();
    logic [31:0] unused;
    logic [31:0] count_start;
    bit          err;
    rd_err(RegCntBase + 16'(4 * CNT_RS_POISON), count_start, err);
    wr(RegIrqStatus, 32'hFF, 1'b0, "events in span");
    wr(RegStatus, 32'h8, 1'b0, "events in span");
    corner_shape("events in span");
    fork
      apb(1'b1, RegCtrl, 32'h2, 4'hF, unused, err);
      begin
        repeat (3) @(negedge clk);
        irq_evt[IRQ_POISON] = 1'b1;
        cnt_evt[CNT_RS_POISON] = 1'b1;
        phc_step = 1'b1;
        @(negedge clk);
        irq_evt  = '0;
        phc_step = 1'b0;
        repeat (4) @(negedge clk);
        cnt_evt = '0;
        hrx_frame(24, 8'h5A, 1'b1);
      end
    join
    check(!err && last_waits > 8, $sformatf(
          "span check with events: err %0d, %0d wait cycles", err, last_waits));
    repeat (4) @(negedge clk);
    rd_check(RegIrqStatus, 32'h1 | (32'h1 << IRQ_POISON), "IRQ_STATUS after events in a span wait");
    rd_check(RegStatus, 32'h9, "STATUS after events in a span wait");
    rd_check(RegCntBase + 16'(4 * CNT_RS_POISON), count_start + 5, "counter pulses in a span wait");
    rd_check(RegHrxData, hrx_word(8'h5A, 0, 24), "frame committed in a span wait");
    wr(RegHrxPop, 32'h1, 1'b0, "events in span cleanup");
    wr(RegCtrl, 32'h0, 1'b0, "events in span cleanup");
    wr(RegIrqStatus, 32'hFF, 1'b0, "events in span cleanup");
    reset_shape("events in span cleanup");
  endtask

  // Reset with frames in both host queues and one arriving
  task automatic case_reset_mid_queues();
    logic [31:0] status;
    bit          err;
    int          beats_out;
    tx_ready_pct = 0;
    for (int f = 0; f < 2; f++) begin
      for (int w = 0; w < 6; w++) wr(RegHtxData, 32'(32'h1000 * f + w), 1'b0, "htx fill");
      wr(RegHtxSend, 32'd24, 1'b0, "htx send");
    end
    hrx_frame(40, 8'h11, 1'b1);
    repeat (4) @(negedge clk);
    check(htx_valid, "host transmit frame waiting before the reset");

    // The reset lands in the middle of a receive frame
    fork
      hrx_frame(64, 8'h22, 1'b1);
      begin
        repeat (3) @(negedge clk);
        rst_n = 1'b0;
        @(negedge clk);
        check(!htx_valid && !irq, "host transmit output and irq low in reset");
        rst_n = 1'b1;
      end
    join
    tx_ready_pct = 100;
    beats_out = 0;
    repeat (10) begin
      @(posedge clk);
      if (htx_valid) beats_out++;
    end
    check(beats_out == 0, $sformatf("%0d host transmit beats after reset", beats_out));
    rd_check(RegHtxStatus, 32'h0000_4000, "HTX_STATUS after reset");
    rd_err(RegHrxStatus, status, err);
    check(!err && status == 32'h0, $sformatf("HRX_STATUS %h after reset, want empty", status));

    // Both queues work normally afterwards
    hrx_frame(16, 8'h33, 1'b1);
    repeat (4) @(negedge clk);
    rd_check(RegHrxStatus, {1'b0, 1'b0, 14'd16, 15'd0, 1'b1}, "frame after reset");
    rd_check(RegHrxData, hrx_word(8'h33, 0, 16), "word 0 of the frame after reset");
    wr(RegHrxPop, 32'h1, 1'b0, "pop after reset");
    for (int w = 0; w < 4; w++) wr(RegHtxData, 32'hABC0 + w, 1'b0, "htx after reset");
    wr(RegHtxSend, 32'd14, 1'b0, "htx send after reset");
    beats_out = 0;
    repeat (20) begin
      @(posedge clk);
      if (htx_valid && htx_ready) begin
        beats_out++;
        if (beats_out == 1)
          check(htx_beat.data == 64'h0000_ABC1_0000_ABC0, "first beat after reset");
        if (beats_out == 2) check(htx_beat.last && htx_beat.keep == 8'h3f, "last beat keep");
      end
    end
    check(beats_out == 2, $sformatf("%0d beats of a 14-byte frame after reset", beats_out));
  endtask

  // Reset in the middle of a span check, then a transfer whose setup cycle
  // is the first cycle after reset
  task automatic case_reset_in_span();
    logic [31:0] data;
    logic [31:0] ctrl_after;
    corner_shape("reset in span");
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = RegCtrl;
    pwdata  = 32'h2;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    repeat (CornerSpan / 2 + 2) @(negedge clk);
    check(!pready, "PREADY low during the span check");
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    @(negedge clk);
    check(!pready, "PREADY low in reset");
    @(negedge clk);
    rst_n  = 1'b1;
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = RegCtrl;
    @(negedge clk);
    penable = 1'b1;
    check(pready === 1'b0, "read with its setup in the first cycle after reset waits one cycle");
    @(negedge clk);
    check(pready === 1'b1 && pslverr === 1'b0 && prdata == 32'h0,
          "read with its setup in the first cycle after reset completes after one wait state");
    @(posedge clk);
    #0.1;
    psel    = 1'b0;
    penable = 1'b0;
    rd_check(RegSlotSpan, 32'h0, "SLOT_SPAN after reset");
    rd_check(RegSlotPeriod, 32'd20_000_000, "SLOT_PERIOD after reset");

    // The span engine starts clean
    corner_shape("after reset");
    wr(RegCtrl, 32'h2, 1'b0, "ALIGN_EN after reset");
    rd_check(RegSlotSpan, 32'(CornerSpan), "SLOT_SPAN after the first check");
    wr(RegCtrl, 32'h0, 1'b0, "after reset cleanup");
    reset_shape("after reset cleanup");
  endtask

  // The egress timestamp entry after a pop is shown by the next transfer
  task automatic case_ets_pop_next();
    bpdc_egress_ts_t entry;
    for (int i = 0; i < 3; i++) begin
      entry = '0;
      entry.msg_type = 4'(i + 1);
      entry.seq_id = 16'(16'h1000 + i);
      entry.stamp.ns = 30'(1000 * i + 7);
      ets_queue.push_back(entry);
    end
    repeat (2) @(negedge clk);
    for (int i = 0; i < 3; i++) begin
      rd_check(RegEtsInfo, {12'd0, 4'(i + 1), 16'(16'h1000 + i)}, "ETS_INFO of the head entry");
      wr(RegEtsPop, 32'h1, 1'b0, "ETS_POP");
    end
    rd_check(RegEtsStatus, 32'h0, "ETS_STATUS after the last pop");
    wr(RegEtsPop, 32'h1, 1'b0, "ETS_POP while empty");
  endtask

  // An entry that arrives around the check of ETS_POP. A status read at the
  // same offset tells whether the check of the pop saw it, because a read
  // samples in its first access cycle, where the pop is checked.
  task automatic case_ets_pop_race();
    bpdc_egress_ts_t        entry;
    logic            [31:0] data;
    bit                     err;
    bit                     seen;
    for (int delay = 0; delay < 3; delay++) begin
      for (int probe = 0; probe < 2; probe++) begin
        entry = '0;
        entry.seq_id = 16'(16'h2000 + 2 * delay + probe);
        fork
          begin
            @(negedge clk);
            @(negedge clk);
            ets_queue.push_back(entry);
          end
          begin
            repeat (delay) @(negedge clk);
            apb(probe == 1, probe == 0 ? RegEtsStatus : RegEtsPop, 32'h1, 4'hF, data, err);
          end
        join
        repeat (3) @(negedge clk);
        if (probe == 0) begin
          seen = data[0];
          wr(RegEtsPop, 32'h1, 1'b0, "status probe pop");
        end else begin
          check(ets_queue.size() == (seen ? 0 : 1), $sformatf(
                "ETS_POP %0d cycles before the entry left %0d entries, want %0d",
                delay,
                ets_queue.size(),
                seen ? 0 : 1
                ));
          if (ets_queue.size() != 0) wr(RegEtsPop, 32'h1, 1'b0, "pop probe cleanup");
        end
      end
    end
  endtask

  // The corner cases start from reset, with the egress queue empty
  task automatic corner_cases();
    ets_queue.delete();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case_slot_ticks();
    case_period_zero();
    case_span_edges();
    case_host_drop_merge();
    case_hrx_race();
    case_counter_wrap();
    case_drain_edge();
    case_align_sweep();
    case_unaligned();
    case_ets_pop_next();
    case_ets_pop_race();
    case_events_in_span();
    case_reset_mid_queues();
    case_reset_in_span();
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    passed           = 0;
    failed           = 0;
    cycle            = 0;
    streams_on_model = 0;
    deadline_model   = 20_000_000;
    tx_ready_pct     = 100;
    tx_current       = 0;
    rst_n            = 1'b0;
    psel             = 1'b0;
    penable          = 1'b0;
    pwrite           = 1'b0;
    paddr            = '0;
    pwdata           = '0;
    pstrb            = '0;
    pprot            = '0;
    phc_step         = 1'b0;
    pps_cap_valid    = 1'b0;
    pps_cap          = '0;
    stream_drained   = '1;
    align_sweep      = 1'b0;
    hrx_valid        = 1'b0;
    hrx_beat         = '0;
    cnt_evt          = '0;
    dest_sent        = '0;
    irq_evt          = '0;
    build_table();

    repeat (5) @(negedge clk);
    check(pready === 1'b0, "PREADY low in reset");
    rd_check_after_reset();
    wr(RegMtu, 1500);

    test_reset_values();
    test_access_types();
    test_unmapped();
    test_slot_rules();
    test_record_rule();
    test_epoch_keys();
    test_time();
    test_counters();
    test_dest_tx_count();
    test_ecc_inject();
    test_irq();
    test_host_rx();
    test_host_tx();
    test_reset_access();
    corner_cases();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "bpdc_ctrl_tb failed");
    $finish;
  end

  initial begin
    wait (cycle == Watchdog);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog expired");
  end

endmodule
