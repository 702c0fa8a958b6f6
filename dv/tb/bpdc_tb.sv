// =============================================================================
// bpdc_tb.sv : top-level testbench driven by the Python peers
// =============================================================================

`timescale 1ps / 1ps

module bpdc_tb
  import bpdc_pkg::*;
#(
  parameter int unsigned NUM_STREAMS = 16,
  parameter int unsigned WINDOW      = 64,
  parameter int unsigned NUM_RECORDS = 1024,
  parameter int unsigned NUM_PHASORS = 12,
  parameter int unsigned RETX_BYTES  = 65536,
  parameter int unsigned TX_ENTRIES  = 128
);

  // The testbench stays out of the coverage totals
  /* verilator coverage_off */

  // ===========================================================================
  // Bridge to the peers
  // ===========================================================================

  import "DPI-C" function int bpdc_bridge_open(input string script, input string test,
                                               input int seed, input string pcap_path,
                                               input string params);
  import "DPI-C" function void bpdc_bridge_close();
  import "DPI-C" function int bpdc_bridge_next(output longint arg0, output longint arg1,
                                               output longint arg2);
  import "DPI-C" function int bpdc_bridge_rx_byte(input int index);
  import "DPI-C" function string bpdc_bridge_done_text();
  import "DPI-C" function void bpdc_bridge_tx_byte(input int value);
  import "DPI-C" function void bpdc_bridge_tx_end(input longint cycle, input longint time_ps,
                                                  input int aborted, input longint last_cycle,
                                                  input longint shown_cycle);
  import "DPI-C" function void bpdc_bridge_send_now(input longint cycle);
  import "DPI-C" function void bpdc_bridge_send_apbr(input int addr, input int data,
                                                     input int err, input longint cycle);
  import "DPI-C" function void bpdc_bridge_send_apbw(input int addr, input int err,
                                                     input longint cycle);
  import "DPI-C" function void bpdc_bridge_send_irq(input int level, input longint cycle);
  import "DPI-C" function void bpdc_bridge_send_pps(input longint cycle);
  import "DPI-C" function void bpdc_bridge_send_rx_end(input longint cycle, input int cut);

  localparam int CmdWait   = 0;
  localparam int CmdRx     = 1;
  localparam int CmdApbw   = 2;
  localparam int CmdApbr   = 3;
  localparam int CmdReset  = 4;
  localparam int CmdTready = 5;
  localparam int CmdDone   = 6;
  localparam int CmdPpsIn  = 7;

  // ===========================================================================
  // Clocks
  // ===========================================================================

  // 480 MHz is 2083.33 ps; the core clock alternates 1042 and 1041 ps halves
  localparam int CoreHighPs = 1042;
  localparam int CoreLowPs  = 1041;
  localparam int MacHalfPs  = 3200;

  logic clk_core = 1'b0;
  logic clk_mac  = 1'b0;
  int   seed     = 1;
  int   core_phase_ps;
  int   mac_phase_ps;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    core_phase_ps = 1 + (seed * 7919) % 2083;
    mac_phase_ps  = 1 + (seed * 104729) % 6400;
    // The first edges come after the resets fall
    if (core_phase_ps < 2) core_phase_ps += 2083;
    if (mac_phase_ps < 2) mac_phase_ps += 6400;
    #(core_phase_ps);
    forever begin
      clk_core = 1'b1;
      #(CoreHighPs);
      clk_core = 1'b0;
      #(CoreLowPs);
    end
  end

  initial begin
    #(mac_phase_ps);
    forever begin
      clk_mac = 1'b1;
      #(MacHalfPs);
      clk_mac = 1'b0;
      #(MacHalfPs);
    end
  end

  longint cycle = 0;
  always @(posedge clk_core) cycle <= cycle + 1;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                rst_core_n = 1'b1;
  logic                rst_mac_n = 1'b1;

  logic                rx_tvalid = 1'b0;
  logic [DataW-1:0]    rx_tdata = '0;
  logic [KeepW-1:0]    rx_tkeep = '0;
  logic                rx_tlast = 1'b0;
  logic                rx_tuser = 1'b0;

  logic                tx_tvalid;
  logic [DataW-1:0]    tx_tdata;
  logic [KeepW-1:0]    tx_tkeep;
  logic                tx_tlast;
  logic                tx_tuser;
  logic                tx_tready = 1'b1;

  logic                psel = 1'b0;
  logic                penable = 1'b0;
  logic                pwrite = 1'b0;
  logic [ApbAddrW-1:0] paddr = '0;
  logic [ApbDataW-1:0] pwdata = '0;
  logic [3:0]          pstrb = '0;
  logic [2:0]          pprot = '0;
  logic [ApbDataW-1:0] prdata;
  logic                pready;
  logic                pslverr;

  logic                irq;
  logic                pps_in = 1'b0;
  logic                pps_out;

  bpdc_top #(
    .NUM_STREAMS (NUM_STREAMS),
    .WINDOW      (WINDOW),
    .NUM_RECORDS (NUM_RECORDS),
    .NUM_PHASORS (NUM_PHASORS),
    .RETX_BYTES  (RETX_BYTES),
    .TX_ENTRIES  (TX_ENTRIES)
  ) u_dut (
    .clk_core_i   (clk_core),
    .rst_core_n_i (rst_core_n),
    .clk_mac_i    (clk_mac),
    .rst_mac_n_i  (rst_mac_n),
    .rx_tvalid_i  (rx_tvalid),
    .rx_tdata_i   (rx_tdata),
    .rx_tkeep_i   (rx_tkeep),
    .rx_tlast_i   (rx_tlast),
    .rx_tuser_i   (rx_tuser),
    .tx_tvalid_o  (tx_tvalid),
    .tx_tdata_o   (tx_tdata),
    .tx_tkeep_o   (tx_tkeep),
    .tx_tlast_o   (tx_tlast),
    .tx_tuser_o   (tx_tuser),
    .tx_tready_i  (tx_tready),
    .psel_i       (psel),
    .penable_i    (penable),
    .pwrite_i     (pwrite),
    .paddr_i      (paddr),
    .pwdata_i     (pwdata),
    .pstrb_i      (pstrb),
    .pprot_i      (pprot),
    .prdata_o     (prdata),
    .pready_o     (pready),
    .pslverr_o    (pslverr),
    .irq_o        (irq),
    .pps_i        (pps_in),
    .pps_o        (pps_out)
  );

  // ===========================================================================
  // Failure and watchdog
  // ===========================================================================

  int     errors = 0;
  longint max_cycles = 20_000_000;
  int     apb_timeout = 4096;

  task automatic fail(input string text);
    errors++;
    $display("testbench: %s at cycle %0d", text, cycle);
    $display("0 passed, %0d failed", errors);
    bpdc_bridge_close();
`ifdef VERILATOR
    $finish;
`else
    $fatal(1, "%s", text);
`endif
  endtask

  initial begin
    void'($value$plusargs("max_cycles=%d", max_cycles));
    wait (cycle >= max_cycles);
    fail("cycle watchdog expired");
  end

  // ===========================================================================
  // Resets
  // ===========================================================================

  logic mac_in_reset;
  assign mac_in_reset = !rst_mac_n;

  // Both resets fall 1 ps after time zero, before the first clock edge, so
  // that asynchronous resets clear flops that start from a random value. A
  // fall at time zero itself is not seen as an edge by every simulator.
  initial begin
    #1;
    rst_core_n = 1'b0;
    rst_mac_n  = 1'b0;
  end

  // Power-on reset
  // The reset synchronizers and unit release registers are held deasserted
  // until the pins fall at 1 ps, so that one that starts at a random 0 still
  // gives its loads a falling edge, as the reset level would in silicon. The
  // gate-level netlist starts from X, whose fall is already an edge.
`ifndef BPDC_GATE_NUM_STREAMS
  localparam int RstUnits = 16;

  initial begin
    if ($bits(u_dut.rst_unit_n) != RstUnits) fail("release register count differs");
    force u_dut.u_rst_sync_core.stage_q = 2'b11;
    force u_dut.u_rst_sync_mac.stage_q = 2'b11;
    #1;
    release u_dut.u_rst_sync_core.stage_q;
    release u_dut.u_rst_sync_mac.stage_q;
  end

  for (genvar unit = 0; unit < RstUnits; unit++) begin : g_power_on
    initial begin
      force u_dut.g_rst_unit[unit].u_rst_hop.stage_q = 1'b1;
      force u_dut.g_rst_unit[unit].u_rst_mid.stage_q = 1'b1;
      force u_dut.g_rst_unit[unit].u_rst_stage.stage_q = 1'b1;
      #1;
      release u_dut.g_rst_unit[unit].u_rst_hop.stage_q;
      release u_dut.g_rst_unit[unit].u_rst_mid.stage_q;
      release u_dut.g_rst_unit[unit].u_rst_stage.stage_q;
    end
  end
`endif

  // Resets run beside the director loop, so accesses and frames can be
  // queued while a reset lasts and start in the first cycle after it
  task automatic apply_reset(input int which, input longint cycles);
    @(posedge clk_core);
    if (which != 2) rst_core_n <= 1'b0;
    if (which != 1) rst_mac_n <= 1'b0;
    repeat (cycles) @(posedge clk_core);
    if (which != 2) rst_core_n <= 1'b1;
    if (which != 1) rst_mac_n <= 1'b1;
  endtask

  // ===========================================================================
  // APB master
  // ===========================================================================

  // The core reset reaches the control unit through a synchronizer, so an
  // access that starts just after the port reset can wait longer
  longint last_core_reset = 0;

  always @(posedge clk_core) if (!rst_core_n) last_core_reset <= cycle;

  task automatic apb_access(input logic write, input logic [ApbAddrW-1:0] addr,
                            input logic [ApbDataW-1:0] data, input logic [3:0] strobe,
                            output logic [ApbDataW-1:0] rdata, output logic err);
    int waited;
    bit in_reset;
    @(posedge clk_core);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data;
    pstrb   <= write ? strobe : 4'h0;
    @(posedge clk_core);
    penable <= 1'b1;
    waited   = 0;
    in_reset = (cycle - last_core_reset) < 8;
    do begin
      @(posedge clk_core);
      waited++;
      in_reset |= !rst_core_n;
      if (waited > apb_timeout) fail($sformatf("APB access to %h never completed", addr));
    end while (pready !== 1'b1);
    rdata = prdata;
    err   = pslverr;
    if (!write && $isunknown(prdata)) fail($sformatf("APB read of %h returned X", addr));

    // An access outside reset takes exactly one wait state, and only a CTRL
    // write can run the span check for longer
    if (!in_reset && waited != 2 && !(write && addr == RegCtrl && waited > 2)) begin
      fail($sformatf("APB %s of %h took %0d wait states", write ? "write" : "read", addr,
                     waited - 1));
    end
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  // ===========================================================================
  // MAC receive model
  // ===========================================================================

  typedef byte unsigned frame_t[$];

  frame_t rx_queue[$];
  bit     rx_error_queue[$];
  int     rx_gap_queue[$];

  // Start each frame no earlier than its place on the wire: the frame plus
  // FCS, preamble and 12 bytes of idle at 1.25 bytes per ns, so queued
  // frames arrive back to back at exactly 10 Gb/s.
  localparam int WireOverhead = 4 + 8 + 12;

  longint rx_wire_bytes = 0;
  longint rx_beat = 0;

  always @(posedge clk_mac) rx_beat <= rx_beat + 1;

  initial begin
    frame_t frame;
    bit     bad;
    int     gap;
    int     beats;
    forever begin
      @(posedge clk_mac);
      rx_tvalid <= 1'b0;
      rx_tlast  <= 1'b0;
      rx_tuser  <= 1'b0;
      if (mac_in_reset || rx_queue.size() == 0) begin
        if (rx_wire_bytes < 8 * rx_beat) rx_wire_bytes = 8 * rx_beat;
        continue;
      end
      if (8 * rx_beat < rx_wire_bytes) continue;

      frame = rx_queue.pop_front();
      bad   = rx_error_queue.pop_front();
      gap   = rx_gap_queue.pop_front();
      beats = (frame.size() + 7) / 8;
      if (gap >= 0) rx_wire_bytes = 8 * (rx_beat + beats + gap);
      else rx_wire_bytes += frame.size() + WireOverhead;

      // An empty frame puts nothing on the port, so it is reported cut
      if (beats == 0) bpdc_bridge_send_rx_end(cycle, 1);

      for (int b = 0; b < beats; b++) begin
        logic [DataW-1:0] data;
        logic [KeepW-1:0] keep;
        data = '0;
        keep = '0;
        for (int k = 0; k < KeepW; k++) begin
          if (8 * b + k < frame.size()) begin
            data[8*k+:8] = frame[8*b+k];
            keep[k] = 1'b1;
          end
        end
        if (b > 0) @(posedge clk_mac);
        if (mac_in_reset) begin
          bpdc_bridge_send_rx_end(cycle, 1);
          break;
        end
        rx_tvalid <= 1'b1;
        rx_tdata  <= data;
        rx_tkeep  <= keep;
        rx_tlast  <= (b == beats - 1);
        rx_tuser  <= (b == beats - 1) && bad;
      end
    end
  end

  // Core cycle of the edge that takes each frame's last beat. A last beat
  // taken in MAC reset marks the frame cut.
  always @(posedge clk_mac) begin
    if (rx_tvalid && rx_tlast) bpdc_bridge_send_rx_end(cycle, int'(mac_in_reset));
  end

  // ===========================================================================
  // MAC transmit model
  // ===========================================================================

  int tready_mode = 0;
  int tready_percent = 100;
  int stall_left = 0;

  always @(posedge clk_mac) begin
    if (stall_left > 0) begin
      stall_left <= stall_left - 1;
      tx_tready  <= 1'b0;
    end else if (tready_mode == 1) begin
      tx_tready <= ($urandom_range(99) < tready_percent);
    end else begin
      tx_tready <= 1'b1;
    end
  end

  bit     tx_open = 1'b0;
  longint tx_first_cycle;
  longint tx_first_ps;
  int     tx_beats = 0;
  longint tx_shown_cycle;
  bit     tx_waiting = 1'b0;

  // The cycle in which the beat now presented first showed, so the tests can
  // tell when the MAC side loaded an abort beat
  always @(posedge clk_mac) begin
    if (rst_mac_n && tx_tvalid === 1'b1 && !tx_waiting) tx_shown_cycle = cycle;
    tx_waiting = rst_mac_n && tx_tvalid === 1'b1 && !tx_tready;
    if (rst_mac_n && tx_tvalid === 1'b1 && tx_tready) begin
      if (!tx_open) begin
        tx_open        = 1'b1;
        tx_first_cycle = cycle;
        tx_first_ps    = $time;
        tx_beats       = 0;
      end
      tx_beats++;
      for (int k = 0; k < KeepW; k++) begin
        if (tx_tkeep[k]) bpdc_bridge_tx_byte(int'(tx_tdata[8*k+:8]));
      end
      if (tx_tlast) begin
        bpdc_bridge_tx_end(tx_first_cycle, tx_first_ps, int'(tx_tuser), cycle, tx_shown_cycle);
        tx_open = 1'b0;
      end
    end
  end

  // A MAC reset drops the frame that the model was collecting
  always @(negedge rst_mac_n) begin
    if (tx_open) bpdc_bridge_tx_end(tx_first_cycle, tx_first_ps, 1, cycle, cycle);
    tx_open = 1'b0;
  end

  // ===========================================================================
  // Port checks
  // ===========================================================================

  logic             tx_valid_q = 1'b0;
  logic             tx_ready_q = 1'b0;
  logic [DataW-1:0] tx_data_q;
  logic [KeepW-1:0] tx_keep_q;
  logic             tx_last_q;

  always @(posedge clk_mac) begin
    if (rst_mac_n) begin
      if ($isunknown(tx_tvalid)) fail("tx_tvalid_o is unknown");
      if (tx_tvalid && $isunknown({tx_tdata & {{8{tx_tkeep[7]}}, {8{tx_tkeep[6]}},
                                              {8{tx_tkeep[5]}}, {8{tx_tkeep[4]}},
                                              {8{tx_tkeep[3]}}, {8{tx_tkeep[2]}},
                                              {8{tx_tkeep[1]}}, {8{tx_tkeep[0]}}},
                                   tx_tkeep, tx_tlast, tx_tuser}))
        fail("transmit beat carries X");
      if (tx_valid_q && !tx_ready_q) begin
        if (!tx_tvalid) fail("tx_tvalid_o withdrawn before tx_tready_i");
        if (tx_tdata !== tx_data_q || tx_tkeep !== tx_keep_q || tx_tlast !== tx_last_q)
          fail("transmit beat changed while stalled");
      end
      tx_valid_q <= tx_tvalid;
      tx_ready_q <= tx_tready;
      tx_data_q  <= tx_tdata;
      tx_keep_q  <= tx_tkeep;
      tx_last_q  <= tx_tlast;
    end else begin
      tx_valid_q <= 1'b0;
    end
  end

  always @(posedge clk_core) begin
    if (!rst_core_n && pready === 1'b1 && psel) fail("APB transfer completed during core reset");
  end

  // ===========================================================================
  // Interrupt and PPS monitors
  // ===========================================================================

  logic irq_q = 1'b0;
  logic pps_q = 1'b0;

  always @(posedge clk_core) begin
    if (rst_core_n) begin
      if (irq === 1'b1 && !irq_q) bpdc_bridge_send_irq(1, cycle);
      if (irq === 1'b0 && irq_q) bpdc_bridge_send_irq(0, cycle);
      if (pps_out === 1'b1 && !pps_q) bpdc_bridge_send_pps(cycle);
      irq_q <= (irq === 1'b1);
      pps_q <= (pps_out === 1'b1);
    end
  end

  // ===========================================================================
  // Test director loop
  // ===========================================================================

  initial begin
    string             test;
    string             script;
    string             pcap_path;
    string             params;
    longint            arg0;
    longint            arg1;
    longint            arg2;
    int                code;
    logic [ApbDataW-1:0] rdata;
    logic              err;

    test      = "smoke";
    script    = "dv/model/bpdc_peer.py";
    pcap_path = "bpdc_tx.pcap";
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("peer=%s", script));
    void'($value$plusargs("pcap=%s", pcap_path));
    params = $sformatf("NUM_STREAMS=%0d,WINDOW=%0d,NUM_RECORDS=%0d,NUM_PHASORS=%0d,RETX_BYTES=%0d,TX_ENTRIES=%0d",
                       NUM_STREAMS, WINDOW, NUM_RECORDS, NUM_PHASORS, RETX_BYTES, TX_ENTRIES);

    apply_reset(3, 16);
    if (bpdc_bridge_open(script, test, seed, pcap_path, params) != 0) fail("cannot start the peer");

    forever begin
      code = bpdc_bridge_next(arg0, arg1, arg2);
      case (code)
        CmdWait: begin
          repeat (arg0) @(posedge clk_core);
          bpdc_bridge_send_now(cycle);
        end

        CmdRx: begin
          automatic frame_t frame = {};
          for (int i = 0; i < arg0; i++) frame.push_back(byte'(bpdc_bridge_rx_byte(i)));
          rx_queue.push_back(frame);
          rx_error_queue.push_back(arg1 != 0);
          rx_gap_queue.push_back(int'(arg2));
        end

        CmdApbw: begin
          apb_access(1'b1, ApbAddrW'(arg0), ApbDataW'(arg1), 4'(arg2), rdata, err);
          bpdc_bridge_send_apbw(int'(arg0), int'(err), cycle);
        end

        CmdApbr: begin
          apb_access(1'b0, ApbAddrW'(arg0), '0, 4'h0, rdata, err);
          bpdc_bridge_send_apbr(int'(arg0), int'(rdata), int'(err), cycle);
        end

        // With a beat count the reset waits for an open frame at the
        // transmit port with that many beats taken, and the reply names
        // the edge after which it starts
        CmdReset: begin
          automatic int     which = int'(arg0);
          automatic longint length = arg1;
          automatic longint waited = 0;
          if (arg2 >= 0) begin
            while (!(tx_open && tx_beats >= arg2)) begin
              @(posedge clk_core);
              if (++waited > apb_timeout * 64) fail("no transmit frame reached the reset beat");
            end
          end
          fork
            apply_reset(which, length);
          join_none
          if (arg2 >= 0) bpdc_bridge_send_now(cycle);
        end

        // A stall with a beat count waits like a reset with one
        CmdTready: begin
          automatic longint waited = 0;
          if (arg0 == 2 && arg2 >= 0) begin
            while (!(tx_open && tx_beats >= arg2)) begin
              @(posedge clk_core);
              if (++waited > apb_timeout * 64) fail("no transmit frame reached the stall beat");
            end
          end
          if (arg0 == 2) stall_left = int'(arg1);
          else begin
            tready_mode = int'(arg0);
            tready_percent = int'(arg1);
          end
          if (arg0 == 2 && arg2 >= 0) bpdc_bridge_send_now(cycle);
        end

        // The reply names the edge after which pps_i is high
        CmdPpsIn: begin
          automatic longint high = arg0;
          @(posedge clk_core);
          pps_in <= 1'b1;
          bpdc_bridge_send_now(cycle);
          fork
            begin
              repeat (high) @(posedge clk_core);
              pps_in <= 1'b0;
            end
          join_none
        end

        CmdDone: begin
          $display("%s", bpdc_bridge_done_text());
          bpdc_bridge_close();
          if (arg0 == 1) $finish;
`ifdef VERILATOR
          // A fatal exit would lose the coverage data; the result line
          // already carries the failure
          $finish;
`else
          $fatal(1, "test %s failed", test);
`endif
        end

        default: fail(bpdc_bridge_done_text());
      endcase
    end
  end

endmodule
